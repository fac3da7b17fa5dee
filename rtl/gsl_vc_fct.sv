// FCT request scheduler

module gsl_vc_fct
  import gsl_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_link_up,
    input  logic                                    i_restart,
    input  logic                                    i_resync,
    input  logic [     NUM_VC-1:0][FCT_COUNT_W-1:0] i_fct_count,
    output logic                                    o_fct_req,
    output logic [       VC_W-1:0]                  o_fct_vc,
    output logic [FCT_COUNT_W-1:0]                  o_fct_count,
    input  logic                                    i_fct_sent
);

  localparam int unsigned REFRESH_W = $clog2(FCT_REFRESH_CYCLES);
  localparam int unsigned STAGGER_CYCLES = FCT_REFRESH_CYCLES / NUM_VC;

  logic [     NUM_VC-1:0][FCT_COUNT_W-1:0] sent_count_r;
  logic [     NUM_VC-1:0][  REFRESH_W-1:0] timer_r;
  logic [     NUM_VC-1:0]                  refresh_r;
  logic [     NUM_VC-1:0]                  pending;
  logic                                    req_r;
  logic [       VC_W-1:0]                  req_vc_r;
  logic [FCT_COUNT_W-1:0]                  req_count_r;
  logic [       VC_W-1:0]                  last_vc_r;
  logic                                    pick_valid;
  logic [       VC_W-1:0]                  pick_vc;

  // Send a count that changed or has not gone out for a refresh period
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    assign pending[vc] = (i_fct_count[vc] != sent_count_r[vc]) || refresh_r[vc];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        timer_r[vc]   <= REFRESH_W'(vc * STAGGER_CYCLES);
        refresh_r[vc] <= 1'b0;
      end else if (i_fct_sent && (req_vc_r == VC_W'(vc))) begin
        timer_r[vc]   <= '0;
        refresh_r[vc] <= 1'b0;
      end else begin
        timer_r[vc] <= timer_r[vc] + 1'b1;
        if (timer_r[vc] == '1) refresh_r[vc] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_restart || i_resync) begin
        sent_count_r[vc] <= '0;
      end else if (i_fct_sent && (req_vc_r == VC_W'(vc))) begin
        sent_count_r[vc] <= req_count_r;
      end
    end
  end

  // Round robin from the VC after the last one sent
  always_comb begin
    pick_valid = 1'b0;
    pick_vc    = '0;
    for (int offset = NUM_VC; offset >= 1; offset--) begin
      if (pending[VC_W'(32'(last_vc_r)+offset)]) begin
        pick_valid = 1'b1;
        pick_vc    = VC_W'(32'(last_vc_r) + offset);
      end
    end
  end

  // Request held stable until sent, dropped when counts restart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_resync) begin
      req_r     <= 1'b0;
      last_vc_r <= VC_W'(NUM_VC - 1);
    end else if (req_r) begin
      if (i_fct_sent) begin
        req_r     <= 1'b0;
        last_vc_r <= req_vc_r;
      end
    end else if (pick_valid) begin
      req_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!req_r) begin
      req_vc_r    <= pick_vc;
      req_count_r <= i_fct_count[pick_vc];
    end
  end

  assign o_fct_req   = req_r && i_link_up;
  assign o_fct_vc    = req_vc_r;
  assign o_fct_count = req_count_r;

`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart || i_resync)
    o_fct_req && !i_fct_sent |=> req_r && $stable(
      {o_fct_vc, o_fct_count}
  ));

  a_sent_only_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fct_sent |-> o_fct_req);
`endif

endmodule
