rtl/bufmgr/bnl_bufmgr_checker.sv
rtl/bufmgr/bnl_bufmgr_desc_checker.sv
rtl/bufmgr/bnl_bufmgr_fifo_checker.sv
rtl/bufmgr/bnl_bufmgr_bind.sv
