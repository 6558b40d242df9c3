# Timing of the synthesized netlist at the slow and fast corners

set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner $::env(QD_CORNER)
set units {sample comp dpwm regs telem fault seq transient phase matrix offset}

# Read the corner's libraries and the netlist
# Take the same library versions as the platform settings of the flow. The folder also holds a
# newer SIMPLE library and placeholder flop libraries, which time differently.
foreach {group version} {AO 211120 INVBUF 220122 OA 211120 SIMPLE 211120 SEQ 220123} {
  set libs [glob -nocomplain $libdir/asap7sc7p5t_${group}_RVT_${corner}_nldm_${version}.lib*]
  if {[llength $libs] != 1} {
    error "expected one $group library for corner $corner, found [llength $libs]"
  }
  read_liberty [lindex $libs 0]
}
read_liberty $libdir/fakeram7_2048x39.lib
read_liberty $libdir/fakeram7_256x32.lib
set design qd_top
if {[info exists ::env(QD_DESIGN)]} {
  set design $::env(QD_DESIGN)
}
read_verilog $::env(QD_NETLIST)

# Link the netlist, failing on any cell that no library defines
sta::redirect_string_begin
link_design $design
set link_text [sta::redirect_string_end]
puts -nonewline $link_text
if {[string match -nocase "*black box*" $link_text]} {
  error "cells without a library model in $design"
}
set ::env(DESIGN_NAME) $design
read_sdc $::env(QD_SDC)

if {[info exists ::env(QD_SPEF)]} {
  # Time a routed netlist with its parasitics and clock tree
  read_spef $::env(QD_SPEF)
  set_propagated_clock [all_clocks]

  # Count the nets that have loads but no extracted parasitics
  # Unused inputs and the dummy loads of the clock tree drive nothing, so
  # they have no parasitics either and are skipped.
  sta::redirect_string_begin
  report_parasitic_annotation -report_unannotated
  set listing [sta::redirect_string_end]
  set unextracted 0
  set found 0
  set listed 0
  foreach line [split $listing "\n"] {
    set name [string trim $line]
    if {$name eq ""} {
      continue
    }
    if {[regexp {^Found ([0-9]+) } $name match count]} {
      incr found $count
      continue
    }
    incr listed
    set driver [get_pins -quiet $name]
    if {[llength $driver] > 0} {
      set net [get_nets -quiet -of_objects $driver]
    } else {
      set net [get_nets -quiet $name]
      if {[llength $net] == 0} {
        error "unannotated driver $name is neither a pin nor a net"
      }
    }
    if {[llength $net] == 0 || $net eq "NULL"} {
      continue
    }
    set loads [concat [get_pins -quiet -of_objects $net -filter "direction == input"] \
      [get_ports -quiet -of_objects $net -filter "direction == output"]]
    if {[llength $loads] > 0} {
      puts "qd-unextracted $name"
      incr unextracted
    }
  }
  if {$listed != $found} {
    error "unannotated listing names $listed drivers, its counts give $found"
  }
  puts "qd-routing unextracted $unextracted"

  # Count the timing checks that find unconstrained or unclocked logic
  sta::redirect_string_begin
  check_setup -verbose -unconstrained_endpoints -no_clock -no_input_delay -loops \
    -generated_clocks -multiple_clock
  set check_text [sta::redirect_string_end]
  set check_warnings 0
  foreach line [split $check_text "\n"] {
    if {[string match "Warning:*" $line] || [string match "Error:*" $line]} {
      puts "qd-check $line"
      incr check_warnings
    }
  }
  puts "qd-checks $check_warnings"
} else {
  # The reset net is not buffered before placement, so its recovery and
  # removal checks are left to the placed and routed flow.
  set_false_path -to [get_pins -hierarchical */SETN]
  set_false_path -to [get_pins -hierarchical */RESETN]
}

# Name the unit that holds a pin, or port for a port of qd_top
proc owner {object_name} {
  if {[string first "/" $object_name] < 0} {
    return port
  }
  if {[regexp {^u_([a-z]+)/} $object_name match unit]} {
    if {[lsearch -exact $::units $unit] >= 0} {
      return qd_$unit
    }
  }
  return qd_top
}

# Print one summary line for a path end
proc summarize {label path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  set points [llength [get_property $path_end points]]
  puts [format "qd-path %s slack %.1f from %s %s to %s %s pins %d" $label $slack \
    [owner $start] $start [owner $end] $end $points]
}

puts "qd-corner $corner"

# Whole design
set setup [worst_slack -max]
set hold [worst_slack -min]
set tns [total_negative_slack -max]
set violations [sta::endpoint_violation_count max]
puts [format "qd-design setup %.1f hold %.1f tns %.1f violations %d" $setup $hold $tns $violations]
report_checks -path_delay max -format full -digits 1
report_checks -path_delay min -format full -digits 1

# Worst setup path that ends in each unit
if {$corner eq "SS" && $design eq "qd_top"} {
  set near_limit [expr {0.1 * 2083.0}]
  foreach unit [concat $units top] {
    if {$unit eq "top"} {
      set cells {}
      foreach cell [get_cells *] {
        if {![get_property $cell is_hierarchical]} {
          lappend cells $cell
        }
      }
      set ends [concat $cells [all_outputs]]
    } else {
      set ends [get_cells u_$unit/*]
    }
    if {[llength $ends] == 0} {
      error "no cells found in unit $unit"
    }
    set paths [find_timing_paths -to $ends -path_delay max -group_path_count 1]
    if {[llength $paths] == 0} {
      puts "qd-path qd_$unit none"
      continue
    }
    summarize qd_$unit [lindex $paths 0]
    report_checks -to $ends -path_delay max -format full -digits 1 -fields {fanout}

    # Count the endpoints near the limit
    set near [find_timing_paths -to $ends -path_delay max -slack_max $near_limit \
      -group_path_count 100000 -endpoint_path_count 1]
    puts [format "qd-near qd_%s endpoints %d" $unit [llength $near]]
  }
}
puts "qd-end $corner"
