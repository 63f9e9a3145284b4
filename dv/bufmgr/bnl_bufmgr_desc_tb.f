rtl/pkg/bnl_pkg.sv
rtl/if/bnl_rx_if.sv
rtl/if/bnl_tx_if.sv
rtl/if/bnl_stat_if.sv
rtl/if/bnl_port_ctl_if.sv
rtl/if/bnl_link_if.sv
rtl/if/bnl_wr_if.sv
rtl/if/bnl_rec_if.sv
rtl/if/bnl_admit_if.sv
rtl/if/bnl_commit_if.sv
rtl/if/bnl_enq_if.sv
rtl/if/bnl_deq_if.sv
rtl/if/bnl_flush_if.sv
rtl/if/bnl_rd_if.sv
rtl/if/bnl_time_if.sv
rtl/if/bnl_cfg_if.sv
rtl/if/bnl_event_if.sv
rtl/if/bnl_status_if.sv
rtl/if/bnl_table_if.sv
rtl/if/bnl_inject_if.sv
rtl/if/bnl_sup_if.sv
-f rtl/common/common.f
-f rtl/bufmgr/bufmgr.f
-f rtl/common/common_checkers.f
-f rtl/bufmgr/bufmgr_checkers.f
dv/bufmgr/bnl_bufmgr_desc_tb.sv
