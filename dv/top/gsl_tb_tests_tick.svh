// Schedule tick races

// Frames of side A seen while a phase records them
typedef struct {
  bit     broadcast;
  bit     first;
  int     vc;
  longint start_cycle;
  longint end_cycle;
} race_frame_t;

// Schedule table write as the units see it
typedef struct {
  int         index;
  logic [7:0] mask;
  longint     visible_from;
} race_write_t;

bit race_recording;
race_frame_t race_frames[$];
longint race_sdf_cycle;
race_write_t race_writes[$];
logic [7:0] race_table[256];
logic [7:0] race_base[256];
int race_failures;

// A table write that the units see after the tick that selected the slot may decide grants
// from then on. An SDF leaves the framer at least this many cycles after its grant, as seen
// from a tick to the first frame of a VC that only the new slot allows.
localparam int RACE_FOLLOW_CYCLES = 6;

// Called for every frame on the wire
function automatic void race_frame(int side, tb_frame_t frame);
  race_frame_t record;
  if (side != A || !race_recording) return;
  record.broadcast = frame.broadcast;
  record.first = frame.first;
  record.vc = frame.vc;
  record.start_cycle = frame.start_cycle;
  record.end_cycle = frame.end_cycle;
  race_frames.push_back(record);
endfunction

// Frames that RETRY cut on the wire, whose first transmission the frame list never holds
int race_open_vc;
int race_cut_vc[$];
longint race_cut_cycle[$];

// Called for every word at side A's transmit port
function automatic void race_word(int side, tb_word_t word, longint first);
  word_kind_e kind;
  if (side != A) return;
  kind = tb_classify(word);
  if (kind == WK_SDF) race_sdf_cycle = first;
  if (kind == WK_SDF) race_open_vc = int'(tb_ctrl_field(word) & 12'h7);
  if (kind == WK_SBF || kind == WK_END || kind == WK_SIF) race_open_vc = -1;
  if (kind == WK_RETRY && race_open_vc >= 0 && race_recording) begin
    race_cut_vc.push_back(race_open_vc);
    race_cut_cycle.push_back(first);
  end
  if (kind == WK_RETRY) race_open_vc = -1;
endfunction

// The first frame of a VC after RETRY cut one of its frames is that frame sent again, and
// the only one that looks new, because the frames resent before it had ended once. The
// resent SDF can share the row of the RETRY.
function automatic bit race_resent(int index);
  bit earlier;
  foreach (race_cut_vc[cut]) begin
    if (race_cut_vc[cut] != race_frames[index].vc) continue;
    if (race_frames[index].start_cycle < race_cut_cycle[cut]) continue;
    earlier = 0;
    for (int other = 0; other < index; other++) begin
      if (race_frames[other].vc == race_frames[index].vc && !race_frames[other].broadcast &&
          race_frames[other].first && race_frames[other].start_cycle >= race_cut_cycle[cut]) begin
        earlier = 1;
      end
    end
    if (!earlier) return 1;
  end
  return 0;
endfunction

function automatic void race_fail(string what);
  race_failures++;
  check_failed(what);
endfunction

// Drive side A's tick from a negedge, entry k sampled by the edge k + 1 cycles on. A
// register write has its access phase sampled by edge write_at + 1 (write_at >= 1 when
// used). Returns the cycle number of that first edge.
task automatic tick_script(bit ticks[$], int write_at, logic [11:0] address, logic [31:0] data,
                           output longint first_edge);
  @(negedge clk);
  first_edge = cycle + 1;

  // Record the write before the edges that see it
  if (write_at >= 1 && address == REG_SCHEDULE_SLOTS) begin
    schedule[A].set_slots(int'(data), first_edge + write_at);
  end
  if (write_at >= 1 && address >= REG_SCHEDULE) begin
    for (int b = 0; b < 4; b++) begin
      if (data[8*b+:8] == race_table[int'(address-REG_SCHEDULE)+b]) continue;
      note_write(int'(address - REG_SCHEDULE) + b, data[8*b+:8], first_edge + write_at);
      schedule[A].entries[int'(address-REG_SCHEDULE)+b] = data[8*b+:8];
    end
  end
  for (int index = 0; index < ticks.size() || index <= write_at; index++) begin
    tick[A] = index < ticks.size() ? ticks[index] : 1'b0;
    apb_psel[A] = write_at >= 1 && (index == write_at - 1 || index == write_at);
    apb_penable[A] = write_at >= 1 && index == write_at;
    apb_pwrite[A] = 1'b1;
    apb_paddr[A] = address;
    apb_pwdata[A] = data;
    if (write_at >= 1 && index == write_at && !apb_pready[A]) begin
      race_fail("pready low in the access phase of a tick script write");
    end
    @(negedge clk);
  end
  tick[A] = 1'b0;
  apb_psel[A] = 1'b0;
  apb_penable[A] = 1'b0;
endtask

// Slot after a tick script from the specification. A tick in cycle t takes the slot
// count of cycle t - 1, so it sees a write whose access phase is in cycle t - 2 or earlier.
function automatic int script_slot(int start, int old_slots, int new_slots, bit ticks[$],
                                   int write_at);
  int slot;
  int slots;
  slot = start;
  foreach (ticks[index]) begin
    if (!ticks[index]) continue;
    slots = (write_at >= 1 && write_at <= index - 2) ? new_slots : old_slots;
    slot  = (slot + 1 >= slots) ? 0 : slot + 1;
  end
  return slot;
endfunction

task automatic read_slot(output int slot);
  logic [31:0] value;
  repeat (3) @(posedge clk);
  apb_read(A, REG_SCHEDULE_STATUS, value);
  slot = int'(value[7:0]);
endtask

// Compare the testbench's slot with the block's, which the frame checks rely on
task automatic check_model_slot(string label);
  int slot;
  read_slot(slot);
  if (slot != schedule[A].slot) begin
    race_fail(
        $sformatf(
        "%s: testbench schedule model at slot %0d, block at %0d", label, schedule[A].slot, slot));
  end
endtask

// Ticks that bring the slot from the model's value to a target
function automatic int ticks_to(int target, int slots);
  int slot;
  int count;
  slot  = schedule[A].slot;
  count = 0;
  while (slot != target) begin
    slot = (slot + 1 >= slots) ? 0 : slot + 1;
    count++;
  end
  return count;
endfunction

task automatic hold_tick(int count);
  bit     ticks [$];
  longint first;
  repeat (count) ticks.push_back(1'b1);
  tick_script(ticks, -1, '0, '0, first);
endtask

// One slot count race: the count set to old_slots, the slot moved to start, then the
// script runs with a write of new_slots
task automatic slot_count_race(int old_slots, int new_slots, int start, bit ticks[$], int write_at,
                               string label);
  longint first;
  int     expected;
  int     second;
  int     slot;
  set_slots(A, old_slots);
  repeat (4) @(posedge clk);
  hold_tick(ticks_to(start, old_slots));
  read_slot(slot);
  if (slot != start) begin
    race_fail($sformatf("%s: SCHEDULE_STATUS %0d before the race, expected %0d", label, slot, start
              ));
  end

  // Run the script, then one more tick
  tick_script(ticks, write_at, REG_SCHEDULE_SLOTS, 32'(new_slots), first);
  expected = script_slot(start, old_slots, new_slots, ticks, write_at);
  read_slot(slot);
  $display("[%0d] %s: slot %0d after the ticks, expected %0d, model %0d", cycle, label, slot,
           expected, schedule[A].slot);
  if (slot != expected) begin
    race_fail($sformatf("%s: SCHEDULE_STATUS %0d, expected %0d", label, slot, expected));
  end
  second = (expected + 1 >= new_slots) ? 0 : expected + 1;
  hold_tick(1);
  read_slot(slot);
  if (slot != second) begin
    race_fail($sformatf(
              "%s: SCHEDULE_STATUS %0d after the next tick, expected %0d", label, slot, second));
  end
  if (schedule[A].slot != slot) begin
    race_fail(
        $sformatf(
        "%s: testbench schedule model at slot %0d, block at %0d", label, schedule[A].slot, slot));
  end
endtask

// A script of one tick at index 6 and a write at 6 + offset
function automatic void one_tick(output bit ticks[$]);
  ticks = '{0, 0, 0, 0, 0, 0, 1, 0, 0, 0};
endfunction

task automatic slot_count_phase();
  bit ticks[$];
  int write_at;
  int old_slots;
  int new_slots;
  int start;
  $display("[%0d] slot count writes around a tick", cycle);

  // Lower and raise the count at the wrap, write 4 cycles before to 2 after the tick
  for (int offset = -4; offset <= 2; offset++) begin
    one_tick(ticks);
    slot_count_race(8, 5, 4, ticks, 6 + offset, $sformatf(
                    "8 to 5 slots from slot 4, write %0d", offset));
    slot_count_race(5, 8, 4, ticks, 6 + offset, $sformatf(
                    "5 to 8 slots from slot 4, write %0d", offset));
  end

  // Leave the slot past the new count, and the extremes of the count
  for (int offset = -3; offset <= 1; offset++) begin
    one_tick(ticks);
    slot_count_race(8, 3, 6, ticks, 6 + offset, $sformatf(
                    "8 to 3 slots from slot 6, write %0d", offset));
    slot_count_race(256, 1, 200, ticks, 6 + offset, $sformatf(
                    "256 to 1 slot from slot 200, write %0d", offset));
    slot_count_race(1, 256, 0, ticks, 6 + offset, $sformatf("1 to 256 slots, write %0d", offset));
    slot_count_race(256, 255, 254, ticks, 6 + offset, $sformatf(
                    "256 to 255 slots from slot 254, write %0d", offset));
  end

  // Ticks back to back and held, with the write among them
  ticks = '{0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 0, 0};
  for (write_at = 2; write_at <= 11; write_at++) begin
    slot_count_race(8, 4, 2, ticks, write_at, $sformatf("six held ticks, write at %0d", write_at));
  end
  ticks = '{0, 0, 0, 0, 1, 0, 1, 0, 0, 1, 1, 0};
  for (write_at = 2; write_at <= 11; write_at++) begin
    slot_count_race(6, 9, 4, ticks, write_at, $sformatf("ticks 4, 6, 9, 10, write at %0d", write_at
                    ));
  end

  // Random scripts
  for (int round = 0; round < 40; round++) begin
    ticks.delete();
    for (int index = 0; index < 14; index++) ticks.push_back(index >= 3 && $urandom % 2);
    old_slots = 1 + int'($urandom % 10);
    new_slots = 1 + int'($urandom % 10);
    start = int'($urandom % old_slots);
    write_at = 1 + int'($urandom % 14);
    slot_count_race(old_slots, new_slots, start, ticks, write_at, $sformatf(
                    "random script %0d, %0d to %0d slots", round, old_slots, new_slots));
  end
  check_model_slot("after the slot count races");
endtask

// Ticks held for n cycles, n up to past a wrap of all 256 slots
task automatic held_tick_phase();
  int counts[$] = '{2, 3, 5, 16, 17, 255, 256, 300, 513};
  int slot;
  int expected;
  int slots;
  $display("[%0d] ticks held high", cycle);
  foreach (counts[index]) begin
    slots = (index % 2 == 0) ? 256 : 7;
    set_slots(A, slots);
    repeat (4) @(posedge clk);
    hold_tick(1);
    read_slot(slot);
    expected = slot;
    for (int step = 0; step < counts[index]; step++)
    expected = (expected + 1 >= slots) ? 0 : expected + 1;
    hold_tick(counts[index]);
    read_slot(slot);
    $display("[%0d] tick held %0d cycles with %0d slots: slot %0d, expected %0d", cycle,
             counts[index], slots, slot, expected);
    if (slot != expected) begin
      race_fail($sformatf(
                "tick held %0d cycles with %0d slots: SCHEDULE_STATUS %0d, expected %0d",
                counts[index],
                slots,
                slot,
                expected
                ));
    end
  end
  set_slots(A, 256);
  check_model_slot("after the held ticks");
endtask

// Write one schedule entry with the rest of its word unchanged, access phase in a script
function automatic logic [31:0] table_word(int entry, logic [7:0] mask);
  logic [31:0] value;
  for (int b = 0; b < 4; b++) value[8*b+:8] = race_table[(entry&~3)+b];
  value[8*(entry%4)+:8] = mask;
  return value;
endfunction

function automatic void note_write(int entry, logic [7:0] mask, longint access_cycle);
  race_write_t write;
  write.index = entry;
  write.mask = mask;
  write.visible_from = access_cycle + 1;
  race_writes.push_back(write);
  race_table[entry] = mask;
endfunction

// Program the whole table outside any race and take it as the base of the history
task automatic race_program(logic [7:0] masks[$], int slots);
  write_schedule(A, masks, slots);
  repeat (4) @(posedge clk);
  foreach (race_table[entry]) begin
    race_table[entry] = schedule[A].entries[entry];
    race_base[entry]  = race_table[entry];
  end
  race_writes.delete();
endtask

task automatic race_write_entry(int entry, logic [7:0] mask);
  apb_write(A, REG_SCHEDULE + 12'(4 * (entry / 4)), table_word(entry, mask));
  @(negedge clk);
  note_write(entry, mask, cycle);
  schedule[A].entries[entry] = mask;
endtask

function automatic logic [7:0] table_at(int entry, longint at);
  logic [7:0] mask;
  mask = race_base[entry];
  foreach (race_writes[index]) begin
    if (race_writes[index].index == entry && race_writes[index].visible_from <= at) begin
      mask = race_writes[index].mask;
    end
  end
  return mask;
endfunction

// Model entry of the tick that selected the slot in force at a cycle, 0 before any
function automatic int tick_before(longint at);
  for (int index = schedule[A].slot_from.size() - 1; index > 0; index--) begin
    if (schedule[A].slot_from[index] <= at) return index;
  end
  return 0;
endfunction

// Mask of a model entry's slot as its tick read it
function automatic logic [7:0] entry_mask(int index);
  if (index == 0) return race_base[schedule[A].slot_value[0]];
  return table_at(schedule[A].slot_value[index], schedule[A].slot_from[index] - 2);
endfunction

// Fewest cycles from a tick to the SDF of a VC that only the new slot allows, and the
// frames sent again after a cut that the check skipped
longint race_fewest;
int race_skipped;

// Every first transmission of a VC frame against the mask its slot had when its SDF left
// the framer. The slot's mask is the entry as the tick read it in the cycle before the
// tick. A write that the units see from the tick's cycle on may also allow a VC, from
// RACE_FOLLOW_CYCLES cycles later.
function automatic int check_race_frames(longint from, string label);
  longint sdf;
  longint tick_cycle;
  longint earlier;
  int     model;
  int     slot;
  int     checked;
  bit     allowed;
  checked = 0;
  race_skipped = 0;
  race_fewest = 1 << 30;
  foreach (race_frames[index]) begin
    if (race_frames[index].broadcast || !race_frames[index].first) continue;
    if (race_resent(index)) begin
      race_skipped++;
      continue;
    end
    sdf = race_frames[index].start_cycle - TB_FRAMER_TO_TAP;
    model = tick_before(sdf);
    if (model < 2) continue;
    tick_cycle = schedule[A].slot_from[model] - 1;
    earlier = schedule[A].slot_from[model-1] - 1;
    if (sdf < from || earlier < from) continue;
    slot = schedule[A].slot_value[model];
    allowed = table_at(slot, tick_cycle - 1)[race_frames[index].vc];
    if (allowed && !entry_mask(
            model - 1
        ) [race_frames[index].vc] && sdf - tick_cycle < race_fewest) begin
      race_fewest = sdf - tick_cycle;
    end
    foreach (race_writes[write]) begin
      if (race_writes[write].index != slot || race_writes[write].visible_from < tick_cycle)
        continue;
      if (race_writes[write].visible_from + RACE_FOLLOW_CYCLES > sdf) continue;
      if (race_writes[write].mask[race_frames[index].vc]) allowed = 1;
    end
    checked++;
    if (!allowed) begin
      race_fail($sformatf(
                "%s: VC %0d frame with its SDF from the framer in cycle %0d (PHY %0d to %0d), in slot %0d selected by the tick in cycle %0d, whose entry was %02h. The tick before was in cycle %0d to slot %0d with entry %02h",
                label,
                race_frames[index].vc,
                sdf,
                race_frames[index].start_cycle,
                race_frames[index].end_cycle,
                slot,
                tick_cycle,
                table_at(
                    slot, tick_cycle - 1
                ),
                earlier,
                schedule[A].slot_value[model-1],
                entry_mask(
                    model - 1
                )
                ));
    end
  end
  return checked;
endfunction

// VC 0 alone in two slots that both allow it. The entry of slot 1 is cleared by a write
// placed from 3 cycles before to 1 cycle after the tick that selects slot 1, a few cycles
// before the frame on the wire ends, so the next frame is already granted. A tick that
// sees the clear must cancel that frame, and one that does not must keep it.
task automatic table_race_phase();
  localparam int TRIALS = 60;
  localparam longint FRAME_TO_END = 58;
  int     offset;
  int     lead;
  int     tick_index;
  longint sdf;
  longint target;
  longint first;
  longint tick_cycle  [TRIALS];
  int     write_offset[TRIALS];
  longint frame_start [TRIALS];
  bit     ticks       [     $];
  int     kept;
  int     judged;
  int     checked;
  longint from;
  longint edf;
  bit     found;
  $display("[%0d] schedule table writes around a tick, VC 0 alone", cycle);
  race_program('{8'h01, 8'h01}, 2);
  hold_tick(ticks_to(0, 2));
  load_one_vc(0, 100000);
  repeat (2000) @(posedge clk);
  race_frames.delete();
  race_cut_vc.delete();
  race_cut_cycle.delete();
  race_recording = 1;
  from = cycle;

  for (int trial = 0; trial < TRIALS; trial++) begin
    offset = -3 + trial % 5;
    lead = 2 + (trial / 5) % 8;

    // Wait for a fresh SDF and aim the tick a few cycles before that frame ends
    sdf = race_sdf_cycle;
    while (race_sdf_cycle == sdf || cycle > race_sdf_cycle + 20) @(posedge clk);
    sdf = race_sdf_cycle;
    target = sdf + FRAME_TO_END - lead;
    @(negedge clk);
    while (cycle < target - 12) @(negedge clk);
    tick_index = int'(target - cycle) - 2;
    ticks.delete();
    for (int index = 0; index < 12; index++) ticks.push_back(index == tick_index);
    tick_script(ticks, tick_index + offset, REG_SCHEDULE, table_word(1, 8'h00), first);
    tick_cycle[trial] = target;
    write_offset[trial] = offset;
    frame_start[trial] = sdf;
    if (first + tick_index != target) begin
      race_fail($sformatf(
                "trial %0d: tick script started at %0d for a tick at %0d", trial, first, target));
    end

    // Stay in slot 1, then go back to slot 0 and allow VC 0 in slot 1 again
    repeat (500) @(posedge clk);
    hold_tick(1);
    repeat (20) @(posedge clk);
    race_write_entry(1, 8'h01);
    if (trial % 10 == 9) $display("[%0d] %0d table races run", cycle, trial + 1);
  end
  race_recording = 0;
  source[A][0].packets_left = 0;
  check_model_slot("after the table races");

  // A kept frame starts right after the frame that was on the wire
  kept   = 0;
  judged = 0;
  for (int trial = 0; trial < TRIALS; trial++) begin
    found = 0;
    edf = -1;
    foreach (race_frames[index]) begin
      if (race_frames[index].start_cycle == frame_start[trial]) edf = race_frames[index].end_cycle;
    end
    foreach (race_frames[index]) begin
      if (race_frames[index].broadcast || race_frames[index].vc != 0) continue;
      if (race_frames[index].start_cycle - TB_FRAMER_TO_TAP > tick_cycle[trial] &&
          race_frames[index].start_cycle - TB_FRAMER_TO_TAP <= tick_cycle[trial] + 40) begin
        found = 1;
      end
    end
    if (write_offset[trial] < -1 || edf < 0) continue;
    if (edf - TB_FRAMER_TO_TAP <= tick_cycle[trial] ||
        edf - TB_FRAMER_TO_TAP > tick_cycle[trial] + 8) begin
      continue;
    end
    judged++;
    if (found) kept++;
    else begin
      race_fail($sformatf(
                "trial %0d: tick in cycle %0d read entry 1 as 01 (write %0d cycles from it), the frame on the wire ended at the framer in cycle %0d, yet no VC 0 frame started in the next 40 cycles",
                trial,
                tick_cycle[trial],
                write_offset[trial],
                edf - TB_FRAMER_TO_TAP
                ));
    end
  end
  checked = check_race_frames(from, "table race");
  $display(
      "RESULT %s: %0d table races, %0d VC frames checked against their slot, %0d races with the write at the tick or the cycle before it and a granted frame waiting, %0d kept",
      test_name, TRIALS, checked, judged, kept);
  if (judged < 8) race_fail($sformatf("only %0d races had a granted frame waiting", judged));
endtask

// Ticks held high for 700 cycles with every VC and broadcasts waiting. Frames granted
// before the hold may still start, and nothing else until it ends.
task automatic held_grant_phase();
  localparam int HOLD = 700;
  localparam int SETTLE = 200;
  longint first;
  longint hold_end;
  longint sdf;
  int     held_starts;
  int     after_vc;
  int     after_bc;
  int     slot;
  int     expected;
  $display("[%0d] tick held %0d cycles with traffic and broadcasts waiting", cycle, HOLD);
  race_program('{8'hFF}, 256);
  saturate_a();
  repeat (2000) @(posedge clk);
  read_slot(slot);
  race_frames.delete();
  race_cut_vc.delete();
  race_cut_cycle.delete();
  race_recording = 1;
  @(negedge clk);
  first = cycle + 1;
  for (int channel = 0; channel < 4; channel++)
    void'(bc_source[A].post(8'(120 + channel), 0, 3'd1));
  hold_tick(HOLD);
  hold_end = first + HOLD - 1;
  repeat (3000) @(posedge clk);
  race_recording = 0;

  held_starts   = 0;
  after_vc = 0;
  after_bc = 0;
  foreach (race_frames[index]) begin
    sdf = race_frames[index].start_cycle - TB_FRAMER_TO_TAP;
    if (sdf >= first + SETTLE && sdf <= hold_end) begin
      held_starts++;
      race_fail($sformatf(
                "%s frame with its %s from the framer in cycle %0d, inside the held tick from %0d to %0d",
                race_frames[index].broadcast ? "broadcast" : "VC",
                race_frames[index].broadcast ? "SBF" : "SDF",
                sdf,
                first,
                hold_end
                ));
    end
    if (sdf > hold_end && race_frames[index].broadcast) after_bc++;
    if (sdf > hold_end && !race_frames[index].broadcast) after_vc++;
  end
  expected = (slot + HOLD) % 256;
  read_slot(slot);
  $display(
      "RESULT %s: held tick of %0d cycles, %0d frames started inside it after %0d cycles, %0d VC frames and %0d broadcast frames after it, slot %0d (expected %0d)",
      test_name, HOLD, held_starts, SETTLE, after_vc, after_bc, slot, expected);
  if (slot != expected)
    race_fail($sformatf("SCHEDULE_STATUS %0d after the held tick, expected %0d", slot, expected));
  if (after_bc < 4) race_fail($sformatf("only %0d broadcast frames after the held tick", after_bc));
  if (after_vc == 0) race_fail("no VC frame after the held tick");
  stop_traffic();
  drain(300000);
endtask

// Saturated traffic with symbol errors from A, one VC per slot, and bursts of ticks that
// are single, back to back, spaced by a cycle or held, among writes of the slot count and
// of the entries the burst selects
task automatic burst_phase();
  localparam int BURSTS = 150;
  bit           ticks     [$];
  int           kind;
  int           write_at;
  int           entry;
  int           new_slots;
  int           slots;
  int           checked;
  logic   [7:0] mask;
  longint       first;
  longint       from;
  string        pattern;
  $display("[%0d] tick bursts with table and slot count writes, errors from A", cycle);
  race_program('{8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80}, 8);
  slots = 8;
  saturate_a();
  foreach (phy[A].lanes[lane]) begin
    phy[A].lanes[lane].code_error_ppm = 150;
    phy[A].lanes[lane].flip_ppm = 150;
  end
  repeat (1000) @(posedge clk);
  hold_tick(1);
  race_frames.delete();
  race_cut_vc.delete();
  race_cut_cycle.delete();
  race_recording = 1;
  from = cycle;

  for (int burst = 0; burst < BURSTS; burst++) begin
    kind = int'($urandom % 6);
    ticks = '{0, 0, 0, 0};
    case (kind)
      0: ticks.push_back(1'b1);
      1: ticks = {ticks, 1'b1, 1'b1};
      2: ticks = {ticks, 1'b1, 1'b0, 1'b1};
      3: ticks = {ticks, 1'b1, 1'b0, 1'b0, 1'b1};
      4: ticks = {ticks, 1'b1, 1'b1, 1'b1};
      default: repeat (4 + $urandom % 9) ticks.push_back(1'b1);
    endcase
    repeat (3) ticks.push_back(1'b0);
    write_at = 1 + int'($urandom % (ticks.size() - 1));
    pattern = "";
    foreach (ticks[index]) pattern = {pattern, ticks[index] ? "1" : "0"};

    // Write the slot count or an entry the burst may select
    if ($urandom % 3 == 0) begin
      new_slots = 5 + int'($urandom % 4);
      tick_script(ticks, write_at, REG_SCHEDULE_SLOTS, 32'(new_slots), first);
      slots = new_slots;
      $display("[%0d] burst %0d: ticks %s from cycle %0d, %0d slots written in cycle %0d", cycle,
               burst, pattern, first, new_slots, first + write_at);
    end else begin
      entry = (schedule[A].slot + 1 + int'($urandom % 3)) % slots;
      mask  = ($urandom % 4 == 0) ? 8'h00 : 8'(1 << ($urandom % 8));
      tick_script(ticks, write_at, REG_SCHEDULE + 12'(4 * (entry / 4)), table_word(entry, mask),
                  first);
      $display("[%0d] burst %0d: ticks %s from cycle %0d, entry %0d set to %02h in cycle %0d",
               cycle, burst, pattern, first, entry, mask, first + write_at);
    end
    repeat (40 + $urandom % 200) @(posedge clk);
    if (burst % 25 == 24) begin
      $display("[%0d] %0d tick bursts, %0d frames seen, resent A->B %0d", cycle, burst + 1,
               race_frames.size(), link[A].frames_resent);
    end
  end
  race_recording = 0;
  foreach (phy[A].lanes[lane]) begin
    phy[A].lanes[lane].code_error_ppm = 0;
    phy[A].lanes[lane].flip_ppm = 0;
  end
  check_model_slot("after the tick bursts");
  checked = check_race_frames(from, "tick bursts");
  $display(
      "RESULT %s: %0d tick bursts, %0d VC frames checked against their slot, %0d resent frames and %0d NACKs from B, fewest cycles from a tick to the SDF of a VC only its new slot allows %0d, %0d frames cut by RETRY and sent again not checked",
      test_name, BURSTS, checked, link[A].frames_resent, link[A].nacks_seen, race_fewest,
      race_skipped);
  if (checked < 100) race_fail($sformatf("only %0d frames checked in the bursts", checked));
  race_program('{8'hFF}, 256);
  stop_traffic();
  drain(300000);
endtask

// With the link idle in a slot that allows no VC and every VC waiting, the first grant after
// a tick shows at once which mask the tick selected. Each probe places ticks back to back,
// a slot count write at the wrap, or a write of the next entry, around that tick.
task automatic idle_probe_phase();
  localparam int PROBES = 45;
  string  patterns  [5] = '{"11", "111", "101", "1001", "1101"};
  string  pattern;
  bit     ticks     [$];
  int     vcs       [$];
  int     scenario;
  int     offset;
  int     old_slots;
  int     new_slots;
  int     started;
  int     checked;
  longint first;
  longint from;
  longint last_tick;
  $display("[%0d] ticks probed from an idle slot", cycle);
  race_program('{8'h00}, 8);
  saturate_a();
  repeat (500) @(posedge clk);
  race_frames.delete();
  race_cut_vc.delete();
  race_cut_cycle.delete();
  race_recording = 1;
  from = cycle;
  started = 0;

  for (int probe = 0; probe < PROBES; probe++) begin
    scenario = probe % 3;
    offset = -3 + (probe / 3) % 5;
    vcs = '{0, 1, 2, 3, 4, 5, 6, 7};
    vcs.shuffle();
    ticks.delete();
    case (scenario)
      0: begin
        // Run back-to-back ticks through slots of one VC each
        set_slots(A, 8);
        race_write_entry(0, 8'h00);
        for (int entry = 1; entry <= 4; entry++) race_write_entry(entry, 8'(1 << vcs[entry-1]));
        hold_tick(ticks_to(0, 8));
        repeat (250) @(posedge clk);
        ticks = '{0, 0, 0, 0};
        pattern = patterns[probe%5];
        for (int index = 0; index < pattern.len(); index++) ticks.push_back(pattern[index] == "1");
        ticks.push_back(1'b0);
        tick_script(ticks, -1, '0, '0, first);
      end
      1: begin
        // Wrap or not from slot 4 by a slot count write near the tick
        old_slots = (probe / 15) % 2 ? 5 : 8;
        new_slots = 13 - old_slots;
        set_slots(A, old_slots);
        race_write_entry(4, 8'h00);
        race_write_entry(5, 8'(1 << vcs[0]));
        race_write_entry(0, 8'(1 << vcs[1]));
        hold_tick(ticks_to(4, old_slots));
        repeat (250) @(posedge clk);
        one_tick(ticks);
        tick_script(ticks, 6 + offset, REG_SCHEDULE_SLOTS, 32'(new_slots), first);
      end
      default: begin
        // Change the next slot's entry near the tick
        set_slots(A, 8);
        race_write_entry(2, 8'h00);
        race_write_entry(3, 8'(1 << vcs[0]));
        hold_tick(ticks_to(2, 8));
        repeat (250) @(posedge clk);
        one_tick(ticks);
        tick_script(ticks, 6 + offset, REG_SCHEDULE, table_word(3, 8'(1 << vcs[1])), first);
      end
    endcase

    // Count the probes that started a frame soon after their last tick
    last_tick = schedule[A].slot_from[$] - 1;
    repeat (300) @(posedge clk);
    foreach (race_frames[index]) begin
      if (race_frames[index].broadcast) continue;
      if (race_frames[index].start_cycle - TB_FRAMER_TO_TAP > last_tick &&
          race_frames[index].start_cycle - TB_FRAMER_TO_TAP <= last_tick + 120) begin
        started++;
        break;
      end
    end
    if (probe % 9 == 8) $display("[%0d] %0d idle probes run", cycle, probe + 1);
  end
  race_recording = 0;
  check_model_slot("after the idle probes");
  checked = check_race_frames(from, "idle probes");
  $display(
      "RESULT %s: %0d idle probes, %0d started a frame within 120 cycles of their last tick, %0d VC frames checked against their slot, fewest cycles from a tick to the SDF of a VC only its new slot allows %0d",
      test_name, PROBES, started, checked, race_fewest);
  if (started < PROBES / 2) race_fail($sformatf("only %0d idle probes started a frame", started));
  race_program('{8'hFF}, 256);
  stop_traffic();
  drain(300000);
endtask

// Ticks held through a block reset of A, the last one on the edge before the first edge
// that samples i_rst_n high, on that edge, or two edges after it
task automatic reset_tick_phase();
  localparam int RESET_EDGES = 8;
  int extra[3] = '{-1, 0, 2};
  int slot;
  $display("[%0d] ticks held through a block reset", cycle);
  foreach (extra[case_index]) begin
    @(negedge clk);
    $display("[%0d] block reset of A, tick high to edge %0d after the release", cycle,
             extra[case_index]);
    model.sender_reset(A);
    link[A].sender_reset();
    cut_pending[A] = 0;
    cut_pending[B] = 1;
    for (int index = 0; index < RESET_EDGES + 4; index++) begin
      rst_n[A] = index >= RESET_EDGES;
      tick[A]  = index <= RESET_EDGES + extra[case_index];
      @(negedge clk);
    end
    tick[A] = 1'b0;
    configure(A);
    wait_link_up();
    read_slot(slot);
    $display("[%0d] SCHEDULE_STATUS %0d after the reset, expected %0d", cycle, slot,
             extra[case_index] + 1);
    if (slot != extra[case_index] + 1) begin
      race_fail($sformatf(
                "tick held through reset to edge %0d after the release: SCHEDULE_STATUS %0d, expected %0d",
                extra[case_index],
                slot,
                extra[case_index] + 1
                ));
    end
  end
  load_traffic(5, 2'b11);
  drain(200000);
endtask

task automatic test_sched_tick_races();
  lane_count = 4;
  tick_period = 0;
  gap_percent = 0;
  ready_percent = 100;
  error_end_percent = 0;
  watchdog_limit = 1500000;
  race_failures = 0;
  race_recording = 0;
  race_sdf_cycle = 0;
  race_open_vc = -1;
  start_link();
  bc_channel_delay();
  slot_count_phase();
  held_tick_phase();
  table_race_phase();
  held_grant_phase();
  burst_phase();
  idle_probe_phase();
  reset_tick_phase();
  $display("RESULT %s: %0d schedule checks failed", test_name, race_failures);
  bc_finish(0);
endtask

initial begin
  wait (armed_test.len() > 0);
  if (armed_test == "sched_tick_races") test_sched_tick_races();
end

// Name the tests started here
function automatic bit known_tick_test(string name);
  return name == "sched_tick_races";
endfunction
