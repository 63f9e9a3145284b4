-f rtl/cdc/cdc.f
-f rtl/common/common_checkers.f
-f rtl/cdc/cdc_checkers.f
dv/mac/bnl_cdc_fifo_tb.sv
