# Timing constraints for qd_top and its units

# One 480 MHz clock, in picoseconds
set clk_period 2083
set clk_uncertainty 50
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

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

# Pick the reference register
# Port delays are given against the clock pin of a register here, because the
# register that drives or samples the port sits on the same clock tree. Against
# the clock port, an input arrives one insertion delay early after clock tree
# synthesis, which fails hold and flatters setup, and an output the reverse.
# The clock uncertainty covers the skew between leaves. Taking the first
# register by name makes every flow stage and the final timing agree.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
if {[llength $clock_pins] == 0} {
  error "no register clock pin to reference the port delays to"
}
set reference [get_pins [lindex [lsort $clock_pins] 0]]

# Port delays against the macros, the APB master and neighbouring units
# An output must hold for the 50 ps that an input is assumed to hold. The
# hold check of an output adds the clock uncertainty, so its minimum delay is
# the uncertainty less 50 ps. A larger demand would count the uncertainty of
# a path between two units twice.
set input_hold 50
set_input_delay -max 600 -clock clk -reference_pin $reference $sync_inputs
set_input_delay -min $input_hold -clock clk -reference_pin $reference $sync_inputs
set_output_delay -max 600 -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min [expr {$clk_uncertainty - $input_hold}] -clock clk \
  -reference_pin $reference [all_outputs]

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
set_input_delay -max 600 -clock clk -reference_pin $reference [get_ports rst_ni]
set_input_delay -min $input_hold -clock clk -reference_pin $reference [get_ports rst_ni]
if {$::env(DESIGN_NAME) eq "qd_top"} {
  set_false_path -from [get_ports rst_ni]
}
