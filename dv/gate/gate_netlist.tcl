# Gate-level netlists for simulation

yosys -import

set platform $::env(FLOW_HOME)/platforms/asap7
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib*]
}

# Read the cells as black boxes and rename the top, so a stand-in can take its name
foreach lib $cell_libs {
  read_liberty -lib $lib
}
read_liberty -lib $platform/lib/NLDM/fakeregfile_128x64.lib
read_verilog $::env(GATE_NETLIST)
hierarchy -check -top gsl_top
yosys rename gsl_top gsl_top_netlist

# Write the netlist of library cells for Icarus
puts "gate netlist: writing the cell netlist"
write_verilog -noattr $::env(GATE_DIR)/gsl_top_cells.v

# Give every cell the logic function of its liberty entry. The register-file macro stays a
# black box, so it binds to the project's own model.
puts "gate netlist: reading the cell functions"
foreach lib $cell_libs {
  read_liberty -ignore_miss_func $lib
}
hierarchy -check -top gsl_top_netlist

# Flatten into gates and flops for Verilator. The flow marks the kept units with
# keep_hierarchy, which is cleared first so that they are flattened too.
puts "gate netlist: flattening"
setattr -mod -unset keep_hierarchy
flatten
hierarchy -top gsl_top_netlist
opt_clean -purge
tee -o $::env(GATE_DIR)/flat_stat.txt stat

# Refuse a flat netlist that still instantiates a library cell
foreach line [split [read [open $::env(GATE_DIR)/flat_stat.txt]] "\n"] {
  if {[regexp {_ASAP7_75t_} $line]} {
    error "gate netlist: library cell left after flattening: $line"
  }
}

puts "gate netlist: writing the flat netlist"
write_verilog -noattr $::env(GATE_DIR)/gsl_top_flat.v
