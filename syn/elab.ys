# Elaboration check
read_slang -f rtl/gsl.f -f rtl/macros.f --top gsl_top
hierarchy -check -top gsl_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
