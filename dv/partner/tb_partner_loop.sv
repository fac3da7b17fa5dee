// Two link partners back to back

module tb_partner_loop;
  import gsl_partner_words_pkg::*;
  import gsl_partner_pkg::*;
  import gsl_tb_phy_pkg::gsl_tb_phy_dir;

  logic                     clk;
  longint                   cycle;
  string                    test_name;
  pt_scoreboard             scoreboard;
  gsl_partner               side       [2];
  gsl_tb_phy_dir            phy        [2];

  // Symbols and handshakes between the two partners
  logic          [4:0][7:0] tx_symbol  [2];
  logic          [4:0]      tx_k       [2];
  logic          [4:0]      tx_request [2];
  logic          [4:0]      rx_request [2];
  logic          [4:0]      tx_ack     [2];
  logic          [4:0]      rx_ack     [2];
  logic          [4:0][7:0] rx_symbol  [2];
  logic          [4:0]      rx_k       [2];
  logic          [4:0]      rx_error   [2];
  logic          [4:0]      rx_valid   [2];
  logic          [4:0]      detect     [2];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    scoreboard = new();
    for (int s = 0; s < 2; s++) begin
      side[s] = new(s == 0 ? "side A" : "side B", scoreboard);
      side[s].source_direction = s;
      side[s].sink_direction = 1 - s;
      phy[s] = new(s == 0 ? "phy A->B" : "phy B->A");
      tx_symbol[s] = '0;
      tx_k[s] = '0;
      tx_request[s] = '1;
      rx_request[s] = '1;
      tx_ack[s] = '1;
      rx_ack[s] = '1;
      rx_symbol[s] = '0;
      rx_k[s] = '0;
      rx_error[s] = '0;
      rx_valid[s] = '0;
      detect[s] = '0;
    end
  end

  // Step both partners and both channels
  always @(posedge clk) begin
    logic [4:0] ack_tx;
    logic [4:0] ack_rx;
    cycle = cycle + 1;
    for (int s = 0; s < 2; s++) begin
      phy[s].clock(tx_symbol[s], tx_k[s], tx_request[s], rx_request[1-s], cycle, rx_symbol[1-s],
                   rx_k[1-s], rx_error[1-s], rx_valid[1-s], ack_tx, ack_rx, detect[1-s]);
      tx_ack[s] = ack_tx;
      rx_ack[1-s] = ack_rx;
    end
    for (int s = 0; s < 2; s++) begin
      side[s].clock(rx_symbol[s], rx_k[s], rx_error[s], rx_valid[s], tx_ack[s], rx_ack[s],
                    detect[s], tx_symbol[s], tx_k[s], tx_request[s], rx_request[s]);
    end
    if (cycle % 5000 == 0) begin
      $display("[%0d] progress: delivered A->B %0d, B->A %0d, waiting %0d", cycle,
               scoreboard.delivered[0], scoreboard.delivered[1], scoreboard.firm_left());

    end
    if (cycle > 400000) $fatal(1, "FAIL %s: watchdog", test_name);
  end

  task automatic give_up(longint start, int limit, string what);
    if (cycle - start > limit) $fatal(1, "FAIL %s: %s within %0d cycles", test_name, what, limit);
  endtask

  task automatic load(int packets, int min_length, int max_length);
    for (int s = 0; s < 2; s++) begin
      for (int vc = 0; vc < PT_VCS; vc++) begin
        for (int i = 0; i < packets; i++) begin
          void'(side[s].send_packet(vc, min_length + int'($urandom % (max_length - min_length + 1)),
                                    $urandom % 100 < 5));
        end
      end
    end
  endtask

  task automatic drain(int limit);
    longint start;
    start = cycle;
    while (scoreboard.firm_left() > 0 || side[0].stream_words() > 0 ||
           side[1].stream_words() > 0) begin
      @(posedge clk);
      give_up(start, limit, "packets not delivered");
    end
    repeat (1000) @(posedge clk);
    scoreboard.purge();
  endtask

  task automatic start(logic [4:0] map, int skew);
    for (int s = 0; s < 2; s++) begin
      side[s].tx_map = map;
      side[s].sleep_unmapped = map != 5'h0F;
      side[s].sink_ready_percent = 70;
      phy[s].set_channel(8, skew, 64);
    end
    while (side[0].link_state != LINK_UP || side[1].link_state != LINK_UP) @(posedge clk);
    $display("[%0d] link up", cycle);
  endtask

  task automatic finish();
    for (int s = 0; s < 2; s++)
      $display("RESULT %s: %s: %s", test_name, side[s].name, side[s].summary());
    $display("RESULT %s: delivered %0d/%0d, cut %0d/%0d, lost %0d/%0d", test_name,
             scoreboard.delivered[0], scoreboard.delivered[1], scoreboard.cut[0],
             scoreboard.cut[1], scoreboard.lost[0], scoreboard.lost[1]);
    if (scoreboard.errors != 0) $fatal(1, "FAIL %s: scoreboard errors", test_name);
    if (side[0].design_errors + side[1].design_errors != 0) begin
      $fatal(1, "FAIL %s: protocol faults", test_name);
    end
    $display("PASS %s", test_name);
    $finish;
  endtask

  initial begin
    longint mark;
    cycle = 0;
    @(posedge clk);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "loop_one_lane";
    side[0].trace = $test$plusargs("TRACE_A");
    side[1].trace = $test$plusargs("TRACE_B");
    case (test_name)
      "loop_one_lane": begin
        start(5'h01, 0);
        load(8, 1, 300);
        drain(200000);
      end
      "loop_four_lanes": begin
        start(5'h0F, 32);
        load(20, 1, 300);
        drain(200000);
      end
      "loop_errors": begin
        start(5'h0F, 32);
        load(30, 1, 600);
        repeat (3000) @(posedge clk);
        side[0].damage_mode = DAMAGE_CORRUPT;
        side[0].damage_kind = PT_END;
        while (side[0].damage_hits == 0) @(posedge clk);
        repeat (2000) @(posedge clk);
        side[1].damage_mode = DAMAGE_DROP;
        side[1].damage_kind = PT_NACK;
        side[1].reject_frames = 1;
        while (side[1].damage_hits == 0) @(posedge clk);
        repeat (2000) @(posedge clk);
        side[0].retry_idle_words = 8;
        side[0].damage_mode = DAMAGE_CORRUPT;
        side[0].damage_kind = PT_DATA;
        while (side[0].damage_hits == 0) @(posedge clk);
        drain(200000);
      end
      "loop_reset": begin
        start(5'h0F, 16);
        load(20, 200, 1000);
        repeat (4000) @(posedge clk);
        for (int d = 0; d < 2; d++) begin
          for (int vc = 0; vc < PT_VCS; vc++) scoreboard.mark_all_at_risk(d, vc);
        end
        side[0].soft_reset();
        mark = cycle;
        while (side[1].restarts < 2) begin
          @(posedge clk);
          give_up(mark, 20000, "no restart");
        end
        drain(200000);
      end
      "loop_overrun": begin
        start(5'h0F, 0);
        side[1].sink_stall[0] = 1;
        side[1].credit_check = 0;
        for (int i = 0; i < 8; i++) void'(side[0].send_packet(0, 400, 0));
        while (!(side[0].credit(0) == 0 && side[0].block_fct[0] > 0)) @(posedge clk);
        repeat (200) @(posedge clk);
        side[0].overrun_vc = 0;
        while (side[0].resumes == 0) @(posedge clk);
        repeat (500) @(posedge clk);
        side[1].sink_stall[0] = 0;
        if (side[1].credit_violations != 1) $fatal(1, "FAIL %s: no credit violation", test_name);
        if (side[0].nacks_received != 0)
          $fatal(1, "FAIL %s: the violation's NACK went out", test_name);
        drain(200000);
      end
      default: $fatal(1, "FAIL: unknown test %s", test_name);
    endcase
    finish();
  end

endmodule
