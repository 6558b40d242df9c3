# Hold repair target of the macro inputs

# Lower the minimum input delay of every input that reaches a macro pin by 30 ps before the
# repair of clock tree synthesis and global routing, and restore it afterwards. The flow sources
# this file as the hook before and after each of those steps. Repair works on estimated
# parasitics, and in qd_regs the routed paths from the load ports to the store macros ended
# up to 20.4 ps below the repair margin at FF, while paths between registers lose about 6 ps.

# Read the minimum input delay of the SDC
set qd_sdc [file join [file dirname [info script]] constraint.sdc]
set qd_handle [open $qd_sdc]
set qd_text [read $qd_handle]
close $qd_handle
if {![regexp {set input_hold ([0-9]+)} $qd_text match ::qd_input_hold]} {
  error "macro_hold.tcl: no input_hold in $qd_sdc"
}
set qd_extra 30

# Find the inputs that reach an input pin of a macro, other than the clock
set qd_macros [get_cells -quiet -hierarchical -filter "ref_name =~ fakeram*"]
set qd_ports {}
if {[llength $qd_macros] > 0} {
  set qd_inputs [dict create]
  foreach port [all_inputs] {
    set name [get_full_name $port]
    if {$name ne "clk_i"} {
      dict set qd_inputs $name $port
    }
  }
  set qd_pins [get_pins -of_objects $qd_macros -filter "direction == input"]
  foreach start [get_fanin -to $qd_pins -startpoints_only -flat] {
    set name [get_full_name $start]
    if {[dict exists $qd_inputs $name]} {
      lappend qd_ports [dict get $qd_inputs $name]
      dict unset qd_inputs $name
    }
  }
}

if {[llength $qd_ports] > 0} {
  # Take the reference register of constraint.sdc
  set qd_clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend qd_clock_pins [get_full_name $pin]
  }
  set qd_reference [get_pins [lindex [lsort $qd_clock_pins] 0]]

  # Lower the delay before a repair and restore it after
  if {![info exists ::qd_macro_hold_lowered] || !$::qd_macro_hold_lowered} {
    set qd_delay [expr {$::qd_input_hold - $qd_extra}]
    set ::qd_macro_hold_lowered 1
    puts "macro_hold: minimum input delay of [llength $qd_ports] macro inputs lowered to\
      $qd_delay ps for hold repair"
  } else {
    set qd_delay $::qd_input_hold
    set ::qd_macro_hold_lowered 0
    puts "macro_hold: minimum input delay of [llength $qd_ports] macro inputs back to\
      $qd_delay ps"
  }
  set_input_delay -min $qd_delay -clock clk -reference_pin $qd_reference $qd_ports
}
