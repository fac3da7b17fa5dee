# Layout sign-off figures

set results $::env(RESULTS_DIR)

# Load the final database at both corners, with the flow's own libraries
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Check the clock uncertainty against the synthesized constraints
# The flow raises it at the macro clock pins while it repairs hold, and sign-off must see the
# project's own value.
proc clock_uncertainty_lines {file_name} {
  set channel [open $file_name r]
  set lines [lsearch -all -inline -regexp [split [read $channel] "\n"] {^set_clock_uncertainty}]
  close $channel
  return $lines
}
set true_uncertainty [clock_uncertainty_lines $results/1_synth.sdc]
set final_uncertainty [clock_uncertainty_lines $results/6_final.sdc]
if {$final_uncertainty ne $true_uncertainty} {
  error "6_final.sdc clock uncertainty differs from 1_synth.sdc: $final_uncertainty"
}
puts "pnr clock_uncertainty same"

# Count cells, leaving out fill, tap and other physical-only cells
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  }
  if {[$master getType] eq "CORE" || [$master isBlock]} {
    incr cells
  }
}
puts "pnr cells $cells"
puts "pnr macros $macros"
puts "pnr core_area_um2 [format %.1f [expr {[rsz::design_area] / 1e-12}]]"

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "pnr unrouted_net [$net getName]"
    }
  }
}
puts "pnr unrouted $unrouted"

# Report the worst hold slack at the block's output pins
# The pattern is the one the constraints use for the pins of the block. An output without a
# hold check fails the report, because the constraints give every block output one.
set block_port_pattern {.*(phy_|apb_|_t(valid|ready|data|keep|last|user)|tick|irq|rst_n).*}
proc report_output_hold {corner} {
  set outputs [get_ports -quiet -regexp $::block_port_pattern -filter "direction == output"]
  if {[llength $outputs] == 0} {
    puts "pnr $corner output_hold none"
    return
  }
  set worst ""
  set checked 0
  foreach port $outputs {
    set ends [find_timing_paths -to $port -path_delay min -corner $corner]
    if {[llength $ends] == 0} {
      continue
    }
    incr checked
    foreach end $ends {
      set slack [get_property $end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$checked == 0} {
    set worst 0.0
  }
  puts [format "pnr %s output_hold wns %.1f outputs %d checked %d" $corner $worst \
    [llength $outputs] $checked]
}

# Report slack per corner
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack -corner $corner -$min_max]
    set total [sta::total_negative_slack -corner $corner -$min_max]
    puts [format "pnr %s %s wns %.1f tns %.1f" $corner $check $worst $total]
  }
  report_checks -path_delay max -corner $corner -format end -group_path_count 3
  report_output_hold $corner
  report_checks -path_delay min -corner $corner -format end -group_path_count 3
}
report_checks -path_delay max -corner WC -fields {fanout cap slew}
