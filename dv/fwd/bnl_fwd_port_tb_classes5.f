+define+BNL_NUM_CLASSES=5
-f dv/fwd/bnl_fwd_port_tb.f
