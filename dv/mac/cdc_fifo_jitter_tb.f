dv/mac/bnl_sync2_jitter.sv
rtl/cdc/bnl_cdc_count.sv
rtl/cdc/bnl_cdc_handshake.sv
rtl/cdc/bnl_cdc_reset_side.sv
rtl/cdc/bnl_cdc_regfile.sv
rtl/cdc/bnl_cdc_fifo.sv
-f rtl/common/common_checkers.f
-f rtl/cdc/cdc_checkers.f
dv/mac/bnl_cdc_fifo_tb.sv
