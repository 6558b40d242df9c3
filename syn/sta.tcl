# Timing of the synthesized netlist at the slow and fast corners

set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner $::env(QD_CORNER)
foreach lib [glob $libdir/*RVT_${corner}*] {
  read_liberty $lib
}
read_liberty $libdir/fakeram7_2048x39.lib
read_liberty $libdir/fakeram7_256x32.lib
read_verilog $::env(QD_NETLIST)
link_design qd_top
read_sdc $::env(QD_SDC)

# The reset net is not buffered before placement, so its recovery and
# removal checks are left to the placed and routed flow.
set_false_path -to [get_pins -hierarchical */SETN]
set_false_path -to [get_pins -hierarchical */RESETN]

puts "corner $corner"
report_worst_slack -max
report_worst_slack -min
report_tns
report_checks -path_delay max -format full -digits 0
