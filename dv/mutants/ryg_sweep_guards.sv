// =============================================================================
// ryg_sweep_guards.sv
// Sweep controller guards of the equivalence proofs
// =============================================================================

// The request's idle phase is read as zero because its enum is local to the request
bind ryg_sweep_ctrl ryg_sweep_entry_guard u_guard_entry (
    .clk         (clk),
    .rst_n       (rst_n),
    .level_load  (state_q == StLoad),
    .run_state   ((state_q == StCheck) || (state_q == StRun) || (state_q == StEndWait)),
    .check_busy  (u_check.mul_busy_q || u_check.decide_q),
    .request_busy(u_request.phase_q != '0),
    .entry       (entry_q)
);

bind ryg_sweep_ctrl ryg_mutant_guard u_guard_ran (
    .open (state_q != StIdle),
    .value(ran_q)
);
