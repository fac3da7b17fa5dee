[tasks]
bmc
cover

[options]
timeout 300
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top gsl_retry_tx_formal gsl_pkg.sv gsl_tmr_copy.sv gsl_tmr_reg.sv gsl_ram_1r1w_free.sv gsl_secded_enc.sv gsl_secded_dec.sv gsl_retry_tx_send.sv gsl_retry_tx.sv gsl_retry_tx_formal.sv
prep -top gsl_retry_tx_formal

[files]
../rtl/gsl_pkg.sv
../rtl/gsl_tmr_copy.sv
../rtl/gsl_tmr_reg.sv
gsl_ram_1r1w_free.sv
../rtl/gsl_secded_enc.sv
../rtl/gsl_secded_dec.sv
../rtl/gsl_retry_tx_send.sv
../rtl/gsl_retry_tx.sv
gsl_retry_tx_formal.sv
