rtl/gsl_pkg.sv
rtl/gsl_regs_pkg.sv
rtl/gsl_stats.sv
rtl/gsl_regs.sv
