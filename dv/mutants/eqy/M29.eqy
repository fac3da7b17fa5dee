# Equivalence of mutant M29 with the MAC it was drawn from
[gold]
read_slang rtl/gsl_pkg.sv rtl/gsl_mac_arb.sv rtl/gsl_mac_bandwidth.sv rtl/gsl_mac_sched.sv rtl/gsl_mac.sv --top gsl_mac -D SYNTHESIS
prep -top gsl_mac
memory_map

[gate]
read_slang MUTANT/rtl/gsl_pkg.sv MUTANT/rtl/gsl_mac_arb.sv MUTANT/rtl/gsl_mac_bandwidth.sv MUTANT/rtl/gsl_mac_sched.sv MUTANT/rtl/gsl_mac.sv --top gsl_mac -D SYNTHESIS
prep -top gsl_mac
memory_map

[strategy sat]
use sat
depth 5
