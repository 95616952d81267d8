rtl/delta/ryg_delta_pkg.sv
rtl/delta/ryg_popcount64.sv
rtl/delta/ryg_delta_intake.sv
rtl/delta/ryg_delta_context.sv
rtl/delta/ryg_delta_state_fetch.sv
rtl/delta/ryg_delta_class_fetch.sv
rtl/delta/ryg_delta_cell_logic.sv
rtl/delta/ryg_delta_cell.sv
rtl/delta/ryg_delta_count.sv
rtl/delta/ryg_delta_window.sv
rtl/delta/ryg_delta_output.sv
rtl/delta/ryg_delta_engine.sv
