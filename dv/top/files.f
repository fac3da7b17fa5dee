-Idv/top
dv/top/gsl_tb_pkg.sv
dv/top/gsl_tb_phy.sv
dv/top/gsl_tb_sva.sv
dv/top/tb_b2b.sv
