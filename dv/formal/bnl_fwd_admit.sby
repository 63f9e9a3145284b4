# Destination masks of the admission stage, with the box mode, the box address,
# the host filter and every request field free in each request. The prove task
# is an unbounded proof by induction over six steps. The cover task shows a
# PRP LAN frame to the interlink, a first ring copy passed on and given to port
# 2, the copy from the other direction passed on, a coupling host frame given
# to port 2 outside its mask, a coupling through unicast passed on but kept
# off port 2, and a SAN frame to both ring ports and the host.
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 6
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top bnl_fwd_admit_formal bnl_pkg.sv bnl_fwd_admit.sv bnl_fwd_rules_pkg.sv bnl_fwd_admit_formal.sv
prep -top bnl_fwd_admit_formal
setundef -undriven -anyseq

[files]
../../rtl/pkg/bnl_pkg.sv
../../rtl/fwd/bnl_fwd_admit.sv
bnl_fwd_rules_pkg.sv
bnl_fwd_admit_formal.sv
