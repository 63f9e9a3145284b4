# Cell conservation with the real owed masks and their recoveries. The prove
# task is an unbounded proof by induction over two steps on 4 cells (1 KiB),
# resting on the invariants in the harness, and prove_cover shows a release, a
# finished sweep and a reclaimed orphan on 4 cells within its depth. The bmc and
# cover tasks check the same properties on 32 cells (8 KiB) to 12 and 17 cycles.
[tasks]
prove: small default
prove_cover: small default
bmc: gates large default
cover: large default

[options]
prove: mode prove
prove: depth 2
prove_cover: mode cover
prove_cover: depth 24
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 17
timeout 600

[engines]
bmc: abc bmc3
prove: smtbmc bitwuzla
prove_cover: smtbmc yices
cover: smtbmc yices

[script]
small: read_slang -D BNL_BUF_KIB=1 -D BNL_CELLS_INDUCTION --top bnl_bufmgr_cells_formal bnl_pkg.sv bnl_bufmgr_fifo.sv bnl_bufmgr_finder.sv bnl_bufmgr_pulse.sv bnl_bufmgr_alloc.sv bnl_bufmgr_owed.sv bnl_bufmgr_release.sv bnl_bufmgr_audit.sv bnl_bufmgr_cells_formal.sv
large: read_slang -D BNL_BUF_KIB=8 --top bnl_bufmgr_cells_formal bnl_pkg.sv bnl_bufmgr_fifo.sv bnl_bufmgr_finder.sv bnl_bufmgr_pulse.sv bnl_bufmgr_alloc.sv bnl_bufmgr_owed.sv bnl_bufmgr_release.sv bnl_bufmgr_audit.sv bnl_bufmgr_cells_formal.sv
prep -top bnl_bufmgr_cells_formal
setundef -undriven -anyseq
gates: flatten
gates: techmap
gates: opt -fast
gates: setundef -anyseq

[files]
../../rtl/pkg/bnl_pkg.sv
../../rtl/bufmgr/bnl_bufmgr_fifo.sv
../../rtl/bufmgr/bnl_bufmgr_finder.sv
../../rtl/bufmgr/bnl_bufmgr_pulse.sv
../../rtl/bufmgr/bnl_bufmgr_alloc.sv
../../rtl/bufmgr/bnl_bufmgr_owed.sv
../../rtl/bufmgr/bnl_bufmgr_release.sv
../../rtl/bufmgr/bnl_bufmgr_audit.sv
bnl_bufmgr_cells_formal.sv
