// Broadcast acceptance filter

module gsl_bc_filter
  import gsl_pkg::*;
#(
    parameter int unsigned TIME_UNIT = BC_TIME_UNIT_DEFAULT,
    parameter int unsigned STAMP_W   = BC_STAMP_W_DEFAULT
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [     TIMER_W-1:0] i_min_interval,
    input  logic [     TIMER_W-1:0] i_timeout,
    input  logic                    i_link_valid,
    input  logic [BC_CHANNEL_W-1:0] i_link_channel,
    input  logic                    i_local_valid,
    input  logic [BC_CHANNEL_W-1:0] i_local_channel,
    output logic                    o_link_done,
    output logic                    o_link_accept,
    output logic                    o_local_done,
    output logic                    o_local_accept
);

  localparam int unsigned PORTS = 2;
  localparam int unsigned PORT_LINK = 0;
  localparam int unsigned PORT_LOCAL = 1;
  localparam int unsigned UNIT_W = $clog2(TIME_UNIT);
  localparam int unsigned AGE_W = (STAMP_W > TIMER_W) ? STAMP_W : TIMER_W;
  localparam int unsigned QUARTER = 2 ** (STAMP_W - 2);

  // Time base and sweep
  logic [      UNIT_W-1:0]                   unit_count_r;
  logic                                      unit_end;
  logic [     STAMP_W-1:0]                   now_r;
  logic                                      stepped_r;
  logic [BC_CHANNEL_W-1:0]                   sweep_channel_r;

  // Channel table
  logic [ BC_CHANNELS-1:0]                   accepted_r;
  logic [ BC_CHANNELS-1:0]                   expired_r;
  logic [ BC_CHANNELS-1:0]                   port_r;
  logic [ BC_CHANNELS-1:0][     STAMP_W-1:0] stamp_r;

  // Read stage
  logic [       PORTS-1:0]                   valid_a;
  logic [       PORTS-1:0][BC_CHANNEL_W-1:0] channel_a;
  logic [       PORTS-1:0][     STAMP_W-1:0] age_a;

  // Decide stage
  logic [       PORTS-1:0]                   valid_b;
  logic [       PORTS-1:0][BC_CHANNEL_W-1:0] channel_b;
  logic [       PORTS-1:0]                   seen_b;
  logic [       PORTS-1:0]                   expired_b;
  logic [       PORTS-1:0]                   same_port_b;
  logic [       PORTS-1:0][     STAMP_W-1:0] age_b;
  logic [       PORTS-1:0][     STAMP_W-1:0] stamp_b;
  logic [       PORTS-1:0]                   stepped_b;
  logic [       PORTS-1:0]                   pass;
  logic [       PORTS-1:0]                   write;

  // Writes of the last edge
  logic [       PORTS-1:0]                   wrote_r;
  logic [       PORTS-1:0][BC_CHANNEL_W-1:0] wrote_channel_r;

  // Sweep decide stage
  logic                                      sweep_b;
  logic [BC_CHANNEL_W-1:0]                   sweep_channel_b;
  logic                                      sweep_old_b;
  logic                                      sweep_mark;
  logic [             1:0]                   sweep_quarters;

  // Count time units from block reset
  assign unit_end = (unit_count_r == UNIT_W'(TIME_UNIT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_count_r    <= '0;
      now_r           <= '0;
      stepped_r       <= 1'b0;
      sweep_channel_r <= '0;
    end else begin
      stepped_r <= unit_end;
      if (unit_end) begin
        unit_count_r    <= '0;
        now_r           <= now_r + 1'b1;
        sweep_channel_r <= sweep_channel_r + 1'b1;
      end else begin
        unit_count_r <= unit_count_r + 1'b1;
      end
    end
  end

  // Register the requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_a <= '0;
    end else begin
      valid_a <= {i_local_valid, i_link_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    channel_a[PORT_LINK]  <= i_link_channel;
    channel_a[PORT_LOCAL] <= i_local_channel;
  end

  // Read the table and age each request
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      age_a[port] = now_r - stamp_r[channel_a[port]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_b <= '0;
    end else begin
      valid_b <= valid_a;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      channel_b[port]   <= channel_a[port];
      seen_b[port]      <= accepted_r[channel_a[port]];
      expired_b[port]   <= expired_r[channel_a[port]];
      same_port_b[port] <= (port_r[channel_a[port]] == 1'(port));
      age_b[port]       <= age_a[port];
      stamp_b[port]     <= now_r;
      stepped_b[port]   <= stepped_r;
    end
  end

  // Apply both limits to one age
  function automatic logic pass_age(input logic same_port, input logic [AGE_W-1:0] age,
                                    input logic [TIMER_W-1:0] min_interval,
                                    input logic [TIMER_W-1:0] timeout);
    return (same_port && (age >= AGE_W'(min_interval))) || (age >= AGE_W'(timeout));
  endfunction

  // Decide each request, link first
  // A channel written at the last edge was read stale, so its entry is rebuilt from that
  // write. Its age is then zero, or one when a time unit ended in between.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic table_pass;
      logic wrote_link;
      logic wrote_local;
      logic [AGE_W-1:0] recent_age;

      table_pass = !seen_b[port] || expired_b[port] ||
        pass_age(same_port_b[port], AGE_W'(age_b[port]), i_min_interval, i_timeout);
      recent_age = AGE_W'(stepped_b[port]);
      wrote_link = wrote_r[PORT_LINK] && (wrote_channel_r[PORT_LINK] == channel_b[port]);
      wrote_local = wrote_r[PORT_LOCAL] && (wrote_channel_r[PORT_LOCAL] == channel_b[port]);

      if (wrote_local) begin
        pass[port] = pass_age(port == PORT_LOCAL, recent_age, i_min_interval, i_timeout);
      end else if (wrote_link) begin
        pass[port] = pass_age(port == PORT_LINK, recent_age, i_min_interval, i_timeout);
      end else begin
        pass[port] = table_pass;
      end
    end

    // Let the local request see a link accept on its channel in this cycle
    if (valid_b[PORT_LINK] && pass[PORT_LINK] &&
        (channel_b[PORT_LINK] == channel_b[PORT_LOCAL])) begin
      pass[PORT_LOCAL] = (i_timeout == '0);
    end

    write = valid_b & pass;
  end

  // Check one channel per time unit for an age past a quarter of the stamp range
  assign sweep_quarters = now_r[STAMP_W-1-:2] - stamp_r[sweep_channel_r][STAMP_W-1-:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_b <= 1'b0;
    end else begin
      sweep_b <= unit_end;
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_channel_b <= sweep_channel_r;
    sweep_old_b     <= accepted_r[sweep_channel_r] && (sweep_quarters >= 2'd2);
  end

  assign sweep_mark = sweep_b && sweep_old_b &&
                      !(wrote_r[PORT_LINK] && (wrote_channel_r[PORT_LINK] == sweep_channel_b)) &&
                      !(wrote_r[PORT_LOCAL] && (wrote_channel_r[PORT_LOCAL] == sweep_channel_b));

  // Update the table, local after link so it wins on a shared channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      expired_r  <= '0;
    end else begin
      if (sweep_mark) expired_r[sweep_channel_b] <= 1'b1;
      for (int port = 0; port < PORTS; port++) begin
        if (write[port]) begin
          accepted_r[channel_b[port]] <= 1'b1;
          expired_r[channel_b[port]]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (write[port]) begin
        port_r[channel_b[port]]  <= 1'(port);
        stamp_r[channel_b[port]] <= stamp_b[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrote_r <= '0;
    end else begin
      wrote_r <= write;
    end
  end

  always_ff @(posedge i_clk) begin
    wrote_channel_r <= channel_b;
  end

  assign o_link_done    = valid_b[PORT_LINK];
  assign o_link_accept  = pass[PORT_LINK];
  assign o_local_done   = valid_b[PORT_LOCAL];
  assign o_local_accept = pass[PORT_LOCAL];

`ifndef SYNTHESIS
  initial begin
    assert (TIME_UNIT >= 2)
    else $error("gsl_bc_filter: TIME_UNIT must be at least 2");
    assert (QUARTER >= BC_CHANNELS)
    else $error("gsl_bc_filter: STAMP_W too narrow for one sweep per quarter");
  end

  // A limit above a quarter of the stamp range could meet an expired channel
  a_limits_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(i_min_interval) <= QUARTER) && (32'(i_timeout) <= QUARTER));

  // An entry that has not expired is never within a quarter of wrapping
  a_stamp_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_b[PORT_LINK] && seen_b[PORT_LINK] && !expired_b[PORT_LINK]
    |-> (32'(age_b[PORT_LINK]) < 3 * QUARTER));

  a_first_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_b[PORT_LINK] && !seen_b[PORT_LINK] && !wrote_r[PORT_LINK] && !wrote_r[PORT_LOCAL]
    |-> pass[PORT_LINK]);

  a_expired_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expired_r[sweep_channel_r] |-> accepted_r[sweep_channel_r]);
`endif

endmodule
