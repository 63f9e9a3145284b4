# No key twice among its candidate sets, with the set interlock, at the drop
# table's timing (read to write 13 cycles) on 3-bit keys and two sets per bank.
# The depth and its reason are given in the verification plan. The prove task is
# run only on request.
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 46

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top bnl_hash_table_formal bnl_pkg.sv bnl_secded_enc.sv bnl_secded_dec.sv bnl_ram_sp.sv bnl_h3_table_pkg.sv bnl_tables_pkg.sv bnl_hash_table.sv bnl_table_interlock.sv bnl_hash_table_formal.sv
cover: read_slang -D TABLE_COVER_SCENARIO --top bnl_hash_table_formal bnl_pkg.sv bnl_secded_enc.sv bnl_secded_dec.sv bnl_ram_sp.sv bnl_h3_table_pkg.sv bnl_tables_pkg.sv bnl_hash_table.sv bnl_table_interlock.sv bnl_hash_table_formal.sv
prep -top bnl_hash_table_formal

[files]
../../../rtl/pkg/bnl_pkg.sv
../../../rtl/common/bnl_secded_enc.sv
../../../rtl/common/bnl_secded_dec.sv
../../../rtl/common/bnl_ram_sp.sv
../../../rtl/tables/bnl_h3_table_pkg.sv
../../../rtl/tables/bnl_tables_pkg.sv
../../../rtl/tables/bnl_hash_table.sv
../../../rtl/tables/bnl_table_interlock.sv
bnl_hash_table_formal.sv
