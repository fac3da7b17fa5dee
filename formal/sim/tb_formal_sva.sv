// Formal property testbench

module tb_formal_sva;
  import gsl_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned WATCHDOG = CYCLES + 1000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 i_clk = !i_clk;

  // Retry receiver and a simple sender model
  logic                   rx_restart;
  logic                   rx_resume;
  logic                   rx_link_up;
  logic                   rx_frame_end;
  logic                   rx_frame_ok;
  logic [SEQ_FIELD_W-1:0] rx_frame_seq;
  logic                   rx_rx_error;
  logic                   rx_sif_valid;
  logic [SEQ_FIELD_W-1:0] rx_sif_seq;
  logic                   rx_retry_valid;
  logic                   rx_retry_pol;
  logic                   rx_nack_sent;
  logic                   rx_ack_sent;
  logic                   rx_accept;
  logic                   rx_nack_req;
  logic [SEQ_FIELD_W-1:0] rx_nack_field;
  logic                   rx_ack_req;
  logic [SEQ_FIELD_W-1:0] rx_ack_field;
  logic [SEQ_FIELD_W-1:0] rx_last_good;
  logic                   rx_polarity;
  logic                   rx_error_state;
  logic                   rx_nack_event;

  gsl_retry_rx u_retry_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_up        (rx_link_up),
      .i_restart        (rx_restart),
      .i_resume         (rx_resume),
      .i_ack_frames     (3'd4),
      .i_ack_timer      (16'd40),
      .i_ack_on_sif     (1'b1),
      .i_nack_repeat    (16'd30),
      .i_frame_end      (rx_frame_end),
      .i_frame_ok       (rx_frame_ok),
      .i_frame_seq      (rx_frame_seq),
      .i_frame_violation(1'b0),
      .i_rx_error       (rx_rx_error),
      .i_sif_valid      (rx_sif_valid),
      .i_sif_seq        (rx_sif_seq),
      .i_retry_valid    (rx_retry_valid),
      .i_retry_pol      (rx_retry_pol),
      .o_frame_accept   (rx_accept),
      .o_nack_req       (rx_nack_req),
      .o_nack_field     (rx_nack_field),
      .i_nack_sent      (rx_nack_sent),
      .o_ack_req        (rx_ack_req),
      .o_ack_field      (rx_ack_field),
      .i_ack_sent       (rx_ack_sent),
      .o_last_good      (rx_last_good),
      .o_polarity       (rx_polarity),
      .o_error_state    (rx_error_state),
      .o_nack_event     (rx_nack_event)
  );

  // MAC and a retry transmitter model
  logic [     NUM_VC-1:0][ VC_COUNT_W-1:0] mac_vc_words;
  logic [     NUM_VC-1:0]                  mac_vc_has_end;
  logic                                    mac_fct_valid;
  logic [       VC_W-1:0]                  mac_fct_vc;
  logic [FCT_COUNT_W-1:0]                  mac_fct_count;
  logic                                    mac_release_valid;
  logic [       SLOT_W:0]                  mac_release_count;
  logic [     NUM_VC-1:0][       SLOT_W:0] mac_vc_outstanding;
  logic                                    mac_grant_open;
  logic                                    mac_restart;
  logic                                    mac_resync;
  logic                                    mac_grant_valid;
  logic                                    mac_grant_bcast;
  logic [       VC_W-1:0]                  mac_grant_vc;
  logic [FRAME_LEN_W-1:0]                  mac_grant_len;
  logic [     NUM_VC-1:0]                  mac_credit_ok;
  logic [     NUM_VC-1:0][FCT_COUNT_W-1:0] mac_tx_credit;

  gsl_mac u_mac (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_up       (1'b1),
      .i_restart       (mac_restart),
      .i_resync        (mac_resync),
      .i_vc_enable     ('1),
      .i_vc_priority   ('0),
      .i_vc_max_frame  ('0),
      .i_wait_timeout  (16'd20),
      .i_vc_bandwidth  ('0),
      .i_sched_slots   (9'd256),
      .i_sched_table   ('1),
      .i_bc_tx_interval('0),
      .i_tick          (1'b0),
      .o_next_slot_mask(),
      .o_sched_slot    (),
      .i_vc_words      (mac_vc_words),
      .i_vc_has_end    (mac_vc_has_end),
      .i_vc_age        ('0),
      .i_bc_pending    (1'b0),
      .i_fct_valid     (mac_fct_valid),
      .i_fct_vc        (mac_fct_vc),
      .i_fct_count     (mac_fct_count),
      .i_release_valid (mac_release_valid),
      .i_release_count (mac_release_count),
      .i_vc_outstanding(mac_vc_outstanding),
      .i_grant_open    (mac_grant_open),
      .i_sdf_sent      (1'b0),
      .i_sdf_first     (1'b0),
      .i_sdf_bcast     (1'b0),
      .i_sdf_vc        ('0),
      .i_sdf_len       ('0),
      .i_nack_taken    (1'b0),
      .i_cancel_valid  (1'b0),
      .i_cancel_vc     ('0),
      .i_bw_word_valid (1'b0),
      .i_bw_word_vc    ('0),
      .o_grant_valid   (mac_grant_valid),
      .o_grant_bcast   (mac_grant_bcast),
      .o_grant_vc      (mac_grant_vc),
      .o_grant_len     (mac_grant_len),
      .o_vc_credit_ok  (mac_credit_ok),
      .o_tx_credit     (mac_tx_credit),
      .o_vc_babbling   ()
  );

  // VC receive buffer and a deframer model
  logic                           vc_restart;
  logic                           vc_resync;
  logic                           vc_frame_start;
  logic                           vc_frame_end;
  logic                           vc_frame_accept;
  logic                           vc_frame_abort;
  logic                           vc_wr_valid;
  gsl_word_t                      vc_wr_word;
  logic      [    CODEWORD_W-1:0] vc_wr_codeword;
  logic                           vc_credit_avail;
  logic      [   FCT_COUNT_W-1:0] vc_fct_count;
  logic                           vc_tvalid;
  logic                           vc_tready;
  logic      [        DATA_W-1:0] vc_tdata;
  logic      [BYTES_PER_WORD-1:0] vc_tkeep;
  logic                           vc_tlast;
  logic                           vc_tuser;
  logic                           vc_frame;
  logic                           vc_packet;
  logic                           vc_ecc_single;
  logic                           vc_ecc_double;

  gsl_secded_enc u_enc (
      .i_data    (vc_wr_word),
      .o_codeword(vc_wr_codeword)
  );

  gsl_vc_rx u_vc_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (vc_restart),
      .i_resync      (vc_resync),
      .i_frame_start (vc_frame_start),
      .i_frame_end   (vc_frame_end),
      .i_frame_accept(vc_frame_accept),
      .i_frame_abort (vc_frame_abort),
      .i_wr_valid    (vc_wr_valid),
      .i_wr_word     (vc_wr_word),
      .i_wr_codeword (vc_wr_codeword),
      .o_credit_avail(vc_credit_avail),
      .o_fct_count   (vc_fct_count),
      .o_tvalid      (vc_tvalid),
      .i_tready      (vc_tready),
      .o_tdata       (vc_tdata),
      .o_tkeep       (vc_tkeep),
      .o_tlast       (vc_tlast),
      .o_tuser       (vc_tuser),
      .o_frame       (vc_frame),
      .o_packet      (vc_packet),
      .o_ecc_single  (vc_ecc_single),
      .o_ecc_double  (vc_ecc_double)
  );

  // Sender state for the retry receiver
  logic                          snd_pol;
  logic        [      SEQ_W-1:0] snd_next;
  int unsigned                   nack_delay;
  logic        [SEQ_FIELD_W-1:0] nack_in_flight;
  logic                          retry_due;
  int unsigned                   down_left;
  logic                          down_resume;

  // Retry transmitter state for the MAC
  logic        [       VC_W-1:0] slot_vc          [     $];
  int unsigned                   vc_out           [NUM_VC];
  logic        [FCT_COUNT_W-1:0] vc_promised      [NUM_VC];
  int unsigned                   vc_words         [NUM_VC];

  // Deframer state for the VC buffer
  logic                          df_open;
  int unsigned                   df_left;

  // Event counts
  int unsigned                   accepts = 0;
  int unsigned                   nacks = 0;
  int unsigned                   switches = 0;
  int unsigned                   grants = 0;
  int unsigned                   full_windows = 0;
  int unsigned                   commits = 0;
  int unsigned                   beats = 0;

  // Drive the receiver with a sender that answers NACKs and corrupts some frames
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snd_pol        <= 1'b0;
      snd_next       <= '0;
      nack_delay     <= 0;
      nack_in_flight <= '0;
      retry_due      <= 1'b0;
      down_left      <= 0;
      down_resume    <= 1'b0;
    end else begin
      if (down_left != 0) begin
        down_left <= down_left - 1;
      end else if ($urandom_range(0, 4999) == 0) begin
        down_left   <= $urandom_range(2, 20);
        down_resume <= ($urandom_range(0, 3) != 0);
      end
      if (rx_nack_sent && ($urandom_range(0, 9) != 0)) begin
        nack_delay     <= $urandom_range(2, 60);
        nack_in_flight <= rx_nack_field;
      end else if (nack_delay != 0) begin
        nack_delay <= nack_delay - 1;
        if ((nack_delay == 1) && (nack_in_flight[SEQ_POL_BIT] == snd_pol)) begin
          snd_pol   <= !snd_pol;
          snd_next  <= nack_in_flight[SEQ_W-1:0] + 1'b1;
          retry_due <= 1'b1;
        end
      end
      if (rx_retry_valid) retry_due <= 1'b0;
      if (rx_frame_end && (rx_frame_seq == {snd_pol, snd_next})) snd_next <= snd_next + 1'b1;
      if (rx_restart) begin
        snd_pol    <= 1'b0;
        snd_next   <= '0;
        nack_delay <= 0;
        retry_due  <= 1'b0;
      end
      if (rx_resume) begin
        snd_pol    <= rx_polarity;
        snd_next   <= rx_last_good[SEQ_W-1:0] + 1'b1;
        nack_delay <= 0;
        retry_due  <= 1'b0;
      end
    end
  end

  always_comb begin
    rx_link_up     = (down_left == 0);
    rx_restart     = (down_left == 1) && !down_resume;
    rx_resume      = (down_left == 1) && down_resume;
    rx_frame_end   = 1'b0;
    rx_frame_ok    = 1'b1;
    rx_frame_seq   = {snd_pol, snd_next};
    rx_rx_error    = 1'b0;
    rx_sif_valid   = 1'b0;
    rx_sif_seq     = {snd_pol, snd_next - 1'b1};
    rx_retry_valid = 1'b0;
    rx_retry_pol   = snd_pol;
    if (!rx_link_up) begin
      rx_frame_ok = 1'b0;
    end else if (retry_due) begin
      rx_retry_valid = 1'b1;
    end else begin
      unique case ($urandom_range(
          0, 19
      ))
        0, 1, 2, 3, 4: rx_frame_end = 1'b1;
        5: begin
          rx_frame_end = 1'b1;
          rx_frame_ok  = ($urandom_range(0, 3) != 0);
          if ($urandom_range(0, 1) == 0) rx_frame_seq = SEQ_FIELD_W'($urandom);
        end
        6: rx_sif_valid = 1'b1;
        7: rx_rx_error = 1'($urandom_range(0, 9) == 0);
        default: ;
      endcase
    end
    rx_nack_sent = rx_nack_req && ($urandom_range(0, 3) != 0);
    rx_ack_sent  = rx_ack_req && ($urandom_range(0, 1) != 0);
  end

  // Drive the MAC with releases of granted frames and FCTs that grow with the drain
  always_comb begin
    mac_restart        = 1'b0;
    mac_resync         = 1'b0;
    mac_release_valid  = 1'b0;
    mac_release_count  = '0;
    mac_fct_valid      = 1'b0;
    mac_fct_vc         = VC_W'($urandom);
    mac_fct_count      = '0;
    mac_grant_open     = ($urandom_range(0, 7) != 0);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      mac_vc_words[vc]       = VC_COUNT_W'(vc_words[vc]);
      mac_vc_has_end[vc]     = 1'($urandom_range(0, 1));
      mac_vc_outstanding[vc] = (SLOT_W + 1)'(vc_out[vc]);
    end
    if (i_rst_n) begin
      unique case ($urandom_range(
          0, 29999
      ))
        0: mac_restart = 1'b1;
        1: mac_resync = 1'b1;
        default: ;
      endcase
      if (!mac_restart && (slot_vc.size() != 0) && ($urandom_range(0, 5) == 0)) begin
        mac_release_valid = 1'b1;
        mac_release_count = (SLOT_W + 1)'($urandom_range(1, slot_vc.size()));
      end
      if ($urandom_range(0, 3) == 0) begin
        mac_fct_valid = 1'b1;
        mac_fct_count = vc_promised[mac_fct_vc] + FCT_COUNT_W'($urandom_range(0, 1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || mac_restart) begin
      slot_vc.delete();
      for (int vc = 0; vc < NUM_VC; vc++) begin
        vc_out[vc]      = 0;
        vc_promised[vc] = FCT_COUNT_W'(4);
      end
    end else begin
      if (mac_release_valid) begin
        for (int n = 0; n < int'(mac_release_count); n++) begin
          vc_out[slot_vc[0]]      = vc_out[slot_vc[0]] - 1;
          vc_promised[slot_vc[0]] = vc_promised[slot_vc[0]] + 1'b1;
          void'(slot_vc.pop_front());
        end
      end
      if (mac_resync) begin
        for (int vc = 0; vc < NUM_VC; vc++) vc_promised[vc] = FCT_COUNT_W'(4);
      end
      if (mac_fct_valid && ($urandom_range(0, 1) == 0)) begin
        vc_promised[mac_fct_vc] = mac_fct_count;
      end
      if (mac_grant_valid) begin
        slot_vc.push_back(mac_grant_vc);
        vc_out[mac_grant_vc] = vc_out[mac_grant_vc] + 1;
      end
    end
  end

  // Fill the VC transmit buffers and take out granted frames
  always_ff @(posedge i_clk) begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (!i_rst_n) begin
        vc_words[vc] = 0;
      end else begin
        if (mac_grant_valid && (mac_grant_vc == VC_W'(vc))) begin
          vc_words[vc] = vc_words[vc] - int'(mac_grant_len);
        end
        if ((vc_words[vc] < VC_BUF_DEPTH) && ($urandom_range(0, 3) == 0)) begin
          vc_words[vc] = vc_words[vc] + 1;
        end
      end
    end
  end

  // Drive the VC buffer as the deframer and the bank would
  always_comb begin
    vc_restart      = 1'b0;
    vc_resync       = 1'b0;
    vc_frame_start  = 1'b0;
    vc_frame_end    = 1'b0;
    vc_frame_accept = 1'b0;
    vc_frame_abort  = 1'b0;
    vc_wr_valid     = 1'b0;
    vc_wr_word      = '{k: '0, d: $urandom};
    vc_tready       = ($urandom_range(0, 2) != 0);
    if (i_rst_n) begin
      if ($urandom_range(0, 39999) == 0) begin
        vc_restart = 1'b1;
      end else if (!df_open) begin
        if ($urandom_range(0, 39999) == 0) begin
          vc_resync = 1'b1;
        end else if (vc_credit_avail && ($urandom_range(0, 3) == 0)) begin
          vc_frame_start = 1'b1;
          vc_frame_abort = 1'b1;
        end
      end else if (df_left == 0) begin
        vc_frame_end    = 1'b1;
        vc_frame_accept = ($urandom_range(0, 9) != 0);
      end else if ($urandom_range(0, 199) == 0) begin
        vc_frame_abort = 1'b1;
      end else if ($urandom_range(0, 3) != 0) begin
        vc_wr_valid = 1'b1;
        if ($urandom_range(0, 15) == 0) vc_wr_word = '{k: 4'b0001, d: {24'h0, CODE_EOP}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || vc_restart) begin
      df_open <= 1'b0;
      df_left <= 0;
    end else if (vc_frame_start) begin
      df_open <= 1'b1;
      df_left <= $urandom_range(1, 64);
    end else if (vc_frame_end || vc_frame_abort) begin
      df_open <= 1'b0;
    end else if (vc_wr_valid) begin
      df_left <= df_left - 1;
    end
  end

  // Count what the run reached
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      accepts      <= accepts + 32'(rx_accept);
      nacks        <= nacks + 32'(rx_nack_sent);
      switches     <= switches + 32'(rx_retry_valid && rx_error_state);
      grants       <= grants + 32'(mac_grant_valid);
      full_windows <= full_windows + 32'(u_mac.free_r == '0);
      commits      <= commits + 32'(vc_frame_end && vc_frame_accept);
      beats        <= beats + 32'(vc_tvalid && vc_tready);
    end
  end

  // Run, report and stop
  initial begin
    $display("formal_sva: reset");
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    $display("formal_sva: running %0d cycles", CYCLES);
    repeat (CYCLES) begin
      @(posedge i_clk);
      cycle++;
      if (cycle % 50000 == 0) $display("formal_sva: cycle %0d", cycle);
    end
    $display("formal_sva: accepted %0d, NACKs %0d, switches %0d", accepts, nacks, switches);
    $display("formal_sva: grants %0d, cycles with no free slot %0d", grants, full_windows);
    $display("formal_sva: frames committed %0d, beats delivered %0d", commits, beats);
    if (accepts < 1000 || nacks < 50 || switches < 20 || grants < 1000 || full_windows < 100 ||
        commits < 500 || beats < 10000) begin
      $display("FAIL formal_sva: a property was not exercised");
      $fatal(1);
    end
    $display("PASS formal_sva");
    $finish;
  end

  initial begin
    repeat (WATCHDOG + 10) @(posedge i_clk);
    $display("FAIL formal_sva: watchdog");
    $fatal(1);
  end

endmodule
