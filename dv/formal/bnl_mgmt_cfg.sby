# Commit rule of BOX_MODE and PRP_NET_ID, the refused commit, the mode commit
# held until the box has drained, and the mode's survival of a core reset
# alone, with every register write, commit, busy and reset pattern free. The
# harness shortens the quiet time to 3 cycles. The prove task is an unbounded
# proof by induction over six steps. The cover task shows a refusal for each
# reason, a coupling mode made active, a ring mode kept through a core reset,
# a refusal followed by a commit carried out, and a held mode commit that is
# carried out and one that is refused.
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top bnl_mgmt_cfg_formal bnl_pkg.sv bnl_mgmt_cfg.sv bnl_mgmt_cfg_formal.sv
prep -top bnl_mgmt_cfg_formal
setundef -undriven -anyseq

[files]
../../rtl/pkg/bnl_pkg.sv
../../rtl/mgmt/bnl_mgmt_cfg.sv
bnl_mgmt_cfg_formal.sv
