+incdir+dv/tb
+define+BNL_TB_BACKDOOR
dv/tb/bnl_tb_pkg.sv
dv/tb/bnl_ref_model.sv
dv/tb/bnl_ring_model.sv
dv/tb/bnl_xgmii_driver.sv
dv/tb/bnl_xgmii_monitor.sv
dv/tb/bnl_axil_master.sv
dv/tb/bnl_axis_source.sv
dv/tb/bnl_axis_sink.sv
dv/tb/bnl_tb.sv
dv/tb/bnl_tb_cover.sv
dv/tb/bnl_tb_cover_bind.sv
