rtl/gsl_pkg.sv
rtl/gsl_ml_deskew.sv
rtl/gsl_ml_policy.sv
rtl/gsl_ml_wake.sv
rtl/gsl_ml_tx.sv
rtl/gsl_ml_rx.sv
