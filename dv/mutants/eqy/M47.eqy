# Equivalence of mutant M47 with the wake unit it was drawn from
# When the lanes held equal the count, both forms give zero lanes lacking.
[gold]
read_slang rtl/gsl_pkg.sv rtl/gsl_ml_wake.sv --top gsl_ml_wake -D SYNTHESIS
prep -top gsl_ml_wake

[gate]
read_slang MUTANT/rtl/gsl_pkg.sv MUTANT/rtl/gsl_ml_wake.sv --top gsl_ml_wake -D SYNTHESIS
prep -top gsl_ml_wake

[strategy sat]
use sat
depth 5
