# =============================================================================
# reset_timing.tcl
# Times the reset port once its net is buffered
# =============================================================================

# Placement and resizing have buffered rst_n by now, so the exception taken in
# the constraints is dropped and the release is timed like any data input.
unset_path_exceptions -from [get_ports rst_n]
