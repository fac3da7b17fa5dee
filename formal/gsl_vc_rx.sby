[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top gsl_vc_rx_formal gsl_pkg.sv gsl_ram_1r1w_free.sv gsl_secded_enc.sv gsl_secded_dec.sv gsl_vc_fifo.sv gsl_vc_axis_out.sv gsl_vc_rx.sv gsl_vc_rx_formal.sv
prep -top gsl_vc_rx_formal
cutpoint gsl_vc_axis_out

[files]
../rtl/gsl_pkg.sv
gsl_ram_1r1w_free.sv
../rtl/gsl_secded_enc.sv
../rtl/gsl_secded_dec.sv
../rtl/gsl_vc_fifo.sv
../rtl/gsl_vc_axis_out.sv
../rtl/gsl_vc_rx.sv
gsl_vc_rx_formal.sv
