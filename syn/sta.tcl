# Longest paths at the slow corner

set out $::env(ZM_OUT)
set netlist $out/netlist.v
if {[info exists ::env(ZM_NETLIST)]} {
  set netlist $::env(ZM_NETLIST)
}
foreach lib [concat $::env(ZM_LIBS) $::env(ZM_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $netlist
link_design $::env(ZM_TOP)

# Time the data pins against 2.5 ns. The reset tree is not built before
# placement, so recovery checks and the reset input are left out.
set sta_recovery_removal_checks_enabled 0
# A module without a clock gets a virtual one, so that its port-to-port
# paths are held to one period
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period 2500 [get_ports clk]
} else {
  create_clock -name clk -period 2500
}
set inputs {}
foreach port [get_ports -filter "direction == input"] {
  set name [get_full_name $port]
  if {$name ne "clk" && ![string match "*rst_n" $name]} {
    lappend inputs $port
  }
}
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk [all_outputs]
foreach port [get_ports -filter "direction == input"] {
  if {[string match "*rst_n" [get_full_name $port]]} {
    set_false_path -from $port
  }
}

# Start and end paths at the pins of a module reduced to its ports, as at
# the unit's own ports
if {[info exists ::env(ZM_STUBS)] && $::env(ZM_STUBS) ne ""} {
  set box_inputs {}
  set box_outputs {}
  foreach cell [get_cells -hierarchical -filter "is_hierarchical == 1"] {
    if {[lsearch -exact $::env(ZM_STUBS) [get_property $cell ref_name]] < 0} {
      continue
    }
    foreach pin [get_pins -of_objects $cell] {
      set name [get_full_name $pin]
      if {[string match "*/clk" $name] || [string match "*/rst_n" $name]} {
        continue
      }
      if {[get_property $pin direction] eq "input"} {
        lappend box_inputs $pin
      } else {
        lappend box_outputs $pin
      }
    }
  }
  if {[llength $box_outputs]} {
    set_input_delay 0 -clock clk $box_outputs
  }
  if {[llength $box_inputs]} {
    set_output_delay 0 -clock clk $box_inputs
  }
}

# Report every endpoint's worst slack and the failing paths
report_checks -path_delay max -format end -group_path_count 1000000 -endpoint_path_count 1 > $out/endpoints.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -slack_max 0 -fields {fanout} -digits 0 > $out/failing.txt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -digits 0 > $out/worst.txt
report_tns > $out/tns.txt
report_wns >> $out/tns.txt
exit
