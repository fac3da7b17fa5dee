// Lane receive path

module gsl_lane_rx
  import gsl_pkg::*;
#(
    parameter int unsigned CHECK_WORDS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // PHY receive
    input logic [SYMBOL_W-1:0] i_phy_rx_symbol,
    input logic                i_phy_rx_k,
    input logic                i_phy_rx_code_error,
    input logic                i_phy_rx_valid,
    input logic                i_phy_signal_detect,

    // Lane control
    input logic i_rx_awake,
    input logic i_realign,
    input logic i_pass,

    // Alignment status
    output logic o_aligned,
    output logic o_signal,

    // Checked words
    output logic              o_word_checked,
    output logic              o_code_error,
    output logic              o_align_error,
    output logic              o_crc_error,
    output logic              o_lane_state_valid,
    output logic [LANE_W-1:0] o_lane_state_lane,
    output logic [       2:0] o_lane_state,
    output logic              o_standby_valid,
    output logic              o_align_valid,

    // Words to the multi-lane receiver
    output gsl_word_t o_rx_word,
    output logic      o_rx_valid,
    output logic      o_rx_error,
    output logic      o_rx_align,

    // NACK fast path
    output logic                   o_nack_valid,
    output logic [SEQ_FIELD_W-1:0] o_nack_field
);

  localparam int unsigned CHECK_W = $clog2(CHECK_WORDS + 1);
  localparam int unsigned PHASE_W = $clog2(BYTES_PER_WORD);
  localparam int unsigned HELD_SYMBOLS = BYTES_PER_WORD - 1;
  localparam gsl_word_t SKIP_WORD = gsl_skip_word();

  typedef enum logic [1:0] {
    AL_HUNT,
    AL_CHECK,
    AL_LOCKED
  } align_state_e;

  typedef struct packed {
    logic                cerr;
    logic                k;
    logic [SYMBOL_W-1:0] data;
  } symbol_t;

  function automatic logic is_comma(input logic k, input logic [SYMBOL_W-1:0] data);
    return k && (data inside {COMMA_CTRL, COMMA_ALIGN, COMMA_END});
  endfunction

  // Input register
  symbol_t symbol_r;
  logic    symbol_valid_r;
  logic    signal_r;
  logic    word_signal_r;

  // Delay signal detect to the word stage. A far end may go quiet in the cycle after the last
  // symbol of its STANDBY word, and the word must be decoded before that loss is seen.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_valid_r <= 1'b0;
      signal_r       <= 1'b0;
      word_signal_r  <= 1'b0;
    end else begin
      symbol_valid_r <= i_phy_rx_valid;
      signal_r       <= i_phy_signal_detect;
      word_signal_r  <= signal_r;
    end
  end

  always_ff @(posedge i_clk) begin
    symbol_r.data <= i_phy_rx_symbol;
    symbol_r.k    <= i_phy_rx_k;
    symbol_r.cerr <= i_phy_rx_code_error;
  end

  assign o_signal = word_signal_r;

  // Word assembly
  align_state_e                    align_state_r;
  logic         [     PHASE_W-1:0] phase_r;
  symbol_t      [HELD_SYMBOLS-1:0] held_r;
  gsl_word_t                       word_r;
  logic                            word_cerr_r;
  logic                            word_valid_r;
  logic                            symbol_comma;
  logic                            hunt_start;

  assign symbol_comma = symbol_valid_r && !symbol_r.cerr && is_comma(symbol_r.k, symbol_r.data);
  assign hunt_start   = (align_state_r == AL_HUNT) && symbol_comma;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= '0;
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= 1'b0;
      if (hunt_start) begin
        phase_r <= PHASE_W'(1);
      end else if (symbol_valid_r) begin
        phase_r <= phase_r + 1'b1;
        if (phase_r == PHASE_W'(BYTES_PER_WORD - 1)) word_valid_r <= (align_state_r != AL_HUNT);
      end
    end
  end

  // Shift symbols, oldest in the top slot
  always_ff @(posedge i_clk) begin
    if (symbol_valid_r) begin
      held_r <= {held_r[HELD_SYMBOLS-2:0], symbol_r};
    end
    if (symbol_valid_r && (phase_r == PHASE_W'(BYTES_PER_WORD - 1))) begin
      word_r.k    <= {symbol_r.k, held_r[0].k, held_r[1].k, held_r[2].k};
      word_r.d    <= {symbol_r.data, held_r[0].data, held_r[1].data, held_r[2].data};
      word_cerr_r <= symbol_r.cerr || held_r[0].cerr || held_r[1].cerr || held_r[2].cerr;
    end
  end

  // Classify the assembled word
  logic         comma_low;
  logic         comma_high;
  logic         is_ctrl;
  logic         is_lane_word;
  logic         ctrl_good;
  logic         is_align;
  logic         align_good;
  logic         crc_bad;
  logic         is_skip;
  logic         skip_whole;
  gsl_cw_type_e ctrl_type;

  always_comb begin
    comma_low  = is_comma(word_r.k[0], word_r.d[7:0]);
    comma_high = 1'b0;
    for (int b = 1; b < BYTES_PER_WORD; b++) begin
      if (is_comma(word_r.k[b], word_r.d[8*b+:8])) comma_high = 1'b1;
    end
    ctrl_type    = gsl_ctrl_type(word_r);
    is_ctrl      = word_r.k[0] && (word_r.d[7:0] == COMMA_CTRL);
    is_lane_word = is_ctrl && (ctrl_type inside {CW_LANE_STATE, CW_STANDBY});
    ctrl_good    = gsl_ctrl_ok(word_r);
    is_align     = word_r.k[0] && (word_r.d[7:0] == COMMA_ALIGN);
    align_good   = gsl_align_ok(word_r);
    is_skip      = is_ctrl && (ctrl_type == CW_SKIP);
    skip_whole   = (word_r == SKIP_WORD) && !word_cerr_r;
    crc_bad      = ((is_lane_word || is_skip) && !ctrl_good) || (is_align && !align_good);
  end

  // Track alignment, given up only on a realign request, loss of signal or receiver standby
  logic [CHECK_W-1:0] good_words_r;
  logic               word_clean;
  logic               checked;

  assign word_clean = comma_low && !comma_high && !word_cerr_r;
  assign checked    = word_valid_r && word_signal_r && (align_state_r == AL_LOCKED) && !skip_whole;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_state_r <= AL_HUNT;
      good_words_r  <= '0;
    end else if (i_realign || !word_signal_r || !i_rx_awake) begin
      align_state_r <= AL_HUNT;
    end else begin
      unique case (align_state_r)
        AL_HUNT: begin
          good_words_r <= '0;
          if (symbol_comma) align_state_r <= AL_CHECK;
        end
        AL_CHECK: begin
          if (word_valid_r) begin
            if (!word_clean) begin
              align_state_r <= AL_HUNT;
            end else if (good_words_r == CHECK_W'(CHECK_WORDS - 1)) begin
              align_state_r <= AL_LOCKED;
            end else begin
              good_words_r <= good_words_r + 1'b1;
            end
          end
        end
        AL_LOCKED: align_state_r <= AL_LOCKED;
        default:   align_state_r <= AL_HUNT;
      endcase
    end
  end

  assign o_aligned = (align_state_r == AL_LOCKED);

  // Register checked results, a whole SKIP word counts as no word at all
  logic pass_word;

  assign pass_word = checked && i_pass && !is_lane_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_word_checked     <= 1'b0;
      o_code_error       <= 1'b0;
      o_align_error      <= 1'b0;
      o_crc_error        <= 1'b0;
      o_lane_state_valid <= 1'b0;
      o_standby_valid    <= 1'b0;
      o_align_valid      <= 1'b0;
      o_rx_valid         <= 1'b0;
      o_nack_valid       <= 1'b0;
    end else begin
      o_word_checked <= checked;
      o_code_error <= checked && word_cerr_r;
      o_align_error <= checked && comma_high;
      o_crc_error <= checked && !word_cerr_r && crc_bad;
      o_lane_state_valid <= checked && !word_cerr_r && ctrl_good && (ctrl_type == CW_LANE_STATE);
      o_standby_valid <= checked && !word_cerr_r && ctrl_good && (ctrl_type == CW_STANDBY);
      o_align_valid <= checked && !word_cerr_r && align_good;
      o_rx_valid <= pass_word;
      o_nack_valid <= checked && i_pass && !word_cerr_r && ctrl_good && (ctrl_type == CW_NACK);
    end
  end

  always_ff @(posedge i_clk) begin
    o_lane_state_lane <= word_r.d[16+:LANE_W];
    o_lane_state      <= word_r.d[16+LANE_STATE_LSB+:3];
    o_rx_word         <= word_r;
    o_rx_error        <= word_cerr_r || comma_high || (is_align && !align_good) || is_skip;
    o_rx_align        <= align_good && !word_cerr_r;
    o_nack_field      <= word_r.d[16+:SEQ_FIELD_W];
  end

`ifndef SYNTHESIS
  // Words only while aligned or checking
  a_word_in_hunt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_valid_r |-> $past(
      align_state_r
  ) != AL_HUNT);
  // One word in four symbols at most
  a_word_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_valid_r |=> !word_valid_r [* 3]);
  // A fast NACK is also passed on
  a_nack_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nack_valid |-> o_rx_valid);
  // Lane words are consumed here
  a_lane_word_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lane_state_valid || o_standby_valid |-> !o_rx_valid);
`endif

endmodule
