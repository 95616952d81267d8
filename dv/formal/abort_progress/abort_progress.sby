# =============================================================================
# abort_progress.sby
# Abort to idle bound of the sweep controller
# =============================================================================

[tasks]
budget
nominal

[options]
mode prove
budget: depth 34
nominal: depth 20
timeout 240

[engines]
smtbmc bitwuzla

[script]
budget: read_slang -D FORMAL -G DeltaStopMax=23 -G SweepIdleMax=31 ryg_pkg.sv ryg_fifo.sv ryg_sweep_desc_check.sv ryg_sweep_request.sv ryg_sweep_bisect.sv ryg_sweep_page_track.sv ryg_sweep_ctrl.sv ryg_abort_progress_formal.sv --top ryg_abort_progress_formal
nominal: read_slang -D FORMAL -G DeltaStopMax=8 -G SweepIdleMax=16 ryg_pkg.sv ryg_fifo.sv ryg_sweep_desc_check.sv ryg_sweep_request.sv ryg_sweep_bisect.sv ryg_sweep_page_track.sv ryg_sweep_ctrl.sv ryg_abort_progress_formal.sv --top ryg_abort_progress_formal
prep -top ryg_abort_progress_formal

[files]
../../../rtl/ryg_pkg.sv
../../../rtl/common/ryg_fifo.sv
../../../rtl/sweep/ryg_sweep_desc_check.sv
../../../rtl/sweep/ryg_sweep_request.sv
../../../rtl/sweep/ryg_sweep_bisect.sv
../../../rtl/sweep/ryg_sweep_page_track.sv
../../../rtl/sweep/ryg_sweep_ctrl.sv
ryg_abort_progress_formal.sv
