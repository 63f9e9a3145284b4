rtl/pkg/bnl_pkg.sv
rtl/if/bnl_rx_if.sv
rtl/if/bnl_tx_if.sv
rtl/if/bnl_stat_if.sv
rtl/if/bnl_port_ctl_if.sv
rtl/if/bnl_cfg_if.sv
rtl/if/bnl_time_if.sv
-f rtl/port/port.f
-f rtl/common/common_checkers.f
-f rtl/port/port_checkers.f
-f rtl/tsu/tsu.f
-f rtl/tsu/tsu_checkers.f
rtl/ingress/bnl_ingress_time.sv
dv/mac/bnl_mac_tb_pkg.sv
dv/tsu/bnl_tsu_tb.sv
