[tasks]
prove
pdr
ports

[options]
prove: mode prove
pdr: mode prove
prove: depth 2
prove: timeout 300
ports: mode bmc
ports: depth 12

[engines]
prove: smtbmc yices
ports: smtbmc yices
pdr: abc pdr

[script]
prove: read_slang -D SYNTHESIS --top gsl_m63_proof gsl_pkg.sv gsl_link_ctrl.sv gsl_link_ctrl_mutant.sv gsl_m63_proof.sv
ports: read_slang -D SYNTHESIS -G TIE_STATE=0 --top gsl_m63_proof gsl_pkg.sv gsl_link_ctrl.sv gsl_link_ctrl_mutant.sv gsl_m63_proof.sv
pdr: read_slang -D SYNTHESIS -G TIE_STATE=0 --top gsl_m63_proof gsl_pkg.sv gsl_link_ctrl.sv gsl_link_ctrl_mutant.sv gsl_m63_proof.sv
prep -top gsl_m63_proof

[files]
GOLD/rtl/gsl_pkg.sv
GOLD/rtl/gsl_link_ctrl.sv
MUTANT/gsl_link_ctrl_mutant.sv
GOLD/dv/mutants/proof/gsl_m63_proof.sv
