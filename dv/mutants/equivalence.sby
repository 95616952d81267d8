# =============================================================================
# equivalence.sby
# Equivalence proofs of surviving mutants with their unit
# =============================================================================

# The mutant and an unmutated copy share their inputs, and every output must
# match. Every register is compared as well, because the induction needs it,
# except the mutated one, which its guard compares only while a reader sees it.
# Registers without reset start at zero in both copies. The soft buffer's RAMs
# are cut out, so that their ports become shared inputs and compared outputs,
# and the register unit's $onehot, which read_slang cannot synthesize, is
# rewritten in both copies as $countones(...) == 1.

[tasks]
m07 sweep
m08 sweep
m09 sweep
m23 llr
m32 writer
m48 rrs_regs
m53 rrs_soft
m54 rrs_levels

[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc bitwuzla

[script]
sweep: read_slang gold/ryg_pkg.sv gold/common/ryg_fifo.sv gold/sweep/ryg_sweep_desc_check.sv gold/sweep/ryg_sweep_bisect.sv gold/sweep/ryg_sweep_request.sv gold/sweep/ryg_sweep_page_track.sv gold/sweep/ryg_sweep_ctrl.sv ryg_mutant_guard.sv ryg_sweep_entry_guard.sv ryg_sweep_guards.sv --top ryg_sweep_ctrl
writer: read_slang gold/ryg_pkg.sv gold/common/ryg_fifo.sv gold/writer/ryg_writer_cursor.sv gold/writer/ryg_writer_records.sv ryg_mutant_guard.sv ryg_writer_guards.sv --top ryg_writer_records
llr: read_slang gold/ryg_pkg.sv gold/llr/ryg_log2_rom.sv gold/llr/ryg_log2_corr_rom.sv gold/llr/ryg_log2.sv gold/llr/ryg_llr_valley.sv ryg_mutant_guard.sv ryg_llr_guards.sv --top ryg_llr_valley
rrs_regs: exec -expect-return 0 -- sed -i 's/[$]onehot(cmd_bits)/($countones(cmd_bits)==1)/' gold/rrs/regs/ryg_rrs_regs.sv gate/rrs/regs/ryg_rrs_regs.sv
rrs_regs: read_slang gold/ryg_pkg.sv gold/rrs/ryg_rrs_pkg.sv gold/rrs/regs/ryg_rrs_llr_scale.sv gold/rrs/regs/ryg_rrs_regs.sv --top ryg_rrs_regs
rrs_soft: read_slang --keep-hierarchy gold/ryg_pkg.sv gold/rrs/ryg_rrs_pkg.sv gold/common/ryg_ram_1p.sv gold/rrs/soft/ryg_rrs_soft_buf.sv ryg_mutant_guard.sv ryg_rrs_soft_guards.sv --top ryg_rrs_soft_buf
rrs_soft: blackbox ryg_ram_1p*
rrs_levels: read_slang gold/ryg_pkg.sv gold/rrs/ryg_rrs_pkg.sv gold/rrs/levels/ryg_rrs_levels.sv ryg_mutant_guard.sv ryg_rrs_levels_guards.sv --top ryg_rrs_levels
script prepare.ys
rrs_soft: expose -evert c:g_buffer*
m07: expose -dff w:* w:u_bisect.reached_q %d
m08: expose -dff w:* w:entry_q %d
m08: expose w:u_guard_entry.seen
m09: expose -dff w:* w:ran_q %d
m09: expose w:u_guard_ran.seen
m23: expose -dff w:* w:pad_count_q %d
m23: expose w:u_guard_pad.seen
m32: expose -dff w:* w:record_addr_q %d
m32: expose w:u_guard_addr.seen
m48: expose -dff w:*
m53: expose -dff w:* w:s1_ctrl_q %d
m53: expose w:u_guard_s1.seen
m54: expose -dff w:* w:sum_s2_q %d
m54: expose w:u_guard_sum.seen
opt_clean
rename -top gold
design -stash gold

sweep: read_slang gate/ryg_pkg.sv gate/common/ryg_fifo.sv gate/sweep/ryg_sweep_desc_check.sv gate/sweep/ryg_sweep_bisect.sv gate/sweep/ryg_sweep_request.sv gate/sweep/ryg_sweep_page_track.sv gate/sweep/ryg_sweep_ctrl.sv ryg_mutant_guard.sv ryg_sweep_entry_guard.sv ryg_sweep_guards.sv --top ryg_sweep_ctrl
writer: read_slang gate/ryg_pkg.sv gate/common/ryg_fifo.sv gate/writer/ryg_writer_cursor.sv gate/writer/ryg_writer_records.sv ryg_mutant_guard.sv ryg_writer_guards.sv --top ryg_writer_records
llr: read_slang gate/ryg_pkg.sv gate/llr/ryg_log2_rom.sv gate/llr/ryg_log2_corr_rom.sv gate/llr/ryg_log2.sv gate/llr/ryg_llr_valley.sv ryg_mutant_guard.sv ryg_llr_guards.sv --top ryg_llr_valley
rrs_regs: read_slang gate/ryg_pkg.sv gate/rrs/ryg_rrs_pkg.sv gate/rrs/regs/ryg_rrs_llr_scale.sv gate/rrs/regs/ryg_rrs_regs.sv --top ryg_rrs_regs
rrs_soft: read_slang --keep-hierarchy gate/ryg_pkg.sv gate/rrs/ryg_rrs_pkg.sv gate/common/ryg_ram_1p.sv gate/rrs/soft/ryg_rrs_soft_buf.sv ryg_mutant_guard.sv ryg_rrs_soft_guards.sv --top ryg_rrs_soft_buf
rrs_soft: blackbox ryg_ram_1p*
rrs_levels: read_slang gate/ryg_pkg.sv gate/rrs/ryg_rrs_pkg.sv gate/rrs/levels/ryg_rrs_levels.sv ryg_mutant_guard.sv ryg_rrs_levels_guards.sv --top ryg_rrs_levels
script prepare.ys
rrs_soft: expose -evert c:g_buffer*
m07: expose -dff w:* w:u_bisect.reached_q %d
m08: expose -dff w:* w:entry_q %d
m08: expose w:u_guard_entry.seen
m09: expose -dff w:* w:ran_q %d
m09: expose w:u_guard_ran.seen
m23: expose -dff w:* w:pad_count_q %d
m23: expose w:u_guard_pad.seen
m32: expose -dff w:* w:record_addr_q %d
m32: expose w:u_guard_addr.seen
m48: expose -dff w:*
m53: expose -dff w:* w:s1_ctrl_q %d
m53: expose w:u_guard_s1.seen
m54: expose -dff w:* w:sum_s2_q %d
m54: expose w:u_guard_sum.seen
opt_clean
rename -top gate

design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[file prepare.ys]
proc
flatten
memory_map
setundef -zero

[files]
ryg_mutant_guard.sv
ryg_sweep_entry_guard.sv
ryg_sweep_guards.sv
ryg_llr_guards.sv
ryg_writer_guards.sv
ryg_rrs_soft_guards.sv
ryg_rrs_levels_guards.sv
gold ../../original/rtl
gate ../../rtl
