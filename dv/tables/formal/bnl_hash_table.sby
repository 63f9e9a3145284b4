# Unique keys in the hashed table with the set interlock, at the drop table's
# timing (13 cycles from read to write) on 3-bit keys and two sets per bank. The
# prove task is an induction over one cycle. The cover task searches only steps
# 44 and 45, because each cover flag stays set and the last is first reached at
# step 44.
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 46
cover: skip 44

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
