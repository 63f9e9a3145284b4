rtl/fwd/bnl_fwd_checker.sv
rtl/fwd/bnl_fwd_queue_checker.sv
rtl/fwd/bnl_fwd_sched_checker.sv
rtl/fwd/bnl_fwd_admit_checker.sv
rtl/fwd/bnl_fwd_bind.sv
