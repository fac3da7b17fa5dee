`verilator_config

// The broadcast unit is not built yet, so its input ports have no load.
lint_off -rule UNUSEDSIGNAL -file "*/gsl_top.sv" -match "*i_bc_*"

// Configuration fields for units not yet built (broadcast, schedule, bandwidth counters, lane policy) are held in registers without a load.
lint_off -rule UNUSEDSIGNAL -file "*/gsl_top.sv" -match "*'cfg'*"

// The partner's wake intent is decoded for the lane wake logic, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*/gsl_top.sv" -match "*'partner_intent'*"
