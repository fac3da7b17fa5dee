# Equivalence of mutant M26 with the retry transmitter it was drawn from
# Read the RAM macros as black boxes, whose inputs eqy compares and whose outputs it takes as
# equal. The fault lies outside them, and their bits would add thousands of partitions.
[gold]
read_slang rtl/gsl_pkg.sv rtl/macros/fakeregfile_128x64.sv rtl/gsl_ram_1r1w.sv rtl/gsl_secded_enc.sv rtl/gsl_secded_dec.sv rtl/gsl_tmr_copy.sv rtl/gsl_tmr_reg.sv rtl/gsl_retry_tx_send.sv rtl/gsl_retry_tx.sv --top gsl_retry_tx -D SYNTHESIS --blackboxed-module fakeregfile_128x64
prep -top gsl_retry_tx

[gate]
read_slang MUTANT/rtl/gsl_pkg.sv MUTANT/rtl/macros/fakeregfile_128x64.sv MUTANT/rtl/gsl_ram_1r1w.sv MUTANT/rtl/gsl_secded_enc.sv MUTANT/rtl/gsl_secded_dec.sv MUTANT/rtl/gsl_tmr_copy.sv MUTANT/rtl/gsl_tmr_reg.sv MUTANT/rtl/gsl_retry_tx_send.sv MUTANT/rtl/gsl_retry_tx.sv --top gsl_retry_tx -D SYNTHESIS --blackboxed-module fakeregfile_128x64
prep -top gsl_retry_tx

# Prove the bits of each net together, which cuts the run from minutes to about one
[collect *]
join *

[strategy sat]
use sat
depth 5
