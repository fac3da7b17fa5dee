# Equivalence of mutant M74 with the VC transmit bank, from reset and without bound
# prove runs k-induction with the miter's invariants and cover reaches the fault's cases. The
# other two tasks leave the invariants out: outputs searches for an output difference alone,
# and pdr proves the outputs equal without help, which takes minutes.
[tasks]
prove invariants
cover invariants
outputs plain
pdr plain

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
outputs: mode bmc
outputs: depth 12
pdr: mode prove

[engines]
~pdr: smtbmc yices
pdr: abc pdr

# Turn every undefined bit into a free value, so no X constant can make the copies agree
[script]
invariants: read_slang -D SYNTHESIS --top gsl_vc_tx_bank_miter gsl_pkg.sv gsl_vc_fifo.sv gsl_vc_tx_free.sv gsl_vc_tx_bank.sv gsl_vc_tx_bank_mutant.sv gsl_vc_tx_bank_miter.sv
plain: read_slang -D SYNTHESIS -D OUTPUTS_ONLY --top gsl_vc_tx_bank_miter gsl_pkg.sv gsl_vc_fifo.sv gsl_vc_tx_free.sv gsl_vc_tx_bank.sv gsl_vc_tx_bank_mutant.sv gsl_vc_tx_bank_miter.sv
setundef -undriven -anyseq
prep -top gsl_vc_tx_bank_miter

[files]
GOLD/rtl/gsl_pkg.sv
GOLD/rtl/gsl_vc_fifo.sv
GOLD/rtl/gsl_vc_tx_bank.sv
GOLD/dv/mutants/proof/gsl_vc_tx_free.sv
GOLD/dv/mutants/proof/gsl_vc_tx_bank_miter.sv
MUTANT/gsl_vc_tx_bank_mutant.sv
