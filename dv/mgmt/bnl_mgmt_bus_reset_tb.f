rtl/pkg/bnl_pkg.sv
rtl/if/bnl_cfg_if.sv
rtl/if/bnl_link_if.sv
rtl/if/bnl_time_if.sv
rtl/if/bnl_rx_if.sv
rtl/if/bnl_tx_if.sv
rtl/if/bnl_stat_if.sv
rtl/if/bnl_status_if.sv
rtl/if/bnl_event_if.sv
rtl/if/bnl_table_if.sv
rtl/if/bnl_inject_if.sv
-f rtl/common/common.f
-f rtl/mgmt/mgmt.f
-f rtl/common/common_checkers.f
rtl/mgmt/bnl_mgmt_checker.sv
rtl/mgmt/bnl_mgmt_mib_checker.sv
rtl/mgmt/bnl_mgmt_cfg_checker.sv
rtl/mgmt/bnl_mgmt_bind.sv
dv/mgmt/bnl_mgmt_bus_reset_tb.sv
