rtl/ryg_pkg.sv
rtl/rrs/ryg_rrs_pkg.sv
-f rtl/common/common.f
rtl/seq/ryg_offset_encode.sv
-f rtl/rrs/regs/regs.f
-f rtl/rrs/intake/intake.f
-f rtl/rrs/sched/sched.f
-f rtl/rrs/levels/levels.f
-f rtl/rrs/cmd/cmd.f
-f rtl/rrs/data/data.f
-f rtl/rrs/soft/soft.f
rtl/rrs/ryg_rrs_top.sv
