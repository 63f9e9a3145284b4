# Unique keys in the hashed table with the set interlock and the write-back
# bypass, on 3-bit keys and two sets per bank. The prove task runs at the drop
# table's timing (13 cycles from read to write), prove_node and prove_proxy at
# the other two tables' timing, each an induction over one cycle.
[tasks]
prove: induction default
prove_node: induction default
prove_proxy: induction default
cover default

[options]
induction: mode prove
induction: depth 1
cover: mode cover
cover: depth 38

[engines]
induction: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top bnl_hash_table_formal bnl_pkg.sv bnl_secded_enc.sv bnl_secded_dec.sv bnl_ram_sp.sv bnl_h3_table_pkg.sv bnl_tables_pkg.sv bnl_hash_table.sv bnl_table_interlock.sv bnl_hash_table_formal.sv
prove_node: read_slang -G NodeTiming=1 --top bnl_hash_table_formal bnl_pkg.sv bnl_secded_enc.sv bnl_secded_dec.sv bnl_ram_sp.sv bnl_h3_table_pkg.sv bnl_tables_pkg.sv bnl_hash_table.sv bnl_table_interlock.sv bnl_hash_table_formal.sv
prove_proxy: read_slang -G ProxyTiming=1 --top bnl_hash_table_formal bnl_pkg.sv bnl_secded_enc.sv bnl_secded_dec.sv bnl_ram_sp.sv bnl_h3_table_pkg.sv bnl_tables_pkg.sv bnl_hash_table.sv bnl_table_interlock.sv bnl_hash_table_formal.sv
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
