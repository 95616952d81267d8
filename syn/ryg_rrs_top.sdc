# =============================================================================
# ryg_rrs_top.sdc
# Timing constraints of the sequencer at 64 MHz
# =============================================================================

set clock_period  15.625
set input_max     [expr {0.30 * $clock_period}]
set input_min     0.20
set output_max    [expr {0.30 * $clock_period}]
set output_min    0.20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# Data ports, with separate maximum and minimum delays
set data_inputs [get_ports {apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb*
                            apb_pprot* phy_cmd_ready phy_data_valid phy_data[*]
                            phy_data_last req_valid req_desc* cmp_ready llr_credit
                            vrd_valid vrd_tag* vrd_pass vrd_info*}]
set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The reset asserts asynchronously and is released through the block's own
# synchronizer, so its port has no timing relation to the clock.
set_false_path -from [get_ports rst_n]

set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
set_load 0.02 [all_outputs]
