# The order task proves the arbiter's service order without a bound, with
# every input free. The lemmas task proves the harness invariants without a
# bound: line positions, gather lines and frame flags of the words in the
# port slots and in flight, the record queue limits and the host's share of
# the queue. The bound task checks the port FIFO bound from reset to a fixed
# depth. The prove task is the same bound without a depth, with the proved
# invariants taken as assumptions. It is left out of the default run because
# it has not finished. The cover task looks for a record wait and a growing
# FIFO within the depth.
[tasks]
order default
lemmas default
bound default
prove
cover

[options]
order: mode prove
order: depth 2
lemmas: mode prove
lemmas: depth 4
bound: mode bmc
bound: depth 40
prove: mode prove
cover: mode cover
cover: depth 40
timeout 600

[engines]
order: smtbmc yices
lemmas: smtbmc yices
bound: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
order: read_slang -D BNL_BUF_KIB=1 --top bnl_ingress_order_formal bnl_pkg.sv bnl_ingress_arb.sv bnl_ingress_order_formal.sv
order: prep -flatten -top bnl_ingress_order_formal
~order: read_slang -D BNL_BUF_KIB=1 --top bnl_ingress_bound_formal bnl_pkg.sv bnl_bufmgr_fifo.sv bnl_ingress_slot.sv bnl_ingress_arb.sv bnl_bufmgr_writer.sv bnl_ingress_bound_formal.sv
~order: prep -flatten -top bnl_ingress_bound_formal
lemmas: chformal -remove c:*a_fill_bound
prove: select -set bound c:*a_fill_bound
prove: chformal -assert2assume @bound %n
~order: opt -full
~order: opt_clean -purge
setundef -undriven -anyseq

[files]
../../rtl/pkg/bnl_pkg.sv
../../rtl/bufmgr/bnl_bufmgr_fifo.sv
../../rtl/ingress/bnl_ingress_slot.sv
../../rtl/ingress/bnl_ingress_arb.sv
../../rtl/bufmgr/bnl_bufmgr_writer.sv
bnl_ingress_bound_formal.sv
bnl_ingress_order_formal.sv
