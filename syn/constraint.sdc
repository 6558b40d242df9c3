# Timing constraints for qd_top

current_design qd_top

# One 480 MHz clock, in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays against the macros and the APB master
set sync_inputs [get_ports {paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i*
  track_code_i* track_valid_i vout_data_i* vout_valid_i iph_data_i* iph_valid_i* aux_data_i*
  aux_valid_i}]
set_input_delay -max 600 -clock clk $sync_inputs
set_input_delay -min 50 -clock clk $sync_inputs
set_output_delay -max 600 -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]

# Asynchronous inputs go through two-flop synchronizers, so only their
# first flop is timed against the clock, with a full-period budget.
set async_inputs [get_ports {en_i ocp_cmp_i* zcd_cmp_i* ovp_cmp_i inv_strobe_i}]
set_input_delay -max 0 -clock clk $async_inputs
set_input_delay -min 0 -clock clk $async_inputs

# The reset is released through the reset synchronizer.
set_false_path -from [get_ports rst_ni]
