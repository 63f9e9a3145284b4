rtl/pkg/bnl_pkg.sv
-f rtl/common/common.f
rtl/tables/bnl_h3_table_pkg.sv
rtl/tables/bnl_tables_pkg.sv
rtl/tables/bnl_hash_table.sv
dv/tables/bnl_hash_table_tb.sv
-f rtl/common/common_checkers.f
rtl/tables/bnl_hash_table_checker.sv
rtl/tables/bnl_hash_table_bind.sv
