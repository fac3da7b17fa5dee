[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 64

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top gsl_mac_formal gsl_pkg.sv gsl_mac_arb.sv gsl_mac_bandwidth.sv gsl_mac_sched.sv gsl_mac.sv gsl_mac_formal.sv
prep -top gsl_mac_formal

[files]
../rtl/gsl_pkg.sv
../rtl/gsl_mac_arb.sv
../rtl/gsl_mac_bandwidth.sv
../rtl/gsl_mac_sched.sv
../rtl/gsl_mac.sv
gsl_mac_formal.sv
