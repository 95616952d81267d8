rtl/ryg_pkg.sv
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/seq/seq.f
-f rtl/sweep/sweep.f
-f rtl/delta/delta.f
-f rtl/hist/hist.f
-f rtl/fetch/fetch.f
-f rtl/llr/llr.f
-f rtl/writer/writer.f
rtl/ryg_rls_top.sv
