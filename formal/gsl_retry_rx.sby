[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top gsl_retry_rx_formal gsl_pkg.sv gsl_tmr_copy.sv gsl_tmr_reg.sv gsl_retry_rx.sv gsl_retry_rx_formal.sv
prep -top gsl_retry_rx_formal

[files]
../rtl/gsl_pkg.sv
../rtl/gsl_tmr_copy.sv
../rtl/gsl_tmr_reg.sv
../rtl/gsl_retry_rx.sv
gsl_retry_rx_formal.sv
