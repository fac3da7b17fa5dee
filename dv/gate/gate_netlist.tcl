# Gate-level netlist for simulation

yosys -import

set platform $::env(FLOW_HOME)/platforms/asap7

# Read the cells as black boxes and rename the top, so a stand-in can take its name
foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_*.lib*] {
  read_liberty -lib $lib
}
read_liberty -lib $platform/lib/NLDM/fakeregfile_128x64.lib
read_verilog $::env(GATE_NETLIST)
hierarchy -check -top gsl_top
yosys rename gsl_top gsl_top_netlist
write_verilog -noattr $::env(GATE_DIR)/gsl_top_cells.v
