// Sent frame counting unit testbench

module tb_tx_count;
  timeunit 1ns; timeprecision 100ps;

  import gsl_pkg::*;

  localparam int unsigned MAX_CYCLES = 200_000;
  localparam int unsigned ROW_CYCLES = 4;
  localparam int unsigned MAX_ROW = 4;
  localparam int unsigned RECENT = 4;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic                      link_up;
  logic                      restart;
  logic                      sdf_sent;
  logic                      sdf_first;
  logic                      sdf_bcast;
  logic      [     VC_W-1:0] sdf_vc;
  logic      [   SLOT_W-1:0] sdf_slot;
  logic                      framer_pull;
  logic                      row_strobe;
  gsl_word_t [NUM_LANES-1:0] lane_word;
  logic      [NUM_LANES-1:0] lane_word_valid;
  logic      [NUM_LANES-1:0] lane_row_sent;
  gsl_word_t                 framer_word;
  logic                      frame_resent;
  logic                      skip_row;
  logic      [NUM_LANES-1:0] lane_active;
  logic      [   NUM_VC-1:0] vc_tx_frame;
  logic                      bc_tx_frame;
  logic                      resent_event;
  logic                      retry_event;

  gsl_tx_count u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_link_up        (link_up),
      .i_restart        (restart),
      .i_sdf_sent       (sdf_sent),
      .i_sdf_first      (sdf_first),
      .i_sdf_bcast      (sdf_bcast),
      .i_sdf_vc         (sdf_vc),
      .i_sdf_slot       (sdf_slot),
      .i_framer_pull    (framer_pull),
      .i_row_strobe     (row_strobe),
      .i_lane_word      (lane_word),
      .i_lane_word_valid(lane_word_valid),
      .i_lane_row_sent  (lane_row_sent),
      .i_framer_word    (framer_word),
      .i_frame_resent   (frame_resent),
      .i_skip_row       (skip_row),
      .i_lane_active    (lane_active),
      .o_vc_tx_frame    (vc_tx_frame),
      .o_bc_tx_frame    (bc_tx_frame),
      .o_frame_resent   (resent_event),
      .o_retry_sent     (retry_event)
  );

  // Framer words
  typedef enum int {
    W_IDLE,
    W_DATA,
    W_CTRL,
    W_LOOKALIKE,
    W_START,
    W_RETRY
  } kind_e;

  typedef struct {
    kind_e             kind;
    logic              first;
    logic              bcast;
    logic [VC_W-1:0]   vc;
    logic [SLOT_W-1:0] slot;
    int                hold;
    gsl_word_t         word;
  } item_t;

  // Hold values for a scripted word: 0 random, 1 its lane starts it, 2 its lane does not
  localparam int HOLD_RANDOM = 0;
  localparam int HOLD_SENT = 1;
  localparam int HOLD_LOST = 2;

  // Reference model state
  logic  [RETRY_SLOTS-1:0] owed;
  logic  [     NUM_VC-1:0] expect_vc       [       16];
  logic                    expect_bc       [       16];
  logic                    expect_resent   [       16];
  logic                    expect_retry    [       16];

  // Stimulus state
  item_t                   waiting;
  logic                    waiting_new;
  item_t                   filling         [  MAX_ROW];
  int                      filling_lanes   [  MAX_ROW];
  int                      filling_count;
  int                      row_size;
  logic  [ ROW_CYCLES-1:0] row_pulls;
  int                      phase;
  item_t                   presented       [NUM_LANES];
  logic  [  NUM_LANES-1:0] presented_valid;
  logic                    classify_due;
  item_t                   script          [        $];
  logic  [     SLOT_W-1:0] next_slot;
  logic  [     SLOT_W-1:0] recent          [   RECENT];
  int                      recent_count;
  logic                    after_start;
  logic                    after_retry;
  logic  [     SLOT_W-1:0] retry_slot;
  logic                    random_link;
  int                      down_cycles;
  int                      up_cycles;
  int                      lane_loss;
  int                      reset_cycles;

  // Results and coverage
  int                      errors;
  int                      checks;
  int                      count_vc;
  int                      count_bc;
  int                      count_resent;
  int                      count_retry;
  int                      seen_owed_first;
  int                      seen_same_row;
  int                      seen_drop_first;
  int                      seen_lost_first;
  int                      seen_two_events;
  int                      seen_restart;

  // Build the link word of an item
  function automatic gsl_word_t make_word(input kind_e kind);
    gsl_word_t        word;
    logic      [31:0] noise;
    noise = $urandom;
    word.k = 4'b0001;
    word.d = {noise[31:16], 4'h0, noise[11:8], COMMA_CTRL};
    case (kind)
      W_IDLE: word.d[15:12] = CW_IDLE;
      W_DATA: begin
        word.k = 4'b0000;
        word.d = $urandom;
      end
      W_CTRL: begin
        word.d[15:12] = 4'($urandom_range(0, 11));
        if (word.d[15:12] inside {CW_SDF, CW_SBF, CW_RETRY}) word.d[15:12] = CW_ACK;
      end
      W_LOOKALIKE: begin
        // Carry a START or RETRY type where the K flags or the comma say it is no control word
        word.d[15:12] = ($urandom_range(0, 2) == 0) ? CW_RETRY :
                        ($urandom_range(0, 1) == 0) ? CW_SDF : CW_SBF;
        case ($urandom_range(0, 3))
          0: word.k = 4'b0000;
          1: word.k = 4'b0011;
          2: word.k = 4'b1001;
          default: word.d[7:0] = COMMA_ALIGN;
        endcase
      end
      W_START: word.d[15:12] = CW_SDF;
      default: word.d[15:12] = CW_RETRY;
    endcase
    return word;
  endfunction

  function automatic item_t make_item(input kind_e kind);
    item_t item;
    item.kind  = kind;
    item.first = 1'b0;
    item.bcast = 1'b0;
    item.vc    = '0;
    item.slot  = '0;
    item.hold  = HOLD_RANDOM;
    item.word  = make_word(kind);
    return item;
  endfunction

  // New frame in the next retry slot
  function automatic item_t new_frame(input int hold);
    item_t item;
    item       = make_item(W_START);
    item.first = 1'b1;
    item.bcast = ($urandom_range(0, 4) == 0);
    item.vc    = VC_W'($urandom);
    item.slot  = next_slot;
    item.hold  = hold;
    if (item.bcast) item.word.d[15:12] = CW_SBF;
    next_slot = next_slot + 1'b1;
    for (int index = RECENT - 1; index > 0; index--) recent[index] = recent[index-1];
    recent[0] = item.slot;
    if (recent_count < int'(RECENT)) recent_count++;
    return item;
  endfunction

  // Resent frame of a slot; its VC and kind do not matter to the count
  function automatic item_t resend(input logic [SLOT_W-1:0] slot, input int hold);
    item_t item;
    item       = make_item(W_START);
    item.slot  = slot;
    item.bcast = ($urandom_range(0, 3) == 0);
    item.vc    = VC_W'($urandom);
    item.hold  = hold;
    if (item.bcast) item.word.d[15:12] = CW_SBF;
    return item;
  endfunction

  function automatic logic [SLOT_W-1:0] recent_slot();
    if (recent_count == 0) return next_slot;
    return recent[$urandom_range(0, recent_count-1)];
  endfunction

  // Pick the framer's next word. No two STARTs are adjacent and RETRY is followed by a START,
  // so a row of four words holds at most two of each, as the framer's order gives.
  function automatic item_t next_item();
    item_t item;
    int    pick;
    if (!link_up) return make_item(($urandom_range(0, 3) == 0) ? W_CTRL : W_IDLE);
    if (after_retry) begin
      after_retry = 1'b0;
      after_start = 1'b1;
      return resend(retry_slot, HOLD_RANDOM);
    end
    if (script.size() != 0 && !(after_start && script[0].kind == W_START)) begin
      item = script.pop_front();
      if (item.kind == W_START && item.first) begin
        item = new_frame(item.hold);
      end
      after_start = (item.kind == W_START);
      return item;
    end
    if (script.size() != 0) begin
      after_start = 1'b0;
      return make_item(W_DATA);
    end
    pick = $urandom_range(0, 99);
    if (after_start || pick >= 40) begin
      after_start = 1'b0;
      pick = $urandom_range(0, 9);
      return make_item(pick < 5 ? W_DATA : pick < 8 ? W_CTRL : pick < 9 ? W_LOOKALIKE : W_IDLE);
    end
    after_start = 1'b1;
    if (pick < 25 || recent_count == 0) return new_frame(HOLD_RANDOM);
    if (pick < 32) return resend(recent_slot(), HOLD_RANDOM);
    after_start = 1'b0;
    after_retry = 1'b1;
    retry_slot  = (pick < 36) ? recent[0] : recent_slot();
    return make_item(W_RETRY);
  endfunction

  // Expected events of a row strobed in the cycle before, one START or sent RETRY per cycle
  task automatic classify_row();
    int starts = 0;
    int retries = 0;
    logic [SLOT_W-1:0] last_slot = '0;
    for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
      if (!presented_valid[lane]) continue;
      if (presented[lane].kind == W_START) begin
        item_t item = presented[lane];
        logic first = item.first || owed[item.slot];
        int due = (cycle + 1 + starts) % 16;
        if (item.first == 1'b0 && owed[item.slot] && lane_row_sent[lane]) seen_owed_first++;
        if (starts == 1 && item.slot == last_slot) seen_same_row++;
        if (lane_row_sent[lane]) begin
          if (!first) expect_resent[due] = 1'b1;
          else if (item.bcast) expect_bc[due] = 1'b1;
          else expect_vc[due] = NUM_VC'(1) << item.vc;
          owed[item.slot] = 1'b0;
        end else if (first) begin
          owed[item.slot] = 1'b1;
          seen_lost_first++;
        end
        last_slot = item.slot;
        starts++;
      end
      if (presented[lane].kind == W_RETRY && lane_row_sent[lane]) begin
        expect_retry[(cycle+1+retries)%16] = 1'b1;
        retries++;
      end
    end
    if (starts == 2 || retries == 2) seen_two_events++;
  endtask

  // Compare the events of this cycle with the model
  task automatic check_events();
    int slot = cycle % 16;
    checks++;
    if (vc_tx_frame !== expect_vc[slot] || bc_tx_frame !== expect_bc[slot] ||
        resent_event !== expect_resent[slot] || retry_event !== expect_retry[slot]) begin
      errors++;
      $display(
          "[%0d] FAIL events vc %b bc %b resent %b retry %b, expected vc %b bc %b resent %b retry %b",
          cycle, vc_tx_frame, bc_tx_frame, resent_event, retry_event, expect_vc[slot],
          expect_bc[slot], expect_resent[slot], expect_retry[slot]);
      $error("counter event mismatch");
    end
    count_vc += $countones(vc_tx_frame);
    count_bc += int'(bc_tx_frame);
    count_resent += int'(resent_event);
    count_retry += int'(retry_event);
    expect_vc[slot]     = '0;
    expect_bc[slot]     = 1'b0;
    expect_resent[slot] = 1'b0;
    expect_retry[slot]  = 1'b0;
  endtask

  task automatic clear_model();
    owed = '0;
    for (int index = 0; index < 16; index++) begin
      expect_vc[index]     = '0;
      expect_bc[index]     = 1'b0;
      expect_resent[index] = 1'b0;
      expect_retry[index]  = 1'b0;
    end
    waiting         = make_item(W_IDLE);
    waiting_new     = 1'b0;
    filling_count   = 0;
    row_size        = 4;
    row_pulls       = '1;
    phase           = 0;
    presented_valid = '0;
    classify_due    = 1'b0;
    after_start     = 1'b0;
    after_retry     = 1'b0;
    recent_count    = 0;
  endtask

  // Choose the data lanes and pull cycles of the row that starts now
  task automatic plan_row();
    logic [NUM_LANES-1:0] lanes;
    int                   count;
    if ($urandom_range(0, 15) == 0) row_size = $urandom_range(1, MAX_ROW);
    row_pulls = '0;
    count = 0;
    while (count < row_size) begin
      int index = $urandom_range(0, ROW_CYCLES - 1);
      if (!row_pulls[index]) begin
        row_pulls[index] = 1'b1;
        count++;
      end
    end
    lanes = '0;
    count = 0;
    while (count < row_size) begin
      int index = $urandom_range(0, NUM_LANES - 1);
      if (!lanes[index]) begin
        lanes[index] = 1'b1;
        count++;
      end
    end
    count = 0;
    for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
      if (lanes[lane]) filling_lanes[count++] = lane;
    end
    filling_count = 0;
  endtask

  // Drive one cycle: check the outputs, then set the inputs the DUT takes at the next edge
  task automatic step_cycle();
    logic scripted;
    @(negedge clk);
    cycle++;
    if (cycle > int'(MAX_CYCLES)) $fatal(1, "watchdog: %0d cycles", cycle);
    check_events();
    if (reset_cycles != 0) begin
      // Drop every event still due, because the reset clears the counting registers
      reset_cycles--;
      rst_n = 1'b0;
      script.delete();
      clear_model();
      row_strobe      = 1'b0;
      framer_pull     = 1'b0;
      sdf_sent        = 1'b0;
      frame_resent    = 1'b0;
      lane_row_sent   = '0;
      lane_word_valid = '0;
      framer_word     = waiting.word;
      return;
    end
    rst_n = 1'b1;

    // Link state
    restart = 1'b0;
    if (random_link) begin
      if (link_up) begin
        up_cycles++;
        if ($urandom_range(0, 399) == 0) link_up = 1'b0;
        down_cycles = 0;
      end else begin
        down_cycles++;
        if (down_cycles == 14 && $urandom_range(0, 2) == 0) begin
          restart = 1'b1;
          recent_count = 0;
          seen_restart++;
        end
        if (down_cycles > 16 && $urandom_range(0, 7) == 0) begin
          link_up = 1'b1;
          // Resume resends the newest frames
          if (recent_count != 0) script.push_back(resend(recent[0], HOLD_RANDOM));
        end
      end
    end

    // START waiting in the framer's output register
    sdf_sent     = waiting_new && waiting.kind == W_START;
    sdf_first    = waiting.first;
    sdf_bcast    = waiting.bcast;
    sdf_vc       = waiting.vc;
    sdf_slot     = waiting.slot;
    frame_resent = sdf_sent && !waiting.first;
    framer_word  = waiting.word;
    waiting_new  = 1'b0;

    // Row strobe and the lanes' report in the cycle after it
    row_strobe   = (phase == 0);
    lane_row_sent = '0;
    if (classify_due) begin
      for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
        if (presented_valid[lane] && lane_active[lane] && !skip_row) begin
          case (presented[lane].hold)
            HOLD_SENT: lane_row_sent[lane] = 1'b1;
            HOLD_LOST: lane_row_sent[lane] = 1'b0;
            default:   lane_row_sent[lane] = ($urandom_range(0, 99) >= lane_loss);
          endcase
        end
      end
      classify_row();
    end
    classify_due = row_strobe;
    if (row_strobe) begin
      scripted = 1'b0;
      lane_word_valid = '0;
      for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
        presented[lane] = make_item(W_CTRL);
        lane_word[lane] = presented[lane].word;
        lane_word_valid[lane] = ($urandom_range(0, 3) == 0);
      end
      for (int index = 0; index < filling_count; index++) begin
        presented[filling_lanes[index]] = filling[index];
        lane_word[filling_lanes[index]] = filling[index].word;
        lane_word_valid[filling_lanes[index]] = 1'b1;
        if (filling[index].hold != HOLD_RANDOM) scripted = 1'b1;
      end
      presented_valid = lane_word_valid;
      skip_row = !scripted && ($urandom_range(0, 31) == 0);
      for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
        lane_active[lane] = scripted || ($urandom_range(0, 19) != 0);
      end
      plan_row();
    end else begin
      skip_row        = $urandom_range(0, 1);
      lane_active     = NUM_LANES'($urandom);
      lane_word_valid = NUM_LANES'($urandom);
      for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
        lane_word[lane] = make_word(kind_e'($urandom_range(0, 5)));
      end
    end

    // Pull of the multi-lane transmitter
    framer_pull = row_pulls[phase] && (filling_count < row_size);
    if (framer_pull) begin
      filling[filling_count++] = waiting;
      waiting = next_item();
      waiting_new = 1'b1;
    end else if (!link_up && waiting.kind != W_IDLE) begin
      // Replace the waiting word by IDLE at link-down
      if (waiting.kind == W_START && waiting.first) begin
        owed[waiting.slot] = 1'b1;
        seen_drop_first++;
      end
      if (waiting.kind == W_RETRY) after_retry = 1'b0;
      waiting = make_item(W_IDLE);
    end
    if (restart) owed = '0;
    phase = (phase + 1) % ROW_CYCLES;
  endtask

  task automatic step(input int count);
    repeat (count) step_cycle();
  endtask

  // Hold the block in reset from the next cycle on, in mid-traffic
  task automatic block_reset(input int length);
    reset_cycles = length;
    step(length + 1);
  endtask

  // Scripted sequence: a first START, RETRY and the resent START of its slot
  task automatic same_slot_script(input int gap, input int first_hold);
    item_t item;
    for (int index = 0; index < gap; index++) script.push_back(make_item(W_DATA));
    item = make_item(W_START);
    item.first = 1'b1;
    item.hold = first_hold;
    script.push_back(item);
    item = make_item(W_RETRY);
    script.push_back(item);
    item = make_item(W_START);
    item.first = 1'b0;
    item.hold = HOLD_SENT;
    script.push_back(item);
  endtask

  task automatic run_script();
    while (script.size() != 0 || after_retry) begin
      // Fill in the slot of a scripted resend as the RETRY before it is taken
      if (script.size() != 0 && script[0].kind == W_START && !script[0].first &&
          script[0].hold == HOLD_SENT) begin
        script[0].slot = recent[0];
      end
      step_cycle();
    end
    step(12);
  endtask

  task automatic report_progress(input string name);
    $display("[%0d]   %s: VC frames %0d, broadcast frames %0d, resent %0d, RETRY %0d", cycle, name,
             count_vc, count_bc, count_resent, count_retry);
  endtask

  initial begin
    cycle           = 0;
    errors          = 0;
    checks          = 0;
    count_vc        = 0;
    count_bc        = 0;
    count_resent    = 0;
    count_retry     = 0;
    seen_owed_first = 0;
    seen_same_row   = 0;
    seen_drop_first = 0;
    seen_lost_first = 0;
    seen_two_events = 0;
    seen_restart    = 0;
    next_slot       = '0;
    random_link     = 1'b0;
    link_up         = 1'b0;
    restart         = 1'b0;
    lane_loss       = 10;
    down_cycles     = 0;
    up_cycles       = 0;
    rst_n           = 1'b0;
    clear_model();
    sdf_sent        = 1'b0;
    sdf_first       = 1'b0;
    sdf_bcast       = 1'b0;
    sdf_vc          = '0;
    sdf_slot        = '0;
    frame_resent    = 1'b0;
    framer_pull     = 1'b0;
    row_strobe      = 1'b0;
    lane_word       = '0;
    lane_word_valid = '0;
    lane_row_sent   = '0;
    framer_word     = waiting.word;
    skip_row        = 1'b0;
    lane_active     = '0;
    reset_cycles    = 4;
    step(4);
    $display("tb_tx_count: reset released");

    // First and resent STARTs of one slot, in one row or across two
    $display("[%0d] test: first START not started, RETRY and the resent START of its slot", cycle);
    link_up = 1'b1;
    for (int round = 0; round < 24; round++) begin
      row_size = 4;
      same_slot_script(round % 4, HOLD_LOST);
      run_script();
    end
    report_progress("lost first START");

    $display("[%0d] test: first START started, RETRY and the resent START of its slot", cycle);
    for (int round = 0; round < 24; round++) begin
      row_size = 1 + round % 4;
      same_slot_script(round % 4, HOLD_SENT);
      run_script();
    end
    report_progress("sent first START");

    // Random traffic on a steady link, then with link-down, restart and resume
    $display("[%0d] test: random traffic on a steady link", cycle);
    step(20_000);
    report_progress("steady link");

    $display("[%0d] test: random traffic with link-down, restart and resume", cycle);
    random_link = 1'b1;
    lane_loss = 25;
    step(60_000);
    report_progress("link-down");

    // Block reset in mid-traffic, then traffic from the first cycle after it
    $display("[%0d] test: block reset in mid-traffic", cycle);
    for (int round = 0; round < 20; round++) begin
      step($urandom_range(50, 400));
      block_reset($urandom_range(1, 5));
    end
    step(2_000);
    report_progress("block reset");

    random_link = 1'b0;
    link_up = 1'b1;
    step(40);
    $display("tb_tx_count: owed first counted %0d, same-slot rows %0d, dropped first %0d",
             seen_owed_first, seen_same_row, seen_drop_first);
    $display("tb_tx_count: lost first %0d, two-event rows %0d, restarts %0d", seen_lost_first,
             seen_two_events, seen_restart);
    if (seen_owed_first == 0 || seen_same_row == 0 || seen_drop_first == 0 ||
        seen_lost_first == 0 || seen_two_events == 0 || seen_restart == 0) begin
      $display("[%0d] FAIL a case of the count was never reached", cycle);
      errors++;
    end
    $display("tb_tx_count: %0d cycles, %0d checks, %0d failures", cycle, checks, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
