# Cell conservation on 4 cells (1 KiB) in two bitmap words of two, with the leak
# audit beside allocation and release. The prove task is an unbounded proof by
# induction over two steps, resting on the invariants in the harness. The cover
# task shows a release, a finished sweep and an orphan reclaimed within its depth.
[tasks]
prove: default
cover: default

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D BNL_BUF_KIB=1 --top bnl_bufmgr_audit_formal bnl_pkg.sv bnl_bufmgr_fifo.sv bnl_bufmgr_finder.sv bnl_bufmgr_pulse.sv bnl_bufmgr_alloc.sv bnl_bufmgr_release.sv bnl_bufmgr_audit.sv bnl_bufmgr_audit_formal.sv
prep -top bnl_bufmgr_audit_formal
setundef -undriven -anyseq

[files]
../../rtl/pkg/bnl_pkg.sv
../../rtl/bufmgr/bnl_bufmgr_fifo.sv
../../rtl/bufmgr/bnl_bufmgr_finder.sv
../../rtl/bufmgr/bnl_bufmgr_pulse.sv
../../rtl/bufmgr/bnl_bufmgr_alloc.sv
../../rtl/bufmgr/bnl_bufmgr_release.sv
../../rtl/bufmgr/bnl_bufmgr_audit.sv
bnl_bufmgr_audit_formal.sv
