# Cells of a 32-cell buffer (8 KiB) through allocation, the real owed masks,
# release and the leak audit, with the descriptor table reduced as in
# bnl_bufmgr_audit_formal.sv. The bmc task is bounded at 12 cycles. That covers
# pops, drops, commits, clears and recoveries, but the first release ends at
# step 15 (cover), so conservation through releases and the audit is proved
# without a bound in bnl_bufmgr_audit.sby on 4 cells.
[tasks]
bmc: gates default
cover: default

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D BNL_BUF_KIB=8 --top bnl_bufmgr_cells_formal bnl_pkg.sv bnl_bufmgr_fifo.sv bnl_bufmgr_finder.sv bnl_bufmgr_pulse.sv bnl_bufmgr_alloc.sv bnl_bufmgr_owed.sv bnl_bufmgr_release.sv bnl_bufmgr_audit.sv bnl_bufmgr_cells_formal.sv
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
