// Broadcast acceptance filter

module gsl_bc_filter
  import gsl_pkg::*;
#(
    parameter  int unsigned CHANNELS  = BC_CHANNELS,
    parameter  int unsigned TIME_UNIT = BC_TIME_UNIT_DEFAULT,
    parameter  int unsigned STAMP_W   = BC_STAMP_W_DEFAULT,
    parameter  int unsigned TAG_W     = 1,
    localparam int unsigned CHANNEL_W = $clog2(CHANNELS)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [  TIMER_W-1:0] i_min_interval,
    input  logic [  TIMER_W-1:0] i_timeout,
    output logic [  STAMP_W-1:0] o_now,
    output logic                 o_sweep_slot,
    input  logic                 i_valid,
    input  logic                 i_port,
    input  logic [CHANNEL_W-1:0] i_channel,
    input  logic [  STAMP_W-1:0] i_stamp,
    input  logic [    TAG_W-1:0] i_tag,
    output logic                 o_done,
    output logic                 o_done_port,
    output logic                 o_accept,
    output logic [    TAG_W-1:0] o_tag,
    output logic                 o_ecc_single,
    output logic                 o_ecc_double,
    output logic [CHANNEL_W-1:0] o_ecc_channel
);

  localparam int unsigned UNIT_W = $clog2(TIME_UNIT);
  localparam int unsigned QUARTER = 2 ** (STAMP_W - 2);
  localparam int unsigned HISTORY = 4;
  localparam int unsigned ENTRY_W = STAMP_W + 2;
  localparam int unsigned STORE_W = ENTRY_W + ECC_W;
  localparam logic [1:0] LAST_QUARTER = 2'b11;

  // Port of the last accepted broadcast. The two port codes keep the port bit in bit 0, and
  // an entry rewritten after an uncorrectable error names no port.
  typedef enum logic [1:0] {
    LAST_LINK    = 2'b00,
    LAST_LOCAL   = 2'b01,
    LAST_IDLE    = 2'b10,
    LAST_UNKNOWN = 2'b11
  } last_e;

  typedef struct packed {
    last_e              last;
    logic [STAMP_W-1:0] stamp;
  } entry_t;

  typedef struct packed {
    logic                 lookup;
    logic                 write;
    logic [CHANNEL_W-1:0] channel;
    logic                 valid;
    entry_t               entry;
  } result_t;

  // Time base and sweep
  logic    [    UNIT_W-1:0] unit_count_r;
  logic                     unit_end;
  logic    [   STAMP_W-1:0] now_r;
  logic                     stepped_r;
  logic    [ CHANNEL_W-1:0] sweep_channel_r;

  // Valid bits and table RAM
  logic    [  CHANNELS-1:0] valid_r;
  logic    [  CHANNELS-1:0] valid_nxt;
  logic                     read_a;
  logic    [    WORD_W-1:0] store_word;
  // The zero padding of the code word is not stored
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [CODEWORD_W-1:0] store_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [   STORE_W-1:0] store_data;
  logic    [   STORE_W-1:0] load_data;
  logic    [CODEWORD_W-1:0] load_code;
  // Only the entry bits of the decoded word are used, the rest is zero padding
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [    WORD_W-1:0] decoded_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     decoded_valid;
  logic                     decoded_single;
  logic                     decoded_double;

  // Slot stage
  logic                     lookup_a;
  logic    [ CHANNEL_W-1:0] channel_a;

  // Read stage
  logic                     lookup_b;
  logic                     sweep_b;
  logic                     read_b;
  logic                     port_b;
  logic    [ CHANNEL_W-1:0] channel_b;
  logic                     valid_b;
  logic    [   STAMP_W-1:0] now_b;
  logic    [     TAG_W-1:0] tag_b;

  // Decode stage
  logic                     lookup_c;
  logic                     sweep_c;
  logic                     port_c;
  logic    [ CHANNEL_W-1:0] channel_c;
  logic                     valid_c;
  logic    [   STAMP_W-1:0] now_c;
  logic    [   STAMP_W-1:0] min_start_c;
  logic    [   STAMP_W-1:0] timeout_start_c;
  logic    [     TAG_W-1:0] tag_c;

  // Decide stage
  logic                     lookup_d;
  logic                     sweep_d;
  logic                     port_d;
  logic    [ CHANNEL_W-1:0] channel_d;
  logic                     valid_d;
  logic    [   STAMP_W-1:0] now_d;
  logic    [   STAMP_W-1:0] unit_before_d;
  logic    [   STAMP_W-1:0] min_start_d;
  logic    [   STAMP_W-1:0] timeout_start_d;
  logic    [     TAG_W-1:0] tag_d;
  entry_t                   stored_d;
  logic    [   HISTORY-1:0] match_d;
  logic                     single_d;
  logic                     double_d;
  logic                     forwarded;
  logic                     entry_valid;
  entry_t                   entry;
  logic                     ecc_counted;
  logic                     single;
  logic                     double;
  logic    [   STAMP_W-1:0] age;
  // Only the top quarter bits of the differences are tested
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [   STAMP_W-1:0] past_min;
  logic    [   STAMP_W-1:0] past_timeout;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     pass_min;
  logic                     pass_timeout;
  logic                     old;
  logic                     idle;
  logic                     same_port;
  logic                     pass;
  logic                     accept;
  result_t                  result;

  // Results of the last lookups, newest first
  result_t [   HISTORY-1:0] history_r;

  // Count time units from block reset
  assign unit_end = (unit_count_r == UNIT_W'(TIME_UNIT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_count_r    <= '0;
      now_r           <= '0;
      stepped_r       <= 1'b0;
      sweep_channel_r <= '0;
    end else begin
      stepped_r <= unit_end;
      if (unit_end) begin
        unit_count_r <= '0;
        now_r        <= now_r + 1'b1;
      end else begin
        unit_count_r <= unit_count_r + 1'b1;
      end
      if (stepped_r) begin
        sweep_channel_r <= (32'(sweep_channel_r) == CHANNELS - 1) ? '0 : sweep_channel_r + 1'b1;
      end
    end
  end

  // Give the slot after each step to the sweep
  assign o_now        = now_r;
  assign o_sweep_slot = stepped_r;
  assign lookup_a     = stepped_r || i_valid;
  assign channel_a    = stepped_r ? sweep_channel_r : i_channel;

  // Skip a read of the entry written in this cycle, which the decide stage forwards
  assign read_a = lookup_a && !(history_r[0].write && (history_r[0].channel == channel_a));

  // Valid bits, tripled
  always_comb begin
    valid_nxt = valid_r;
    if (history_r[0].lookup) valid_nxt[history_r[0].channel] = history_r[0].valid;
  end

  gsl_tmr_reg #(
      .WIDTH(CHANNELS)
  ) u_valid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (valid_nxt),
      .o_q    (valid_r)
  );

  // Encode the written entry, leaving out the zero padding
  assign store_word = WORD_W'(history_r[0].entry);

  gsl_secded_enc u_enc (
      .i_data    (store_word),
      .o_codeword(store_code)
  );

  assign store_data = {store_code[CODEWORD_W-1-:ECC_W], store_code[ENTRY_W-1:0]};

  // Table
  gsl_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(STORE_W)
  ) u_table (
      .i_clk    (i_clk),
      .i_wr_en  (history_r[0].write),
      .i_wr_addr(history_r[0].channel),
      .i_wr_data(store_data),
      .i_rd_en  (read_a),
      .i_rd_addr(channel_a),
      .o_rd_data(load_data)
  );

  // Register the lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_b <= 1'b0;
      read_b   <= 1'b0;
    end else begin
      lookup_b <= lookup_a;
      read_b   <= read_a;
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_b   <= stepped_r;
    port_b    <= i_port;
    channel_b <= channel_a;
    valid_b   <= valid_r[channel_a];
    now_b     <= stepped_r ? now_r : i_stamp;
    tag_b     <= i_tag;
  end

  // Restore the padding and decode
  always_comb begin
    load_code                      = '0;
    load_code[ENTRY_W-1:0]         = load_data[ENTRY_W-1:0];
    load_code[CODEWORD_W-1-:ECC_W] = load_data[STORE_W-1-:ECC_W];
  end

  gsl_secded_dec u_dec (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (read_b),
      .i_codeword(load_code),
      .o_valid   (decoded_valid),
      .o_data    (decoded_word),
      .o_single  (decoded_single),
      .o_double  (decoded_double)
  );

  // Start of each limit's passing range
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_c <= 1'b0;
    end else begin
      lookup_c <= lookup_b;
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_c         <= sweep_b;
    port_c          <= port_b;
    channel_c       <= channel_b;
    valid_c         <= valid_b;
    now_c           <= now_b;
    min_start_c     <= now_b - STAMP_W'(i_min_interval);
    timeout_start_c <= now_b - STAMP_W'(i_timeout);
    tag_c           <= tag_b;
  end

  // Match the channel against the lookups ahead, which are in the history by the decide stage
  always_ff @(posedge i_clk) begin
    match_d[0] <= lookup_d && (channel_d == channel_c);
    for (int index = 1; index < HISTORY; index++) begin
      match_d[index] <= history_r[index-1].lookup && (history_r[index-1].channel == channel_c);
    end
  end

  // Register the decoded entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_d <= 1'b0;
    end else begin
      lookup_d <= lookup_c;
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_d         <= sweep_c;
    port_d          <= port_c;
    channel_d       <= channel_c;
    valid_d         <= valid_c;
    now_d           <= now_c;
    unit_before_d   <= now_c - 1'b1;
    min_start_d     <= min_start_c;
    timeout_start_d <= timeout_start_c;
    tag_d           <= tag_c;
    stored_d        <= entry_t'(decoded_word[ENTRY_W-1:0]);
    single_d        <= decoded_single;
    double_d        <= decoded_double;
  end

  // Take the newest result of the same channel from the last four lookups
  always_comb begin
    forwarded   = 1'b0;
    entry_valid = valid_d;
    entry       = stored_d;
    for (int index = HISTORY - 1; index >= 0; index--) begin
      if (match_d[index]) begin
        forwarded   = 1'b1;
        entry_valid = history_r[index].valid;
        entry       = history_r[index].entry;
      end
    end
  end

  // Count an ECC error only on a valid entry read from the RAM
  assign ecc_counted = lookup_d && !forwarded && valid_d;
  assign single = ecc_counted && single_d;
  assign double = ecc_counted && double_d;

  // Apply both limits
  // An entry that is not idle is younger than three quarters of the stamp range and
  // each limit is at most a quarter, so the age is short of a limit exactly when the
  // difference from the start of its passing range falls in the last quarter.
  assign age = now_d - entry.stamp;
  assign past_min = min_start_d - entry.stamp;
  assign past_timeout = timeout_start_d - entry.stamp;
  assign pass_min = (past_min[STAMP_W-1-:2] != LAST_QUARTER);
  assign pass_timeout = (past_timeout[STAMP_W-1-:2] != LAST_QUARTER);
  assign old = (2'(now_d[STAMP_W-1-:2] - entry.stamp[STAMP_W-1-:2]) >= 2'd2);

  // Decide
  assign idle = (entry.last == LAST_IDLE);
  assign same_port = (entry.last == last_e'({1'b0, port_d}));
  assign pass = !entry_valid || idle || (same_port && pass_min) || pass_timeout;

  // Reject on an uncorrectable entry, so a stuck entry can never let a babbling source through
  assign accept = pass && !double;

  // Build the table content after this lookup
  always_comb begin
    result.lookup  = lookup_d;
    result.channel = channel_d;
    if (double) begin
      // A sweep restarts the age from the unit before its slot. Every broadcast judged after
      // the sweep slot arrived in that unit or later, so no age goes negative.
      result.valid       = 1'b1;
      result.entry.last  = LAST_UNKNOWN;
      result.entry.stamp = sweep_d ? unit_before_d : now_d;
      result.write       = 1'b1;
    end else if (sweep_d) begin
      result.valid = entry_valid;
      result.entry = entry;
      if (old) result.entry.last = LAST_IDLE;
      result.write = lookup_d && entry_valid && ((old && !idle) || single);
    end else if (accept) begin
      result.valid       = 1'b1;
      result.entry.last  = last_e'({1'b0, port_d});
      result.entry.stamp = now_d;
      result.write       = lookup_d;
    end else begin
      result.valid = entry_valid;
      result.entry = entry;
      result.write = single;
    end
  end

  // Shift the history, clearing only its lookup and write flags in reset
  always_ff @(posedge i_clk) begin
    history_r <= {history_r[HISTORY-2:0], result};
    if (!i_rst_n) begin
      for (int index = 0; index < HISTORY; index++) begin
        history_r[index].lookup <= 1'b0;
        history_r[index].write  <= 1'b0;
      end
    end
  end

  assign o_done       = lookup_d && !sweep_d;
  assign o_done_port  = port_d;
  assign o_accept     = accept;
  assign o_tag        = tag_d;
  assign o_ecc_single = single;
  assign o_ecc_double = double;
  assign o_ecc_channel = channel_d;

`ifndef SYNTHESIS
  initial begin
    assert (TIME_UNIT >= 8)
    else $error("gsl_bc_filter: TIME_UNIT must be at least 8");
    assert (CHANNELS >= 2)
    else $error("gsl_bc_filter: CHANNELS must be at least 2");
    assert (QUARTER >= CHANNELS)
    else $error("gsl_bc_filter: STAMP_W too narrow for one sweep per quarter");
    assert (ENTRY_W <= WORD_W)
    else $error("gsl_bc_filter: STAMP_W too wide for one code word");
  end

  // A limit above a quarter of the stamp range could meet an idle channel
  a_limits_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(i_min_interval) <= QUARTER) && (32'(i_timeout) <= QUARTER));

  // A broadcast waits less than one time unit for its slot
  a_stamp_recent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_stamp == now_r) || (i_stamp == now_r - 1'b1));

  a_no_request_in_sweep_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stepped_r |-> !i_valid);

  // An entry that is not idle is never within a quarter of wrapping
  a_stamp_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lookup_d && entry_valid && !double && !idle |-> (32'(age) < 3 * QUARTER));

  // A read skipped for a write of the same entry always finds that write in the history
  a_skipped_read_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_a && !read_a |-> ##3 forwarded);

  a_match_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lookup_d |-> (match_d == {history_r[3].lookup && (history_r[3].channel == channel_d),
                              history_r[2].lookup && (history_r[2].channel == channel_d),
                              history_r[1].lookup && (history_r[1].channel == channel_d),
                              history_r[0].lookup && (history_r[0].channel == channel_d)}));

  a_decoded_when_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decoded_valid |-> lookup_c);

  a_first_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lookup_d && !sweep_d && !entry_valid |-> accept);

  a_uncorrectable_rejected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    double |-> !accept && result.write && result.valid && (result.entry.last == LAST_UNKNOWN));

  a_no_count_without_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (single || double) |-> lookup_d && valid_d && !forwarded);
`endif

endmodule
