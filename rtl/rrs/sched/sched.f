rtl/rrs/sched/ryg_rrs_sched_pkg.sv
rtl/rrs/sched/ryg_rrs_sched_ctx.sv
rtl/rrs/sched/ryg_rrs_sched_deliv.sv
rtl/rrs/sched/ryg_rrs_sched_die.sv
rtl/rrs/sched/ryg_rrs_sched_arb.sv
rtl/rrs/sched/ryg_rrs_sched_ctrl.sv
rtl/rrs/sched/ryg_rrs_sched.sv
