# Setup and hold check of the synthesized netlist at both corners
set results $::env(SYNTH_RESULTS)
set platform $::env(FLOW_HOME)/platforms/asap7

# Name the units beyond a pin, looking through the cells at the top level. A flop at the top
# level ends the search, because the path is registered there.
proc units_beyond {pin downstream} {
  global beyond_memo top_flops
  set key "[get_full_name $pin] $downstream"
  if {[info exists beyond_memo($key)]} {
    return $beyond_memo($key)
  }
  if {[sta::Pin_is_top_level_port $pin]} {
    return pin
  }
  set path [split [get_full_name $pin] /]
  if {[llength $path] > 2} {
    return [lindex $path 0]
  }
  set cell [get_cells -of_objects $pin]
  if {[info exists top_flops([get_full_name $cell])]} {
    return flop
  }
  set units {}
  set direction [expr {$downstream ? "output" : "input"}]
  foreach next [get_pins -of_objects $cell -filter "direction == $direction"] {
    set iterator [$next connected_pin_iterator]
    while {[$iterator has_next]} {
      set far [$iterator next]
      if {[sta::Pin_is_driver $far] != $downstream
          && ([sta::Pin_is_leaf $far] || [sta::Pin_is_top_level_port $far])} {
        lappend units {*}[units_beyond $far $downstream]
      }
    }
    $iterator finish
  }
  set beyond_memo($key) [lsort -unique $units]
  return $beyond_memo($key)
}

proc outside {units unit} {
  foreach drop [list pin flop $unit] {
    set units [lsearch -all -inline -not -exact $units $drop]
  }
  return $units
}

# List every path that enters a kept module and leaves it again without a flop
# A path that comes from one unit and goes on to another crosses three units, which the
# architecture does not allow, so it is marked for a register in the RTL.
proc report_through_paths {} {
  global beyond_memo top_flops
  array unset beyond_memo
  array unset top_flops
  foreach flop [all_registers -cells] {
    if {[string first / [get_full_name $flop]] < 0} {
      set top_flops([get_full_name $flop]) 1
    }
  }
  set total 0
  set flagged 0
  foreach inst [concat [get_cells *] [get_cells */*]] {
    if {[sta::Instance_is_leaf $inst]} {
      continue
    }
    set prefix "[get_full_name $inst]/"
    set unit [lindex [split $prefix /] 0]
    set module [lindex [split [get_property $inst ref_name] "\$"] 0]
    array unset output_of
    array unset pairs
    array unset beyond
    set inputs {}

    # Note the units beyond each port and the pins inside that drive each output
    foreach hpin [get_pins -of_objects $inst] {
      set port [regsub {\[\d+\]$} [string range [get_full_name $hpin] [string length $prefix] end] {}]
      set output [expr {[get_property $hpin direction] eq "output"}]
      if {$port eq "i_clk"} {
        continue
      }
      if {!$output} {
        lappend inputs $hpin
      }
      set iterator [$hpin connected_pin_iterator]
      while {[$iterator has_next]} {
        set pin [$iterator next]
        set inside [string equal -length [string length $prefix] $prefix [get_full_name $pin]]
        if {!$inside && [sta::Pin_is_driver $pin] != $output
            && ([sta::Pin_is_leaf $pin] || [sta::Pin_is_top_level_port $pin])} {
          lappend beyond($port) {*}[units_beyond $pin $output]
        } elseif {$inside && $output && ([sta::Pin_is_leaf $pin]
                  || [string first / [get_full_name $pin] [string length $prefix]] < 0)} {
          lappend output_of($pin) $port $hpin
        }
      }
      $iterator finish
    }

    # Follow each input to the outputs it reaches without a flop
    foreach hpin $inputs {
      set port [regsub {\[\d+\]$} [string range [get_full_name $hpin] [string length $prefix] end] {}]
      foreach pin [concat [list $hpin] [get_fanout -from $hpin -flat]] {
        if {[info exists output_of($pin)]} {
          foreach {out out_pin} $output_of($pin) {
            set key [list $port $out]
            dict lappend pairs($key) in $hpin
            dict lappend pairs($key) out $out_pin
          }
        }
      }
    }

    # Time each pair of ports and mark those between two other units
    foreach key [lsort [array names pairs]] {
      lassign $key in out
      set slack unconstrained
      foreach end [find_timing_paths -through [lsort -unique [dict get $pairs($key) in]] \
                     -through [lsort -unique [dict get $pairs($key) out]] -path_delay max] {
        set slack "[sta::format_time [$end slack] 0] ps"
      }
      set from [lsort -unique $beyond($in)]
      set to [lsort -unique $beyond($out)]
      set before [outside $from $unit]
      set after [outside $to $unit]
      set register [expr {[llength $before] && [llength $after]
                          && [llength [lsort -unique [concat $before $after]]] > 1}]
      puts "through [string trimright $prefix /] ($module) $in to $out, slack $slack,\
            from [join $from {, }] to [join $to {, }][expr {$register ? {, needs a register} : {}}]"
      incr total
      incr flagged $register
    }
  }
  puts "through paths: $total pairs of ports, $flagged across three units or more"
}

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
  if {$corner eq "SS"} {
    report_through_paths
  }

  # Time the paths that start elsewhere than the reset pin, whose net has no buffers before placement
  set_false_path -from [get_ports i_rst_n]
  puts "corner $corner worst setup slack from other start points\
        [sta::format_time [sta::worst_slack_cmd max] 0]"
}
