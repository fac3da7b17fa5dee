rtl/gsl_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gsl_ram_1r1w.sv
rtl/gsl_secded_enc.sv
rtl/gsl_secded_dec.sv
rtl/gsl_tmr_copy.sv
rtl/gsl_tmr_reg.sv
rtl/gsl_bc_filter.sv
rtl/gsl_bc_queue.sv
rtl/gsl_vc_fifo.sv
rtl/gsl_bc.sv
