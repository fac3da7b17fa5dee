# Macro hold margin for repair

# Read the clock uncertainty of the loaded constraints
# OpenSTA has no query for it, so the constraints are written out and the value read back.
proc gsl_clock_uncertainty {check} {
  if {[llength [all_clocks]] != 1} {
    error "macro hold margin: expected one clock, found [llength [all_clocks]]"
  }
  set sdc_copy $::env(OBJECTS_DIR)/macro_hold_true.sdc
  write_sdc -no_timestamp $sdc_copy
  set channel [open $sdc_copy r]
  set lines [split [read $channel] "\n"]
  close $channel

  set value 0.0
  foreach line $lines {
    if {[regexp {^set_clock_uncertainty\s+(-setup\s+|-hold\s+)?([0-9.eE+-]+)\s} $line -> option number]} {
      set option [string trim $option " -"]
      if {$option eq "" || $option eq $check} {
        set value $number
      }
    }
  }
  return $value
}

# Collect the clock pins of the macros
set ::gsl_macro_clock_pins {}
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach pin [get_pins -of_objects [get_cells [$inst getName]]] {
    if {[get_property $pin is_clock]} {
      lappend ::gsl_macro_clock_pins $pin
    }
  }
}

# Raise the hold uncertainty at those pins
# A pin uncertainty replaces the clock's for setup and hold alike, so the setup value is set
# again unchanged.
if {[llength $::gsl_macro_clock_pins] > 0} {
  set setup_uncertainty [gsl_clock_uncertainty setup]
  set hold_uncertainty [expr {[gsl_clock_uncertainty hold] + $::env(GSL_MACRO_HOLD_MARGIN)}]
  set_clock_uncertainty -setup $setup_uncertainty $::gsl_macro_clock_pins
  set_clock_uncertainty -hold $hold_uncertainty $::gsl_macro_clock_pins
  puts "macro hold margin: hold uncertainty $hold_uncertainty, setup $setup_uncertainty, at\
    [llength $::gsl_macro_clock_pins] macro clock pins until global route ends"
}
