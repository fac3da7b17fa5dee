rtl/gsl_pkg.sv
rtl/gsl_lane_rx.sv
rtl/gsl_lane_tx.sv
rtl/gsl_lane.sv
