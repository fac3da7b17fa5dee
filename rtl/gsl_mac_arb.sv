// MAC precedence arbiter

module gsl_mac_arb #(
    parameter int unsigned REQUESTS = 8,
    parameter int unsigned KEY_W    = 12,
    parameter int unsigned LEN_W    = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Registered requests
    input logic [REQUESTS-1:0]            i_request,
    input logic [REQUESTS-1:0][KEY_W-1:0] i_key,
    input logic [REQUESTS-1:0][LEN_W-1:0] i_len,

    // Decision on the compared requests
    input  logic [REQUESTS-1:0] i_allow,
    output logic [REQUESTS-1:0] o_winner,
    output logic [   LEN_W-1:0] o_len
);

  logic [REQUESTS-1:0]               request_r;
  logic [REQUESTS-1:0][   LEN_W-1:0] len_r;
  logic [REQUESTS-1:0][REQUESTS-1:0] beats_nxt;
  logic [REQUESTS-1:0][REQUESTS-1:0] beats_r;
  logic [REQUESTS-1:0]               candidate;

  // Compare every pair, the lower index wins a tie
  always_comb begin
    beats_nxt = '0;
    for (int a = 0; a < REQUESTS; a++) begin
      for (int b = 0; b < REQUESTS; b++) begin
        if (a < b) begin
          beats_nxt[a][b] = i_key[a] >= i_key[b];
        end else if (a > b) begin
          beats_nxt[a][b] = i_key[a] > i_key[b];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= '0;
      beats_r   <= '0;
      len_r     <= '0;
    end else begin
      request_r <= i_flush ? '0 : i_request;
      beats_r   <= beats_nxt;
      len_r     <= i_len;
    end
  end

  // Pick the request that beats every other allowed request
  assign candidate = request_r & i_allow;

  always_comb begin
    o_winner = '0;
    o_len    = '0;
    for (int a = 0; a < REQUESTS; a++) begin
      o_winner[a] = candidate[a];
      for (int b = 0; b < REQUESTS; b++) begin
        if (a != b && candidate[b] && !beats_r[a][b]) o_winner[a] = 1'b0;
      end
      if (o_winner[a]) o_len = o_len | len_r[a];
    end
  end

`ifndef SYNTHESIS
  // At most one winner, and one whenever a request is allowed
  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_winner));

  a_some_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|candidate) |-> (|o_winner));
`endif

endmodule
