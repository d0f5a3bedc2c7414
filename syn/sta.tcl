# Longest paths at the slow corner

set out $::env(ZM_OUT)
foreach lib [concat $::env(ZM_LIBS) $::env(ZM_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $::env(ZM_TOP)

# Time the data pins against 2.5 ns. The reset tree is not built before
# placement, so recovery checks and the reset input are left out.
set sta_recovery_removal_checks_enabled 0
create_clock -name clk -period 2500 [get_ports clk]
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

# Report every endpoint's worst slack and the failing paths
report_checks -path_delay max -format end -group_path_count 1000000 -endpoint_path_count 1 > $out/endpoints.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -slack_max 0 -fields {fanout} -digits 0 > $out/failing.txt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -digits 0 > $out/worst.txt
report_tns > $out/tns.txt
report_wns >> $out/tns.txt
exit
