// Lane transmit path

module gsl_lane_tx
  import gsl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Row from the multi-lane transmitter
    input logic      i_row_strobe,
    input logic      i_skip_row,
    input gsl_word_t i_tx_word,
    input logic      i_tx_word_valid,

    // Lane control
    input  logic      i_tx_on,
    input  logic      i_use_row,
    input  gsl_word_t i_own_word,
    input  logic      i_standby,
    output logic      o_standby_done,
    output logic      o_idle,
    output logic      o_row_sent,

    // PHY transmit
    output logic [SYMBOL_W-1:0] o_phy_tx_symbol,
    output logic                o_phy_tx_k
);

  localparam gsl_word_t STANDBY_WORD = gsl_ctrl_word(CW_STANDBY, '0);
  localparam gsl_word_t SKIP_WORD = gsl_skip_word();
  localparam int unsigned REST_BYTES = BYTES_PER_WORD - 1;

  // Pick the word for the next row. The same row word term raises o_row_sent, which keeps the
  // flag and the word on the PHY in step.
  gsl_word_t word;
  logic      standby_due;
  logic      row_word;

  logic      standby_loaded_r;
  logic      standby_rows_r;

  assign standby_due = i_standby && !standby_loaded_r;
  assign row_word    = !i_skip_row && !standby_due && i_use_row && i_tx_word_valid;

  always_comb begin
    if (row_word) word = i_tx_word;
    else if (i_skip_row) word = SKIP_WORD;
    else if (standby_due) word = STANDBY_WORD;
    else word = i_own_word;
  end

  // Go quiet after the word that follows STANDBY, ahead of the standby request
  logic quiet;
  logic quiet_r;

  assign quiet = i_standby && i_row_strobe && !i_skip_row && standby_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_standby) quiet_r <= 1'b0;
    else if (quiet) quiet_r <= 1'b1;
  end

  // Start words only at a strobe and finish every word once started. A word cut short would
  // leave zero symbols after its comma, and an ALIGN comma with a zero field is a good word.
  logic start;
  logic sending_r;

  assign start = i_row_strobe && i_tx_on && !quiet && !quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sending_r <= 1'b0;
    else if (i_row_strobe) sending_r <= start;
  end

  assign o_idle = !(sending_r || start);

  // Flag a started row word in the cycle of its byte 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_row_sent <= 1'b0;
    else o_row_sent <= start && row_word;
  end

  // Serialize, byte 0 in the cycle after the strobe, zero between words
  logic [REST_BYTES-1:0][SYMBOL_W-1:0] rest_data_r;
  logic [REST_BYTES-1:0]               rest_k_r;
  logic                                rest_due;

  assign rest_due = sending_r && !i_row_strobe;

  // Send a comma in place of the next byte of a word that the block reset cuts. The partner takes
  // a comma after byte 0 as an alignment error, where zero symbols after an ALIGN comma would make
  // a good word with a zero field.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_phy_tx_symbol <= rest_due ? COMMA_CTRL : '0;
      o_phy_tx_k      <= rest_due;
    end else if (!(start || rest_due)) begin
      o_phy_tx_symbol <= '0;
      o_phy_tx_k      <= 1'b0;
    end else if (start) begin
      o_phy_tx_symbol <= word.d[7:0];
      o_phy_tx_k      <= word.k[0];
    end else begin
      o_phy_tx_symbol <= rest_data_r[0];
      o_phy_tx_k      <= rest_k_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_strobe) begin
      rest_data_r <= word.d[DATA_W-1:8];
      rest_k_r    <= word.k[BYTES_PER_WORD-1:1];
    end else begin
      rest_data_r <= {rest_data_r[0], rest_data_r[REST_BYTES-1:1]};
      rest_k_r    <= {rest_k_r[0], rest_k_r[REST_BYTES-1:1]};
    end
  end

  // Report STANDBY gone after one more word, so the partner stops its receiver before the
  // signal drops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_standby) begin
      standby_loaded_r <= 1'b0;
      standby_rows_r   <= 1'b0;
      o_standby_done   <= 1'b0;
    end else begin
      o_standby_done <= quiet;
      if (i_row_strobe && !i_skip_row) begin
        standby_loaded_r <= 1'b1;
        standby_rows_r   <= standby_loaded_r;
      end
    end
  end

`ifndef SYNTHESIS
  // Row strobes come every four cycles
  a_strobe_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_strobe |=> !i_row_strobe [* 3] ##1 i_row_strobe);
  // A started word goes out whole
  a_whole_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> sending_r [* 4]);
  // A word cut by the reset carries a comma in its next byte, and zero follows
  a_cut_marked :
  assert property (@(posedge i_clk) !i_rst_n && rest_due |=>
    o_phy_tx_k && (o_phy_tx_symbol == COMMA_CTRL) ##1 !o_phy_tx_k && (o_phy_tx_symbol == '0));
`endif

endmodule
