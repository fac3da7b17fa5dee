// MAC schedule slot

module gsl_mac_sched
  import gsl_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_tick,
    input logic [   SCHED_SLOT_W:0]             i_sched_slots,
    input logic [SCHED_ENTRIES-1:0][NUM_VC-1:0] i_sched_table,

    output logic [      NUM_VC-1:0] o_slot_mask,
    output logic [      NUM_VC-1:0] o_next_slot_mask,
    output logic [SCHED_SLOT_W-1:0] o_slot
);

  logic [SCHED_SLOT_W-1:0] slot_r;
  logic [SCHED_SLOT_W-1:0] slot_nxt;
  logic [SCHED_SLOT_W-1:0] after_r;
  logic [SCHED_SLOT_W-1:0] after_nxt;
  logic [SCHED_SLOT_W-1:0] after_on_tick;
  logic [SCHED_SLOT_W-1:0] after_on_hold;
  logic [  SCHED_SLOT_W:0] slots_in_use;
  logic [      NUM_VC-1:0] mask_r;
  logic [      NUM_VC-1:0] next_mask_r;

  // Slot that follows, zero past the last slot in use
  function automatic logic [SCHED_SLOT_W-1:0] following(input logic [SCHED_SLOT_W-1:0] slot,
                                                        input logic [SCHED_SLOT_W:0] slots);
    logic [SCHED_SLOT_W:0] next;
    next = {1'b0, slot} + 1'b1;
    return (next >= slots) ? '0 : next[SCHED_SLOT_W-1:0];
  endfunction

  assign slots_in_use = (i_sched_slots == '0) ? (SCHED_SLOT_W + 1)'(SCHED_ENTRIES) : i_sched_slots;

  // Advance on each tick cycle. The slot a tick selects was computed in the cycle before,
  // so a tick never sees a table or slot count written in its own cycle. The tick arrives
  // late from its pin, so both following slots and their masks are formed ahead of it and
  // the tick only selects between them.
  assign slot_nxt      = i_tick ? after_r : slot_r;
  assign after_on_tick = following(after_r, slots_in_use);
  assign after_on_hold = following(slot_r, slots_in_use);
  assign after_nxt     = i_tick ? after_on_tick : after_on_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r      <= '0;
      after_r     <= SCHED_SLOT_W'(1);
      mask_r      <= '1;
      next_mask_r <= '1;
    end else begin
      slot_r      <= slot_nxt;
      after_r     <= after_nxt;
      mask_r      <= i_tick ? next_mask_r : i_sched_table[slot_r];
      next_mask_r <= i_tick ? i_sched_table[after_on_tick] : i_sched_table[after_on_hold];
    end
  end

  assign o_slot_mask      = mask_r;
  assign o_next_slot_mask = next_mask_r;
  assign o_slot           = slot_r;

`ifndef SYNTHESIS
  a_tick_takes_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick |=> (slot_r == $past(
      after_r
  )) && (mask_r == $past(
      next_mask_r
  )));

  a_slot_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_tick |=> $stable(slot_r));
`endif

endmodule
