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

  typedef struct packed {
    logic       valid;
    logic       k;
    logic [7:0] value;
    logic       error;
  } symbol_t;

  // One lane in one direction
  class gsl_tb_phy_lane;
    int      latency;
    int      skew;
    int      wake_delay;
    int      sleep_delay;
    bit      failed;
    int      code_error_ppm;
    int      flip_ppm;

    symbol_t pipe[PIPE_SIZE];
    int      head;
    bit      tx_asleep;
    int      tx_timer;
    bit      rx_asleep;
    int      rx_timer;
    gsl_tb_lane_words entry;

    // Word that entered the pipe this cycle
    bit       entered;
    tb_word_t entered_word;

    // Counts
    int      symbols_corrupted;
    int      words_damaged;
    longint  asleep_cycles;

    function new();
      latency = 8;
      skew = 0;
      wake_delay = 100;
      sleep_delay = 2;
      failed = 0;
      code_error_ppm = 0;
      flip_ppm = 0;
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
      symbol_t    symbol;
      bit         error;
      longint     first;
      tx_timer = handshake(tx_request, tx_asleep, tx_timer);

      symbol.valid = !tx_asleep && !failed;
      symbol.k = tx_k;
      symbol.value = tx_value;
      symbol.error = 1'b0;
      head = (head + 1) % PIPE_SIZE;
      pipe[head] = symbol;

      entered = 0;
      if (!symbol.valid) begin
        entry.reset();
      end else begin
        entered = entry.push(tx_k, tx_value, 1'b0, cycle, entered_word, error, first);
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
      int      delay;
      rx_timer = handshake(rx_request, rx_asleep, rx_timer);
      if (rx_asleep) asleep_cycles++;
      delay = latency + skew;
      if (delay < 4) delay = 4;
      symbol = pipe[(head - delay + PIPE_SIZE) % PIPE_SIZE];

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
      signal_detect = symbol.valid;
    endfunction

    // Standby request high sleeps after a short delay, low wakes after the wake delay
    function int handshake(input logic request, inout bit asleep, input int timer);
      if (request && !asleep) begin
        timer++;
        if (timer >= sleep_delay) begin
          asleep = 1;
          timer = 0;
        end
      end else if (!request && asleep) begin
        timer++;
        if (timer >= wake_delay) begin
          asleep = 0;
          timer = 0;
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
    gsl_tb_phy_lane lanes[TB_LANES];

    bit      armed;
    aim_e    aim;
    int      aim_count;
    damage_e aim_damage;
    bit      after_retry;
    longint  hit_cycle;
    tb_word_t hit_word;
    int      hits;

    // FCT aim filter and the count added by DAMAGE_FCT_RAISE
    int      aim_vc;
    int      fct_raise;
    tb_word_t forged_word;

    function new(string name);
      this.name = name;
      foreach (lanes[i]) lanes[i] = new();
      armed = 0;
      hits = 0;
      aim_vc = -1;
      fct_raise = 1;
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
    function void clock(input logic [4:0][7:0] tx_value, input logic [4:0] tx_k,
                        input logic [4:0] tx_request, input logic [4:0] rx_request,
                        input longint cycle, output logic [4:0][7:0] rx_value,
                        output logic [4:0] rx_k, output logic [4:0] rx_error,
                        output logic [4:0] rx_valid, output logic [4:0] tx_ack,
                        output logic [4:0] rx_ack, output logic [4:0] signal_detect);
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
            hit_word = lanes[lane].entered_word;
            $display("[%0d] %s: damaged %s word %09h on lane %0d", cycle, name, aim.name(),
                     hit_word, lane);
          end else begin
            aim_count--;
          end
        end
        case (tb_classify(lanes[lane].entered_word))
          WK_RETRY: after_retry = 1;
          WK_SDF: after_retry = 0;
          default: ;
        endcase
      end

      for (int lane = 0; lane < TB_LANES; lane++) begin
        lanes[lane].leave(rx_request[lane], rx_value[lane], rx_k[lane], rx_error[lane],
                          rx_valid[lane], tx_ack[lane], rx_ack[lane], signal_detect[lane]);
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
