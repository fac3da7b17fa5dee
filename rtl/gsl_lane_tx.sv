// Lane transmit path

module gsl_lane_tx
  import gsl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Row from the multi-lane transmitter
  input logic      i_row_strobe,
  input gsl_word_t i_tx_word,
  input logic      i_tx_word_valid,

  // Lane control
  input  logic      i_tx_on,
  input  logic      i_use_row,
  input  gsl_word_t i_own_word,
  input  logic      i_standby,
  output logic      o_standby_done,

  // PHY transmit
  output logic [SYMBOL_W-1:0] o_phy_tx_symbol,
  output logic                o_phy_tx_k
);

  localparam gsl_word_t STANDBY_WORD = gsl_ctrl_word(CW_STANDBY, '0);
  localparam int unsigned REST_BYTES = BYTES_PER_WORD - 1;

  // Pick the word for the next row
  gsl_word_t word;

  logic      standby_loaded_r;
  logic      standby_rows_r;

  always_comb begin
    if (i_standby && !standby_loaded_r) word = STANDBY_WORD;
    else if (i_use_row && i_tx_word_valid) word = i_tx_word;
    else word = i_own_word;
  end

  // Serialize, byte 0 in the cycle after the strobe, zero while the transmitter is off
  logic [REST_BYTES-1:0][SYMBOL_W-1:0] rest_data_r;
  logic [REST_BYTES-1:0]               rest_k_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_tx_on) begin
      o_phy_tx_symbol <= '0;
      o_phy_tx_k      <= 1'b0;
    end else if (i_row_strobe) begin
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
      o_standby_done <= i_row_strobe && standby_rows_r;
      if (i_row_strobe) begin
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
`endif

endmodule
