rtl/gsl_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gsl_ram_1r1w.sv
rtl/gsl_secded_enc.sv
rtl/gsl_secded_dec.sv
rtl/gsl_vc_fifo.sv
rtl/gsl_vc_axis_out.sv
rtl/gsl_vc_rx.sv
rtl/gsl_tmr_copy.sv
rtl/gsl_tmr_reg.sv
rtl/gsl_retry_rx.sv
rtl/gsl_mac_arb.sv
rtl/gsl_mac_bandwidth.sv
rtl/gsl_mac_sched.sv
rtl/gsl_mac.sv
formal/gsl_formal_sva.sv
