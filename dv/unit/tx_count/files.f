rtl/gsl_pkg.sv
rtl/gsl_tx_count.sv
