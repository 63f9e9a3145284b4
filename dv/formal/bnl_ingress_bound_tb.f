rtl/pkg/bnl_pkg.sv
rtl/bufmgr/bnl_bufmgr_fifo.sv
rtl/ingress/bnl_ingress_slot.sv
rtl/ingress/bnl_ingress_arb.sv
rtl/bufmgr/bnl_bufmgr_writer.sv
dv/formal/bnl_ingress_bound_formal.sv
dv/formal/bnl_ingress_bound_checker.sv
dv/formal/bnl_ingress_bound_tb.sv
