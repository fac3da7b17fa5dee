# Equivalence of mutant M63 with the link control it was drawn from
[gold]
read_slang rtl/gsl_pkg.sv rtl/gsl_link_ctrl.sv --top gsl_link_ctrl -D SYNTHESIS
prep -top gsl_link_ctrl

[gate]
read_slang MUTANT/rtl/gsl_pkg.sv MUTANT/rtl/gsl_link_ctrl.sv --top gsl_link_ctrl -D SYNTHESIS
prep -top gsl_link_ctrl

[strategy sat]
use sat
depth 5
