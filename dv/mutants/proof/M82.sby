[tasks]
prove
ports

[options]
prove: mode prove
prove: depth 3
prove: timeout 300
ports: mode bmc
ports: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS --top gsl_m82_proof gsl_pkg.sv gsl_ml_policy.sv gsl_ml_wake.sv gsl_ml_tx.sv gsl_lane_tx.sv gsl_ml_policy_mutant.sv gsl_ml_wake_mutant.sv gsl_ml_tx_mutant.sv gsl_lane_tx_mutant.sv gsl_m82_proof.sv
ports: read_slang -D SYNTHESIS -G TIE_STATE=0 --top gsl_m82_proof gsl_pkg.sv gsl_ml_policy.sv gsl_ml_wake.sv gsl_ml_tx.sv gsl_lane_tx.sv gsl_ml_policy_mutant.sv gsl_ml_wake_mutant.sv gsl_ml_tx_mutant.sv gsl_lane_tx_mutant.sv gsl_m82_proof.sv
prep -top gsl_m82_proof

[files]
GOLD/rtl/gsl_pkg.sv
GOLD/rtl/gsl_ml_policy.sv
GOLD/rtl/gsl_ml_wake.sv
GOLD/rtl/gsl_ml_tx.sv
GOLD/rtl/gsl_lane_tx.sv
MUTANT/gsl_ml_policy_mutant.sv
MUTANT/gsl_ml_wake_mutant.sv
MUTANT/gsl_ml_tx_mutant.sv
MUTANT/gsl_lane_tx_mutant.sv
GOLD/dv/mutants/proof/gsl_m82_proof.sv
