rtl/gsl_pkg.sv
rtl/gsl_regs_pkg.sv
dv/unit/regs_header/gsl_regs_header.c
