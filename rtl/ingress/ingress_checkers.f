rtl/ingress/bnl_ingress_checker.sv
rtl/ingress/bnl_ingress_arb_checker.sv
rtl/ingress/bnl_ingress_slot_checker.sv
rtl/ingress/bnl_ingress_bind.sv
