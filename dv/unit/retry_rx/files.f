rtl/gsl_pkg.sv
rtl/gsl_retry_rx.sv
