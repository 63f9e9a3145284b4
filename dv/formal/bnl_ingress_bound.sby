# The order task proves the arbiter's service order without a bound, with
# every input free. The bound task checks the port FIFO bound from reset to a
# fixed depth, and the prove task is the same check without a bound, which is
# left out of the default run because it has not finished. The cover task
# looks for a record wait and a growing FIFO within the depth.
[tasks]
order default
bound default
prove
cover

[options]
order: mode prove
order: depth 2
bound: mode bmc
bound: depth 40
prove: mode prove
cover: mode cover
cover: depth 40
timeout 600

[engines]
order: smtbmc yices
bound: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
order: read_slang -D BNL_BUF_KIB=1 --top bnl_ingress_order_formal bnl_pkg.sv bnl_ingress_arb.sv bnl_ingress_order_formal.sv
order: prep -flatten -top bnl_ingress_order_formal
bound: read_slang -D BNL_BUF_KIB=1 --top bnl_ingress_bound_formal bnl_pkg.sv bnl_ingress_arb.sv bnl_bufmgr_writer.sv bnl_ingress_bound_formal.sv
prove: read_slang -D BNL_BUF_KIB=1 --top bnl_ingress_bound_formal bnl_pkg.sv bnl_ingress_arb.sv bnl_bufmgr_writer.sv bnl_ingress_bound_formal.sv
cover: read_slang -D BNL_BUF_KIB=1 --top bnl_ingress_bound_formal bnl_pkg.sv bnl_ingress_arb.sv bnl_bufmgr_writer.sv bnl_ingress_bound_formal.sv
bound: prep -flatten -top bnl_ingress_bound_formal
prove: prep -flatten -top bnl_ingress_bound_formal
cover: prep -flatten -top bnl_ingress_bound_formal
bound: opt -full
prove: opt -full
cover: opt -full
bound: opt_clean -purge
prove: opt_clean -purge
cover: opt_clean -purge
setundef -undriven -anyseq

[files]
../../rtl/pkg/bnl_pkg.sv
../../rtl/ingress/bnl_ingress_arb.sv
../../rtl/bufmgr/bnl_bufmgr_writer.sv
bnl_ingress_bound_formal.sv
bnl_ingress_order_formal.sv
