# Setup and hold check of the synthesized netlist at both corners
set results $::env(SYNTH_RESULTS)
set platform $::env(FLOW_HOME)/platforms/asap7

foreach corner {SS FF} {
  puts "corner $corner"
  foreach lib [glob $platform/lib/NLDM/*RVT_${corner}*] { read_liberty $lib }
  read_liberty $platform/lib/NLDM/fakeregfile_128x64.lib
  read_verilog $results/1_2_yosys.v
  link_design gsl_top
  read_sdc $results/1_synth.sdc
  report_checks -path_delay max -digits 0 -group_path_count 3 -format end
  report_checks -path_delay min -digits 0 -group_path_count 3 -format end
  puts "corner $corner worst setup slack [sta::format_time [sta::worst_slack_cmd max] 0]"
  puts "corner $corner worst hold slack [sta::format_time [sta::worst_slack_cmd min] 0]"
  report_tns
}
