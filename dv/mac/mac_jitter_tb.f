rtl/pkg/bnl_pkg.sv
rtl/if/bnl_rx_if.sv
rtl/if/bnl_tx_if.sv
rtl/if/bnl_stat_if.sv
rtl/if/bnl_port_ctl_if.sv
dv/mac/bnl_sync2_jitter.sv
rtl/cdc/bnl_cdc_count.sv
rtl/cdc/bnl_cdc_handshake.sv
rtl/cdc/bnl_cdc_reset_side.sv
rtl/cdc/bnl_cdc_regfile.sv
rtl/cdc/bnl_cdc_fifo.sv
-f rtl/mac/mac.f
rtl/port/bnl_port.sv
-f rtl/common/common_checkers.f
-f rtl/port/port_checkers.f
+incdir+dv/mac
dv/mac/bnl_mac_tb_pkg.sv
dv/mac/bnl_mac_tb.sv
