rtl/gsl_pkg.sv
rtl/gsl_ml_deskew.sv
rtl/gsl_ml_tx.sv
rtl/gsl_ml_rx.sv
