rtl/pkg/bnl_pkg.sv
-f rtl/common/common.f
rtl/fwd/bnl_fwd_sched.sv
rtl/fwd/bnl_fwd_port.sv
-f rtl/common/common_checkers.f
rtl/fwd/bnl_fwd_queue_checker.sv
rtl/fwd/bnl_fwd_sched_checker.sv
dv/fwd/bnl_fwd_port_tb.sv
