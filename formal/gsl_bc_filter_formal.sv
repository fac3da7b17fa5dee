// Broadcast filter forwarding proof harness

module gsl_bc_filter_formal
  import gsl_pkg::*;
#(
    parameter  int unsigned PROOF_CHANNELS  = 4,
    parameter  int unsigned PROOF_UNIT      = 8,
    parameter  int unsigned PROOF_STAMP_W   = 4,
    localparam int unsigned PROOF_CHANNEL_W = $clog2(PROOF_CHANNELS)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic [        TIMER_W-1:0] i_min_interval,
    input logic [        TIMER_W-1:0] i_timeout,
    input logic                       i_valid,
    input logic                       i_port,
    input logic [PROOF_CHANNEL_W-1:0] i_channel,
    input logic [  PROOF_STAMP_W-1:0] i_stamp,
    input logic                       i_tag
);

  localparam int unsigned QUARTER = 2 ** (PROOF_STAMP_W - 2);
  localparam int unsigned ENTRY_W = PROOF_STAMP_W + 2;
  localparam int unsigned STORE_W = ENTRY_W + ECC_W;

  logic [  PROOF_STAMP_W-1:0] now;
  logic                       sweep_slot;
  logic                       done;
  logic                       done_port;
  logic                       accept;
  logic                       tag;
  logic                       ecc_single;
  logic                       ecc_double;
  logic [PROOF_CHANNEL_W-1:0] ecc_channel;

  gsl_bc_filter #(
      .CHANNELS (PROOF_CHANNELS),
      .TIME_UNIT(PROOF_UNIT),
      .STAMP_W  (PROOF_STAMP_W),
      .TAG_W    (1)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_min_interval(i_min_interval),
      .i_timeout     (i_timeout),
      .o_now         (now),
      .o_sweep_slot  (sweep_slot),
      .i_valid       (i_valid),
      .i_port        (i_port),
      .i_channel     (i_channel),
      .i_stamp       (i_stamp),
      .i_tag         (i_tag),
      .o_done        (done),
      .o_done_port   (done_port),
      .o_accept      (accept),
      .o_tag         (tag),
      .o_ecc_single  (ecc_single),
      .o_ecc_double  (ecc_double),
      .o_ecc_channel (ecc_channel)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Keep the limits to a quarter of the stamp range and requests out of the sweep slot
  always_comb begin
    assume ((32'(i_min_interval) <= QUARTER) && (32'(i_timeout) <= QUARTER));
    assume (!(sweep_slot && i_valid));
  end

  // Keep each channel's entry as the last decision left it
  logic [PROOF_CHANNELS-1:0]              model_valid_r;
  logic [PROOF_CHANNELS-1:0][ENTRY_W-1:0] model_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_valid_r <= '0;
    end else if (u_dut.result.lookup) begin
      model_valid_r[u_dut.result.channel] <= u_dut.result.valid;
      model_entry_r[u_dut.result.channel] <= u_dut.result.entry;
    end
  end

  // Encode each model entry as the table stores it
  logic [PROOF_CHANNELS-1:0][CODEWORD_W-1:0] model_code;
  logic [PROOF_CHANNELS-1:0][   STORE_W-1:0] model_store;

  for (genvar channel = 0; channel < PROOF_CHANNELS; channel++) begin : g_code
    gsl_secded_enc u_enc (
        .i_data    (WORD_W'(model_entry_r[channel])),
        .o_codeword(model_code[channel])
    );

    assign model_store[channel] = {
      model_code[channel][CODEWORD_W-1-:ECC_W], model_code[channel][ENTRY_W-1:0]
    };
  end

  // Tie the valid bits and the table to the model, one write behind
  logic [PROOF_CHANNELS-1:0] valid_ok;
  logic [PROOF_CHANNELS-1:0] table_ok;

  always_comb begin
    for (int channel = 0; channel < PROOF_CHANNELS; channel++) begin
      valid_ok[channel] = (u_dut.history_r[0].lookup &&
                           (32'(u_dut.history_r[0].channel) == channel)) ||
                          (u_dut.valid_r[channel] == model_valid_r[channel]);
      table_ok[channel] = !model_valid_r[channel] ||
                          (u_dut.history_r[0].write &&
                           (32'(u_dut.history_r[0].channel) == channel)) ||
                          (u_dut.u_table.mem_r[channel] == model_store[channel]);
    end
  end

  // Check that every decision sees the last decision of its channel
  always_comb begin
    if (i_rst_n && u_dut.lookup_d) begin
      a_no_lost_update :
      assert ((u_dut.entry_valid == model_valid_r[u_dut.channel_d]) &&
              (!u_dut.entry_valid || (u_dut.entry == model_entry_r[u_dut.channel_d])));
      a_no_ecc_error : assert (!ecc_single && !ecc_double);
    end
    if (i_rst_n) begin
      h_valid : assert (&valid_ok);
      h_table : assert (&table_ok);
    end
  end

  // Reach two requests on one channel in adjacent cycles that both pass
  logic                       request_r;
  logic [PROOF_CHANNEL_W-1:0] request_channel_r;

  always_ff @(posedge i_clk) begin
    request_r         <= i_rst_n && u_dut.lookup_d && !u_dut.sweep_d && accept;
    request_channel_r <= u_dut.channel_d;
  end

  always_comb begin
    if (i_rst_n) begin
      c_adjacent :
      cover (u_dut.lookup_d && !u_dut.sweep_d && accept && request_r &&
             (request_channel_r == u_dut.channel_d));
    end
  end

endmodule
