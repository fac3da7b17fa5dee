// Behavioral PHY lane models

package gsl_tb_phy_pkg;
  import gsl_tb_pkg::*;

  localparam int PIPE_SIZE = 128;

  // Targeted word damage
  typedef enum int {
    DAMAGE_CODE,
    DAMAGE_FLIP,
    DAMAGE_IDLE,
    DAMAGE_FCT_RAISE
  } damage_e;

  // Word kinds a test can aim at
  typedef enum int {
    AIM_NACK,
    AIM_EDF,
    AIM_RETRY,
    AIM_SIF,
    AIM_FCT,
    AIM_ACK,
    AIM_INIT,
    AIM_SDF,
    AIM_RESENT_SDF,
    AIM_DATA
  } aim_e;

  // Ways a lane direction can break. FAIL_LOSS drops signal detect and valid, as a cut
  // fibre does. FAIL_LOSS_VALID drops signal detect but keeps valid high with code errors,
  // and FAIL_NOISE keeps both high with a code error on every symbol.
  typedef enum int {
    FAIL_NONE,
    FAIL_LOSS,
    FAIL_LOSS_VALID,
    FAIL_NOISE
  } fail_e;

  // SKIP word as the PHY recognizes it, byte 0 first
  localparam logic [35:0] SKIP_WORD = 36'h1_7200B0BC;

  // Elastic buffer in symbols, two words
  localparam int ELASTIC_SYMBOLS = 8;

  typedef struct packed {
    logic       valid;
    logic       k;
    logic [7:0] value;
    logic       error;
    logic       broken;
    logic       dark;
    logic       skip_start;
  } symbol_t;

  // One lane in one direction
  class gsl_tb_phy_lane;
    int               latency;
    int               skew;
    int               wake_delay;
    int               sleep_delay;
    bit               tx_held_asleep;
    bit               failed;
    fail_e            fail_mode;
    int               code_error_ppm;
    int               flip_ppm;

    // Wake delay range, used instead of wake_delay when wake_high is set
    int               wake_low;
    int               wake_high;
    bit               wake_match;
    int               tx_wake_now;
    int               rx_wake_now;

    // Clock offset and the elastic buffer
    int               offset_ppm;
    int               drift;
    int               slips_due;
    int               elastic;
    int               delay_low;
    int               delay_high;
    bit               drop_allowed;
    bit               repeat_allowed;
    int               last_slip;

    // Elastic buffer between the two ends' clocks, written in the transmitter's clock and
    // read in the receiver's. Its fill is in symbols.
    symbol_t          crossing          [        $];
    symbol_t          skip_symbols      [        4];
    int               skip_delivered;
    int               fill_centre;
    int               fill_margin;
    int               fill_start;
    int               fill_least;
    int               fill_most;

    symbol_t          pipe              [PIPE_SIZE];
    int               head;
    bit               tx_asleep;
    int               tx_timer;
    bit               rx_asleep;
    int               rx_timer;
    gsl_tb_lane_words entry;

    // Word that entered the pipe this cycle
    bit               entered;
    tb_word_t         entered_word;

    // Counts
    int               symbols_corrupted;
    int               words_damaged;
    longint           asleep_cycles;
    int               skips_seen;
    int               skips_dropped;
    int               skips_repeated;
    int               slips_deferred;
    int               elastic_overflows;
    int               failures;

    function new();
      latency = 8;
      skew = 0;
      wake_delay = 100;
      sleep_delay = 2;
      tx_held_asleep = 0;
      failed = 0;
      fail_mode = FAIL_NONE;
      wake_low = 0;
      wake_high = 0;
      wake_match = 1;
      tx_wake_now = wake_delay;
      rx_wake_now = wake_delay;
      offset_ppm = 0;
      drift = 0;
      slips_due = 0;
      elastic = 0;
      delay_low = 4;
      delay_high = PIPE_SIZE - 8;
      drop_allowed = 1;
      repeat_allowed = 1;
      last_slip = -1;
      code_error_ppm = 0;
      flip_ppm = 0;
      skip_delivered = 0;
      fill_centre = 8;
      fill_margin = 3;
      fill_start = 0;
      fill_least = 0;
      fill_most = 0;
      head = 0;
      tx_asleep = 1;
      rx_asleep = 1;
      tx_timer = 0;
      rx_timer = 0;
      entry = new();
      foreach (pipe[i]) pipe[i] = '0;
    endfunction

    // Step the transmit standby handshake and put one symbol into the channel
    function void enter(input logic tx_k, input logic [7:0] tx_value, input logic tx_request,
                        input longint cycle);
      symbol_t symbol;
      bit      error;
      longint  first;
      if (tx_asleep && !tx_request && tx_timer == 0) tx_wake_now = draw_wake();

      // Hold a stuck transmitter in standby whatever the request
      if (tx_held_asleep && tx_asleep) tx_timer = 0;
      else tx_timer = step_standby(tx_request, tx_asleep, tx_timer, tx_wake_now);

      // A broken lane loses what enters it, the tail already on the wire still arrives
      if (failed && fail_mode == FAIL_NONE) fail_mode = FAIL_LOSS;
      symbol = '0;
      symbol.valid = !tx_asleep && !(failed && fail_mode == FAIL_LOSS);
      symbol.broken = symbol.valid && failed;
      symbol.dark = symbol.broken && fail_mode == FAIL_LOSS_VALID;
      symbol.k = tx_k;
      symbol.value = tx_value;
      head = (head + 1) % PIPE_SIZE;
      pipe[head] = symbol;

      entered = 0;
      if (!symbol.valid || symbol.broken) begin
        entry.reset();
      end else begin
        entered = entry.push(tx_k, tx_value, 1'b0, cycle, entered_word, error, first);
      end

      // Mark whole SKIP words for the elastic buffer
      if (entered && entered_word == SKIP_WORD) begin
        pipe[(head-3+PIPE_SIZE)%PIPE_SIZE].skip_start = 1'b1;
        skips_seen++;
      end
    endfunction

    // Break and mend this direction of the lane
    function void fail(fail_e mode = FAIL_LOSS);
      failed = 1;
      fail_mode = (mode == FAIL_NONE) ? FAIL_LOSS : mode;
      failures++;
    endfunction

    // Break the lane some symbols back, which must still be on the wire
    function void fail_back(int symbols, fail_e mode = FAIL_LOSS);
      int index;
      fail(mode);
      if (symbols > delay() - 1) symbols = delay() - 1;
      for (int back = 0; back < symbols; back++) begin
        index = (head - back + PIPE_SIZE) % PIPE_SIZE;
        if (!pipe[index].valid) continue;
        if (fail_mode == FAIL_LOSS) begin
          pipe[index].valid = 1'b0;
        end else begin
          pipe[index].broken = 1'b1;
          pipe[index].dark   = fail_mode == FAIL_LOSS_VALID;
        end
        pipe[index].skip_start = 1'b0;
      end
      entry.reset();
    endfunction

    function void recover();
      failed = 0;
      fail_mode = FAIL_NONE;
    endfunction

    function bit broken();
      return failed;
    endfunction

    // Wake delay drawn from the range for each wake
    function void set_wake_range(int low, int high);
      wake_low  = low;
      wake_high = high;
    endfunction

    function int draw_wake();
      if (wake_high <= 0 || wake_high < wake_low) return wake_delay;
      return wake_low + int'($urandom % (wake_high - wake_low + 1));
    endfunction

    // Offset of the far end's clock in ppm, with the slip phase drawn at random
    function void set_offset(int ppm);
      offset_ppm = ppm;
      drift = int'($urandom % (4 * 1000000));
      slips_due = 0;
    endfunction

    // Channel delay in cycles as it stands
    function int delay();
      int cycles;
      cycles = latency + skew + elastic;
      if (cycles < 4) cycles = 4;
      return cycles;
    endfunction

    // Gather the clock difference into whole SKIP words to drop or repeat
    function void step_offset(bit running);
      int step;
      if (!running) begin
        slips_due = 0;
        return;
      end
      if (offset_ppm == 0) return;
      step = (offset_ppm > 0) ? offset_ppm : -offset_ppm;
      drift += step;
      if (drift >= 4 * 1000000) begin
        drift -= 4 * 1000000;
        slips_due += (offset_ppm > 0) ? 1 : -1;
        if (slips_due > ELASTIC_SYMBOLS / 4 || slips_due < -ELASTIC_SYMBOLS / 4) begin
          elastic_overflows++;
          slips_due = (slips_due > 0) ? ELASTIC_SYMBOLS / 4 : -ELASTIC_SYMBOLS / 4;
        end
      end
    endfunction

    // Damage the word that just entered
    function void damage(damage_e kind);
      int       index;
      tb_word_t idle;
      words_damaged++;
      case (kind)
        DAMAGE_CODE: begin
          index = (head - 2 + PIPE_SIZE) % PIPE_SIZE;
          pipe[index].error = 1'b1;
          pipe[index].value = pipe[index].value ^ 8'h5A;
        end
        DAMAGE_FLIP: begin
          index = (head - 1 + PIPE_SIZE) % PIPE_SIZE;
          pipe[index].value = pipe[index].value ^ 8'h10;
        end
        DAMAGE_IDLE: begin
          idle = tb_ctrl(TYPE_IDLE, 12'h000);
          for (int b = 0; b < 4; b++) begin
            index = (head - 3 + b + PIPE_SIZE) % PIPE_SIZE;
            pipe[index].k = idle.k[b];
            pipe[index].value = idle.d[8*b+:8];
          end
        end
        default: ;
      endcase
    endfunction

    // Replace the word that just entered with another good word
    function void rewrite(tb_word_t word);
      int index;
      words_damaged++;
      for (int b = 0; b < 4; b++) begin
        index = (head - 3 + b + PIPE_SIZE) % PIPE_SIZE;
        pipe[index].k = word.k[b];
        pipe[index].value = word.d[8*b+:8];
      end
    endfunction

    // Take the symbol leaving the channel and step the receive standby handshake
    function void leave(input logic rx_request, output logic [7:0] rx_value, output logic rx_k,
                        output logic rx_error, output logic rx_valid, output logic tx_ack,
                        output logic rx_ack, output logic signal_detect);
      symbol_t symbol;
      int      cycles;
      int      index;
      int      previous;
      if (rx_asleep && !rx_request && rx_timer == 0) begin
        rx_wake_now = (wake_match && wake_high > 0) ? tx_wake_now : draw_wake();
      end
      rx_timer = step_standby(rx_request, rx_asleep, rx_timer, rx_wake_now);
      if (rx_asleep) asleep_cycles++;

      // The elastic buffer starts again centred when the receiver wakes
      if (rx_asleep) elastic = 0;
      step_offset(!rx_asleep);
      cycles = delay();
      index = (head - cycles + PIPE_SIZE) % PIPE_SIZE;
      previous = (index - 4 + PIPE_SIZE) % PIPE_SIZE;

      // Drop a whole SKIP word, so the lane runs one word earlier
      if (slips_due > 0 && pipe[index].skip_start && index != last_slip) begin
        if (drop_allowed && cycles - 4 >= delay_low) begin
          last_slip = index;
          elastic -= 4;
          slips_due--;
          skips_dropped++;
          index = (index + 4) % PIPE_SIZE;
        end else begin
          slips_deferred++;
        end
      end else if (slips_due < 0 && pipe[previous].skip_start && previous != last_slip) begin
        // Send the SKIP word just delivered once more, so the lane runs one word later
        if (repeat_allowed && cycles + 4 <= delay_high) begin
          last_slip = previous;
          elastic += 4;
          slips_due++;
          skips_repeated++;
          index = previous;
        end else begin
          slips_deferred++;
        end
      end
      symbol = pipe[index];
      deliver(symbol, rx_value, rx_k, rx_error, rx_valid, tx_ack, rx_ack, signal_detect);
    endfunction

    // Damage and drive the symbol that leaves the channel
    function void deliver(input symbol_t symbol, output logic [7:0] rx_value, output logic rx_k,
                          output logic rx_error, output logic rx_valid, output logic tx_ack,
                          output logic rx_ack, output logic signal_detect);

      // Symbols sent into a broken lane
      if (symbol.broken) begin
        symbol.error = 1'b1;
        symbol.k = 1'($urandom);
        symbol.value = 8'($urandom);
      end

      // Random symbol damage
      if (symbol.valid && code_error_ppm > 0 && int'($urandom % 1000000) < code_error_ppm) begin
        symbol.error = 1'b1;
        symbol.value = 8'($urandom);
        symbols_corrupted++;
      end else if (symbol.valid && flip_ppm > 0 && int'($urandom % 1000000) < flip_ppm) begin
        symbol.value = symbol.value ^ (8'h01 << ($urandom % 8));
        symbols_corrupted++;
      end

      rx_valid = symbol.valid && !rx_asleep;
      rx_value = rx_valid ? symbol.value : 8'($urandom);
      rx_k = rx_valid ? symbol.k : 1'($urandom);
      rx_error = rx_valid ? symbol.error : 1'b0;
      tx_ack = tx_asleep;
      rx_ack = rx_asleep;
      signal_detect = symbol.valid && !symbol.dark;
    endfunction

    // Put the symbol that has crossed the channel into the elastic buffer, in the
    // transmitter's clock
    function void write_crossing();
      int cycles;
      cycles = latency + skew;
      if (cycles < 4) cycles = 4;
      crossing.push_back(pipe[(head-cycles+PIPE_SIZE)%PIPE_SIZE]);
    endfunction

    // Fill the buffer is centred on at the next wake, drawn per lane like a PHY's lock phase
    function void set_crossing(int centre, int margin, int spread);
      fill_centre = centre;
      fill_margin = margin;
      fill_start  = (spread > 0) ? int'($urandom % (2 * spread + 1)) - spread : 0;
    endfunction

    // Take one symbol out of the elastic buffer in the receiver's clock. A whole SKIP word is
    // dropped when the buffer runs fill_margin symbols too full and sent twice when it runs
    // that much too empty. Running dry or past twice the centre is an overflow.
    function void read_crossing(input logic rx_request, output logic [7:0] rx_value,
                                output logic rx_k, output logic rx_error, output logic rx_valid,
                                output logic rx_ack, output logic signal_detect);
      symbol_t symbol;
      logic    unused_tx_ack;
      int      fill;
      if (rx_asleep && !rx_request && rx_timer == 0) begin
        rx_wake_now = (wake_match && wake_high > 0) ? tx_wake_now : draw_wake();
      end
      rx_timer = step_standby(rx_request, rx_asleep, rx_timer, rx_wake_now);
      if (rx_asleep) asleep_cycles++;

      // Centre the buffer again while the receiver sleeps
      if (rx_asleep) begin
        while (crossing.size() > fill_centre + fill_start) void'(crossing.pop_front());
        while (crossing.size() < fill_centre + fill_start) crossing.push_front('0);
        skip_delivered = 0;
        fill_least = fill_centre + fill_start;
        fill_most = fill_centre + fill_start;
      end

      // Drop or repeat a whole SKIP word at the word boundary
      fill = crossing.size();
      if (!rx_asleep && fill >= fill_centre + fill_margin && fill > 4 && crossing[0].skip_start) begin
        repeat (4) void'(crossing.pop_front());
        skips_dropped++;
      end else if (!rx_asleep && fill <= fill_centre - fill_margin && skip_delivered == 4) begin
        for (int b = 3; b >= 0; b--) crossing.push_front(skip_symbols[b]);
        skips_repeated++;
      end
      if (crossing.size() == 0) begin
        elastic_overflows++;
        symbol = '0;
      end else begin
        symbol = crossing.pop_front();
      end
      if (crossing.size() > 2 * fill_centre) begin
        elastic_overflows++;
        void'(crossing.pop_front());
      end
      if (!rx_asleep) begin
        if (crossing.size() < fill_least) fill_least = crossing.size();
        if (crossing.size() > fill_most) fill_most = crossing.size();
      end

      // Keep the SKIP word just delivered for a repeat
      if (symbol.skip_start) begin
        skip_symbols[0] = symbol;
        skip_delivered  = 1;
      end else if (skip_delivered > 0 && skip_delivered < 4) begin
        skip_symbols[skip_delivered] = symbol;
        skip_delivered++;
      end else begin
        skip_delivered = 0;
      end
      deliver(symbol, rx_value, rx_k, rx_error, rx_valid, unused_tx_ack, rx_ack, signal_detect);
    endfunction

    // Channel delay at the receive port, in cycles of either end
    function int crossing_delay();
      return latency + skew + crossing.size();
    endfunction

    // Standby request high sleeps after a short delay, low wakes after the wake delay
    function int handshake(input logic request, inout bit asleep, input int timer);
      return step_standby(request, asleep, timer, wake_delay);
    endfunction

    function int step_standby(input logic request, inout bit asleep, input int timer,
                              input int wake_cycles);
      if (request && !asleep) begin
        timer++;
        if (timer >= sleep_delay) begin
          asleep = 1;
          timer  = 0;
        end
      end else if (!request && asleep) begin
        timer++;
        if (timer >= wake_cycles) begin
          asleep = 0;
          timer  = 0;
        end
      end else begin
        timer = 0;
      end
      return timer;
    endfunction
  endclass

  // Five lanes in one direction with a shared word aim
  class gsl_tb_phy_dir;
    string          name;
    gsl_tb_phy_lane lanes        [TB_LANES];

    bit             armed;
    aim_e           aim;
    int             aim_count;
    damage_e        aim_damage;
    bit             after_retry;
    longint         hit_cycle;
    tb_word_t       hit_word;
    int             hits;

    // FCT aim filter and the count added by DAMAGE_FCT_RAISE
    int             aim_vc;
    int             fct_raise;
    tb_word_t       forged_word;

    // Largest spread of channel delay between running lanes that a slip may leave
    int             skew_limit;

    // Largest spread seen at the receive ports with separate clocks
    bit             spread_watch;
    int             spread_most;

    // Two lanes whose wires are crossed between the ends, -1 for none
    int             cross_first;
    int             cross_second;

    function new(string name);
      this.name = name;
      foreach (lanes[i]) lanes[i] = new();
      cross_first = -1;
      cross_second = -1;
      armed = 0;
      hits = 0;
      aim_vc = -1;
      fct_raise = 1;
      skew_limit = 32;
      spread_watch = 0;
      spread_most = 0;
    endfunction

    // Break and mend one lane in this direction
    function void fail_lane(int lane, fail_e mode = FAIL_LOSS);
      lanes[lane].fail(mode);
      $display("%s: lane %0d fails (%s)", name, lane, lanes[lane].fail_mode.name());
    endfunction

    function void fail_lane_back(int lane, int symbols, fail_e mode = FAIL_LOSS);
      lanes[lane].fail_back(symbols, mode);
      $display("%s: lane %0d fails %0d symbols back (%s)", name, lane, symbols,
               lanes[lane].fail_mode.name());
    endfunction

    function void recover_lane(int lane);
      lanes[lane].recover();
      $display("%s: lane %0d works again", name, lane);
    endfunction

    function logic [4:0] broken_lanes();
      logic [4:0] bits;
      foreach (lanes[i]) bits[i] = lanes[i].broken();
      return bits;
    endfunction

    // Wake delays drawn per lane and per wake from a range
    function void set_wake_range(int low, int high);
      foreach (lanes[i]) lanes[i].set_wake_range(low, high);
    endfunction

    // Same clock offset on every lane, each with its own slip phase
    function void set_offset(int ppm);
      foreach (lanes[i]) lanes[i].set_offset(ppm);
    endfunction

    // Let a lane slip only while the spread of running lanes stays within the limit
    function void limit_slips();
      int lowest;
      int highest;
      bit any;
      any = 0;
      lowest = 0;
      highest = 0;
      foreach (lanes[i]) begin
        if (lanes[i].tx_asleep || lanes[i].rx_asleep || lanes[i].failed) continue;
        if (!any || lanes[i].delay() < lowest) lowest = lanes[i].delay();
        if (!any || lanes[i].delay() > highest) highest = lanes[i].delay();
        any = 1;
      end
      foreach (lanes[i]) begin
        lanes[i].drop_allowed   = lanes[i].delay() - 4 >= highest - skew_limit;
        lanes[i].repeat_allowed = lanes[i].delay() + 4 <= lowest + skew_limit;
      end
    endfunction

    function string slips();
      string text = "";
      foreach (lanes[i]) begin
        text = {
          text,
          $sformatf(
              "lane %0d: %0d SKIP, %0d dropped, %0d repeated, delay %0d; ",
              i,
              lanes[i].skips_seen,
              lanes[i].skips_dropped,
              lanes[i].skips_repeated,
              lanes[i].delay()
          )
        };
      end
      return text;
    endfunction

    function int overflows();
      int count = 0;
      foreach (lanes[i]) count += lanes[i].elastic_overflows;
      return count;
    endfunction

    // Aim at the count-th word of a kind from now, over all lanes
    function void arm(aim_e kind, int count, damage_e damage_kind);
      armed = 1;
      aim = kind;
      aim_count = count;
      aim_damage = damage_kind;
    endfunction

    function bit aimed(tb_word_t word);
      word_kind_e kind;
      kind = tb_classify(word);
      case (aim)
        AIM_NACK:       return kind == WK_NACK;
        AIM_EDF:        return kind == WK_END;
        AIM_RETRY:      return kind == WK_RETRY;
        AIM_SIF:        return kind == WK_SIF;
        AIM_FCT:        return kind == WK_FCT && (aim_vc < 0 || int'(word.d[10:8]) == aim_vc);
        AIM_ACK:        return kind == WK_ACK;
        AIM_INIT:       return kind == WK_INIT;
        AIM_SDF:        return kind == WK_SDF;
        AIM_RESENT_SDF: return kind == WK_SDF && after_retry;
        AIM_DATA:       return kind == WK_DATA;
        default:        return 0;
      endcase
    endfunction

    // Move every lane by one cycle
    function void clock(
        input logic [4:0][7:0] tx_value, input logic [4:0] tx_k, input logic [4:0] tx_request,
        input logic [4:0] rx_request, input longint cycle, output logic [4:0][7:0] rx_value,
        output logic [4:0] rx_k, output logic [4:0] rx_error, output logic [4:0] rx_valid,
        output logic [4:0] tx_ack, output logic [4:0] rx_ack, output logic [4:0] signal_detect);
      clock_in(tx_value, tx_k, tx_request, cycle);
      limit_slips();
      for (int lane = 0; lane < TB_LANES; lane++) begin
        lanes[lane].leave(rx_request[lane], rx_value[lane], rx_k[lane], rx_error[lane],
                          rx_valid[lane], tx_ack[lane], rx_ack[lane], signal_detect[lane]);
      end
      if (cross_first >= 0) cross_outputs(rx_value, rx_k, rx_error, rx_valid, signal_detect);
    endfunction

    // Swap what the two crossed lanes deliver to the receiver
    function void cross_outputs(inout logic [4:0][7:0] rx_value, inout logic [4:0] rx_k,
                                inout logic [4:0] rx_error, inout logic [4:0] rx_valid,
                                inout logic [4:0] signal_detect);
      logic [7:0] value;
      logic [3:0] flags;
      value = rx_value[cross_first];
      rx_value[cross_first] = rx_value[cross_second];
      rx_value[cross_second] = value;
      flags = {rx_k[cross_first], rx_error[cross_first], rx_valid[cross_first],
               signal_detect[cross_first]};
      rx_k[cross_first] = rx_k[cross_second];
      rx_error[cross_first] = rx_error[cross_second];
      rx_valid[cross_first] = rx_valid[cross_second];
      signal_detect[cross_first] = signal_detect[cross_second];
      rx_k[cross_second] = flags[3];
      rx_error[cross_second] = flags[2];
      rx_valid[cross_second] = flags[1];
      signal_detect[cross_second] = flags[0];
    endfunction

    // Transmitter's half of a cycle with the ends on separate clocks
    function void transmit(input logic [4:0][7:0] tx_value, input logic [4:0] tx_k,
                           input logic [4:0] tx_request, input longint cycle,
                           output logic [4:0] tx_ack);
      clock_in(tx_value, tx_k, tx_request, cycle);
      for (int lane = 0; lane < TB_LANES; lane++) begin
        lanes[lane].write_crossing();
        tx_ack[lane] = lanes[lane].tx_asleep;
      end
    endfunction

    // Receiver's half, which also records the spread of channel delay between running lanes
    function void receive(input logic [4:0] rx_request, output logic [4:0][7:0] rx_value,
                          output logic [4:0] rx_k, output logic [4:0] rx_error,
                          output logic [4:0] rx_valid, output logic [4:0] rx_ack,
                          output logic [4:0] signal_detect);
      int lowest;
      int highest;
      bit any;
      any = 0;
      lowest = 0;
      highest = 0;
      for (int lane = 0; lane < TB_LANES; lane++) begin
        lanes[lane].read_crossing(rx_request[lane], rx_value[lane], rx_k[lane], rx_error[lane],
                                  rx_valid[lane], rx_ack[lane], signal_detect[lane]);
        if (lanes[lane].tx_asleep || lanes[lane].rx_asleep || lanes[lane].failed) continue;
        if (!any || lanes[lane].crossing_delay() < lowest) lowest = lanes[lane].crossing_delay();
        if (!any || lanes[lane].crossing_delay() > highest) highest = lanes[lane].crossing_delay();
        any = 1;
      end
      if (any && spread_watch && highest - lowest > spread_most) spread_most = highest - lowest;
    endfunction

    // Elastic buffers for separate clocks, each lane centred at its own phase
    function void set_crossing(int centre, int margin, int spread);
      foreach (lanes[i]) lanes[i].set_crossing(centre, margin, spread);
      spread_most = 0;
    endfunction

    function string fills();
      string text = "";
      foreach (lanes[i]) begin
        text = {
          text,
          $sformatf(
              "lane %0d: %0d SKIP, %0d dropped, %0d repeated, fill %0d to %0d; ",
              i,
              lanes[i].skips_seen,
              lanes[i].skips_dropped,
              lanes[i].skips_repeated,
              lanes[i].fill_least,
              lanes[i].fill_most
          )
        };
      end
      return text;
    endfunction

    // Take the symbols of every lane and apply an aimed damage
    function void clock_in(input logic [4:0][7:0] tx_value, input logic [4:0] tx_k,
                           input logic [4:0] tx_request, input longint cycle);
      for (int lane = 0; lane < TB_LANES; lane++) begin
        lanes[lane].enter(tx_k[lane], tx_value[lane], tx_request[lane], cycle);
      end

      // Damage the first aimed word, in lane order within a row
      for (int lane = 0; lane < TB_LANES; lane++) begin
        if (!lanes[lane].entered) continue;
        if (armed && aimed(lanes[lane].entered_word)) begin
          if (aim_count <= 1) begin
            if (aim_damage == DAMAGE_FCT_RAISE) begin
              forge_fct(lanes[lane]);
            end else begin
              lanes[lane].damage(aim_damage);
            end
            armed = 0;
            hits++;
            hit_cycle = cycle;
            hit_word  = lanes[lane].entered_word;
            $display("[%0d] %s: damaged %s word %09h on lane %0d", cycle, name, aim.name(),
                     hit_word, lane);
          end else begin
            aim_count--;
          end
        end
        case (tb_classify(
            lanes[lane].entered_word
        ))
          WK_RETRY: after_retry = 1;
          WK_SDF:   after_retry = 0;
          default:  ;
        endcase
      end
    endfunction

    // Raise the count of an FCT and give it a good CRC-8, so it arrives as a valid word
    function void forge_fct(gsl_tb_phy_lane lane);
      logic [11:0] field;
      field = tb_ctrl_field(lane.entered_word);
      field[7:0] = field[7:0] + 8'(fct_raise);
      forged_word = tb_ctrl(TYPE_FCT, field);
      lane.rewrite(forged_word);
      $display("%s: FCT %09h rewritten to %09h, VC %0d count %0d", name, lane.entered_word,
               forged_word, field[10:8], field[7:0]);
    endfunction

    // Set the same channel on every lane
    function void set_channel(int latency, int max_skew, int wake_delay);
      foreach (lanes[i]) begin
        lanes[i].latency = latency;
        lanes[i].skew = (max_skew > 0) ? int'($urandom % (max_skew + 1)) : 0;
        lanes[i].wake_delay = wake_delay;
      end
    endfunction

    function string skews();
      string text = "";
      foreach (lanes[i]) text = {text, $sformatf("%0d ", lanes[i].skew)};
      return text;
    endfunction
  endclass

endpackage
