rtl/gsl_pkg.sv
rtl/gsl_regs_pkg.sv
rtl/gsl_bc.sv
rtl/gsl_bc_filter.sv
rtl/gsl_bc_queue.sv
rtl/gsl_crc16.sv
rtl/gsl_crc8.sv
rtl/gsl_deframer.sv
rtl/gsl_framer.sv
rtl/gsl_lane.sv
rtl/gsl_lane_rx.sv
rtl/gsl_lane_tx.sv
rtl/gsl_link_ctrl.sv
rtl/gsl_mac.sv
rtl/gsl_mac_arb.sv
rtl/gsl_mac_bandwidth.sv
rtl/gsl_mac_sched.sv
rtl/gsl_ml_deskew.sv
rtl/gsl_ml_policy.sv
rtl/gsl_ml_wake.sv
rtl/gsl_ml_rx.sv
rtl/gsl_ml_tx.sv
rtl/gsl_ram_1r1w.sv
rtl/gsl_regs.sv
rtl/gsl_retry_rx.sv
rtl/gsl_retry_tx.sv
rtl/gsl_retry_tx_send.sv
rtl/gsl_secded_dec.sv
rtl/gsl_secded_enc.sv
rtl/gsl_stats.sv
rtl/gsl_tmr_copy.sv
rtl/gsl_tmr_reg.sv
rtl/gsl_tx_count.sv
rtl/gsl_top.sv
rtl/gsl_vc_axis_in.sv
rtl/gsl_vc_axis_out.sv
rtl/gsl_vc_fct.sv
rtl/gsl_vc_fifo.sv
rtl/gsl_vc_rx.sv
rtl/gsl_vc_rx_bank.sv
rtl/gsl_vc_tx.sv
rtl/gsl_vc_tx_bank.sv
