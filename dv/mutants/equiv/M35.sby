# M35 against the design, from a reset onwards. prove.py writes the mutant copy of
# bnl_tsu, renamed bnl_tsu_mutant, under build/mutant-proofs/M35.
[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D BNL_DROP_ENTRIES=8192 -D BNL_NODE_ENTRIES=1024 -D BNL_PROXY_ENTRIES=512 -D BNL_BUF_KIB=256 -D BNL_NUM_CLASSES=8 --top bnl_tsu_miter bnl_pkg.sv bnl_cfg_if.sv bnl_time_if.sv bnl_tsu.sv bnl_tsu_mutant.sv bnl_tsu_miter.sv
prep -top bnl_tsu_miter
flatten
setundef -undriven -anyseq

[files]
../../../rtl/pkg/bnl_pkg.sv
../../../rtl/if/bnl_cfg_if.sv
../../../rtl/if/bnl_time_if.sv
../../../rtl/tsu/bnl_tsu.sv
../../../build/mutant-proofs/M35/bnl_tsu_mutant.sv
bnl_tsu_miter.sv
