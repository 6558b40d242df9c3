# Hold repair target of the macro inputs

# Raise the hold uncertainty at the clock pins of the macros by 30 ps before the repair of clock
# tree synthesis and global routing, and remove it afterwards. The flow sources this file as the
# hook before and after each of those steps. Repair works on estimated parasitics, and in
# qd_regs the routed paths into the store macros ended up to 20.4 ps below the repair margin at
# FF, from the load ports and from registers alike, while other paths lose up to about 7 ps.

# Read the clock uncertainty of the SDC
set qd_sdc [file join [file dirname [info script]] constraint.sdc]
set qd_handle [open $qd_sdc]
set qd_text [read $qd_handle]
close $qd_handle
if {![regexp {set clk_uncertainty ([0-9]+)} $qd_text match qd_uncertainty]} {
  error "macro_hold.tcl: no clk_uncertainty in $qd_sdc"
}
set qd_extra 30

# Find the clock pins of the macros
set qd_macros [get_cells -quiet -hierarchical -filter "ref_name =~ fakeram*"]
set qd_pins {}
if {[llength $qd_macros] > 0} {
  set qd_pins [get_pins -of_objects $qd_macros -filter "direction == input && is_clock"]
  if {[llength $qd_pins] != [llength $qd_macros]} {
    error "macro_hold.tcl: [llength $qd_macros] macros but [llength $qd_pins] clock pins"
  }
}

# Raise the uncertainty before a repair and remove it after
if {[llength $qd_pins] > 0} {
  if {![info exists ::qd_macro_hold_raised] || !$::qd_macro_hold_raised} {
    set_clock_uncertainty -hold [expr {$qd_uncertainty + $qd_extra}] $qd_pins
    set ::qd_macro_hold_raised 1
    puts "macro_hold: hold uncertainty at [llength $qd_pins] macro clock pins raised to\
      [expr {$qd_uncertainty + $qd_extra}] ps for hold repair"
  } else {
    unset_clock_uncertainty -hold $qd_pins
    set ::qd_macro_hold_raised 0
    puts "macro_hold: hold uncertainty at [llength $qd_pins] macro clock pins back to the\
      clock's $qd_uncertainty ps"
  }
}
