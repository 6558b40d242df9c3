# Timing constraints for qd_top and its units

# One 480 MHz clock, in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Split the inputs by kind
# The asynchronous pins exist only on qd_top. A unit sees them after the
# synchronizers, so every unit input other than the clock and reset is
# synchronous.
set async_names {en_i ocp_cmp_i* zcd_cmp_i* ovp_cmp_i inv_strobe_i}
set async_inputs [get_ports -quiet $async_names]
set sync_inputs {}
foreach port [all_inputs] {
  set name [get_property $port name]
  if {$name eq "clk_i" || $name eq "rst_ni"} {
    continue
  }
  set is_async 0
  foreach pattern $async_names {
    if {[string match $pattern $name]} {
      set is_async 1
    }
  }
  if {!$is_async} {
    lappend sync_inputs $port
  }
}

# Port delays against the macros, the APB master and neighbouring units
set_input_delay -max 600 -clock clk $sync_inputs
set_input_delay -min 50 -clock clk $sync_inputs
set_output_delay -max 600 -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]

# Time only the first synchronizer flop of an asynchronous pin, with the
# whole period as its setup budget. Hold is not checked, because the pin
# can change at any time and the synchronizer is there to absorb that.
if {[llength $async_inputs] > 0} {
  set_input_delay -max 0 -clock clk $async_inputs
  set_input_delay -min 0 -clock clk $async_inputs
  set_false_path -hold -from $async_inputs
}

# Time the reset of a unit as a synchronous input
# The reset pin of qd_top is asynchronous and released by its reset
# synchronizer, so its paths are false. A unit gets that synchronized
# reset, whose recovery and removal the layout times.
set_input_delay -max 600 -clock clk [get_ports rst_ni]
set_input_delay -min 50 -clock clk [get_ports rst_ni]
if {$::env(DESIGN_NAME) eq "qd_top"} {
  set_false_path -from [get_ports rst_ni]
}
