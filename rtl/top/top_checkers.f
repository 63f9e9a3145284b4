rtl/top/bnl_top_checker.sv
rtl/top/bnl_top_bind.sv
