# Equivalence of mutant M22 with the statistics block it was drawn from
[gold]
read_slang rtl/gsl_pkg.sv rtl/gsl_regs_pkg.sv rtl/gsl_stats.sv --top gsl_stats -D SYNTHESIS
prep -top gsl_stats
memory_map

[gate]
read_slang MUTANT/rtl/gsl_pkg.sv MUTANT/rtl/gsl_regs_pkg.sv MUTANT/rtl/gsl_stats.sv --top gsl_stats -D SYNTHESIS
prep -top gsl_stats
memory_map

# Prove every counter in one partition, because one per bit takes hours
[collect *]
group *

[strategy sat]
use sat
depth 5
