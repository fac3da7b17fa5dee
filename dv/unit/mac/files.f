rtl/gsl_pkg.sv
rtl/gsl_mac_arb.sv
rtl/gsl_mac_bandwidth.sv
rtl/gsl_mac_sched.sv
rtl/gsl_mac.sv
