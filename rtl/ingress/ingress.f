rtl/ingress/bnl_ingress_slot.sv
rtl/ingress/bnl_ingress_arb.sv
rtl/ingress/bnl_ingress_time.sv
rtl/ingress/bnl_ingress_parse.sv
rtl/ingress/bnl_ingress.sv
