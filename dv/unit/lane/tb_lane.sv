// Lane unit testbench

module tb_lane;
  import gsl_pkg::*;

  localparam int unsigned MAX_DELAY = 15;
  localparam int unsigned WAKE_CYCLES = 12;
  localparam int unsigned MAX_WAKE_CYCLES = 200;
  localparam int unsigned QUIET_CYCLES = 64;
  localparam int unsigned INIT_TIMEOUT = 3000;
  localparam longint unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned NUM_UNITS = 3;
  localparam int unsigned UNIT_A = 0;
  localparam int unsigned UNIT_B = 1;
  localparam int unsigned UNIT_C = 2;
  localparam int unsigned LANE_AB = 2;
  localparam int unsigned LANE_C = 3;
  localparam int unsigned RESET_WATCH = 16;
  localparam int unsigned RESET_HOLDS[2] = '{1, 6};
  localparam int unsigned ROW_HISTORY = 8;
  localparam int unsigned ROW_INDEX_W = $clog2(ROW_HISTORY);
  localparam longint unsigned ROW_CYCLES = longint'(BYTES_PER_WORD);
  localparam int unsigned FLAG_ROWS = 8;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  logic            random_wake = 1'b0;
  logic            words_lost = 1'b0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog expired at cycle %0d", cycle);
  end

  typedef logic [NUM_LANES-1:0] lane_map_t;

  // Unit signals, A talks to B, or to C when the lanes are crossed
  logic      [NUM_UNITS-1:0]               enable;
  logic      [          7:0]               threshold;
  logic      [          7:0]               leak;
  logic      [NUM_UNITS-1:0][SYMBOL_W-1:0] tx_symbol;
  logic      [NUM_UNITS-1:0]               tx_k;
  logic      [NUM_UNITS-1:0][SYMBOL_W-1:0] rx_symbol;
  logic      [NUM_UNITS-1:0]               rx_k;
  logic      [NUM_UNITS-1:0]               rx_code_error;
  logic      [NUM_UNITS-1:0]               rx_valid;
  logic      [NUM_UNITS-1:0]               tx_req;
  logic      [NUM_UNITS-1:0]               tx_ack;
  logic      [NUM_UNITS-1:0]               rx_req;
  logic      [NUM_UNITS-1:0]               rx_ack;
  logic      [NUM_UNITS-1:0]               signal_detect;
  logic      [NUM_UNITS-1:0]               tx_sleep;
  logic      [NUM_UNITS-1:0]               rx_wake;
  logic      [NUM_UNITS-1:0]               rx_mapped;
  logic      [NUM_UNITS-1:0]               tx_awake;
  logic      [NUM_UNITS-1:0]               tx_asleep;
  logic      [NUM_UNITS-1:0]               rx_asleep;
  logic      [NUM_UNITS-1:0]               left_map;
  lane_map_t [NUM_UNITS-1:0]               align_map;
  logic      [NUM_UNITS-1:0]               unhealthy;
  logic      [NUM_UNITS-1:0]               strobe;
  logic      [NUM_UNITS-1:0]               skip_row;
  gsl_word_t [NUM_UNITS-1:0]               tx_word;
  logic      [NUM_UNITS-1:0]               tx_word_valid;
  logic      [NUM_UNITS-1:0]               row_sent;
  logic      [NUM_UNITS-1:0]               word_gap;
  gsl_word_t [NUM_UNITS-1:0]               rx_word;
  logic      [NUM_UNITS-1:0]               rx_word_valid;
  logic      [NUM_UNITS-1:0]               rx_error;
  logic      [NUM_UNITS-1:0]               rx_align;
  logic      [NUM_UNITS-1:0]               active;
  logic      [NUM_UNITS-1:0]               healthy;
  logic      [NUM_UNITS-1:0][         2:0] state;
  logic      [NUM_UNITS-1:0]               nack_valid;
  logic      [NUM_UNITS-1:0][         7:0] nack_field;
  logic      [NUM_UNITS-1:0]               code_error;
  logic      [NUM_UNITS-1:0]               align_error;
  logic      [NUM_UNITS-1:0]               crc_error;
  logic      [          1:0]               strobe_phase  [NUM_UNITS];
  logic      [NUM_UNITS-1:0]               skip_pending;

  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit
    gsl_lane #(
        .LANE_INDEX((unit == UNIT_C) ? LANE_C : LANE_AB)
    ) u_lane (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_enable            (enable[unit]),
        .i_error_threshold   (threshold),
        .i_error_leak        (leak),
        .o_phy_tx_symbol     (tx_symbol[unit]),
        .o_phy_tx_k          (tx_k[unit]),
        .i_phy_rx_symbol     (rx_symbol[unit]),
        .i_phy_rx_k          (rx_k[unit]),
        .i_phy_rx_code_error (rx_code_error[unit]),
        .i_phy_rx_valid      (rx_valid[unit]),
        .o_phy_tx_standby_req(tx_req[unit]),
        .i_phy_tx_standby_ack(tx_ack[unit]),
        .o_phy_rx_standby_req(rx_req[unit]),
        .i_phy_rx_standby_ack(rx_ack[unit]),
        .i_phy_signal_detect (signal_detect[unit]),
        .i_tx_sleep          (tx_sleep[unit]),
        .i_rx_wake           (rx_wake[unit]),
        .i_rx_mapped         (rx_mapped[unit]),
        .i_rx_health         (healthy[unit]),
        .i_row_strobe        (strobe[unit]),
        .i_skip_row          (skip_row[unit]),
        .i_tx_word           (tx_word[unit]),
        .i_tx_word_valid     (tx_word_valid[unit]),
        .o_tx_row_sent       (row_sent[unit]),
        .o_rx_word           (rx_word[unit]),
        .o_rx_valid          (rx_word_valid[unit]),
        .o_rx_error          (rx_error[unit]),
        .o_rx_align          (rx_align[unit]),
        .o_active            (active[unit]),
        .o_rx_healthy        (healthy[unit]),
        .o_state             (state[unit]),
        .o_tx_awake          (tx_awake[unit]),
        .o_partner_active    (),
        .o_tx_asleep         (tx_asleep[unit]),
        .o_rx_asleep         (rx_asleep[unit]),
        .o_rx_left_map       (left_map[unit]),
        .o_rx_align_map      (align_map[unit]),
        .o_nack_valid        (nack_valid[unit]),
        .o_nack_field        (nack_field[unit]),
        .o_code_error        (code_error[unit]),
        .o_align_error       (align_error[unit]),
        .o_word_crc_error    (crc_error[unit]),
        .o_unhealthy         (unhealthy[unit])
    );

    // PHY standby model, waking takes a while, drawn afresh for every wake when random_wake is set
    int unsigned tx_wake_count;
    int unsigned rx_wake_count;
    int unsigned tx_wake_cycles;
    int unsigned rx_wake_cycles;

    always @(posedge clk) begin
      if (tx_req[unit]) begin
        tx_ack[unit]   <= 1'b1;
        tx_wake_count  <= 0;
        tx_wake_cycles <= random_wake ? $urandom_range(MAX_WAKE_CYCLES, 1) : WAKE_CYCLES;
      end else if (tx_wake_count < tx_wake_cycles) begin
        tx_wake_count <= tx_wake_count + 1;
      end else begin
        tx_ack[unit] <= 1'b0;
      end
      if (rx_req[unit]) begin
        rx_ack[unit]   <= 1'b1;
        rx_wake_count  <= 0;
        rx_wake_cycles <= random_wake ? $urandom_range(MAX_WAKE_CYCLES, 1) : WAKE_CYCLES;
      end else if (rx_wake_count < rx_wake_cycles) begin
        rx_wake_count <= rx_wake_count + 1;
      end else begin
        rx_ack[unit] <= 1'b0;
      end
    end

    // Row strobes with a per-unit phase, and a SKIP row on request
    always_comb strobe[unit] = ((cycle % 4) == longint'(strobe_phase[unit]));
    always_comb skip_row[unit] = strobe[unit] && skip_pending[unit];
  end

  // Symbol channels, each delayed by its own number of cycles
  int unsigned delay_fwd;
  int unsigned delay_back;
  logic        crossed;
  logic        cut_back;
  logic        valid_gap;
  logic        inject_error;
  typedef struct packed {
    logic                awake;
    logic                k;
    logic [SYMBOL_W-1:0] symbol;
  } wire_t;
  wire_t fwd_line  [MAX_DELAY+1];
  wire_t back_line [MAX_DELAY+1];
  wire_t cross_line[MAX_DELAY+1];
  wire_t fwd_out;
  wire_t back_out;

  always_comb begin
    fwd_line[0]   = '{awake: !tx_ack[UNIT_A], k: tx_k[UNIT_A], symbol: tx_symbol[UNIT_A]};
    back_line[0]  = '{awake: !tx_ack[UNIT_B], k: tx_k[UNIT_B], symbol: tx_symbol[UNIT_B]};
    cross_line[0] = '{awake: !tx_ack[UNIT_C], k: tx_k[UNIT_C], symbol: tx_symbol[UNIT_C]};
    fwd_out       = fwd_line[delay_fwd];
    back_out      = crossed ? cross_line[delay_back] : back_line[delay_back];
  end

  always @(posedge clk) begin
    for (int i = MAX_DELAY; i > 0; i--) begin
      fwd_line[i]   <= fwd_line[i-1];
      back_line[i]  <= back_line[i-1];
      cross_line[i] <= cross_line[i-1];
    end
  end

  always_comb begin
    for (int unit = UNIT_B; unit <= UNIT_C; unit++) begin
      rx_symbol[unit]     = fwd_out.symbol;
      rx_k[unit]          = fwd_out.k;
      signal_detect[unit] = fwd_out.awake;
      rx_valid[unit]      = fwd_out.awake && !rx_ack[unit];
      rx_code_error[unit] = 1'b0;
    end
    rx_symbol[UNIT_A]     = back_out.symbol;
    rx_k[UNIT_A]          = back_out.k;
    signal_detect[UNIT_A] = back_out.awake && !cut_back;
    rx_valid[UNIT_A]      = back_out.awake && !cut_back && !valid_gap && !rx_ack[UNIT_A];
    rx_code_error[UNIT_A] = inject_error;
  end

  // Word sources, a counted data stream unless a special word is queued
  logic            [31:0] next_data           [NUM_UNITS];
  gsl_word_t              special_word        [NUM_UNITS];
  logic                   special_pending     [NUM_UNITS];
  int unsigned            special_repeat      [NUM_UNITS];
  longint unsigned        special_strobe_cycle[NUM_UNITS];

  always_comb begin
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      tx_word_valid[unit] = !word_gap[unit];
      tx_word[unit] = special_pending[unit] ? special_word[unit] : '{
          k: 4'b0000,
          d: next_data[unit]
      };
    end
  end

  always @(posedge clk) begin
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (skip_row[unit]) begin
        skip_pending[unit] <= 1'b0;
      end else if (strobe[unit] && active[unit] && tx_word_valid[unit]) begin
        if (special_pending[unit]) begin
          special_pending[unit]      <= (special_repeat[unit] > 1);
          special_repeat[unit]       <= special_repeat[unit] - 1;
          special_strobe_cycle[unit] <= cycle;
        end else begin
          next_data[unit] <= next_data[unit] + 1;
        end
      end
    end
  end

  // Disturbances end the quiet time after which the streams must be exact
  int unsigned quiet;

  always @(posedge clk) begin
    if (!rst_n || !active[UNIT_A] || !active[UNIT_B] || !healthy[UNIT_A] || !healthy[UNIT_B] ||
        inject_error || cut_back || valid_gap || crossed || words_lost)
      quiet <= 0;
    else if (quiet < QUIET_CYCLES) quiet <= quiet + 1;
  end

  // Check the received data streams on A and B
  logic            [31:0] expect_data  [NUM_UNITS];
  logic                   synced       [NUM_UNITS];
  longint unsigned        words_checked[NUM_UNITS];
  longint unsigned        resyncs      [NUM_UNITS];

  always @(posedge clk) begin
    for (int unit = UNIT_A; unit <= UNIT_B; unit++) begin
      if (!rst_n) begin
        synced[unit] <= 1'b0;
      end else if (rx_word_valid[unit] && rx_word[unit].k == 4'b0000) begin
        if (synced[unit] && quiet == QUIET_CYCLES) begin
          if (rx_word[unit].d != expect_data[unit] || rx_error[unit])
            $fatal(
                1,
                "FAIL: unit %0d received %h, expected %h at cycle %0d",
                unit,
                rx_word[unit].d,
                expect_data[unit],
                cycle
            );
          words_checked[unit] <= words_checked[unit] + 1;
        end else if (rx_word[unit].d != expect_data[unit]) begin
          resyncs[unit] <= resyncs[unit] + 1;
        end
        expect_data[unit] <= rx_word[unit].d + 1;
        synced[unit]      <= 1'b1;
      end
    end
  end

  // Event counters
  int unsigned           code_errors          [NUM_UNITS];
  int unsigned           align_errors         [NUM_UNITS];
  int unsigned           crc_errors           [NUM_UNITS];
  int unsigned           nacks                [NUM_UNITS];
  int unsigned           aligns               [NUM_UNITS];
  int unsigned           restarts             [NUM_UNITS];
  int unsigned           max_bucket;
  int unsigned           standby_words;
  int unsigned           standby_words_a;
  int unsigned           deactivations;
  int unsigned           asleep_words;
  int unsigned           realigned;
  int unsigned           nack_latency;
  logic            [7:0] nack_seen_field;
  int unsigned           unhealthy_events     [NUM_UNITS];
  int unsigned           skips_passed;
  int unsigned           skips_flagged;
  longint unsigned       standby_loaded_cycle;
  int unsigned           early_requests;

  always @(posedge clk) begin
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (code_error[unit]) code_errors[unit] <= code_errors[unit] + 1;
      if (align_error[unit]) align_errors[unit] <= align_errors[unit] + 1;
      if (crc_error[unit]) crc_errors[unit] <= crc_errors[unit] + 1;
      if (nack_valid[unit]) nacks[unit] <= nacks[unit] + 1;
      if (rx_word_valid[unit] && rx_align[unit]) aligns[unit] <= aligns[unit] + 1;
      if (g_unit[0].u_lane.realign_r && unit == UNIT_A) restarts[unit] <= restarts[unit] + 1;
    end
    if (int'(g_unit[0].u_lane.bucket_r) > max_bucket) max_bucket <= int'(g_unit[0].u_lane.bucket_r);
    if (g_unit[1].u_lane.rx_standby_word) standby_words <= standby_words + 1;
    if (g_unit[0].u_lane.rx_standby_word) standby_words_a <= standby_words_a + 1;
    if ($fell(active[UNIT_A])) deactivations <= deactivations + 1;
    if (rx_word_valid[UNIT_A] && rx_req[UNIT_A]) asleep_words <= asleep_words + 1;
    if ($fell(g_unit[0].u_lane.aligned)) realigned <= realigned + 1;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (unhealthy[unit]) unhealthy_events[unit] <= unhealthy_events[unit] + 1;
    end
    if (rx_word_valid[UNIT_A] && gsl_ctrl_type(
            rx_word[UNIT_A]
        ) == CW_SKIP && rx_word[UNIT_A].d[7:0] == COMMA_CTRL && rx_word[UNIT_A].k == 4'b0001) begin
      if (rx_error[UNIT_A]) skips_flagged <= skips_flagged + 1;
      else skips_passed <= skips_passed + 1;
    end

    // The transmit standby request rises only after the STANDBY word has left
    if ($rose(g_unit[0].u_lane.u_tx.standby_loaded_r)) standby_loaded_cycle <= cycle;
    if (rst_n && active[UNIT_A] && $rose(tx_req[UNIT_A]) && cycle < standby_loaded_cycle + 4)
      early_requests <= early_requests + 1;

    if (nack_valid[UNIT_A]) begin
      // Last NACK symbol left B four cycles after its strobe and took delay_back to reach A
      nack_latency    <= int'(cycle - special_strobe_cycle[UNIT_B]) - 4 - int'(delay_back);
      nack_seen_field <= nack_field[UNIT_A];
    end
  end

  // Words leaving A, checked per row against the ALIGN word it is given while the cut check runs,
  // until A restarts after DISABLED
  logic                                  cut_check;
  gsl_word_t                             cut_expect;
  logic        [BYTES_PER_WORD-1:0][8:0] cut_symbols;
  int unsigned                           cut_words;
  int unsigned                           whole_words;
  int unsigned                           disabled_symbols;
  logic                                  saw_disabled;

  always @(posedge clk) begin
    gsl_word_t group;
    cut_symbols = {cut_symbols[BYTES_PER_WORD-2:0], {tx_k[UNIT_A], tx_symbol[UNIT_A]}};
    if (cut_check && strobe[UNIT_A] && !(saw_disabled && state[UNIT_A] != 3'(LS_DISABLED))) begin
      for (int b = 0; b < BYTES_PER_WORD; b++) begin
        group.k[b]       = cut_symbols[BYTES_PER_WORD-1-b][8];
        group.d[8*b+:8] = cut_symbols[BYTES_PER_WORD-1-b][7:0];
      end
      if (group == cut_expect) whole_words <= whole_words + 1;
      else if (group != '0) cut_words <= cut_words + 1;
    end
    if (cut_check && state[UNIT_A] == 3'(LS_DISABLED) && (tx_symbol[UNIT_A] != '0 || tx_k[UNIT_A]))
      disabled_symbols <= disabled_symbols + 1;
    if (cut_check && state[UNIT_A] == 3'(LS_DISABLED)) saw_disabled <= 1'b1;
  end

  // Row sent flags of every unit checked against its PHY symbols. A row's word counts as the given
  // one when every symbol it sent before a reset matches that word.
  localparam gsl_word_t STANDBY_WORD = gsl_ctrl_word(CW_STANDBY, '0);

  typedef enum logic [2:0] {
    ROW_GIVEN,
    ROW_SKIP,
    ROW_STANDBY,
    ROW_OWN,
    ROW_EMPTY,
    ROW_OTHER
  } row_kind_e;

  typedef struct packed {
    logic [63:0] strobe_cycle;
    logic        in_reset;
    logic        active;
    logic        valid;
    logic        skip;
    logic        flag;
    logic        cut;
    row_kind_e   kind;
  } row_result_t;

  typedef logic [BYTES_PER_WORD-1:0][8:0] row_symbols_t;

  logic            [NUM_UNITS-1:0] row_open;
  logic            [NUM_UNITS-1:0] strobe_before;
  int unsigned                     row_age       [NUM_UNITS];
  int unsigned                     row_bytes     [NUM_UNITS];
  gsl_word_t                       row_given     [NUM_UNITS];
  row_symbols_t                    row_symbols   [NUM_UNITS];
  row_result_t                     row_now       [NUM_UNITS];
  row_result_t                     row_last      [NUM_UNITS];
  row_result_t                     row_history   [NUM_UNITS] [ROW_HISTORY];
  longint unsigned                 rows_done     [NUM_UNITS];
  int unsigned                     rows_sent     [NUM_UNITS];
  int unsigned                     rows_cut      [NUM_UNITS];
  int unsigned                     rows_held     [NUM_UNITS];
  int unsigned                     rows_skip     [NUM_UNITS];
  int unsigned                     rows_standby  [NUM_UNITS];
  int unsigned                     rows_own      [NUM_UNITS];
  int unsigned                     rows_empty    [NUM_UNITS];
  int unsigned                     rows_other    [NUM_UNITS];
  int unsigned                     rows_reset    [NUM_UNITS];
  int unsigned                     rows_unclear  [NUM_UNITS];
  longint unsigned                 rows_total    [NUM_UNITS];

  function automatic logic [8:0] word_symbol(input gsl_word_t word, input int unsigned index);
    return {word.k[index], word.d[8*index+:8]};
  endfunction

  // Compare the first symbols of a row with a word
  function automatic logic starts_with(input row_symbols_t symbols, input int unsigned count,
                                       input gsl_word_t word);
    logic same;
    same = 1'b1;
    for (int unsigned b = 0; b < count; b++) begin
      if (symbols[b] != word_symbol(word, b)) same = 1'b0;
    end
    return same;
  endfunction

  function automatic logic own_word(input gsl_word_t word);
    return gsl_ctrl_ok(word) && (gsl_ctrl_type(word) inside {CW_IDLE, CW_LANE_STATE});
  endfunction

  function automatic row_kind_e row_kind(input row_symbols_t symbols, input int unsigned count,
                                         input gsl_word_t given);
    gsl_word_t sent;
    for (int unsigned b = 0; b < BYTES_PER_WORD; b++) begin
      sent.k[b]       = symbols[b][8];
      sent.d[8*b+:8] = symbols[b][7:0];
    end
    if (starts_with(symbols, count, given)) return ROW_GIVEN;
    if (starts_with(symbols, count, '0)) return ROW_EMPTY;
    if (starts_with(symbols, count, gsl_skip_word())) return ROW_SKIP;
    if (starts_with(symbols, count, STANDBY_WORD)) return ROW_STANDBY;
    if (count == BYTES_PER_WORD && own_word(sent)) return ROW_OWN;
    return ROW_OTHER;
  endfunction

  // A given word that the lane could also send of its own accord tells nothing when unflagged
  function automatic logic unclear_word(input gsl_word_t given, input int unsigned count);
    row_symbols_t symbols;
    logic         empty;
    logic         lane_word;
    for (int unsigned b = 0; b < BYTES_PER_WORD; b++) symbols[b] = word_symbol(given, b);
    empty     = starts_with(symbols, count, '0);
    lane_word = starts_with(symbols, count, gsl_skip_word());
    lane_word = lane_word || starts_with(symbols, count, STANDBY_WORD);
    return empty || lane_word || own_word(given);
  endfunction

  // Judge a finished row
  task automatic finish_row(input int unsigned unit);
    row_result_t row;
    row = row_now[unit];
    if (row.in_reset) begin
      if (row.flag)
        $fatal(1, "FAIL: unit %0d flagged the row of cycle %0d in a reset", unit, row.strobe_cycle);
      rows_reset[unit]++;
    end else begin
      row.kind = row_kind(row_symbols[unit], row_bytes[unit], row_given[unit]);
      if (row.flag) begin
        if (row.kind != ROW_GIVEN || !row.valid || !row.active || row.skip)
          $fatal(
              1,
              "FAIL: unit %0d flagged the row of cycle %0d (valid %b, active %b, skip %b) and sent %h, given %h",
              unit,
              row.strobe_cycle,
              row.valid,
              row.active,
              row.skip,
              row_symbols[unit],
              row_given[unit]
          );
        if (row.cut) rows_cut[unit]++;
        else rows_sent[unit]++;
      end else if (row.kind == ROW_GIVEN) begin
        if (!unclear_word(row_given[unit], row_bytes[unit]))
          $fatal(
              1,
              "FAIL: unit %0d sent the word %h given at cycle %0d without the flag",
              unit,
              row_given[unit],
              row.strobe_cycle
          );
        rows_unclear[unit]++;
      end else begin
        if (row.valid && row.active && !row.skip) rows_held[unit]++;
        case (row.kind)
          ROW_SKIP:    rows_skip[unit]++;
          ROW_STANDBY: rows_standby[unit]++;
          ROW_OWN:     rows_own[unit]++;
          ROW_EMPTY:   rows_empty[unit]++;
          default:     rows_other[unit]++;
        endcase
      end
    end
    rows_total[unit]++;
    row_last[unit] = row;
    row_history[unit][ROW_INDEX_W'(rows_done[unit])] = row;
    rows_done[unit]++;
  endtask

  always @(posedge clk) begin
    for (int unsigned unit = 0; unit < NUM_UNITS; unit++) begin
      // Allow the flag only in the cycle after a strobe out of reset
      if (cycle != 0 && row_sent[unit] && !strobe_before[unit])
        $fatal(
            1,
            "FAIL: unit %0d raised the row sent flag at cycle %0d, not after a strobe out of reset",
            unit,
            cycle
        );
      strobe_before[unit] = rst_n && strobe[unit];

      // Take this cycle's symbol into the open row, then close it after byte 3 or at a strobe
      if (row_open[unit]) begin
        row_age[unit]++;
        if (row_age[unit] == 1) row_now[unit].flag = row_sent[unit];
        if (row_age[unit] <= BYTES_PER_WORD && !row_now[unit].cut) begin
          row_symbols[unit][row_age[unit]-1] = {tx_k[unit], tx_symbol[unit]};
          row_bytes[unit]                    = row_age[unit];
        end
        if (!rst_n && row_age[unit] < BYTES_PER_WORD) row_now[unit].cut = 1'b1;
        if (row_age[unit] == BYTES_PER_WORD || strobe[unit]) begin
          finish_row(unit);
          row_open[unit] = 1'b0;
        end
      end

      // Open a row at each strobe
      if (strobe[unit]) begin
        row_open[unit]    = 1'b1;
        row_age[unit]     = 0;
        row_bytes[unit]   = 0;
        row_symbols[unit] = '0;
        row_given[unit]   = tx_word[unit];
        row_now[unit]     = '{
            strobe_cycle: cycle,
            in_reset: !rst_n,
            active: active[unit],
            valid: tx_word_valid[unit],
            skip: skip_row[unit],
            flag: 1'b0,
            cut: 1'b0,
            kind: ROW_OTHER
        };
      end
    end
  end

  // Print symbols in the order they left, K symbols marked
  function automatic string symbols_text(input logic [2*BYTES_PER_WORD-1:0][8:0] symbols);
    string text = "";
    for (int i = 0; i < 2 * BYTES_PER_WORD; i++) begin
      text = {text, $sformatf(" %s%h", symbols[i][8] ? "K" : "", symbols[i][7:0])};
    end
    return text;
  endfunction

  // Clear counters
  task automatic clear_counts();
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      code_errors[unit]      = 0;
      align_errors[unit]     = 0;
      crc_errors[unit]       = 0;
      nacks[unit]            = 0;
      aligns[unit]           = 0;
      restarts[unit]         = 0;
      words_checked[unit]    = 0;
      resyncs[unit]          = 0;
      unhealthy_events[unit] = 0;
    end
    skips_passed    = 0;
    skips_flagged   = 0;
    max_bucket      = 0;
    standby_words   = 0;
    standby_words_a = 0;
    deactivations   = 0;
    asleep_words    = 0;
    realigned       = 0;
  endtask

  // Clear the row counts
  task automatic clear_rows();
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      rows_sent[unit]    = 0;
      rows_cut[unit]     = 0;
      rows_held[unit]    = 0;
      rows_skip[unit]    = 0;
      rows_standby[unit] = 0;
      rows_own[unit]     = 0;
      rows_empty[unit]   = 0;
      rows_other[unit]   = 0;
      rows_reset[unit]   = 0;
      rows_unclear[unit] = 0;
    end
  endtask

  // Wait for the next row of a unit to be judged
  task automatic wait_row(input int unsigned unit, output row_result_t row);
    longint unsigned seen;
    int unsigned     waited;
    seen   = rows_done[unit];
    waited = 0;
    while (rows_done[unit] == seen) begin
      @(negedge clk);
      waited++;
      if (waited > 2 * BYTES_PER_WORD) $fatal(1, "FAIL: no row of unit %0d judged", unit);
    end
    row = row_last[unit];
  endtask

  // Look up a recent row of a unit by its strobe cycle
  task automatic find_row(input int unsigned unit, input longint unsigned strobe_cycle,
                          output row_result_t row);
    logic found;
    found = 1'b0;
    for (int unsigned i = 0; i < ROW_HISTORY; i++) begin
      if (row_history[unit][i].strobe_cycle == strobe_cycle) begin
        row   = row_history[unit][i];
        found = 1'b1;
      end
    end
    if (!found) $fatal(1, "FAIL: no judged row of unit %0d at cycle %0d", unit, strobe_cycle);
  endtask

  function automatic string row_text(input row_result_t row);
    string kind;
    kind = row.in_reset ? "in a reset" : row.kind.name();
    return $sformatf(
        "row of cycle %0d: %s, flag %b, active %b", row.strobe_cycle, kind, row.flag, row.active
    );
  endfunction

  // Apply reset and set up a case
  task automatic start_case(input int unsigned fwd, input int unsigned back,
                            input logic [1:0] phase_a, input logic [1:0] phase_b);
    rst_n                = 1'b0;
    enable               = '0;
    delay_fwd            = fwd;
    delay_back           = back;
    strobe_phase[UNIT_A] = phase_a;
    strobe_phase[UNIT_B] = phase_b;
    strobe_phase[UNIT_C] = phase_b;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    clear_counts();
  endtask

  // Wait until A and its partner are active
  task automatic wait_active(input int unsigned partner, output int unsigned took);
    took = 0;
    while (!(active[UNIT_A] && active[partner])) begin
      @(negedge clk);
      took++;
      if (took > INIT_TIMEOUT) $fatal(1, "FAIL: lanes not active after %0d cycles", took);
    end
  endtask

  // Wait for a lane receiver to report itself healthy
  task automatic wait_healthy(input int unsigned unit, input int unsigned limit, input string what,
                              output int unsigned took);
    took = 0;
    while (!healthy[unit]) begin
      @(negedge clk);
      took++;
      if (took > limit) $fatal(1, "FAIL: %s", what);
    end
  endtask

  // Run traffic and require the data to be checked
  task automatic run_traffic(input int unsigned cycles);
    longint unsigned before_a;
    longint unsigned before_b;
    before_a = words_checked[UNIT_A];
    before_b = words_checked[UNIT_B];
    repeat (cycles) @(negedge clk);
    if (words_checked[UNIT_A] == before_a || words_checked[UNIT_B] == before_b)
      $fatal(1, "FAIL: no data words checked in %0d cycles", cycles);
  endtask

  // Send one word from B instead of its data
  task automatic send_from_b(input gsl_word_t word, input int unsigned times = 1);
    special_word[UNIT_B]    = word;
    special_repeat[UNIT_B]  = times;
    special_pending[UNIT_B] = 1'b1;
    while (special_pending[UNIT_B]) @(negedge clk);
    repeat (24) @(negedge clk);
  endtask

  // Far end sends STANDBY on B and goes quiet a given number of cycles after its last symbol.
  // Mode 0 drops signal and valid together, mode 1 drops valid at once and signal later, mode 2
  // corrupts the symbols in between.
  task automatic far_end_standby(input int unsigned gap, input int unsigned mode,
                                 output int unsigned request_latency);
    longint unsigned last_symbol;
    int unsigned     waited;
    clear_counts();
    special_word[UNIT_B]    = gsl_ctrl_word(CW_STANDBY, '0);
    special_repeat[UNIT_B]  = 1;
    special_pending[UNIT_B] = 1'b1;
    while (special_pending[UNIT_B]) @(negedge clk);
    last_symbol = special_strobe_cycle[UNIT_B] + 4 + longint'(delay_back);
    while (cycle <= last_symbol) @(negedge clk);

    // Quiet the far end
    request_latency = 0;
    for (int unsigned after = 1; after <= gap; after++) begin
      if (mode == 1) valid_gap = 1'b1;
      if (mode == 2) inject_error = (after < gap);
      if (after == gap) cut_back = 1'b1;
      if (rx_req[UNIT_A] && request_latency == 0) request_latency = int'(cycle - last_symbol);
      @(negedge clk);
    end
    inject_error = 1'b0;
    while (!rx_req[UNIT_A]) begin
      if (cycle > last_symbol + 64) $fatal(1, "FAIL: no receive standby request after STANDBY");
      @(negedge clk);
    end
    if (request_latency == 0) request_latency = int'(cycle - last_symbol);
    repeat (60) @(negedge clk);
    if (state[UNIT_A] != 3'(LS_ACTIVE) || deactivations != 0 || !rx_req[UNIT_A] ||
        !rx_ack[UNIT_A] || healthy[UNIT_A] || standby_words_a != 1)
      $fatal(
          1,
          "FAIL: gap %0d mode %0d, state %0d, %0d exits from ACTIVE, request %b, healthy %b",
          gap,
          mode,
          state[UNIT_A],
          deactivations,
          rx_req[UNIT_A],
          healthy[UNIT_A]
      );

    // Wake the far end, which sends commas to align on
    cut_back                = 1'b0;
    valid_gap               = 1'b0;
    special_word[UNIT_B]    = gsl_ctrl_word(CW_IDLE, '0);
    special_repeat[UNIT_B]  = 16;
    special_pending[UNIT_B] = 1'b1;
    wait_healthy(UNIT_A, INIT_TIMEOUT, $sformatf(
                 "gap %0d mode %0d, receiver did not wake", gap, mode), waited);
    if (rx_req[UNIT_A] || deactivations != 0 || asleep_words != 0 || code_errors[UNIT_A] != 0 ||
        align_errors[UNIT_A] != 0 || crc_errors[UNIT_A] != 0 || max_bucket != 0)
      $fatal(
          1,
          "FAIL: gap %0d mode %0d, %0d exits, %0d words asleep, errors %0d/%0d/%0d",
          gap,
          mode,
          deactivations,
          asleep_words,
          code_errors[UNIT_A],
          align_errors[UNIT_A],
          crc_errors[UNIT_A]
      );
    $display("  gap %0d mode %0d: request %0d cycles after the last symbol, awake after %0d", gap,
             mode, request_latency, waited);
  endtask

  // Error kinds for the bucket cases, one word from B each
  typedef enum int unsigned {
    ERROR_CODE,
    ERROR_COMMA,
    ERROR_ALIGN_CRC,
    ERROR_SKIP_CRC,
    ERROR_LANE_STATE_CRC,
    ERROR_STANDBY_CRC,
    ERROR_CROSSED,
    ERROR_COMMA_CRC,
    ERROR_CODE_COMMA
  } error_kind_e;

  // The specification gives no delay from the threshold word to ALIGNING, so this only bounds the
  // wait and the measured cycles are printed
  localparam int unsigned GIVE_UP_TIMEOUT = 64;
  localparam int unsigned BUCKET_GAP = 16;
  localparam logic [7:0] COMMAS[3] = '{COMMA_CTRL, COMMA_ALIGN, COMMA_END};
  localparam logic [BYTES_PER_WORD-1:0] CODE_MASKS[4] = '{4'b0001, 4'b1111, 4'b0110, 4'b1000};

  // Build the word of one error kind, varied by its index
  function automatic gsl_word_t bad_word(input error_kind_e kind, input int unsigned index);
    gsl_word_t word;
    logic [7:0] comma;
    int unsigned other_lane;
    comma      = COMMAS[index%3];
    other_lane = (LANE_AB + 1 + index % (NUM_LANES - 1)) % NUM_LANES;
    case (kind)
      ERROR_CODE: word = '{k: 4'b0000, d: 32'hC0DE_0000 | index};
      ERROR_COMMA: begin
        // IDLE has no lane-checked CRC, so the comma in byte 2 or 3 is its only error
        if (index % 2 == 0)
          word = '{
              k: 4'b0101,
              d: {gsl_crc8({comma, 8'h00, COMMA_CTRL}), comma, 8'h00, COMMA_CTRL}
          };
        else word = '{k: 4'b1001, d: {comma, 8'h00, 8'h00, COMMA_CTRL}};
      end
      ERROR_ALIGN_CRC: begin
        word = gsl_align_word('{intent: 5'h00, health: 5'h1f, map: 5'h0f, row: 5'(index)});
        word.d[31:28] = ~word.d[31:28];
      end
      ERROR_SKIP_CRC: begin
        word = gsl_skip_word();
        word.d[31:24] = word.d[31:24] ^ (8'h01 << (index % 8));
      end
      ERROR_LANE_STATE_CRC: begin
        // A good one reporting ALIGNING would take the lane down at the first word
        word = gsl_ctrl_word(CW_LANE_STATE, {5'b0, LS_ALIGNING, 1'b0, 3'(LANE_AB)});
        word.d[31:24] = ~word.d[31:24];
      end
      ERROR_STANDBY_CRC: begin
        word = gsl_ctrl_word(CW_STANDBY, '0);
        word.d[31:24] = ~word.d[31:24];
      end
      ERROR_CROSSED: begin
        word = gsl_ctrl_word(CW_LANE_STATE, {5'b0, LS_ACTIVE, 1'b0, 3'(other_lane)});
      end
      ERROR_COMMA_CRC: begin
        // SKIP with a comma in byte 2 and a bad CRC, or with the comma in its CRC byte
        if (index % 2 == 0)
          word = '{
              k: 4'b0101,
              d: {
                ~gsl_crc8({comma, {CW_SKIP, 4'h0}, COMMA_CTRL}), comma, {CW_SKIP, 4'h0}, COMMA_CTRL
              }
          };
        else word = '{k: 4'b1001, d: {comma, 8'h00, {CW_SKIP, 4'h0}, COMMA_CTRL}};
      end
      default: begin
        // Byte 1 is flagged as a code error, so the comma in byte 2 of an IDLE or byte 3 of a data
        // word is a good symbol and a genuine misplaced comma
        if (index % 2 == 0)
          word = '{
              k: 4'b0101,
              d: {gsl_crc8({comma, 8'h00, COMMA_CTRL}), comma, 8'h00, COMMA_CTRL}
          };
        else word = '{k: 4'b1000, d: {comma, 8'h5A, 8'hA5, 8'(index)}};
      end
    endcase
    return word;
  endfunction

  // Send one error word from B and give the cycle of its last symbol at A's PHY
  task automatic land_error(input error_kind_e kind, input int unsigned index,
                            output longint unsigned last_symbol);
    longint unsigned                      first_symbol;
    logic            [BYTES_PER_WORD-1:0] code_mask;
    special_word[UNIT_B]    = bad_word(kind, index);
    special_repeat[UNIT_B]  = 1;
    special_pending[UNIT_B] = 1'b1;
    while (special_pending[UNIT_B]) @(negedge clk);
    first_symbol = special_strobe_cycle[UNIT_B] + 1 + longint'(delay_back);
    last_symbol  = first_symbol + longint'(BYTES_PER_WORD) - 1;

    // Flag the code errors on the bytes of the mask
    code_mask = (kind == ERROR_CODE) ? CODE_MASKS[index%4] :
        (kind == ERROR_CODE_COMMA) ? 4'b0010 : 4'b0000;
    if (code_mask != '0) begin
      while (cycle <= last_symbol) begin
        inject_error = (cycle >= first_symbol) && code_mask[2'(cycle-first_symbol)];
        @(negedge clk);
      end
      inject_error = 1'b0;
    end
  endtask

  // Statistics events that one word of a kind must add
  function automatic int unsigned code_per_word(input error_kind_e kind);
    return (kind inside {ERROR_CODE, ERROR_CODE_COMMA}) ? 1 : 0;
  endfunction

  function automatic int unsigned align_per_word(input error_kind_e kind);
    return (kind inside {ERROR_COMMA, ERROR_CROSSED, ERROR_COMMA_CRC, ERROR_CODE_COMMA}) ? 1 : 0;
  endfunction

  function automatic int unsigned crc_per_word(input error_kind_e kind);
    return (kind inside {ERROR_ALIGN_CRC, ERROR_SKIP_CRC, ERROR_LANE_STATE_CRC, ERROR_STANDBY_CRC,
                         ERROR_COMMA_CRC}) ? 1 : 0;
  endfunction

  // Require the statistics of a number of words of a kind
  function automatic logic events_match(input error_kind_e kind, input int unsigned words);
    logic code_ok;
    logic align_ok;
    logic crc_ok;
    code_ok  = code_errors[UNIT_A] == words * code_per_word(kind);
    align_ok = align_errors[UNIT_A] == words * align_per_word(kind);
    crc_ok   = crc_errors[UNIT_A] == words * crc_per_word(kind);
    return code_ok && align_ok && crc_ok;
  endfunction

  // Land threshold - 1 error words on A and require the lane to stay up with each one counted
  task automatic land_below(input error_kind_e kind, input int unsigned limit,
                            input int unsigned base);
    longint unsigned last_symbol;
    logic            counted;
    clear_counts();
    for (int unsigned i = 0; i + 1 < limit; i++) begin
      land_error(kind, base + i, last_symbol);
      repeat (BUCKET_GAP) @(negedge clk);
    end
    counted = events_match(kind, limit - 1);
    if (state[UNIT_A] != 3'(LS_ACTIVE) || !active[UNIT_A] || !healthy[UNIT_A] || realigned != 0 ||
        deactivations != 0 || rx_req[UNIT_A] || unhealthy_events[UNIT_A] != 0 || !counted)
      $fatal(
          1,
          "FAIL: %s, %0d words below threshold %0d: state %0d, healthy %b, %0d realigns, events %0d/%0d/%0d",
          kind.name(),
          limit - 1,
          limit,
          state[UNIT_A],
          healthy[UNIT_A],
          realigned,
          code_errors[UNIT_A],
          align_errors[UNIT_A],
          crc_errors[UNIT_A]
      );
  endtask

  // Drop B's signal after bad STANDBY words and require a loss of signal, not a sleep, because
  // only a good STANDBY makes the next fall of signal detect the partner going to sleep
  task automatic standby_crc_then_cut(input int unsigned limit);
    logic        asked;
    int unsigned took_active;
    int unsigned took_healthy;
    threshold = 8'(limit);
    leak      = 8'd0;
    land_below(ERROR_STANDBY_CRC, limit, 2 * limit);
    asked    = 1'b0;
    cut_back = 1'b1;
    repeat (100) begin
      @(negedge clk);
      if (rx_req[UNIT_A]) asked = 1'b1;
    end
    if (active[UNIT_A] || deactivations == 0 || realigned == 0 || asked)
      $fatal(
          1,
          "FAIL: signal cut after %0d bad STANDBY words: active %b, %0d exits, %0d realigns, receive request %b",
          limit - 1,
          active[UNIT_A],
          deactivations,
          realigned,
          asked
      );
    cut_back = 1'b0;
    wait_active(UNIT_B, took_active);
    wait_healthy(UNIT_A, INIT_TIMEOUT, "lane not healthy after the signal cut", took_healthy);

    // Leak what the bad words left, because the specification clears the count only at the
    // threshold
    leak = 8'd1;
    run_traffic(200);
    leak = 8'd0;
    $display(
        "  signal cut after %0d bad STANDBY words taken as a loss of signal, active again after %0d",
        limit - 1, took_active);
  endtask

  // Fill the bucket with one error kind to its threshold twice. The second fill shows that the
  // count cleared at the first.
  task automatic bucket_case(input error_kind_e kind, input int unsigned limit);
    longint unsigned last_symbol;
    int unsigned     give_up_cycles[2];
    int unsigned     took_active   [2];
    int unsigned     took_healthy;
    threshold = 8'(limit);
    leak      = 8'd0;
    for (int unsigned round = 0; round < 2; round++) begin
      land_below(kind, limit, round * limit);

      // Land the word that reaches the threshold
      land_error(kind, round * limit + limit - 1, last_symbol);
      while (state[UNIT_A] != 3'(LS_ALIGNING) || realigned == 0) begin
        if (cycle > last_symbol + longint'(GIVE_UP_TIMEOUT))
          $fatal(
              1,
              "FAIL: %s, state %0d, %0d realigns, %0d cycles after the word that reaches %0d",
              kind.name(),
              state[UNIT_A],
              realigned,
              cycle - last_symbol,
              limit
          );
        @(negedge clk);
      end
      give_up_cycles[round] = int'(cycle - last_symbol);
      repeat (BUCKET_GAP) @(negedge clk);
      if (!events_match(
              kind, limit
          ) || unhealthy_events[UNIT_A] != 1 || active[UNIT_A] || healthy[UNIT_A])
        $fatal(
            1,
            "FAIL: %s, events %0d/%0d/%0d and %0d unhealthy events at threshold %0d",
            kind.name(),
            code_errors[UNIT_A],
            align_errors[UNIT_A],
            crc_errors[UNIT_A],
            unhealthy_events[UNIT_A],
            limit
        );

      // Realign and carry data again
      wait_active(UNIT_B, took_active[round]);
      wait_healthy(UNIT_A, INIT_TIMEOUT, $sformatf("%s, lane not healthy again", kind.name()),
                   took_healthy);
      run_traffic(200);
    end
    $display(
        "  %s: threshold %0d twice, ALIGNING %0d and %0d cycles after the last symbol, active again after %0d and %0d",
        kind.name(), limit, give_up_cycles[0], give_up_cycles[1], took_active[0], took_active[1]);
  endtask

  int unsigned took;
  int unsigned seed;
  int unsigned max_latency;
  gsl_word_t   word;
  row_result_t row;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    enable               = '0;
    threshold            = 8'd8;
    leak                 = 8'd16;
    tx_sleep             = '0;
    skip_pending         = '0;
    rx_wake              = '0;
    rx_mapped            = '1;
    early_requests       = 0;
    standby_loaded_cycle = 0;
    crossed              = 1'b0;
    cut_back             = 1'b0;
    valid_gap            = 1'b0;
    inject_error         = 1'b0;
    delay_fwd            = 0;
    delay_back           = 0;
    max_latency          = 0;
    cut_check            = 1'b0;
    word_gap             = '0;
    row_open             = '0;
    strobe_before        = '0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      next_data[unit]       = 32'h1000_0000 * (unit + 1);
      special_pending[unit] = 1'b0;
      special_repeat[unit]  = 0;
      strobe_phase[unit]    = 2'd0;
      rows_done[unit]       = 0;
      rows_total[unit]      = 0;
      for (int unsigned i = 0; i < ROW_HISTORY; i++) row_history[unit][i] = '0;
    end
    clear_counts();
    clear_rows();

    // Initialize at every symbol offset, then check data and the NACK fast path
    $display("tb_lane: alignment at every offset");
    for (int unsigned offset = 0; offset < 8; offset++) begin
      int unsigned fwd;
      int unsigned back;
      fwd  = offset;
      back = $urandom_range(MAX_DELAY);
      start_case(fwd, back, 2'(offset), 2'($urandom_range(3)));
      enable[UNIT_A] = 1'b1;
      enable[UNIT_B] = 1'b1;
      wait_active(UNIT_B, took);
      $display("  case %0d: delays %0d/%0d, strobe phases %0d/%0d, active after %0d cycles",
               offset, fwd, back, strobe_phase[UNIT_A], strobe_phase[UNIT_B], took);
      if (state[UNIT_A] != 3'(LS_ACTIVE)) $fatal(1, "FAIL: state %0d not ACTIVE", state[UNIT_A]);
      run_traffic(400);

      // Fast NACK with a good CRC-8
      nack_latency = 0;
      send_from_b(gsl_ctrl_word(CW_NACK, 12'(8'h80 | offset)));
      if (nacks[UNIT_A] != 1 || nack_seen_field != 8'(8'h80 | offset))
        $fatal(1, "FAIL: fast NACK not seen (%0d, field %h)", nacks[UNIT_A], nack_seen_field);
      $display("  fast NACK latency %0d cycles from its last symbol at the PHY", nack_latency);
      if (nack_latency > 3) $fatal(1, "FAIL: fast NACK latency %0d above 3", nack_latency);
      if (nack_latency > max_latency) max_latency = nack_latency;

      // NACK with a bad CRC-8 is passed on but not taken
      word          = gsl_ctrl_word(CW_NACK, 12'h012);
      word.d[31:24] = ~word.d[31:24];
      send_from_b(word);
      if (nacks[UNIT_A] != 1) $fatal(1, "FAIL: NACK with bad CRC-8 taken");

      // NACK with a code error on its symbols is passed on but not taken
      special_word[UNIT_B]    = gsl_ctrl_word(CW_NACK, 12'h034);
      special_repeat[UNIT_B]  = 1;
      special_pending[UNIT_B] = 1'b1;
      while (special_pending[UNIT_B]) @(negedge clk);
      repeat (delay_back) @(negedge clk);
      inject_error = 1'b1;
      repeat (4) @(negedge clk);
      inject_error = 1'b0;
      repeat (24) @(negedge clk);
      if (nacks[UNIT_A] != 1 || code_errors[UNIT_A] != 1)
        $fatal(1, "FAIL: NACK with a code error taken or not counted (%0d)", code_errors[UNIT_A]);

      // ALIGN words, one good and one with a bad CRC-4
      send_from_b(gsl_align_word(gsl_align_t'(20'h1_2345)));
      word          = gsl_align_word(gsl_align_t'(20'h5_4321));
      word.d[31:28] = ~word.d[31:28];
      send_from_b(word);
      if (crc_errors[UNIT_A] != 1 || aligns[UNIT_A] != 1)
        $fatal(
            1,
            "FAIL: ALIGN checks, %0d CRC-4 errors and %0d good",
            crc_errors[UNIT_A],
            aligns[UNIT_A]
        );
      run_traffic(200);
      if (resyncs[UNIT_A] > 1 || resyncs[UNIT_B] > 1)
        $fatal(
            1, "FAIL: data lost after initialization (%0d, %0d)", resyncs[UNIT_A], resyncs[UNIT_B]
        );
    end
    $display("  worst fast NACK latency %0d cycles", max_latency);

    // Misplaced commas are counted as alignment errors and keep the alignment
    $display("tb_lane: misplaced commas");
    clear_counts();
    word = '{k: 4'b0100, d: {8'h11, COMMA_CTRL, 8'h22, 8'h33}};
    send_from_b(word, 3);
    if (align_errors[UNIT_A] != 3 || realigned != 0 || !active[UNIT_A] || !healthy[UNIT_A])
      $fatal(
          1, "FAIL: misplaced commas, %0d errors, %0d realigns", align_errors[UNIT_A], realigned
      );
    $display("  %0d alignment errors counted, lane still aligned and active", align_errors[UNIT_A]);
    run_traffic(400);

    // Crossed lanes never become active
    $display("tb_lane: crossed lanes");
    start_case(3, 5, 2'd1, 2'd2);
    crossed        = 1'b1;
    enable[UNIT_A] = 1'b1;
    enable[UNIT_C] = 1'b1;
    repeat (3000) @(negedge clk);
    if (active[UNIT_A] || active[UNIT_C]) $fatal(1, "FAIL: crossed lane became active");
    if (align_errors[UNIT_A] == 0 || align_errors[UNIT_C] == 0)
      $fatal(
          1, "FAIL: crossed lane not counted (%0d, %0d)", align_errors[UNIT_A], align_errors[UNIT_C]
      );
    $display("  lanes %0d and %0d stay in state %0d/%0d, errors counted %0d/%0d", LANE_AB, LANE_C,
             state[UNIT_A], state[UNIT_C], align_errors[UNIT_A], align_errors[UNIT_C]);
    enable[UNIT_C] = 1'b0;
    crossed        = 1'b0;
    enable[UNIT_B] = 1'b1;
    wait_active(UNIT_B, took);
    $display("  straight connection active after %0d cycles", took);
    run_traffic(400);

    // Sparse code errors leak away, dense ones reach the threshold
    $display("tb_lane: leaky bucket, threshold %0d, leak every %0d words", threshold, leak);
    clear_counts();
    for (int i = 0; i < 40; i++) begin
      repeat (100) @(negedge clk);
      inject_error = 1'b1;
      @(negedge clk);
      inject_error = 1'b0;
    end
    repeat (100) @(negedge clk);
    $display("  sparse errors: %0d code errors, bucket peak %0d, %0d realigns",
             code_errors[UNIT_A], max_bucket, restarts[UNIT_A]);
    if (code_errors[UNIT_A] < 30 || restarts[UNIT_A] != 0 || !active[UNIT_A])
      $fatal(1, "FAIL: sparse errors handled wrongly");
    clear_counts();
    for (int i = 0; i < 40; i++) begin
      repeat (7) @(negedge clk);
      inject_error = 1'b1;
      @(negedge clk);
      inject_error = 1'b0;
    end
    $display("  dense errors: %0d code errors, bucket peak %0d, %0d realigns, %0d unhealthy events",
             code_errors[UNIT_A], max_bucket, restarts[UNIT_A], unhealthy_events[UNIT_A]);
    if (restarts[UNIT_A] == 0 || max_bucket < threshold) $fatal(1, "FAIL: threshold not reached");
    if (unhealthy_events[UNIT_A] != restarts[UNIT_A])
      $fatal(
          1,
          "FAIL: %0d unhealthy events for %0d realigns",
          unhealthy_events[UNIT_A],
          restarts[UNIT_A]
      );
    wait_active(UNIT_B, took);
    $display("  recovered, active after %0d cycles", took);
    run_traffic(400);

    // Each error kind reaches the threshold, with the leak stopped
    $display("tb_lane: leaky bucket per error kind, leak stopped");

    // Drain what the dense errors left at the default leak before the leak is stopped
    run_traffic(600);
    bucket_case(ERROR_CODE, 4);
    bucket_case(ERROR_COMMA, 3);
    bucket_case(ERROR_ALIGN_CRC, 3);
    bucket_case(ERROR_SKIP_CRC, 2);
    bucket_case(ERROR_LANE_STATE_CRC, 3);
    bucket_case(ERROR_STANDBY_CRC, 2);
    standby_crc_then_cut(3);
    bucket_case(ERROR_CROSSED, 4);
    bucket_case(ERROR_COMMA_CRC, 4);
    bucket_case(ERROR_CODE_COMMA, 3);
    threshold = 8'd8;
    leak      = 8'd16;

    // Loss of signal takes the lane down until the signal returns
    $display("tb_lane: loss of signal");
    cut_back = 1'b1;
    repeat (100) @(negedge clk);
    if (active[UNIT_A]) $fatal(1, "FAIL: lane active without signal");
    cut_back = 1'b0;
    wait_active(UNIT_B, took);
    $display("  recovered, active after %0d cycles", took);
    run_traffic(400);

    // Partner restart through disable
    $display("tb_lane: partner restart");
    enable[UNIT_B] = 1'b0;
    repeat (40) @(negedge clk);
    if (active[UNIT_A]) $fatal(1, "FAIL: lane A stayed active after partner disable");
    enable[UNIT_B] = 1'b1;
    wait_active(UNIT_B, took);
    $display("  recovered, active after %0d cycles", took);
    run_traffic(400);

    // Transmit standby sends STANDBY, the partner's receiver sleeps and both stay active
    $display("tb_lane: transmitter standby");
    tx_sleep[UNIT_A] = 1'b1;
    took             = 0;
    while (!tx_req[UNIT_A]) begin
      @(negedge clk);
      took++;
      if (took > 20) $fatal(1, "FAIL: no standby request");
    end
    repeat (40) @(negedge clk);
    if (!active[UNIT_A] || !active[UNIT_B] || !rx_req[UNIT_B] || healthy[UNIT_B] ||
        standby_words != 1 || tx_symbol[UNIT_A] != '0)
      $fatal(
          1,
          "FAIL: standby, active %b, receive request %b, %0d STANDBY words",
          active,
          rx_req[UNIT_B],
          standby_words
      );
    $display("  standby requested %0d cycles after the sleep request, partner receiver asleep",
             took);
    tx_sleep[UNIT_A]        = 1'b0;
    special_word[UNIT_A]    = gsl_ctrl_word(CW_IDLE, '0);
    special_repeat[UNIT_A]  = 16;
    special_pending[UNIT_A] = 1'b1;
    wait_healthy(UNIT_B, INIT_TIMEOUT, "receiver did not wake", took);
    $display("  woken and aligned after %0d cycles", took);
    if (!active[UNIT_A] || !active[UNIT_B]) $fatal(1, "FAIL: lanes left ACTIVE during standby");
    run_traffic(400);

    // Far end sleeps promptly after STANDBY, the receiver follows and the lane stays ACTIVE
    $display("tb_lane: far end quiet right after STANDBY");
    for (int unsigned gap = 1; gap <= 8; gap++) begin
      for (int unsigned mode = 0; mode < 3; mode++) begin
        far_end_standby(gap, mode, took);
        run_traffic(400);
      end
    end

    // Sleep and wake with random PHY delays, the receiver woken by an intent pulse
    $display("tb_lane: sleep and wake by intent, random PHY delays");
    random_wake = 1'b1;
    rx_mapped   = '0;
    for (int i = 0; i < 10; i++) begin
      int unsigned asked;
      clear_counts();
      tx_sleep[UNIT_A] = 1'b1;
      words_lost       = 1'b1;
      took             = 0;
      while (!(tx_ack[UNIT_A] && rx_ack[UNIT_B])) begin
        @(negedge clk);
        took++;
        if (took > 4 * MAX_WAKE_CYCLES) $fatal(1, "FAIL: lane did not reach standby");
      end
      repeat (2) @(negedge clk);
      if (!tx_asleep[UNIT_A] || !rx_asleep[UNIT_B] || tx_awake[UNIT_A] || standby_words != 1 ||
          healthy[UNIT_B] || !active[UNIT_A] || !active[UNIT_B] || early_requests != 0)
        $fatal(
            1,
            "FAIL: sleep %0d, status %b/%b, %0d STANDBY words, %0d early requests",
            i,
            tx_asleep[UNIT_A],
            rx_asleep[UNIT_B],
            standby_words,
            early_requests
        );
      repeat ($urandom_range(100)) @(negedge clk);

      // Wake the transmitter, which sends commas, and pulse the partner's intent a little later
      tx_sleep[UNIT_A]        = 1'b0;
      special_word[UNIT_A]    = gsl_ctrl_word(CW_IDLE, '0);
      special_repeat[UNIT_A]  = MAX_WAKE_CYCLES / 2;
      special_pending[UNIT_A] = 1'b1;
      repeat ($urandom_range(8)) @(negedge clk);
      rx_wake[UNIT_B] = 1'b1;
      @(negedge clk);
      rx_wake[UNIT_B] = 1'b0;
      asked           = 1;
      while (rx_req[UNIT_B]) begin
        @(negedge clk);
        asked++;
        if (asked > 3) $fatal(1, "FAIL: receive wake not asked within 3 cycles of the intent");
      end
      wait_healthy(UNIT_B, 6 * MAX_WAKE_CYCLES, $sformatf("receiver %0d not awake and aligned", i),
                   took);
      if (tx_asleep[UNIT_A] || rx_asleep[UNIT_B] || !tx_awake[UNIT_A] || !active[UNIT_B] ||
          code_errors[UNIT_B] != 0 || align_errors[UNIT_B] != 0 || crc_errors[UNIT_B] != 0 ||
          deactivations != 0)
        $fatal(
            1,
            "FAIL: wake %0d, errors %0d/%0d/%0d",
            i,
            code_errors[UNIT_B],
            align_errors[UNIT_B],
            crc_errors[UNIT_B]
        );
      $display("  wake %0d: receive wake asked %0d cycles after the intent, aligned %0d later", i,
               asked, took);
      while (special_pending[UNIT_A]) @(negedge clk);
      words_lost = 1'b0;
      run_traffic(400);
    end
    random_wake = 1'b0;
    rx_mapped   = '1;

    // A mapped lane that loses its health gives one unhealthy event, an unmapped one none
    $display("tb_lane: unhealthy events");
    clear_counts();
    cut_back = 1'b1;
    repeat (100) @(negedge clk);
    if (unhealthy_events[UNIT_A] != 1)
      $fatal(1, "FAIL: %0d unhealthy events for a lost mapped lane", unhealthy_events[UNIT_A]);
    cut_back = 1'b0;
    wait_active(UNIT_B, took);
    rx_mapped[UNIT_A] = 1'b0;
    clear_counts();
    cut_back = 1'b1;
    repeat (100) @(negedge clk);
    if (unhealthy_events[UNIT_A] != 0) $fatal(1, "FAIL: unhealthy event for an unmapped lane");
    cut_back          = 1'b0;
    rx_mapped[UNIT_A] = 1'b1;
    wait_active(UNIT_B, took);
    $display("  one event for the mapped lane, none for the unmapped one");
    run_traffic(400);

    // A lane disabled at any phase of its row finishes its word and then sends nothing, and a
    // clear of one cycle still takes it through DISABLED
    $display("tb_lane: disable at every phase of the row");
    cut_expect = gsl_align_word('{intent: 5'h00, health: 5'h1f, map: 5'h0f, row: 5'h00});
    for (int unsigned glitch = 0; glitch < 2; glitch++) begin
      for (int unsigned phase = 0; phase < BYTES_PER_WORD; phase++) begin
        special_word[UNIT_A]    = cut_expect;
        special_repeat[UNIT_A]  = 64;
        special_pending[UNIT_A] = 1'b1;
        cut_words               = 0;
        whole_words             = 0;
        disabled_symbols        = 0;
        saw_disabled            = 1'b0;
        repeat (12) @(negedge clk);
        while (!strobe[UNIT_A]) @(negedge clk);
        cut_check = 1'b1;
        repeat (4 + phase) @(negedge clk);
        enable[UNIT_A] = 1'b0;
        if (glitch != 0) begin
          @(negedge clk);
          enable[UNIT_A] = 1'b1;
        end
        repeat (40) @(negedge clk);
        cut_check = 1'b0;
        $display("  enable cleared (%0s) %0d cycles after a strobe: %0d whole, %0d cut words,",
                 (glitch != 0) ? "one cycle" : "held", phase, whole_words, cut_words);
        $display("  %0d symbols sent in DISABLED", disabled_symbols);
        if (!saw_disabled || cut_words != 0 || disabled_symbols != 0 || whole_words == 0)
          $fatal(1, "FAIL: disable at phase %0d cut a word or sent in DISABLED", phase);
        special_pending[UNIT_A] = 1'b0;
        enable[UNIT_A]          = 1'b1;
        wait_active(UNIT_B, took);
        run_traffic(400);
      end
    end

    // A sleep after the lane's own ALIGN word left it out of the map is no health loss, even while
    // the deskewed map still holds the lane. A STANDBY on a lane still in the map is one.
    $display("tb_lane: far end sleeps a lane with the deskewed map lagging");
    rx_mapped[UNIT_A] = 1'b1;
    send_from_b(gsl_align_word('{intent: 5'h00, health: 5'h1f, map: 5'h1b, row: 5'h03}));
    far_end_standby(4, 0, took);
    $display("  lane out of its own ALIGN map: %0d unhealthy events", unhealthy_events[UNIT_A]);
    if (unhealthy_events[UNIT_A] != 0)
      $fatal(1, "FAIL: orderly sleep counted as a health loss (%0d)", unhealthy_events[UNIT_A]);
    run_traffic(400);
    send_from_b(gsl_align_word('{intent: 5'h00, health: 5'h1f, map: 5'h04, row: 5'h07}));
    far_end_standby(4, 0, took);
    $display("  lane still in its own ALIGN map: %0d unhealthy events", unhealthy_events[UNIT_A]);
    if (unhealthy_events[UNIT_A] != 1)
      $fatal(1, "FAIL: sleep of a mapped lane gave %0d health losses", unhealthy_events[UNIT_A]);
    run_traffic(400);

    // A STANDBY after the lane's own ALIGN word left it out of the map marks the lane for the
    // multi-lane unit, with that map. The mark stays through a wake and falls once the lane is
    // healthy. A STANDBY on a lane in its own map leaves no mark.
    $display("tb_lane: lane marked out of its own map after STANDBY");
    for (int unsigned mapped = 0; mapped < 2; mapped++) begin
      lane_map_t   map;
      int unsigned marked_cycles;
      logic        expect_mark;
      map         = (mapped != 0) ? 5'h06 : 5'h0a;
      expect_mark = (mapped == 0);
      send_from_b(gsl_align_word('{intent: 5'h00, health: 5'h1f, map: map, row: 5'h0b}));
      if (align_map[UNIT_A] != map)
        $fatal(1, "FAIL: lane reports map %h after an ALIGN word with %h", align_map[UNIT_A], map);
      words_lost = 1'b1;
      send_from_b(gsl_ctrl_word(CW_STANDBY, '0));
      marked_cycles = 0;
      repeat (200) begin
        @(negedge clk);
        if (rx_req[UNIT_A] && left_map[UNIT_A] == expect_mark) marked_cycles++;
      end
      $display("  map %h: %0d of 200 cycles asleep with the mark at %0d", map, marked_cycles,
               expect_mark);
      if (marked_cycles < 150)
        $fatal(1, "FAIL: map %h, mark %b, asleep %b", map, left_map[UNIT_A], rx_req[UNIT_A]);

      // Wake the receiver and send commas for it to align on
      rx_wake[UNIT_A] = 1'b1;
      @(negedge clk);
      rx_wake[UNIT_A] = 1'b0;
      if (left_map[UNIT_A] != expect_mark) $fatal(1, "FAIL: mark changed by the wake");
      special_word[UNIT_B]    = gsl_ctrl_word(CW_IDLE, '0);
      special_repeat[UNIT_B]  = 16;
      special_pending[UNIT_B] = 1'b1;
      took                    = 0;
      while (!healthy[UNIT_A]) begin
        @(negedge clk);
        took++;
        if (took > INIT_TIMEOUT) $fatal(1, "FAIL: receiver did not wake on the wake input");
        if (left_map[UNIT_A] != expect_mark)
          $fatal(1, "FAIL: mark fell before the lane was healthy");
      end
      @(negedge clk);
      if (left_map[UNIT_A]) $fatal(1, "FAIL: mark still set with the lane healthy");
      $display("  woken and healthy after %0d cycles, mark cleared", took);
      words_lost = 1'b0;
      run_traffic(400);
    end

    // Keep the mark through a disable of the lane, which the deskewed map may not have seen yet
    send_from_b(gsl_align_word('{intent: 5'h00, health: 5'h1f, map: 5'h0a, row: 5'h0c}));
    words_lost = 1'b1;
    send_from_b(gsl_ctrl_word(CW_STANDBY, '0));
    enable[UNIT_A] = 1'b0;
    repeat (100) @(negedge clk);
    if (state[UNIT_A] != 3'(LS_DISABLED) || !left_map[UNIT_A])
      $fatal(1, "FAIL: state %0d, mark %b after a disable", state[UNIT_A], left_map[UNIT_A]);
    enable[UNIT_A] = 1'b1;
    wait_active(UNIT_B, took);
    wait_healthy(UNIT_A, INIT_TIMEOUT, "lane not healthy after the disable", took);
    @(negedge clk);
    if (left_map[UNIT_A]) $fatal(1, "FAIL: mark still set with the lane healthy after a restart");
    $display("  mark kept through a disable and cleared once the lane was healthy again");
    words_lost = 1'b0;
    run_traffic(400);

    // SKIP rows from B are removed by A without a trace, the data around them stays in order
    $display("tb_lane: SKIP words");
    clear_counts();
    for (int i = 0; i < 20; i++) begin
      skip_pending[UNIT_B] = 1'b1;
      while (skip_pending[UNIT_B]) @(negedge clk);
      repeat ($urandom_range(4, 40)) @(negedge clk);
    end
    run_traffic(200);
    if (skips_passed != 0 || skips_flagged != 0 || code_errors[UNIT_A] != 0 ||
        crc_errors[UNIT_A] != 0 || align_errors[UNIT_A] != 0 || resyncs[UNIT_A] != 0)
      $fatal(
          1,
          "FAIL: whole SKIP words reached the multi-lane unit (%0d) or counted errors",
          skips_passed
      );

    // SKIP with a bad CRC-8 is a lane word error passed on marked, one with a code error likewise
    word          = gsl_skip_word();
    word.d[23:16] = word.d[23:16] ^ 8'h04;
    send_from_b(word);
    special_word[UNIT_B]    = gsl_skip_word();
    special_repeat[UNIT_B]  = 1;
    special_pending[UNIT_B] = 1'b1;
    while (special_pending[UNIT_B]) @(negedge clk);
    repeat (delay_back) @(negedge clk);
    inject_error = 1'b1;
    repeat (4) @(negedge clk);
    inject_error = 1'b0;
    repeat (24) @(negedge clk);
    $display(
        "  20 SKIP rows removed, damaged SKIP words: %0d passed marked, %0d CRC and %0d code errors",
        skips_flagged, crc_errors[UNIT_A], code_errors[UNIT_A]);
    if (skips_flagged != 2 || skips_passed != 0 || crc_errors[UNIT_A] != 1 ||
        code_errors[UNIT_A] != 1)
      $fatal(1, "FAIL: damaged SKIP words not passed as errors and counted");
    run_traffic(400);

    // Reset at each phase of a word, held one and six cycles. A word started at strobe S goes out
    // in S + 1 to S + 4. The reset is first sampled by the edge that ends S + phase of the next
    // word's strobe, so the bytes before that edge go out, then the comma BC, then zero.
    $display("tb_lane: reset at every phase of a word");
    cut_expect = gsl_align_word('{intent: 5'h00, health: 5'h1f, map: 5'h0f, row: 5'h00});
    foreach (RESET_HOLDS[hold]) begin
      for (int unsigned phase = 0; phase < BYTES_PER_WORD; phase++) begin
        logic        [RESET_WATCH-1:0][8:0] pins;
        logic        [RESET_WATCH-1:0][8:0] expected;
        int unsigned                        reset_at;
        special_word[UNIT_A]    = cut_expect;
        special_repeat[UNIT_A]  = 64;
        special_pending[UNIT_A] = 1'b1;
        repeat (12) @(negedge clk);
        while (!strobe[UNIT_A]) @(negedge clk);

        // Record the pins from S + 1 and pulse reset
        reset_at = BYTES_PER_WORD - 1 + phase;
        for (int unsigned i = 0; i < RESET_WATCH; i++) begin
          @(negedge clk);
          pins[i] = {tx_k[UNIT_A], tx_symbol[UNIT_A]};
          if (i == reset_at) rst_n = 1'b0;
          if (i == reset_at + 1 && (active[UNIT_A] || !tx_req[UNIT_A] || !rx_req[UNIT_A]))
            $fatal(1, "FAIL: lane active or awake in reset");
          if (i == reset_at + RESET_HOLDS[hold]) rst_n = 1'b1;
        end

        // Build the expected symbols: one whole word, the cut word's first bytes and its comma
        expected = '0;
        for (int unsigned b = 0; b < BYTES_PER_WORD; b++) begin
          expected[b] = {cut_expect.k[b], cut_expect.d[8*b+:8]};
          if (b < phase) expected[BYTES_PER_WORD+b] = {cut_expect.k[b], cut_expect.d[8*b+:8]};
        end
        if (phase != 0) expected[BYTES_PER_WORD+phase] = {1'b1, COMMA_CTRL};
        $display("  reset of %0d cycles at phase %0d: %s", RESET_HOLDS[hold], phase, symbols_text(
                 pins[2*BYTES_PER_WORD-1:0]));
        if (pins != expected)
          $fatal(1, "FAIL: reset at phase %0d sent %h, expected %h", phase, pins, expected);
        special_pending[UNIT_A] = 1'b0;
        wait_active(UNIT_B, took);
        run_traffic(400);
      end
    end

    // Row sent flag of A against its PHY symbols: raised for every row word A starts, and low for
    // SKIP, STANDBY, its own words, rows after its enable falls and rows in a reset
    $display("tb_lane: row sent flag against the PHY");
    clear_rows();
    run_traffic(400);
    $display("  data rows: %0d flagged on A and %0d on B, %0d given words held back on A",
             rows_sent[UNIT_A], rows_sent[UNIT_B], rows_held[UNIT_A]);
    if (rows_sent[UNIT_A] < 400 / BYTES_PER_WORD - 1 || rows_sent[UNIT_B] < 400 / BYTES_PER_WORD - 1
        || rows_held[UNIT_A] != 0 || rows_unclear[UNIT_A] != 0)
      $fatal(1, "FAIL: data rows not flagged (%0d/%0d)", rows_sent[UNIT_A], rows_sent[UNIT_B]);

    // Send SKIP rows between data rows
    clear_rows();
    for (int i = 0; i < 10; i++) begin
      skip_pending[UNIT_A] = 1'b1;
      while (skip_pending[UNIT_A]) @(negedge clk);
      repeat ($urandom_range(4, 20)) @(negedge clk);
    end
    repeat (2 * BYTES_PER_WORD) @(negedge clk);
    $display("  SKIP rows: %0d unflagged, %0d data rows flagged around them", rows_skip[UNIT_A],
             rows_sent[UNIT_A]);
    if (rows_skip[UNIT_A] != 10 || rows_held[UNIT_A] != 0 || rows_sent[UNIT_A] == 0)
      $fatal(1, "FAIL: SKIP rows, %0d unflagged SKIP words", rows_skip[UNIT_A]);

    // Give no word for eight rows, so A sends its own IDLE words
    clear_rows();
    while (!strobe[UNIT_A]) @(negedge clk);
    word_gap[UNIT_A] = 1'b1;
    repeat (FLAG_ROWS * BYTES_PER_WORD) @(negedge clk);
    word_gap[UNIT_A] = 1'b0;
    repeat (2 * BYTES_PER_WORD) @(negedge clk);
    $display("  rows without a word: %0d own words unflagged", rows_own[UNIT_A]);
    if (rows_own[UNIT_A] != FLAG_ROWS || rows_held[UNIT_A] != 0)
      $fatal(1, "FAIL: %0d own words unflagged for %0d empty rows", rows_own[UNIT_A], FLAG_ROWS);
    run_traffic(200);

    // Sleep the transmitter: data rows flagged, STANDBY unflagged, one more row word flagged, then
    // quiet rows unflagged while A stays active
    clear_rows();
    tx_sleep[UNIT_A] = 1'b1;
    begin
      int unsigned stage;
      stage = 0;
      for (int unsigned row_index = 0; row_index < 6 * FLAG_ROWS; row_index++) begin
        wait_row(UNIT_A, row);
        if (stage == 0 && row.kind == ROW_STANDBY && !row.flag) stage = 1;
        else if (stage == 1 && row.kind == ROW_GIVEN && row.flag) stage = 2;
        else if (!((stage == 0 && row.kind == ROW_GIVEN && row.flag) ||
                   (stage == 2 && row.kind == ROW_EMPTY && !row.flag && row.active)))
          $fatal(1, "FAIL: standby stage %0d, %s", stage, row_text(row));
      end
      if (stage != 2) $fatal(1, "FAIL: standby stopped at stage %0d", stage);
    end
    $display("  standby: %0d STANDBY row unflagged, %0d quiet rows unflagged with o_active high",
             rows_standby[UNIT_A], rows_empty[UNIT_A]);
    if (!tx_req[UNIT_A] || !active[UNIT_A] || rows_standby[UNIT_A] != 1)
      $fatal(1, "FAIL: standby request %b, active %b", tx_req[UNIT_A], active[UNIT_A]);
    tx_sleep[UNIT_A]        = 1'b0;
    special_word[UNIT_A]    = gsl_ctrl_word(CW_IDLE, '0);
    special_repeat[UNIT_A]  = 16;
    special_pending[UNIT_A] = 1'b1;
    wait_healthy(UNIT_B, INIT_TIMEOUT, "receiver did not wake after the standby", took);
    run_traffic(400);

    // Clear the enable at each phase of the row while rows keep coming. The word in flight goes
    // out whole and flagged, and from the first row whose word is not started the flag stays low,
    // o_active still high for that row, until the lane has been through DISABLED.
    for (int unsigned glitch = 0; glitch < 2; glitch++) begin
      for (int unsigned phase = 0; phase < BYTES_PER_WORD; phase++) begin
        longint unsigned fall_cycle;
        int unsigned     rows_after;
        int unsigned     flagged_after;
        int unsigned     held_active;
        logic            stopped;
        logic            left_active;
        clear_rows();
        while (!strobe[UNIT_A]) @(negedge clk);
        repeat (phase) @(negedge clk);
        enable[UNIT_A] = 1'b0;
        fall_cycle     = cycle;
        if (glitch != 0) begin
          @(negedge clk);
          enable[UNIT_A] = 1'b1;
        end
        rows_after    = 0;
        flagged_after = 0;
        held_active   = 0;
        stopped       = 1'b0;
        left_active   = 1'b0;
        while (rows_after < FLAG_ROWS) begin
          wait_row(UNIT_A, row);
          if (row.strobe_cycle >= fall_cycle) begin
            rows_after++;
            if (row.flag && stopped) begin
              // Only a lane back from DISABLED may raise the flag again
              if (!left_active) $fatal(1, "FAIL: phase %0d, flag again, %s", phase, row_text(row));
              break;
            end
            if (row.flag) begin
              flagged_after++;
            end else begin
              stopped = 1'b1;
              if (!row.active) left_active = 1'b1;
              else held_active++;
              if (row.active && row.kind != ROW_EMPTY)
                $fatal(1, "FAIL: word started after the enable fell, %s", row_text(row));
            end
          end
        end
        $display(
            "  enable cleared (%0s) %0d cycles after a strobe: %0d rows flagged after it, %0d unflagged with o_active high",
            (glitch != 0) ? "one cycle" : "held", phase, flagged_after, held_active);
        if (flagged_after > 1 || held_active == 0 || !left_active)
          $fatal(1, "FAIL: enable cleared at phase %0d, rows not as expected", phase);
        if (glitch == 0) begin
          if (state[UNIT_A] != 3'(LS_DISABLED))
            $fatal(1, "FAIL: state %0d after the enable fell", state[UNIT_A]);
          enable[UNIT_A] = 1'b1;
        end
        wait_active(UNIT_B, took);
        clear_rows();
        run_traffic(400);
        if (rows_sent[UNIT_A] == 0) $fatal(1, "FAIL: no flagged rows after the lane came back");
      end
    end

    // Cut a flagged word with a reset that holds the next strobe and ends in a strobe cycle
    begin
      longint unsigned reset_strobe;
      row_result_t     cut_row;
      row_result_t     before_row;
      row_result_t     held_row;
      row_result_t     after_row;
      while (!strobe[UNIT_A]) @(negedge clk);
      reset_strobe = cycle;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2 * BYTES_PER_WORD - 1) @(negedge clk);
      if (!strobe[UNIT_A]) $fatal(1, "FAIL: reset does not end in a strobe cycle");
      rst_n = 1'b1;
      repeat (BYTES_PER_WORD + 2) @(negedge clk);
      find_row(UNIT_A, reset_strobe, cut_row);
      find_row(UNIT_A, reset_strobe + ROW_CYCLES, held_row);
      find_row(UNIT_A, reset_strobe + 2 * ROW_CYCLES, after_row);
      $display("  reset cuts the %s", row_text(cut_row));
      $display("  strobe in the reset, %s", row_text(held_row));
      $display("  strobe in the first cycle after it, %s", row_text(after_row));
      if (!cut_row.flag || !cut_row.cut || !held_row.in_reset || held_row.flag ||
          after_row.in_reset || after_row.flag || after_row.kind != ROW_EMPTY)
        $fatal(1, "FAIL: row sent flag around a reset");
      wait_active(UNIT_B, took);
      run_traffic(400);

      // Reset for one cycle at a strobe
      while (!strobe[UNIT_A]) @(negedge clk);
      reset_strobe = cycle;
      rst_n        = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      repeat (2 * BYTES_PER_WORD + 2) @(negedge clk);
      find_row(UNIT_A, reset_strobe - ROW_CYCLES, before_row);
      find_row(UNIT_A, reset_strobe, held_row);
      find_row(UNIT_A, reset_strobe + ROW_CYCLES, after_row);
      $display("  one-cycle reset at a strobe, %s", row_text(held_row));
      $display("  next strobe, %s", row_text(after_row));
      if (!before_row.flag || before_row.cut || !held_row.in_reset || held_row.flag ||
          after_row.flag || after_row.kind != ROW_EMPTY)
        $fatal(1, "FAIL: row sent flag around a reset of one cycle");
      wait_active(UNIT_B, took);
      run_traffic(400);
    end
    $display("  row sent flag checked on %0d, %0d and %0d rows of A, B and C", rows_total[UNIT_A],
             rows_total[UNIT_B], rows_total[UNIT_C]);

    $display("tb_lane: %0d and %0d words checked", words_checked[UNIT_A], words_checked[UNIT_B]);
    $display("PASS");
    $finish;
  end

endmodule
