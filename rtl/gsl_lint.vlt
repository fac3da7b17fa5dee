`verilator_config

// Configuration fields for units not yet built (schedule, bandwidth counters) are held in registers without a load.
lint_off -rule UNUSEDSIGNAL -file "*/gsl_top.sv" -match "*'cfg'*"

