rtl/common/bnl_reset_seen.sv
