[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top gsl_bc_filter_formal gsl_pkg.sv gsl_tmr_copy.sv gsl_tmr_reg.sv gsl_ram_1r1w_flops.sv gsl_secded_enc.sv gsl_secded_dec.sv gsl_bc_filter.sv gsl_bc_filter_formal.sv
prep -top gsl_bc_filter_formal

[files]
../rtl/gsl_pkg.sv
../rtl/gsl_tmr_copy.sv
../rtl/gsl_tmr_reg.sv
gsl_ram_1r1w_flops.sv
../rtl/gsl_secded_enc.sv
../rtl/gsl_secded_dec.sv
../rtl/gsl_bc_filter.sv
gsl_bc_filter_formal.sv
