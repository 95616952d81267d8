rtl/rrs/sched/ryg_rrs_sched.sv
