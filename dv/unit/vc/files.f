rtl/gsl_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gsl_ram_1r1w.sv
rtl/gsl_secded_enc.sv
rtl/gsl_secded_dec.sv
rtl/gsl_vc_fifo.sv
rtl/gsl_vc_axis_in.sv
rtl/gsl_vc_tx.sv
rtl/gsl_vc_tx_bank.sv
rtl/gsl_vc_axis_out.sv
rtl/gsl_vc_rx.sv
rtl/gsl_vc_fct.sv
rtl/gsl_vc_rx_bank.sv
