rtl/gsl_pkg.sv
rtl/gsl_link_ctrl.sv
