rtl/gsl_pkg.sv
rtl/gsl_tmr_copy.sv
rtl/gsl_tmr_reg.sv
rtl/gsl_retry_rx.sv
