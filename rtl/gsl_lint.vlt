`verilator_config


