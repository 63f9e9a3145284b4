+define+BNL_NUM_CLASSES=4
-f dv/fwd/bnl_fwd_port_tb.f
