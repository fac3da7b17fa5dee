# Macro hold margin removal

# Drop the repair margin before the stage writes its constraints
if {[info exists ::gsl_macro_clock_pins] && [llength $::gsl_macro_clock_pins] > 0} {
  unset_clock_uncertainty -setup -hold $::gsl_macro_clock_pins
  puts "macro hold margin: removed from [llength $::gsl_macro_clock_pins] macro clock pins"
}
