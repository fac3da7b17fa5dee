# Port budgets of the units and their modules from the synthesized block

set results $::env(SYNTH_RESULTS)
set budget_dir $::env(BUDGET_DIR)
set platform $::env(FLOW_HOME)/platforms/asap7
set clk_period 1739

# Time the block at the slow corner
foreach lib [glob $platform/lib/NLDM/*RVT_SS*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeregfile_128x64.lib
read_verilog $results/1_2_yosys.v
link_design gsl_top
read_sdc $results/1_synth.sdc
puts "budget: block worst setup slack [format %.0f [sta::worst_slack -max]] ps"

proc worst_arrival {pin} {
  set rise [get_property $pin arrival_max_rise]
  set fall [get_property $pin arrival_max_fall]
  return [expr {max($rise, $fall)}]
}

# Split each port's slack evenly between the unit that drives it and the units that load it.
# A port time is the latest arrival at the driver plus half of the worst slack of the loads
# in question, so both units keep the same share and a path that crosses them fits the cycle.
# A pin of the block keeps its own budget. Ports with no timed path keep the default split of
# the constraints.
set modules {}
foreach inst [concat [get_cells *] [get_cells */*]] {
  if {[sta::Instance_is_leaf $inst]} {
    continue
  }
  set prefix "[get_full_name $inst]/"
  set module [lindex [split [get_property $inst ref_name] "\$"] 0]
  lappend modules $module
  foreach hpin [get_pins -of_objects $inst] {
    set port [string range [get_full_name $hpin] [string length $prefix] end]
    if {$port eq "i_clk"} {
      continue
    }
    set direction [get_property $hpin direction]
    set drivers {}
    set loads {}
    set iterator [$hpin connected_pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      if {![sta::Pin_is_leaf $pin] && ![sta::Pin_is_top_level_port $pin]} {
        continue
      }
      set inside [string equal -length [string length $prefix] $prefix [get_full_name $pin]]
      if {[sta::Pin_is_driver $pin]} {
        lappend drivers $pin
      } elseif {[sta::Pin_is_load $pin] && ($direction eq "input") == $inside} {
        lappend loads $pin
      }
    }
    $iterator finish
    if {[llength $drivers] != 1 || [llength $loads] == 0} {
      continue
    }
    set driver [lindex $drivers 0]
    set arrival [worst_arrival $driver]
    set time ""
    foreach pin $loads {
      set load_slack [get_property $pin slack_max]
      if {$load_slack eq "" || abs($load_slack) > 1e20} {
        continue
      }

      # Give the unit all of the slack on a path to or from a pin of the block
      if {[sta::Pin_is_top_level_port $driver]} {
        set load_time $arrival
      } elseif {[sta::Pin_is_top_level_port $pin]} {
        set load_time [expr {$arrival + $load_slack}]
      } else {
        set load_time [expr {$arrival + $load_slack / 2.0}]
      }
      if {$time eq "" || $load_time < $time} {
        set time $load_time
      }
    }
    if {$time eq "" || abs($arrival) > 1e20} {
      continue
    }
    set key "$module $direction $port"
    if {![info exists budget($key)]} {
      set budget($key) $time
    } elseif {$direction eq "input"} {
      set budget($key) [expr {max($budget($key), $time)}]
    } else {
      set budget($key) [expr {min($budget($key), $time)}]
    }
  }
}

# Write one budget file per unit module, the latest input arrival or output time of each port
file mkdir $budget_dir
foreach module [lsort -unique $modules] {
  set file [open $budget_dir/$module.sdc w]
  set count 0
  foreach key [lsort [array names budget "$module *"]] {
    lassign $key - direction port
    puts $file [list set port_budget($port) [format %.0f $budget($key)]]
    incr count
  }
  close $file
  puts "budget: $module $count ports"
}
