[tasks]
prove free_stream
cover cover_mode free_stream
window cover_mode

[options]
cover_mode: timeout 300
prove: timeout 600
prove: mode prove
prove: depth 4
cover_mode: mode cover
cover: depth 12
window: depth 30

[engines]
prove: smtbmc --syn yices
cover_mode: smtbmc yices

[script]
free_stream: read_slang -D SYNTHESIS --top gsl_retry_tx_formal gsl_pkg.sv gsl_tmr_copy.sv gsl_tmr_reg.sv gsl_ram_1r1w_free.sv gsl_secded_enc.sv gsl_secded_dec.sv gsl_retry_tx_send.sv gsl_retry_tx.sv gsl_retry_tx_formal.sv
window: read_slang -D SYNTHESIS -G QUIET=1 --top gsl_retry_tx_formal gsl_pkg.sv gsl_tmr_copy.sv gsl_tmr_reg.sv gsl_ram_1r1w_free.sv gsl_secded_enc.sv gsl_secded_dec.sv gsl_retry_tx_send.sv gsl_retry_tx.sv gsl_retry_tx_formal.sv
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
