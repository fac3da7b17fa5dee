// Multi-lane receiver

module gsl_ml_rx
  import gsl_pkg::*;
#(
    parameter int unsigned STUCK_LEVEL    = 13,
    parameter int unsigned SILENCE_CYCLES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lanes
    input gsl_word_t [NUM_LANES-1:0]                i_lane_word,
    input logic      [NUM_LANES-1:0]                i_lane_valid,
    input logic      [NUM_LANES-1:0]                i_lane_error,
    input logic      [NUM_LANES-1:0]                i_lane_align,
    input logic      [NUM_LANES-1:0]                i_lane_active,
    input logic      [NUM_LANES-1:0]                i_lane_healthy,
    input logic      [NUM_LANES-1:0]                i_lane_left_map,
    input logic      [NUM_LANES-1:0][NUM_LANES-1:0] i_lane_align_map,

    // Merged stream
    output gsl_word_t o_word,
    output logic      o_valid,
    output logic      o_error,

    // Status
    output logic [NUM_LANES-1:0] o_rx_map,
    output logic [NUM_LANES-1:0] o_partner_health,
    output logic [NUM_LANES-1:0] o_lane_locked,
    output logic [NUM_LANES-1:0] o_lane_rx_wake,
    output logic                 o_partner_known,
    output logic                 o_partner_report,
    output logic                 o_rx_up
);

  localparam int unsigned COUNT_W = $clog2(DESKEW_DEPTH) + 1;
  localparam int unsigned SILENCE_W = $clog2(SILENCE_CYCLES + 1);
  localparam int unsigned FIELD_W = 3 * NUM_LANES;

  typedef logic [NUM_LANES-1:0] lane_mask_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [LANE_W-1:0] lane_index_t;

  typedef struct packed {
    logic      error;
    logic      align;
    gsl_word_t word;
  } entry_t;

  // Announced fields, everything of an ALIGN word but the row
  typedef struct packed {
    lane_mask_t intent;
    lane_mask_t health;
    lane_mask_t map;
  } announce_t;

  // Lane state
  lane_mask_t                 known_r;
  lane_mask_t                 locked_r;
  row_t       [NUM_LANES-1:0] wr_tag_r;
  row_t       [NUM_LANES-1:0] head_tag_r;
  logic       [SILENCE_W-1:0] silence_r  [NUM_LANES];
  entry_t     [NUM_LANES-1:0] head;
  logic       [  COUNT_W-1:0] count      [NUM_LANES];
  lane_mask_t                 empty;
  lane_mask_t                 full;

  // Reader state
  row_t                       rd_row_r;
  lane_mask_t                 pending_r;
  lane_mask_t                 rx_map_r;

  // Reader decisions
  lane_mask_t                 joining;
  lane_mask_t                 behind;
  lane_mask_t                 waiting;
  lane_mask_t                 deep;
  lane_mask_t                 stuck;
  lane_mask_t                 pop;
  lane_mask_t                 present;
  lane_mask_t                 lock_first;
  logic                       any_locked;
  logic                       read_ok;
  row_t                       first_row;

  // Write side
  lane_mask_t                 in_valid;
  lane_mask_t                 resync;
  lane_mask_t                 drop;
  lane_mask_t                 flush;
  lane_mask_t                 write;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    row_t   in_row;
    logic   silent;
    logic   overflow;
    logic   late_align;
    logic   error_last_r;
    entry_t in_entry;

    assign in_row = i_lane_word[lane].d[8+:ROW_W];
    assign in_valid[lane] = i_lane_valid[lane] && i_lane_active[lane];

    // Drop a lane after SILENCE_CYCLES without a word. A lane slept after an ALIGN row passes its
    // last word one row after that row and must stay locked until the late lane's copy of the row
    // merges, or the receive direction goes down. At 32 cycles of skew the margin is 4 cycles.
    assign silent = (silence_r[lane] == SILENCE_W'(SILENCE_CYCLES));

    // Drop an ALIGN word one row late behind an error word. A damaged SKIP took its place in the
    // ALIGN row, so the lane is still in step.
    assign late_align = in_valid[lane] && i_lane_align[lane] && known_r[lane] && error_last_r &&
                        (in_row == row_t'(wr_tag_r[lane] - 1'b1));

    // Resynchronize on an ALIGN whose row does not follow the last word
    assign resync[lane] = in_valid[lane] && i_lane_align[lane] && !late_align &&
                          (!known_r[lane] || (in_row != wr_tag_r[lane]));
    assign overflow = in_valid[lane] && known_r[lane] && !resync[lane] && full[lane] && !pop[lane];
    assign drop[lane] = !i_lane_active[lane] || silent || overflow || stuck[lane];
    assign flush[lane] = drop[lane] || resync[lane];
    assign write[lane] = in_valid[lane] && !drop[lane] && !late_align &&
                         (resync[lane] || known_r[lane]);

    assign in_entry.error = i_lane_error[lane];
    assign in_entry.align = i_lane_align[lane];
    assign in_entry.word = i_lane_word[lane];

    gsl_ml_deskew #(
        .DEPTH(DESKEW_DEPTH),
        .WIDTH($bits(entry_t))
    ) u_deskew (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(flush[lane]),
        .i_write(write[lane]),
        .i_data (in_entry),
        .i_read (pop[lane]),
        .o_data (head[lane]),
        .o_count(count[lane]),
        .o_empty(empty[lane]),
        .o_full (full[lane])
    );

    // Track row tags of the next write and of the oldest entry
    always_ff @(posedge i_clk) begin
      if (resync[lane]) begin
        wr_tag_r[lane]   <= in_row + 1'b1;
        head_tag_r[lane] <= in_row;
      end else begin
        if (write[lane]) wr_tag_r[lane] <= wr_tag_r[lane] + 1'b1;
        if (pop[lane]) head_tag_r[lane] <= head_tag_r[lane] + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        known_r[lane]   <= 1'b0;
        locked_r[lane]  <= 1'b0;
        silence_r[lane] <= '0;
        error_last_r    <= 1'b0;
      end else begin
        if (flush[lane] && !write[lane]) error_last_r <= 1'b0;
        else if (write[lane]) error_last_r <= i_lane_error[lane];

        if (drop[lane]) known_r[lane] <= 1'b0;
        else if (resync[lane]) known_r[lane] <= 1'b1;

        if (drop[lane] || resync[lane]) locked_r[lane] <= 1'b0;
        else if (lock_first[lane] || (joining[lane] && read_ok)) locked_r[lane] <= 1'b1;

        if (!known_r[lane] || in_valid[lane]) silence_r[lane] <= '0;
        else if (!silent) silence_r[lane] <= silence_r[lane] + 1'b1;
      end
    end
  end

  // Decide which lanes join, wait or discard their oldest words
  always_comb begin
    row_t diff;
    logic ready;
    logic stall;
    logic load_ok;
    logic found;
    any_locked = (locked_r != '0);
    ready      = 1'b1;
    joining    = '0;
    behind     = '0;
    waiting    = '0;
    deep       = '0;
    lock_first = '0;
    first_row  = '0;
    found      = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      diff = head_tag_r[lane] - rd_row_r;
      if (known_r[lane] && !locked_r[lane] && any_locked) begin
        joining[lane] = !empty[lane] && (diff == '0);
        behind[lane]  = diff[ROW_W-1];
        waiting[lane] = diff[ROW_W-1] || ((diff == '0) && empty[lane]);
      end
      if (locked_r[lane] && (count[lane] >= COUNT_W'(STUCK_LEVEL))) deep[lane] = 1'b1;
      if (locked_r[lane] && empty[lane]) ready = 1'b0;
      if (!any_locked && !found && known_r[lane] && !empty[lane]) begin
        found            = 1'b1;
        lock_first[lane] = 1'b1;
        first_row        = head_tag_r[lane];
      end
    end

    // A late lane holds the reader until its row arrives or a locked lane runs deep
    stall   = (waiting != '0) && (deep == '0);
    load_ok = ((pending_r & (pending_r - 1'b1)) == '0);
    read_ok = any_locked && ready && !stall && load_ok;
    stuck   = (deep != '0) ? (locked_r & empty) : '0;
    present = read_ok ? (locked_r | joining) : '0;
    pop     = present | (behind & ~empty);
  end

  // Read a row and find ALIGN words that agree
  lane_mask_t align_lanes;
  announce_t  field_or;
  announce_t  field_and;
  logic       agree;
  logic       align_row;
  lane_mask_t missing;
  lane_mask_t emit;

  always_comb begin
    announce_t field;
    align_lanes = '0;
    field_or    = '0;
    field_and   = '1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      field = announce_t'(head[lane].word.d[8+ROW_W+:FIELD_W]);
      if (present[lane] && head[lane].align) begin
        align_lanes[lane] = 1'b1;
        field_or          = field_or | field;
        field_and         = field_and & field;
      end
    end
    agree     = (align_lanes != '0) && (field_or == field_and);
    align_row = ((align_lanes & rx_map_r) != '0);
    missing   = align_row ? '0 : (rx_map_r & ~present);
    emit      = (rx_map_r & present & ~align_lanes) | missing;
  end

  // Merge the row one word per cycle in lane order
  gsl_word_t   [NUM_LANES-1:0] row_word_r;
  lane_mask_t                  row_error_r;
  lane_mask_t                  lowest;
  lane_index_t                 lowest_lane;

  always_comb begin
    lowest      = pending_r & (~pending_r + 1'b1);
    lowest_lane = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (pending_r[lane]) lowest_lane = lane_index_t'(lane);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_ok) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        row_word_r[lane]  <= head[lane].word;
        row_error_r[lane] <= head[lane].error || missing[lane];
      end
    end
    o_word  <= row_word_r[lowest_lane];
    o_error <= row_error_r[lowest_lane];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_row_r  <= '0;
      pending_r <= '0;
      o_valid   <= 1'b0;
    end else begin
      o_valid <= (pending_r != '0);
      if (read_ok) begin
        rd_row_r  <= rd_row_r + 1'b1;
        pending_r <= emit;
      end else begin
        pending_r <= pending_r & ~lowest;
        if (lock_first != '0) rd_row_r <= first_row;
      end
    end
  end

  // Partner announcements
  lane_mask_t partner_health_r;
  logic       partner_valid_r;
  logic       partner_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partner_valid_r  <= 1'b0;
      partner_health_r <= '0;
      rx_map_r         <= '0;
    end else if (i_lane_active == '0) begin
      partner_valid_r <= 1'b0;
      rx_map_r        <= '0;
    end else if (read_ok && agree) begin
      partner_valid_r  <= 1'b1;
      partner_health_r <= field_or.health;
      rx_map_r         <= field_or.map;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) partner_new_r <= 1'b0;
    else partner_new_r <= (i_lane_active != '0) && read_ok && agree;
  end

  // Status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rx_map         <= '0;
      o_partner_health <= '0;
      o_lane_locked    <= '0;
      o_rx_up          <= 1'b0;
      o_partner_known  <= 1'b0;
      o_partner_report <= 1'b0;
    end else begin
      o_rx_map         <= rx_map_r;
      o_partner_health <= partner_valid_r ? partner_health_r : i_lane_active;
      o_lane_locked    <= locked_r & i_lane_healthy;
      o_rx_up          <= ((rx_map_r & locked_r) != '0);
      o_partner_known  <= partner_valid_r;
      o_partner_report <= partner_new_r;
    end
  end

  // Wake receivers named in an intent before deskew, or all of them while no mapped lane is healthy
  lane_mask_t intent_seen;
  lane_mask_t checked_map;
  logic       up_seen_r;
  logic       stranded_r;

  always_comb begin
    intent_seen = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (in_valid[lane] && i_lane_align[lane]) begin
        intent_seen = intent_seen | gsl_align_field(i_lane_word[lane]).intent;
      end
    end
  end

  // A lane that slept after its own ALIGN word left it out of the map has seen a newer map than
  // the deskew, which waits for that row on the late lane. Check the lane's map in its place.
  always_comb begin
    checked_map = o_rx_map & ~i_lane_left_map;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (o_rx_map[lane] && i_lane_left_map[lane]) begin
        checked_map = checked_map | i_lane_align_map[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_seen_r  <= 1'b0;
      stranded_r <= 1'b0;
    end else begin
      if (i_lane_active == '0) up_seen_r <= 1'b0;
      else if (o_rx_up) up_seen_r <= 1'b1;
      stranded_r <= up_seen_r && ((checked_map & o_lane_locked) == '0);
    end
  end

  // Register the wake so no path runs from the lane words through this unit into the lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_lane_rx_wake <= '0;
    else o_lane_rx_wake <= intent_seen | {NUM_LANES{stranded_r}};
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_check
    // Tags follow the FIFO contents
    a_tags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      known_r[lane] |-> row_t'(head_tag_r[lane] + row_t'(count[lane])) == wr_tag_r[lane]);
    // Locked lanes present the row being read
    a_locked_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_ok && locked_r[lane] |-> head_tag_r[lane] == rd_row_r);
    // Only known lanes lock
    a_locked_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_r[lane] |-> known_r[lane]);
  end
  // One word per cycle and the row finished before the next is read
  a_merge_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_ok |-> $countones(pending_r) <= 1);
  // A locked lane always has a known row
  a_rx_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_up |-> o_rx_map != '0);
`endif

endmodule
