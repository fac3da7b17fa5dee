// One link restart per reset

localparam logic [11:0] REG_LINK_RESTARTS = 12'h2A0;

// Block resets in mid-traffic, alternating between the ends. Each reset must give exactly
// one link-up at each end, seen on the wire, and one count in RESTARTS at each end, which
// for the reset end is its first count since the reset. Losses are bounded by the model,
// which is told of one restart per reset.
task automatic test_restart_per_reset();
  localparam int RESETS = 6;
  localparam int SETTLE_CYCLES = 4000;
  int side;
  int other;
  int reset_cycles;
  int restarts_before;
  int restarts_reset_side;
  int restarts_other_side;
  int ups_before[2];
  int ups[2];
  int cut_before[2];
  int lost_before[2];
  lane_count = 4;
  max_skew = 8;
  gap_percent = 20;
  ready_percent = 75;
  start_link();
  link_up_trace = 1;
  for (int index = 0; index < RESETS; index++) begin
    side = index % 2;
    other = 1 - side;
    reset_cycles = 4 + int'($urandom % 29);

    // Reset one end with traffic flowing both ways
    load_traffic(10, 2'b11);
    wait_frames(A, 8, 40000);
    wait_frames(B, 8, 40000);
    read_counter(other, REG_LINK_RESTARTS, restarts_before);
    ups_before = link_ups_seen;
    for (int end_side = 0; end_side < 2; end_side++) begin
      cut_before[end_side]  = scoreboard.cut_count[end_side];
      lost_before[end_side] = scoreboard.lost_count[end_side];
    end
    block_reset(side, reset_cycles);

    // Let a late second restart show, then drain
    wait_link_up();
    repeat (SETTLE_CYCLES) @(posedge clk);
    load_traffic(3, 2'b11);
    drain(200000);

    // Check one link-up and one restart at each end
    read_counter(side, REG_LINK_RESTARTS, restarts_reset_side);
    read_counter(other, REG_LINK_RESTARTS, restarts_other_side);
    restarts_other_side -= restarts_before;
    foreach (ups[end_side]) ups[end_side] = link_ups_seen[end_side] - ups_before[end_side];
    $display(
        "RESULT %s: reset %0d of side %0d for %0d cycles: restarts %0d at the reset side, %0d at the other, link-ups on the wire A %0d B %0d, cut %0d/%0d, lost %0d/%0d",
        test_name, index, side, reset_cycles, restarts_reset_side, restarts_other_side, ups[A],
        ups[B], scoreboard.cut_count[A] - cut_before[A], scoreboard.cut_count[B] - cut_before[B],
        scoreboard.lost_count[A] - lost_before[A], scoreboard.lost_count[B] - lost_before[B]);
    if (restarts_reset_side != 1) begin
      check_failed($sformatf(
                   "reset %0d: side %0d counts %0d restarts since its reset, expected 1",
                   index,
                   side,
                   restarts_reset_side
                   ));
    end
    if (restarts_other_side != 1) begin
      check_failed($sformatf(
                   "reset %0d of side %0d: side %0d counts %0d restarts, expected 1",
                   index,
                   side,
                   other,
                   restarts_other_side
                   ));
    end
    for (int end_side = 0; end_side < 2; end_side++) begin
      if (ups[end_side] != 1) begin
        check_failed($sformatf(
                     "reset %0d of side %0d: side %0d went up %0d times on the wire, expected 1",
                     index,
                     side,
                     end_side,
                     ups[end_side]
                     ));
      end
    end
  end
  finish();
endtask

initial begin
  wait (armed_test.len() > 0);
  if (armed_test == "restart_per_reset") test_restart_per_reset();
end

// Name the tests started here
function automatic bit known_restart_test(string name);
  return name == "restart_per_reset";
endfunction
