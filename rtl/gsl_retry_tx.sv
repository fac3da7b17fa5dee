// Retry transmitter

module gsl_retry_tx
  import gsl_pkg::*;
// The window and sequence parameters take the package's names and hide its constants, so
// a proof can shrink them while the body keeps one set of names
/* verilator lint_off VARHIDDEN */
#(
    parameter  int unsigned RETRY_SLOTS  = gsl_pkg::RETRY_SLOTS,
    parameter  int unsigned SLOT_WORDS   = gsl_pkg::SLOT_WORDS,
    parameter  int unsigned SEQ_W        = gsl_pkg::SEQ_W,
    localparam int unsigned SLOT_W       = $clog2(RETRY_SLOTS),
    localparam int unsigned SLOT_WORD_W  = $clog2(SLOT_WORDS),
    localparam int unsigned RETRY_DEPTH  = RETRY_SLOTS * SLOT_WORDS,
    localparam int unsigned RETRY_ADDR_W = SLOT_W + SLOT_WORD_W,
    localparam int unsigned SEQ_FIELD_W  = SEQ_W + 1,
    localparam int unsigned SEQ_POL_BIT  = SEQ_W,
    localparam int unsigned BC_DROPS_W   = $clog2(RETRY_SLOTS + 2)
)
/* verilator lint_on VARHIDDEN */
(
    input logic i_clk,
    input logic i_rst_n,

    // Link control
    input logic                   i_link_up,
    input logic                   i_restart,
    input logic                   i_resume_valid,
    input logic [SEQ_FIELD_W-1:0] i_resume_field,
    input logic                   i_resync,
    input logic [     NUM_VC-1:0] i_vc_credit_ok,

    // Grants and fill words
    input logic                        i_grant_valid,
    input logic                        i_grant_bcast,
    input logic      [       VC_W-1:0] i_grant_vc,
    input logic      [FRAME_LEN_W-1:0] i_grant_len,
    input logic      [  BC_USER_W-1:0] i_grant_bc_field,
    input logic                        i_fill_valid,
    input gsl_word_t                   i_fill_word,
    input logic                        i_fill_last,

    // ACK and NACK from the deframer and the lane fast path
    input logic                                    i_ack_valid,
    // Bit 7 of the ACK field is always zero and is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SEQ_FIELD_W-1:0]                  i_ack_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    i_nack_valid,
    input logic [SEQ_FIELD_W-1:0]                  i_nack_field,
    input logic [  NUM_LANES-1:0]                  i_fast_nack_valid,
    input logic [  NUM_LANES-1:0][SEQ_FIELD_W-1:0] i_fast_nack_field,

    // Schedule tick
    input logic              i_tick,
    input logic [NUM_VC-1:0] i_next_slot_mask,

    // Frame items and RETRY to the framer
    output logic                              o_frame_valid,
    output gsl_frame_item_e                   o_frame_kind,
    output gsl_word_t                         o_frame_word,
    output logic            [SEQ_FIELD_W-1:0] o_frame_seq,
    input  logic                              i_frame_ready,
    output logic                              o_retry_req,
    output logic                              o_retry_pol,
    input  logic                              i_retry_sent,
    output logic            [SEQ_FIELD_W-1:0] o_last_sent,
    output logic                              o_nack_taken,

    // MAC side
    output logic                             o_grant_open,
    output logic                             o_release_valid,
    output logic [       SLOT_W:0]           o_release_count,
    output logic [     NUM_VC-1:0][SLOT_W:0] o_vc_outstanding,
    output logic                             o_sdf_sent,
    output logic                             o_sdf_first,
    output logic                             o_sdf_bcast,
    output logic [       VC_W-1:0]           o_sdf_vc,
    output logic [     SLOT_W-1:0]           o_sdf_slot,
    output logic [FRAME_LEN_W-1:0]           o_sdf_len,
    output logic                             o_cancel_valid,
    output logic [       VC_W-1:0]           o_cancel_vc,
    output logic                             o_bw_word_valid,
    output logic [       VC_W-1:0]           o_bw_word_vc,

    // Status and events
    output logic                             o_polarity,
    output logic            [      SLOT_W:0] o_outstanding,
    output logic                             o_nack_received,
    output logic            [           2:0] o_nack_ignored,
    output logic                             o_frame_resent,
    output logic                             o_ecc_single,
    output logic                             o_ecc_double,
    output gsl_ecc_report_t                  o_ecc_report,
    output logic            [BC_DROPS_W-1:0] o_bc_restart_drops
);

  localparam int unsigned NACK_SOURCES = NUM_LANES + 1;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned END_COPIES = 3;
  localparam int unsigned RAM_W = CODEWORD_W + END_COPIES;
  localparam logic [SEQ_W-1:0] SEQ_LAST = '1;
  localparam logic [FRAME_LEN_W-1:0] LOOKAHEAD = FRAME_LEN_W'(GRANT_LOOKAHEAD_WORDS);
  localparam int unsigned ECC_ADDR_W = $bits(o_ecc_report.address);

  // Sequence state
  logic                                                 pol_r;
  logic                                                 pol_nxt;
  logic            [       SEQ_W-1:0]                   acked_r;
  logic            [       SEQ_W-1:0]                   acked_nxt;
  logic            [       SEQ_W-1:0]                   high_r;
  logic            [       SEQ_W-1:0]                   high_nxt;
  logic            [       SEQ_W-1:0]                   next_seq_r;
  logic            [       SEQ_W-1:0]                   next_seq_nxt;
  logic            [       SEQ_W-1:0]                   last_sent_r;
  logic            [       SEQ_W-1:0]                   last_sent_nxt;
  logic            [       SEQ_W-1:0]                   done_r;
  logic            [       SEQ_W-1:0]                   done_nxt;
  logic            [   FRAME_LEN_W:0]                   words_left_r;
  logic            [   FRAME_LEN_W:0]                   words_left_nxt;
  logic            [      NUM_VC-1:0]                   hold_r;
  logic            [      NUM_VC-1:0]                   hold_nxt;

  // Slot table
  logic            [ RETRY_SLOTS-1:0]                   slot_valid_r;
  logic            [ RETRY_SLOTS-1:0]                   slot_valid_nxt;
  logic            [ RETRY_SLOTS-1:0]                   slot_bcast_r;
  logic            [ RETRY_SLOTS-1:0]                   slot_bcast_nxt;
  logic            [ RETRY_SLOTS-1:0][CTRL_FIELD_W-1:0] slot_field_r;
  logic            [ RETRY_SLOTS-1:0][CTRL_FIELD_W-1:0] slot_field_nxt;
  logic            [ RETRY_SLOTS-1:0][             7:0] slot_crc_r;
  logic            [ RETRY_SLOTS-1:0][             7:0] slot_crc_nxt;
  logic            [ RETRY_SLOTS-1:0][ FRAME_LEN_W-1:0] slot_len_r;
  logic            [ RETRY_SLOTS-1:0][ FRAME_LEN_W-1:0] slot_len_nxt;
  logic            [ RETRY_SLOTS-1:0][      NUM_VC-1:0] slot_vcs_r;
  logic            [ RETRY_SLOTS-1:0][      NUM_VC-1:0] slot_vcs_nxt;

  // Fill side
  logic            [       SEQ_W-1:0]                   fill_seq_r;
  logic            [       SEQ_W-1:0]                   fill_seq_nxt;
  logic            [ FRAME_LEN_W-1:0]                   fill_count_r;
  logic            [ FRAME_LEN_W-1:0]                   fill_count_nxt;
  logic                                                 fill_pending;
  logic                                                 fill_request;
  logic            [      SLOT_W-1:0]                   fill_slot;
  logic                                                 fill_take;
  logic                                                 fill_end;
  logic                                                 ram_we;
  logic            [RETRY_ADDR_W-1:0]                   ram_waddr;
  logic            [  CODEWORD_W-1:0]                   fill_codeword;
  logic            [       RAM_W-1:0]                   ram_wdata;
  logic                                                 ram_re;
  logic            [RETRY_ADDR_W-1:0]                   ram_raddr;
  logic            [       RAM_W-1:0]                   ram_rdata;

  // Tick cancel of the newest grant
  logic            [       SEQ_W-1:0]                   newest_seq;
  logic            [      SLOT_W-1:0]                   newest_slot;
  logic                                                 newest_waiting;
  logic                                                 cancel_due;
  logic                                                 cancel;
  logic                                                 fill_drop;
  logic                                                 cancel_valid_r;
  logic            [        VC_W-1:0]                   cancel_vc_r;

  // Bandwidth words
  logic                                                 wire_first_r;
  logic                                                 bw_word_valid_r;
  logic            [        VC_W-1:0]                   bw_word_vc_r;

  // Event outputs
  logic                                                 release_valid_r;
  logic            [        SLOT_W:0]                   release_count_r;
  logic                                                 sdf_sent_r;
  logic                                                 sdf_first_r;
  logic                                                 sdf_bcast_r;
  logic            [        VC_W-1:0]                   sdf_vc_r;
  logic            [      SLOT_W-1:0]                   sdf_slot_r;
  logic            [ FRAME_LEN_W-1:0]                   sdf_len_r;
  logic                                                 nack_received_r;
  logic            [             2:0]                   nack_ignored_r;
  logic            [             2:0]                   nack_ignored_count;
  logic                                                 frame_resent_r;
  logic                                                 ecc_single_r;
  logic                                                 ecc_double_r;
  gsl_ecc_report_t                                      ecc_report_r;
  logic            [  BC_DROPS_W-1:0]                   bc_drops;
  logic            [  BC_DROPS_W-1:0]                   bc_drops_r;

  // NACK selection
  logic            [NACK_SOURCES-1:0]                   nack_in_valid;
  logic            [NACK_SOURCES-1:0][ SEQ_FIELD_W-1:0] nack_in_field;
  logic            [NACK_SOURCES-1:0]                   nack_match;
  logic            [NACK_SOURCES-1:0]                   nack_pick;
  logic                                                 nack_any;
  logic                                                 nack_take;
  logic            [ SEQ_FIELD_W-1:0]                   nack_field;
  logic            [       SEQ_W-1:0]                   nack_seq;
  logic                                                 window_wraps;
  logic            [NACK_SOURCES-1:0]                   early_match;
  logic            [NACK_SOURCES-1:0]                   early_pick;
  logic            [       SEQ_W-1:0]                   early_field;
  logic            [       SEQ_W-1:0]                   early_seq;
  logic            [      SLOT_W-1:0]                   early_slot;
  logic                                                 early_collides;
  logic                                                 early_en;
  logic                                                 early_hit;
  logic                                                 early_at_high;
  logic                                                 early_loads;

  // Resend and collision terms per source
  logic            [NACK_SOURCES-1:0]                   nack_at_high;
  logic            [NACK_SOURCES-1:0]                   nack_resends;
  logic                                                 nack_resend;
  logic            [NACK_SOURCES-1:0]                   nack_collides;
  logic            [      SLOT_W-1:0]                   fill_prev_slot;
  logic                                                 fill_word0;

  // ACK, resume and release
  logic            [       SEQ_W-1:0]                   ack_seq;
  logic                                                 ack_take;
  logic            [       SEQ_W-1:0]                   resume_seq;
  logic                                                 resume_in_window;
  logic            [       SEQ_W-1:0]                   resume_base;
  logic                                                 release_take;
  logic            [       SEQ_W-1:0]                   release_to;
  logic            [        SLOT_W:0]                   release_count;
  logic            [ RETRY_SLOTS-1:0]                   release_mask;

  // Send side
  logic                                                 flush;
  logic            [       SEQ_W-1:0]                   flush_seq;
  logic                                                 load_start;
  gsl_word_t                                            load_word;
  logic                                                 load_first;
  logic                                                 load_word0;
  logic            [       SEQ_W-1:0]                   load_seq;
  logic            [       SEQ_W-1:0]                   high_after_pop;
  logic            [       SEQ_W-1:0]                   resend_base;
  logic                                                 resume_at_high;
  logic                                                 base_at_high;
  logic                                                 resend;
  logic                                                 retry_pending_r;
  logic                                                 retry_pending_nxt;
  logic                                                 retry_only_r;
  logic                                                 retry_only_nxt;
  logic                                                 head_start;
  logic            [       SEQ_W-1:0]                   gen_seq;
  logic            [      NUM_VC-1:0]                   vc_hold_r;
  logic            [      NUM_VC-1:0]                   vc_hold_nxt;
  logic                                                 head_first_start;
  logic                                                 pop_first_start;
  logic                                                 offer_first_start;
  logic                                                 head_resend;
  logic            [      SLOT_W-1:0]                   gen_slot;
  logic                                                 gen_exists;
  logic            [ FRAME_LEN_W-1:0]                   gen_avail;
  logic                                                 gen_first;
  gsl_word_t                                            gen_start_word;
  logic            [       SEQ_W-1:0]                   frame_seq;
  logic                                                 pop;
  gsl_frame_item_e                                      pop_kind;
  logic            [       SEQ_W-1:0]                   pop_seq;
  logic                                                 pop_first;
  logic            [      SLOT_W-1:0]                   pop_slot;
  logic                                                 pop_ecc_single;
  logic                                                 pop_ecc_double;
  logic            [RETRY_ADDR_W-1:0]                   pop_ecc_addr;
  logic            [      NUM_VC-1:0][        SLOT_W:0] vc_count;

  // Build the START word of a slot
  function automatic gsl_word_t start_word(input logic bcast, input logic [CTRL_FIELD_W-1:0] field,
                                           input logic [7:0] crc);
    gsl_word_t word;
    word.k = 4'b0001;
    word.d = {crc, field[7:0], (bcast ? CW_SBF : CW_SDF), field[11:8], COMMA_CTRL};
    return word;
  endfunction

  function automatic logic [7:0] start_crc(input logic bcast, input logic [CTRL_FIELD_W-1:0] field);
    return gsl_crc8({field[7:0], (bcast ? CW_SBF : CW_SDF), field[11:8], COMMA_CTRL});
  endfunction

  // Gather NACK sources, deframer last
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      nack_in_valid[lane] = i_fast_nack_valid[lane];
      nack_in_field[lane] = i_fast_nack_field[lane];
    end
    nack_in_valid[NACK_SOURCES-1] = i_nack_valid;
    nack_in_field[NACK_SOURCES-1] = i_nack_field;
  end

  // Test the window from A to E against its two ends rather than with a subtract and a
  // compare, because the NACK match reaches the framer in the same cycle
  assign window_wraps = done_r < acked_r;

  function automatic logic in_window(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] low,
                                     input logic [SEQ_W-1:0] high, input logic wraps);
    return wraps ? ((seq >= low) || (seq <= high)) : ((seq >= low) && (seq <= high));
  endfunction

  // Match polarity and the window from A to E, take the lowest matching source
  always_comb begin
    for (int src = 0; src < NACK_SOURCES; src++) begin
      nack_match[src] = i_link_up && nack_in_valid[src] &&
                        (nack_in_field[src][SEQ_POL_BIT] == pol_r) &&
                        in_window(nack_in_field[src][SEQ_W-1:0], acked_r, done_r, window_wraps);
    end
    nack_pick = nack_match & (~nack_match + 1'b1);
    nack_field = '0;
    for (int src = 0; src < NACK_SOURCES; src++) begin
      if (nack_pick[src]) nack_field = nack_in_field[src];
    end
  end

  assign nack_any  = |nack_match;
  assign nack_take = (|nack_match) && !i_restart && !i_resume_valid;
  assign nack_seq  = nack_field[SEQ_W-1:0];

  // Read word 0 of the first resent frame while the window is still being checked. The
  // lowest source with polarity P names the frame, and the read is used only when that
  // source is also the one taken. Starting the read here saves the cycle that the first
  // data word would otherwise lag behind the resent START.
  always_comb begin
    for (int src = 0; src < NACK_SOURCES; src++) begin
      early_match[src] = i_link_up && nack_in_valid[src] &&
                         (nack_in_field[src][SEQ_POL_BIT] == pol_r);
    end
    early_pick  = early_match & (~early_match + 1'b1);
    early_field = '0;
    for (int src = 0; src < NACK_SOURCES; src++) begin
      if (early_pick[src]) early_field = nack_in_field[src][SEQ_W-1:0];
    end
  end

  // Test the collision against the fill request, before a restart or cancel can drop the
  // word, to keep the framer's ready off the read port. An early read that meets word 0 of a
  // frame being filled is never used, because that frame cannot be resent yet. Each source
  // is tested on its own, so that the pick only selects the result on its way to the read
  // port.
  assign fill_prev_slot = fill_slot - 1'b1;
  assign fill_word0     = fill_request && (fill_count_r[SLOT_WORD_W-1:0] == '0);

  always_comb begin
    for (int src = 0; src < NACK_SOURCES; src++) begin
      nack_collides[src] = fill_word0 && (nack_in_field[src][SLOT_W-1:0] == fill_prev_slot);
    end
  end

  assign early_seq      = early_field + 1'b1;
  assign early_slot     = early_seq[SLOT_W-1:0];
  assign early_collides = |(early_pick & nack_collides);
  assign early_en       = (|early_match) && !early_collides;
  assign early_hit      = |(early_pick & nack_match);

  // Compare every source with H beside its window check, so that the pick only selects
  // finished terms on its way to the flush. A compare behind the pick does not fit the cycle
  // at the slow corner. A source resends when frames after it have gone out.
  always_comb begin
    for (int src = 0; src < NACK_SOURCES; src++) begin
      nack_at_high[src] = nack_in_field[src][SEQ_W-1:0] == high_r;
      nack_resends[src] = !nack_at_high[src] || offer_first_start;
    end
  end

  assign nack_resend = |(nack_pick & nack_resends);

  // Decide the START load on the source of the early read, which leaves the window check out.
  // The load is used only when that source is also the one taken. It needs the frame to
  // exist, its word 0 to be filled and the frame not to be cancelled in this cycle.
  assign early_at_high = |(early_pick & nack_at_high);
  assign early_loads   = (!early_at_high || offer_first_start) && (early_seq != next_seq_r) &&
                         ((early_seq != fill_seq_r) || (fill_count_r != '0)) &&
                         !(early_at_high && offer_first_start && cancel_due);

  // Check an ACK against the window after A up to E
  assign ack_seq  = i_ack_seq[SEQ_W-1:0];
  assign ack_take = i_link_up && i_ack_valid && !nack_take && !i_restart && !i_resume_valid &&
                    (ack_seq != acked_r) && in_window(ack_seq, acked_r, done_r, window_wraps);

  // Resume from the partner's last good frame when it lies in the window
  assign resume_seq       = i_resume_field[SEQ_W-1:0];
  assign resume_in_window = in_window(resume_seq, acked_r, done_r, window_wraps);
  assign resume_base      = resume_in_window ? resume_seq : acked_r;

  // Release slots up to the new acknowledged point
  always_comb begin
    release_take = 1'b0;
    release_to   = acked_r;
    if (i_restart) begin
      release_take = 1'b0;
    end else if (i_resume_valid) begin
      release_take = resume_in_window;
      release_to   = resume_base;
    end else if (nack_take) begin
      release_take = 1'b1;
      release_to   = nack_seq;
    end else if (ack_take) begin
      release_take = 1'b1;
      release_to   = ack_seq;
    end
    release_count = (SLOT_W + 1)'(release_to - acked_r);
  end

  always_comb begin
    logic [SLOT_W-1:0] offset;
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      offset = SLOT_W'(slot) - acked_r[SLOT_W-1:0] - 1'b1;
      release_mask[slot] = release_take && ({1'b0, offset} < release_count);
    end
  end

  // Resend after a NACK or resume only when a frame after its point has gone out. The
  // resent START is built from slot flops and loaded straight into the item FIFO, so RETRY
  // can be requested in the next cycle while the first data word is still being read.
  // A first START offered to the framer in this cycle is reloaded whether the framer takes
  // it or not, which keeps the framer's ready off the flush. Only the START's first flag
  // and the RETRY-only flag then wait for the ready. A START not taken is still a first
  // transmission, so its RETRY goes at once, and a tick may cancel it in the same cycle.
  assign head_first_start  = (pop_kind == FI_START) && pop_first;
  assign pop_first_start   = pop && head_first_start;
  assign offer_first_start = o_frame_valid && head_first_start;
  assign high_after_pop    = pop_first_start ? pop_seq : high_r;
  assign resend_base       = i_resume_valid ? resume_base : nack_seq;
  assign resume_at_high    = resume_base == high_r;
  assign base_at_high      = i_resume_valid ? resume_at_high : |(nack_pick & nack_at_high);
  assign head_resend       = base_at_high && offer_first_start;
  assign resend            = i_resume_valid ? !i_restart && (!resume_at_high || offer_first_start) :
                                              nack_take && nack_resend;
  assign load_seq          = resend_base + 1'b1;
  assign load_first        = base_at_high && !pop_first_start;
  assign load_word         = start_word(slot_bcast_r[early_slot], slot_field_r[early_slot],
                                        slot_crc_r[early_slot]);

  // Load the resent START from the early slot only when the early read names the frame,
  // that is when the lowest source of polarity P is also the source taken. A resume, or a
  // NACK beside a lower source of the same polarity, sends the START through the pipeline
  // instead, which costs three cycles.
  assign flush      = i_restart || resend;
  assign flush_seq  = i_restart ? '0 : load_seq;
  assign load_start = nack_take && early_hit && early_en && early_loads;
  assign load_word0 = load_start;

  // Describe the frame the send side generates
  assign gen_slot       = gen_seq[SLOT_W-1:0];
  assign gen_exists     = gen_seq != next_seq_r;
  assign gen_avail      = (gen_seq == fill_seq_r) ? fill_count_r : slot_len_r[gen_slot];
  assign gen_first      = (gen_seq - acked_r) > (high_r - acked_r);
  assign gen_start_word = start_word(slot_bcast_r[gen_slot], slot_field_r[gen_slot],
                                     slot_crc_r[gen_slot]);

  // Hold a frame's START after a credit resync until its VC has credit. The hold is
  // registered to keep the MAC's credit compare off the frame valid, and every VC is held
  // in the cycle after a resync or resume, while the MAC's credit is being recharged.
  always_comb begin
    vc_hold_nxt = hold_nxt & ~i_vc_credit_ok;
    if (i_resync || i_resume_valid) vc_hold_nxt = '1;
    if (i_restart) vc_hold_nxt = '0;
  end

  assign pop_slot = pop_seq[SLOT_W-1:0];

  // Cancel the newest grant on a tick when its START has not been taken and the next
  // schedule slot excludes its VC. Only the newest grant can be waiting, because the MAC
  // grants again only once every granted frame has started.
  assign newest_seq     = next_seq_r - 1'b1;
  assign newest_slot    = newest_seq[SLOT_W-1:0];
  assign newest_waiting = next_seq_r != high_r + 1'b1;
  assign cancel_due     = i_tick && newest_waiting && !slot_bcast_r[newest_slot] &&
                          !i_next_slot_mask[slot_field_r[newest_slot][VC_W-1:0]] && !i_restart;

  // Fill the slot of the oldest granted frame. The frame ends after the granted number
  // of data words, and the last flag is only checked. A cancel rewinds the fill side to
  // the cancelled frame, so its fill word in the cycle of the cancel is dropped and later
  // ones find no frame pending.
  assign fill_pending = fill_seq_r != next_seq_r;
  assign fill_slot    = fill_seq_r[SLOT_W-1:0];
  assign fill_drop    = cancel && (fill_seq_r == newest_seq);
  assign fill_request = i_fill_valid && fill_pending;
  assign fill_take    = fill_request && !i_restart && !fill_drop;
  assign ram_we       = fill_take;
  assign ram_waddr    = {fill_slot, fill_count_r[SLOT_WORD_W-1:0]};

  // Store the packet end of each word outside the code word, in three copies, so the end
  // of a word that turns out uncorrectable is still known
  assign fill_end = gsl_has_end(i_fill_word);

  assign ram_wdata = {{END_COPIES{fill_end}}, fill_codeword};

  always_comb begin
    fill_seq_nxt   = fill_seq_r;
    fill_count_nxt = fill_count_r;
    if (i_restart) begin
      fill_seq_nxt   = '0;
      fill_count_nxt = '0;
    end else if (cancel && ((fill_seq_r == newest_seq) || !fill_pending)) begin
      fill_seq_nxt   = newest_seq;
      fill_count_nxt = '0;
    end else if (fill_take) begin
      if (fill_count_r + 1'b1 >= slot_len_r[fill_slot]) begin
        fill_seq_nxt   = fill_seq_r + 1'b1;
        fill_count_nxt = '0;
      end else begin
        fill_count_nxt = fill_count_r + 1'b1;
      end
    end
  end

  // Allocate at grant, free at release or cancel. A broadcast keeps its SBF field in
  // the slot flops and only its two data words in the RAM.
  always_comb begin
    logic [      SLOT_W-1:0] grant_slot;
    logic [CTRL_FIELD_W-1:0] grant_field;
    grant_slot     = next_seq_r[SLOT_W-1:0];
    grant_field    = i_grant_bcast ? CTRL_FIELD_W'(i_grant_bc_field) : CTRL_FIELD_W'(i_grant_vc);
    slot_valid_nxt = slot_valid_r & ~release_mask;
    slot_bcast_nxt = slot_bcast_r;
    slot_field_nxt = slot_field_r;
    slot_crc_nxt   = slot_crc_r;
    slot_len_nxt   = slot_len_r;
    slot_vcs_nxt   = slot_vcs_r;
    next_seq_nxt   = next_seq_r;
    if (i_restart) begin
      slot_valid_nxt = '0;
      next_seq_nxt   = '0;
    end else if (cancel) begin
      slot_valid_nxt[newest_slot] = 1'b0;
      next_seq_nxt                = newest_seq;
    end else if (i_grant_valid) begin
      slot_valid_nxt[grant_slot] = 1'b1;
      slot_bcast_nxt[grant_slot] = i_grant_bcast;
      slot_field_nxt[grant_slot] = grant_field;
      slot_crc_nxt[grant_slot]   = start_crc(i_grant_bcast, grant_field);
      slot_len_nxt[grant_slot]   = i_grant_bcast ? FRAME_LEN_W'(BC_FRAME_WORDS) : i_grant_len;
      slot_vcs_nxt[grant_slot]   = i_grant_bcast ? '0 : (NUM_VC'(1) << i_grant_vc);
      next_seq_nxt               = next_seq_r + 1'b1;
    end
  end

  // Update sequence state from releases, NACKs and consumed items
  always_comb begin
    pol_nxt           = pol_r;
    acked_nxt         = release_take ? release_to : acked_r;
    high_nxt          = high_after_pop;
    last_sent_nxt     = last_sent_r;
    done_nxt          = done_r;
    words_left_nxt    = words_left_r;
    retry_pending_nxt = retry_pending_r && !i_retry_sent;
    retry_only_nxt    = retry_only_r && !i_retry_sent;

    // Track the frame on the wire
    if (pop) begin
      case (pop_kind)
        FI_START: begin
          last_sent_nxt  = pop_seq;
          words_left_nxt = {1'b0, slot_len_r[pop_slot]} + 1'b1;
        end
        FI_END: begin
          done_nxt       = pop_seq;
          words_left_nxt = '0;
        end
        default: words_left_nxt = words_left_r - 1'b1;
      endcase
    end

    // Restart, resume and NACK override the frame on the wire
    if (i_restart) begin
      pol_nxt           = 1'b0;
      acked_nxt         = SEQ_LAST;
      high_nxt          = SEQ_LAST;
      last_sent_nxt     = SEQ_LAST;
      done_nxt          = SEQ_LAST;
      words_left_nxt    = '0;
      retry_pending_nxt = 1'b0;
      retry_only_nxt    = 1'b0;
    end else if (i_resume_valid || nack_take) begin
      pol_nxt        = i_resume_valid ? i_resume_field[SEQ_POL_BIT] : !pol_r;
      last_sent_nxt  = resend_base;
      done_nxt       = resend_base;
      words_left_nxt = resend ? '0 : words_left_nxt;

      // Send RETRY after every processed NACK, at once when nothing is to be resent. A
      // resume sends none and drops one still waiting, because the partner's receiver has
      // dropped its frame in progress at link-up.
      retry_pending_nxt = !i_resume_valid;
      retry_only_nxt    = !i_resume_valid && (!resend || (head_resend && !pop_first_start));
    end
  end

  // Count unreleased frames per VC. Each slot keeps its VC as a one-hot mask, because the
  // count leaves for the MAC's credit check late in the cycle.
  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      vc_count[vc] = '0;
      for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
        vc_count[vc] = vc_count[vc] + (SLOT_W + 1)'(slot_valid_r[slot] && !slot_bcast_r[slot] &&
                                                      slot_vcs_r[slot][vc]);
      end
    end
  end

  always_comb begin
    hold_nxt = hold_r;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (vc_count[vc] == '0) hold_nxt[vc] = 1'b0;
    end
    if (i_resync || i_resume_valid) hold_nxt = '1;
    if (i_restart) hold_nxt = '0;
  end

  // Triple the sequence, polarity and fill pointers and the RETRY-only flag. The protocol
  // cannot tell an upset in them from a lost frame, so one flipped bit would lose a frame
  // or hang the link.
  gsl_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_pol (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (pol_nxt),
      .o_q    (pol_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE(SEQ_LAST)
  ) u_acked (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (acked_nxt),
      .o_q    (acked_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE(SEQ_LAST)
  ) u_high (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (high_nxt),
      .o_q    (high_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE('0)
  ) u_next_seq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (next_seq_nxt),
      .o_q    (next_seq_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE(SEQ_LAST)
  ) u_last_sent (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (last_sent_nxt),
      .o_q    (last_sent_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE(SEQ_LAST)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (done_nxt),
      .o_q    (done_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_retry_only (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (retry_only_nxt),
      .o_q    (retry_only_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE('0)
  ) u_fill_seq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fill_seq_nxt),
      .o_q    (fill_seq_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (FRAME_LEN_W),
      .RESET_VALUE('0)
  ) u_fill_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fill_count_nxt),
      .o_q    (fill_count_r)
  );

  // Other sequence and slot registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_left_r    <= '0;
      retry_pending_r <= 1'b0;
      hold_r          <= '0;
      vc_hold_r       <= '0;
      slot_valid_r    <= '0;
    end else begin
      words_left_r    <= words_left_nxt;
      retry_pending_r <= retry_pending_nxt;
      hold_r          <= hold_nxt;
      vc_hold_r       <= vc_hold_nxt;
      slot_valid_r    <= slot_valid_nxt;
    end
  end

  // Slot attributes are qualified by slot_valid_r and need no reset
  always_ff @(posedge i_clk) begin
    slot_bcast_r <= slot_bcast_nxt;
    slot_field_r <= slot_field_nxt;
    slot_crc_r   <= slot_crc_nxt;
    slot_len_r   <= slot_len_nxt;
    slot_vcs_r   <= slot_vcs_nxt;
  end

  // Count the NACKs of the cycle that are not taken. A taken NACK is exactly one source, so
  // the count needs no pick and leaves the match nets to the framer's copy.
  always_comb begin
    nack_ignored_count = '0;
    for (int src = 0; src < NACK_SOURCES; src++) begin
      nack_ignored_count = nack_ignored_count + 3'(nack_in_valid[src]);
    end
    nack_ignored_count = nack_ignored_count - 3'(nack_take);
  end

  // Count the broadcasts that a restart drops, granted ones in the slots and one on the port
  always_comb begin
    bc_drops = BC_DROPS_W'(i_grant_valid && i_grant_bcast);
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      bc_drops = bc_drops + BC_DROPS_W'(slot_valid_r[slot] && slot_bcast_r[slot]);
    end
  end

  // Event registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
      release_count_r <= '0;
      sdf_sent_r      <= 1'b0;
      sdf_first_r     <= 1'b0;
      sdf_bcast_r     <= 1'b0;
      sdf_vc_r        <= '0;
      sdf_slot_r      <= '0;
      sdf_len_r       <= '0;
      nack_received_r <= 1'b0;
      nack_ignored_r  <= '0;
      frame_resent_r  <= 1'b0;
      ecc_single_r    <= 1'b0;
      ecc_double_r    <= 1'b0;
      bc_drops_r      <= '0;
      cancel_valid_r  <= 1'b0;
      cancel_vc_r     <= '0;
      wire_first_r    <= 1'b0;
      bw_word_valid_r <= 1'b0;
      bw_word_vc_r    <= '0;
    end else begin
      release_valid_r <= release_take && (release_count != '0);
      release_count_r <= release_take ? release_count : '0;
      sdf_sent_r      <= pop && (pop_kind == FI_START);
      sdf_first_r     <= pop_first;
      sdf_bcast_r     <= slot_bcast_r[pop_slot];
      sdf_vc_r        <= slot_field_r[pop_slot][VC_W-1:0];
      sdf_slot_r      <= pop_slot;
      sdf_len_r       <= slot_len_r[pop_slot];
      nack_received_r <= nack_take;
      nack_ignored_r  <= nack_ignored_count;
      frame_resent_r  <= pop && (pop_kind == FI_START) && !pop_first;
      ecc_single_r    <= pop_ecc_single;
      ecc_double_r    <= pop_ecc_double;
      bc_drops_r      <= i_restart ? bc_drops : '0;
      cancel_valid_r  <= cancel;
      cancel_vc_r     <= slot_field_r[newest_slot][VC_W-1:0];
      if (pop && (pop_kind == FI_START)) wire_first_r <= pop_first;
      bw_word_valid_r <= pop && (pop_kind == FI_DATA) && wire_first_r && !slot_bcast_r[pop_slot];
      bw_word_vc_r    <= slot_field_r[pop_slot][VC_W-1:0];
    end
  end

  // Report the word of each ECC error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_report_r <= '0;
    end else begin
      ecc_report_r.valid         <= pop_ecc_single || pop_ecc_double;
      ecc_report_r.uncorrectable <= pop_ecc_double;
      ecc_report_r.lost          <= 1'b0;
      ecc_report_r.source        <= ECC_SRC_RETRY;
      ecc_report_r.vc            <= '0;
      ecc_report_r.address       <= ECC_ADDR_W'(pop_ecc_addr);
    end
  end

  // Retry buffer with SECDED
  gsl_secded_enc u_enc (
      .i_data    (i_fill_word),
      .o_codeword(fill_codeword)
  );

  gsl_ram_1r1w #(
      .DEPTH(RETRY_DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk   (i_clk),
      .i_wr_en   (ram_we),
      .i_wr_addr (ram_waddr),
      .i_wr_data (ram_wdata),
      .i_rd_en   (ram_re),
      .i_rd_addr (ram_raddr),
      .o_rd_data (ram_rdata)
  );

  // Send side
  gsl_retry_tx_send #(
      .DEPTH      (FIFO_DEPTH),
      .END_COPIES (END_COPIES),
      .RETRY_SLOTS(RETRY_SLOTS),
      .SLOT_WORDS (SLOT_WORDS),
      .SEQ_W      (SEQ_W)
  ) u_send (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_restart       (i_restart),
      .i_flush         (flush),
      .i_flush_seq     (flush_seq),
      .i_load_start    (load_start),
      .i_load_word     (load_word),
      .i_load_first    (load_first),
      .i_load_holdable (!slot_bcast_r[early_slot]),
      .i_load_vc       (slot_field_r[early_slot][VC_W-1:0]),
      .i_load_word0    (load_word0),
      .i_load_len      (slot_len_r[early_slot]),
      .i_early_en      (early_en),
      .i_early_slot    (early_slot),
      .o_gen_seq       (gen_seq),
      .i_gen_exists    (gen_exists),
      .i_gen_len       (slot_len_r[gen_slot]),
      .i_gen_avail     (gen_avail),
      .i_gen_start_word(gen_start_word),
      .i_gen_first     (gen_first),
      .i_gen_holdable  (!slot_bcast_r[gen_slot]),
      .i_gen_vc        (slot_field_r[gen_slot][VC_W-1:0]),
      .i_grant_valid   (i_grant_valid && !i_restart),
      .i_grant_slot    (next_seq_r[SLOT_W-1:0]),
      .i_cancel_due    (cancel_due),
      .i_cancel_seq    (newest_seq),
      .i_cancel_vc     (slot_field_r[newest_slot][VC_W-1:0]),
      .o_cancel        (cancel),
      .o_rd_en         (ram_re),
      .o_rd_addr       (ram_raddr),
      .i_rd_data       (ram_rdata),
      .i_vc_hold       (vc_hold_r),
      .i_retry_wait    (retry_pending_r),
      .o_frame_valid   (o_frame_valid),
      .o_frame_kind    (o_frame_kind),
      .o_frame_word    (o_frame_word),
      .o_frame_seq     (frame_seq),
      .i_frame_ready   (i_frame_ready),
      .o_head_start    (head_start),
      .o_pop           (pop),
      .o_pop_kind      (pop_kind),
      .o_pop_seq       (pop_seq),
      .o_pop_first     (pop_first),
      .o_ecc_single    (pop_ecc_single),
      .o_ecc_double    (pop_ecc_double),
      .o_ecc_addr      (pop_ecc_addr)
  );

  // Outputs
  // The framer reads the sequence field with END items only
  assign o_frame_seq      = (o_frame_kind == FI_END) ? {pol_r, frame_seq} : '0;
  // A resent START at the head asks for RETRY even while its VC waits for credit, and the
  // framer then sends idle words until the frame may go
  assign o_retry_req      = retry_pending_r && (retry_only_r || head_start);
  assign o_retry_pol      = pol_r;
  assign o_last_sent      = {pol_r, last_sent_r};
  // A restart or resume comes only while the link is down, when no NACK matches, so the
  // framer's copy leaves them out and reaches the framer one gate sooner
  assign o_nack_taken     = nack_any;
  assign o_grant_open     = i_link_up && (next_seq_r == high_r + 1'b1) &&
                            (words_left_r <= {1'b0, LOOKAHEAD});
  assign o_release_valid  = release_valid_r;
  assign o_release_count  = release_count_r;
  assign o_vc_outstanding = vc_count;
  assign o_sdf_sent       = sdf_sent_r;
  assign o_sdf_first      = sdf_first_r;
  assign o_sdf_bcast      = sdf_bcast_r;
  assign o_sdf_vc         = sdf_vc_r;
  assign o_sdf_slot       = sdf_slot_r;
  assign o_sdf_len        = sdf_len_r;
  assign o_cancel_valid   = cancel_valid_r;
  assign o_cancel_vc      = cancel_vc_r;
  assign o_bw_word_valid  = bw_word_valid_r;
  assign o_bw_word_vc     = bw_word_vc_r;
  assign o_polarity       = pol_r;
  assign o_outstanding    = (SLOT_W + 1)'(next_seq_r - acked_r - 1'b1);
  assign o_nack_received  = nack_received_r;
  assign o_nack_ignored   = nack_ignored_r;
  assign o_frame_resent   = frame_resent_r;
  assign o_ecc_single     = ecc_single_r;
  assign o_ecc_double     = ecc_double_r;
  assign o_ecc_report     = ecc_report_r;
  assign o_bc_restart_drops = bc_drops_r;

`ifndef SYNTHESIS
  // Window and slot ownership
  a_outstanding_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (next_seq_r - acked_r - 1'b1) <= SEQ_W'(RETRY_SLOTS));

  a_grant_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid && !i_restart |-> !slot_valid_r[next_seq_r[SLOT_W-1:0]]);

  a_fill_owned_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_take |-> slot_valid_r[fill_slot] && !release_mask[fill_slot]);

  a_fill_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_we |-> i_fill_last == (fill_count_r + 1'b1 >= slot_len_r[fill_slot]));

  a_grant_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid |-> (i_grant_len != '0) && (i_grant_len <= FRAME_LEN_W'(MAX_FRAME_WORDS)));

  // An early read may name a freed slot, and its word is then dropped
  a_read_owned_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_re && !early_en |-> slot_valid_r[ram_raddr[RETRY_ADDR_W-1:SLOT_WORD_W]]);

  a_early_read_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_word0 |-> slot_valid_r[early_slot] && (early_seq == load_seq));

  // Frame item and RETRY handshakes
  a_frame_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_valid && !i_frame_ready && !flush && !nack_take && !i_resync && !i_resume_valid &&
      !cancel |=>
      o_frame_valid && $stable(
      o_frame_kind
  ) && $stable(
      o_frame_word
  ) && $stable(
      o_frame_seq
  ));

  a_retry_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_retry_req && !i_retry_sent && !flush && !nack_take && !i_resume_valid |=>
      o_retry_req && $stable(
      o_retry_pol
  ));

  a_retry_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_only_r |-> retry_pending_r);

  a_resume_no_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_resume_valid && !i_restart |=> !retry_pending_r);

  a_retry_sent_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retry_sent |-> o_retry_req);

  // Polarity changes only on a matching NACK, a resume or a restart
  a_nack_polarity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nack_take |-> nack_field[SEQ_POL_BIT] == pol_r);

  a_polarity_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pol_nxt != pol_r |-> nack_take || i_resume_valid || i_restart);

  a_flush_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush && !i_restart && !i_resume_valid |-> nack_take && (nack_field[SEQ_POL_BIT] == pol_r));

  a_retry_before_resend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_valid && i_frame_ready |-> !retry_pending_r);

  // Tick cancel
  a_tick_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel |-> !i_grant_valid);

  a_cancel_returns_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel |=> (next_seq_r == $past(
      newest_seq
  )) && !slot_valid_r[$past(
      newest_slot
  )]);

  a_cancel_no_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cancel |-> !(fill_take && (fill_seq_r == newest_seq)));

  a_cancel_never_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cancel |-> (newest_seq - acked_r) > (high_r - acked_r));

  // Frames as the specification numbers them, for the checks below. The model keeps E,
  // N, the next START in order, and per slot whether its frame is granted, started and
  // ended.
  logic                                     spec_pop_start;
  logic                                     spec_pop_data;
  logic                                     spec_pop_end;
  logic                                     spec_grant;
  logic [       SEQ_W-1:0]                  spec_newest;
  logic [      SLOT_W-1:0]                  spec_newest_slot;
  logic [      SLOT_W-1:0]                  spec_grant_slot;
  logic [       SEQ_W-1:0]                  spec_last_end_r;
  logic [       SEQ_W-1:0]                  spec_next_r;
  logic [       SEQ_W-1:0]                  spec_expect_r;
  logic [ RETRY_SLOTS-1:0]                  spec_owned_r;
  logic [ RETRY_SLOTS-1:0]                  spec_sent_r;
  logic [ RETRY_SLOTS-1:0]                  spec_ended_r;
  logic [ RETRY_SLOTS-1:0][FRAME_LEN_W-1:0] spec_length_r;
  logic                                     spec_wire_open_r;
  logic [       SEQ_W-1:0]                  spec_wire_seq_r;
  logic [ FRAME_LEN_W-1:0]                  spec_wire_words_r;
  logic [NACK_SOURCES-1:0]                  spec_nack_match;
  logic [       SEQ_W-1:0]                  spec_taken_seq;
  logic [       SEQ_W-1:0]                  spec_resume_base;
  logic [ RETRY_SLOTS-1:0]                  spec_in_window;
  logic                                     spec_pol_nack;
  logic                                     spec_pol_nack_r;
  logic                                     spec_pol_prev_r;
  logic                                     spec_relink_r;
  logic                                     spec_flip;
  logic                                     spec_retry_owed_r;
  logic                                     spec_cancelled_r;
  logic [       SEQ_W-1:0]                  spec_cancelled_seq_r;

  assign spec_pop_start   = pop && (pop_kind == FI_START);
  assign spec_pop_data    = pop && (pop_kind == FI_DATA);
  assign spec_pop_end     = pop && (pop_kind == FI_END);
  assign spec_grant       = i_grant_valid && !i_restart;
  assign spec_newest      = spec_next_r - 1'b1;
  assign spec_newest_slot = spec_newest[SLOT_W-1:0];
  assign spec_grant_slot  = spec_next_r[SLOT_W-1:0];

  // Match NACKs on P and the window from A to E, lowest source first
  always_comb begin
    spec_taken_seq = '0;
    spec_pol_nack  = 1'b0;
    for (int src = NACK_SOURCES - 1; src >= 0; src--) begin
      spec_nack_match[src] = i_link_up && nack_in_valid[src] &&
                             (nack_in_field[src][SEQ_POL_BIT] == pol_r) &&
                             ((nack_in_field[src][SEQ_W-1:0] - acked_r) <=
                              (spec_last_end_r - acked_r));
      if (spec_nack_match[src]) spec_taken_seq = nack_in_field[src][SEQ_W-1:0];
      if (nack_in_valid[src] && (nack_in_field[src][SEQ_POL_BIT] == pol_r)) spec_pol_nack = 1'b1;
    end
    spec_resume_base = ((resume_seq - acked_r) <= (spec_last_end_r - acked_r)) ? resume_seq :
                                                                                 acked_r;
  end

  // Find the slots of the window after A
  always_comb begin
    logic [SLOT_W-1:0] offset;
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      offset               = SLOT_W'(slot) - acked_r[SLOT_W-1:0] - 1'b1;
      spec_in_window[slot] = (SLOT_W + 1)'(offset) < o_outstanding;
    end
  end

  // Follow every frame from grant to release and the frame on the wire
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      spec_last_end_r  <= SEQ_LAST;
      spec_next_r      <= '0;
      spec_expect_r    <= '0;
      spec_owned_r     <= '0;
      spec_sent_r      <= '0;
      spec_ended_r     <= '0;
      spec_wire_open_r <= 1'b0;
      spec_cancelled_r <= 1'b0;
    end else begin
      spec_owned_r <= spec_owned_r & ~release_mask;

      if (cancel) begin
        spec_owned_r[spec_newest_slot] <= 1'b0;
        spec_next_r                    <= spec_newest;
        spec_cancelled_r               <= 1'b1;
        spec_cancelled_seq_r           <= spec_newest;
      end else if (spec_grant) begin
        spec_owned_r[spec_grant_slot]  <= 1'b1;
        spec_sent_r[spec_grant_slot]   <= 1'b0;
        spec_ended_r[spec_grant_slot]  <= 1'b0;
        spec_length_r[spec_grant_slot] <= i_grant_bcast ? FRAME_LEN_W'(BC_FRAME_WORDS) :
                                                          i_grant_len;
        spec_next_r                    <= spec_next_r + 1'b1;
        spec_cancelled_r               <= 1'b0;
      end

      if (spec_pop_start) begin
        spec_sent_r[pop_slot] <= 1'b1;
        spec_expect_r         <= pop_seq + 1'b1;
        spec_wire_open_r      <= 1'b1;
        spec_wire_seq_r       <= pop_seq;
        spec_wire_words_r     <= '0;
      end
      if (spec_pop_data) spec_wire_words_r <= spec_wire_words_r + 1'b1;
      if (spec_pop_end) begin
        spec_ended_r[pop_slot] <= 1'b1;
        spec_last_end_r        <= pop_seq;
        spec_wire_open_r       <= 1'b0;
      end

      if (i_resume_valid) begin
        spec_last_end_r  <= spec_resume_base;
        spec_expect_r    <= spec_resume_base + 1'b1;
        spec_wire_open_r <= 1'b0;
      end else if (nack_take) begin
        spec_last_end_r  <= spec_taken_seq;
        spec_expect_r    <= spec_taken_seq + 1'b1;
        spec_wire_open_r <= 1'b0;
      end
    end
  end

  // Owe a RETRY from each polarity flip that a NACK caused until it goes out. A RETRY
  // sent in the cycle of the flip already carries the new polarity and pays it.
  assign spec_flip = (pol_r != spec_pol_prev_r) && !spec_relink_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_pol_nack_r   <= 1'b0;
      spec_pol_prev_r   <= 1'b0;
      spec_relink_r     <= 1'b1;
      spec_retry_owed_r <= 1'b0;
    end else begin
      spec_pol_nack_r <= spec_pol_nack;
      spec_pol_prev_r <= pol_r;
      spec_relink_r   <= i_restart || i_resume_valid;
      if (i_restart || i_resume_valid || i_retry_sent) begin
        spec_retry_owed_r <= 1'b0;
      end else if (spec_flip) begin
        spec_retry_owed_r <= 1'b1;
      end
    end
  end

  // Window and slots against the model
  a_next_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_seq_r == spec_next_r);

  a_owned_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_valid_r == spec_owned_r);

  a_owned_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spec_owned_r == spec_in_window);

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_grant |-> !spec_owned_r[spec_grant_slot]);

  // Frames go out in sequence order, and every item belongs to the frame on the wire
  a_start_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_pop_start |-> pop_seq == spec_expect_r);

  a_start_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_pop_start |-> spec_owned_r[pop_slot]);

  a_start_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_pop_start |-> pop_first == !spec_sent_r[pop_slot]);

  a_start_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spec_pop_start |-> !spec_wire_open_r);

  a_item_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_pop_data || spec_pop_end |-> spec_wire_open_r && (pop_seq == spec_wire_seq_r));

  a_data_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_pop_data |-> spec_wire_words_r < spec_length_r[pop_slot]);

  a_end_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_pop_end |-> spec_wire_words_r == spec_length_r[pop_slot]);

  // Each frame is released once, and only after its end word has gone out
  a_release_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (release_mask & ~(spec_owned_r & spec_ended_r)) == '0);

  a_release_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_take |-> 32'(release_count) == $countones(
      release_mask
  ));

  // Only a NACK of polarity P inside the window from A to E is taken or resends
  a_nack_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nack_take == ((|spec_nack_match) && !i_restart && !i_resume_valid));

  a_resend_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush |-> i_restart || i_resume_valid || nack_take);

  a_flip_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spec_flip |-> spec_pol_nack_r);

  a_retry_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_retry_req |-> spec_retry_owed_r || spec_flip);

  a_item_after_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |-> !spec_retry_owed_r && !spec_flip);

  a_cancel_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cancel |-> spec_owned_r[spec_newest_slot] && !spec_sent_r[spec_newest_slot]);

  // Restart and resume come only while the link is down
  a_relink_while_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_restart || i_resume_valid |-> !i_link_up);

  // Restart drops and ECC reports come only in their own cycles
  a_bc_drops_at_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bc_restart_drops != '0 |-> $past(
      i_restart
  ));

  a_ecc_report_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ecc_report.valid == (o_ecc_single || o_ecc_double));

  a_cancelled_no_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_cancelled_r |-> !(ram_we && (fill_seq_r == spec_cancelled_seq_r)));
`endif

endmodule
