// Retry transmitter send side

module gsl_retry_tx_send
  import gsl_pkg::*;
// The window parameters hide the package constants of the same names, as in gsl_retry_tx
/* verilator lint_off VARHIDDEN */
#(
    parameter  int unsigned DEPTH        = 4,
    parameter  int unsigned END_COPIES   = 3,
    parameter  int unsigned RETRY_SLOTS  = gsl_pkg::RETRY_SLOTS,
    parameter  int unsigned SLOT_WORDS   = gsl_pkg::SLOT_WORDS,
    parameter  int unsigned SEQ_W        = gsl_pkg::SEQ_W,
    localparam int unsigned SLOT_W       = $clog2(RETRY_SLOTS),
    localparam int unsigned SLOT_WORD_W  = $clog2(SLOT_WORDS),
    localparam int unsigned RETRY_ADDR_W = SLOT_W + SLOT_WORD_W
)
/* verilator lint_on VARHIDDEN */
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    // Restart point
    input logic                        i_flush,
    input logic      [      SEQ_W-1:0] i_flush_seq,
    input logic                        i_load_start,
    input gsl_word_t                   i_load_word,
    input logic                        i_load_first,
    input logic                        i_load_holdable,
    input logic      [       VC_W-1:0] i_load_vc,
    input logic                        i_load_word0,
    input logic      [FRAME_LEN_W-1:0] i_load_len,

    // Early read of word 0 of a NACK's first resent frame
    input logic              i_early_en,
    input logic [SLOT_W-1:0] i_early_slot,

    // Frame being generated
    output logic      [      SEQ_W-1:0] o_gen_seq,
    input  logic                        i_gen_exists,
    input  logic      [FRAME_LEN_W-1:0] i_gen_len,
    input  logic      [FRAME_LEN_W-1:0] i_gen_avail,
    input  gsl_word_t                   i_gen_start_word,
    input  logic                        i_gen_first,
    input  logic                        i_gen_holdable,
    input  logic      [       VC_W-1:0] i_gen_vc,

    // Slot of a new grant, and cancel of the newest grant
    input  logic              i_grant_valid,
    input  logic [SLOT_W-1:0] i_grant_slot,
    input  logic              i_cancel_due,
    input  logic [ SEQ_W-1:0] i_cancel_seq,
    input  logic [  VC_W-1:0] i_cancel_vc,
    output logic              o_cancel,

    // Retry buffer read port
    output logic                             o_rd_en,
    output logic [         RETRY_ADDR_W-1:0] o_rd_addr,
    input  logic [CODEWORD_W+END_COPIES-1:0] i_rd_data,

    // Frame items
    input  logic            [NUM_VC-1:0] i_vc_hold,
    input  logic                         i_retry_wait,
    output logic                         o_frame_valid,
    output gsl_frame_item_e              o_frame_kind,
    output gsl_word_t                    o_frame_word,
    output logic            [ SEQ_W-1:0] o_frame_seq,
    input  logic                         i_frame_ready,
    output logic                         o_head_start,

    // Consumed item
    output logic                               o_pop,
    output gsl_frame_item_e                    o_pop_kind,
    output logic            [       SEQ_W-1:0] o_pop_seq,
    output logic                               o_pop_first,
    output logic                               o_ecc_single,
    output logic                               o_ecc_double,
    output logic            [RETRY_ADDR_W-1:0] o_ecc_addr
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned KIND_W = $bits(gsl_frame_item_e);
  localparam int unsigned END_VOTES = END_COPIES / 2 + 1;

  // Generator, tripled because it points into the retry buffer
  logic            [       SEQ_W-1:0]             gen_seq_r;
  logic            [       SEQ_W-1:0]             gen_seq_nxt;
  logic            [      KIND_W-1:0]             gen_kind_q;
  gsl_frame_item_e                                gen_kind_r;
  gsl_frame_item_e                                gen_kind_nxt;
  logic            [ SLOT_WORD_W-1:0]             gen_index_r;
  logic            [ SLOT_WORD_W-1:0]             gen_index_nxt;
  logic                                           space;
  logic                                           issue_ready;
  logic                                           issue;
  logic                                           read_word;
  logic                                           gen_last_word;

  // Read stage and decode stage
  logic                                           read_valid_r;
  logic                                           read_valid_nxt;
  gsl_frame_item_e                                read_kind_r;
  logic            [       SEQ_W-1:0]             read_seq_r;
  logic                                           read_first_r;
  gsl_word_t                                      read_word_r;
  logic                                           read_holdable_r;
  logic            [        VC_W-1:0]             read_vc_r;
  logic            [RETRY_ADDR_W-1:0]             read_addr_r;
  logic                                           decode_valid_r;
  gsl_frame_item_e                                decode_kind_r;
  logic            [       SEQ_W-1:0]             decode_seq_r;
  logic                                           decode_first_r;
  gsl_word_t                                      decode_word_r;
  logic                                           decode_holdable_r;
  logic            [        VC_W-1:0]             decode_vc_r;
  gsl_word_t                                      decode_item_word;
  gsl_word_t                                      decoded;
  logic                                           decoder_valid;
  logic                                           decode_single;
  logic                                           decode_double;
  logic            [RETRY_ADDR_W-1:0]             decode_addr_r;
  logic            [  END_COPIES-1:0]             decode_end_copies_r;
  logic                                           decode_end_voted;
  logic                                           decode_end_split;
  logic                                           decoded_end;
  logic                                           data_end;
  logic                                           push_start_cut;

  // Packet cut state. A VC stays cut from an uncorrectable word up to the word that
  // holds the packet's real end, and each slot records the state its frame starts in.
  logic                                           ctx_bcast_r;
  logic                                           ctx_bcast_nxt;
  logic            [        VC_W-1:0]             ctx_vc_r;
  logic            [        VC_W-1:0]             ctx_vc_nxt;
  logic                                           ctx_cut_r;
  logic                                           ctx_cut_nxt;
  logic            [      NUM_VC-1:0]             vc_cut_r;
  logic            [      NUM_VC-1:0]             vc_cut_nxt;
  logic            [ RETRY_SLOTS-1:0]             slot_known_r;
  logic            [ RETRY_SLOTS-1:0]             slot_known_nxt;
  logic            [ RETRY_SLOTS-1:0]             slot_cut_r;
  logic            [ RETRY_SLOTS-1:0]             slot_cut_nxt;

  // Cancel of the newest grant
  logic                                           head_first;
  logic                                           cancel_if_pop;
  logic                                           cancel;
  logic                                           cancel_gen;
  logic                                           gen_cancelled;
  logic                                           gen_after;
  logic                                           gen_rewind;
  logic                                           cancel_read;
  logic                                           decode_cancelled;
  logic            [     COUNT_W-1:0]             count_cut;

  // Item FIFO, entry 0 is the head and drives the framer
  logic            [     COUNT_W-1:0]             count_r;
  logic            [     COUNT_W-1:0]             count_nxt;
  gsl_frame_item_e [       DEPTH-1:0]             fifo_kind_r;
  gsl_frame_item_e [       DEPTH-1:0]             fifo_kind_nxt;
  logic            [       DEPTH-1:0][ SEQ_W-1:0] fifo_seq_r;
  logic            [       DEPTH-1:0][ SEQ_W-1:0] fifo_seq_nxt;
  logic            [       DEPTH-1:0]             fifo_first_r;
  logic            [       DEPTH-1:0]             fifo_first_nxt;
  gsl_word_t       [       DEPTH-1:0]             fifo_word_r;
  gsl_word_t       [       DEPTH-1:0]             fifo_word_nxt;
  logic            [       DEPTH-1:0][NUM_VC-1:0] fifo_hold_vcs_r;
  logic            [       DEPTH-1:0][NUM_VC-1:0] fifo_hold_vcs_nxt;
  logic            [      NUM_VC-1:0]             decode_hold_vcs;
  logic            [      NUM_VC-1:0]             load_hold_vcs;
  logic                                           head_valid;
  logic                                           pop;
  logic                                           push;
  logic                                           push_if_pop;
  logic                                           push_if_idle;
  logic            [     COUNT_W-1:0]             count_after_pop;
  logic            [     COUNT_W-1:0]             count_if_pop;
  logic            [     COUNT_W-1:0]             count_if_idle;
  logic            [       DEPTH-1:0]             write_if_pop;
  logic            [       DEPTH-1:0]             write_if_idle;
  logic            [       DEPTH-1:0]             write;

  // Issue from the registered occupancy, counting the items in the read and decode stages.
  // A frame item pops only the FIFO, so the read port never waits on the framer.
  assign space = (COUNT_W'(count_r) + COUNT_W'(read_valid_r) + COUNT_W'(decode_valid_r)) <
                 COUNT_W'(DEPTH);
  assign gen_last_word = ({1'b0, gen_index_r} + 1'b1) >= i_gen_len;

  // Give way to a first START that the framer takes in the cycle of the cancel. The framer's
  // ready comes late in the cycle, so it only selects between two cancels worked out ahead.
  assign head_first    = (fifo_kind_r[0] == FI_START) && fifo_first_r[0];
  assign cancel_if_pop = i_cancel_due && !head_first;
  assign cancel        = pop ? cancel_if_pop : i_cancel_due;
  assign o_cancel      = cancel;

  // Find the generator's cancel from compares made ahead of the cancel itself
  assign gen_cancelled = gen_seq_r == i_cancel_seq;
  assign gen_after     = gen_seq_r == i_cancel_seq + 1'b1;
  assign cancel_gen    = cancel && gen_cancelled;
  assign gen_rewind    = cancel && (gen_cancelled || gen_after);
  assign cancel_read   = cancel && (read_seq_r == i_cancel_seq);

  // Give the read port to the early read in its cycle
  always_comb begin
    issue_ready = 1'b0;
    if (space) begin
      case (gen_kind_r)
        FI_START: issue_ready = i_gen_exists && (i_gen_avail != '0);
        FI_DATA:  issue_ready = ({1'b0, gen_index_r} < i_gen_avail) && !i_early_en;
        default:  issue_ready = 1'b1;
      endcase
    end
  end

  assign issue = issue_ready && !cancel_gen;

  // Read a ready data word even when a cancel then drops it. The word is never used, and the
  // read port stays off the framer's ready, which reaches the cancel late in the cycle.
  assign read_word = issue_ready && (gen_kind_r == FI_DATA);
  assign o_rd_en   = i_early_en || read_word;
  assign o_rd_addr = i_early_en ? {i_early_slot, SLOT_WORD_W'(0)} :
                                  {gen_seq_r[SLOT_W-1:0], gen_index_r};

  // Step through START, data words and END. A flush whose word 0 was read early goes on
  // with word 1, or with END for a frame of one word. A cancel rewinds over the step, so
  // the step does not wait for it.
  always_comb begin
    gen_seq_nxt   = gen_seq_r;
    gen_kind_nxt  = gen_kind_r;
    gen_index_nxt = gen_index_r;
    if (i_flush) begin
      gen_seq_nxt   = i_flush_seq;
      gen_kind_nxt  = FI_START;
      gen_index_nxt = '0;
      if (i_load_word0) begin
        gen_kind_nxt  = (i_load_len == FRAME_LEN_W'(1)) ? FI_END : FI_DATA;
        gen_index_nxt = SLOT_WORD_W'(1);
      end else if (i_load_start) begin
        gen_kind_nxt = FI_DATA;
      end
    end else if (gen_rewind) begin
      gen_seq_nxt   = i_cancel_seq;
      gen_kind_nxt  = FI_START;
      gen_index_nxt = '0;
    end else if (issue_ready) begin
      case (gen_kind_r)
        FI_START: begin
          gen_kind_nxt  = FI_DATA;
          gen_index_nxt = '0;
        end
        FI_DATA: begin
          if (gen_last_word) gen_kind_nxt = FI_END;
          gen_index_nxt = gen_index_r + 1'b1;
        end
        default: begin
          gen_kind_nxt = FI_START;
          gen_seq_nxt  = gen_seq_r + 1'b1;
        end
      endcase
    end
  end

  gsl_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE('0)
  ) u_gen_seq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (gen_seq_nxt),
      .o_q    (gen_seq_r)
  );

  gsl_tmr_reg #(
      .WIDTH      (KIND_W),
      .RESET_VALUE(KIND_W'(FI_START))
  ) u_gen_kind (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (gen_kind_nxt),
      .o_q    (gen_kind_q)
  );

  assign gen_kind_r = gsl_frame_item_e'(gen_kind_q);

  gsl_tmr_reg #(
      .WIDTH      (SLOT_WORD_W),
      .RESET_VALUE('0)
  ) u_gen_index (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (gen_index_nxt),
      .o_q    (gen_index_r)
  );

  // Correct a data word. An uncorrectable word goes out as an EEP word, so the receiver
  // ends the packet with an error instead of delivering bad data.
  gsl_secded_dec u_dec (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (read_valid_r && (read_kind_r == FI_DATA)),
      .i_codeword(i_rd_data[CODEWORD_W-1:0]),
      .o_valid   (decoder_valid),
      .o_data    (decoded),
      .o_single  (decode_single),
      .o_double  (decode_double)
  );

  // Find the packet end of a data word, from the stored copies when it is uncorrectable
  assign decoded_end = gsl_has_end(decoded);

  assign decode_end_voted = 32'($countones(decode_end_copies_r)) >= END_VOTES;
  assign decode_end_split = (|decode_end_copies_r) && !(&decode_end_copies_r);
  assign data_end         = decode_double ? decode_end_voted : decoded_end;

  // Send an EEP word in place of an uncorrectable word and of every later word of its
  // packet. The EEP ends the packet at the receiver, and each further EEP in byte 0 is
  // an empty packet that the receiver drops.
  always_comb begin
    decode_item_word = decode_word_r;
    if (decode_kind_r == FI_DATA) begin
      decode_item_word = decoded;
      if (decode_double || (ctx_cut_r && !ctx_bcast_r)) decode_item_word = EEP_FILL_WORD;
    end
  end

  // Track the cut through the frames of each VC in send order
  assign push_start_cut = slot_known_r[decode_seq_r[SLOT_W-1:0]] ?
                          slot_cut_r[decode_seq_r[SLOT_W-1:0]] : vc_cut_r[decode_vc_r];

  always_comb begin
    ctx_bcast_nxt  = ctx_bcast_r;
    ctx_vc_nxt     = ctx_vc_r;
    ctx_cut_nxt    = ctx_cut_r;
    vc_cut_nxt     = vc_cut_r;
    slot_known_nxt = slot_known_r;
    slot_cut_nxt   = slot_cut_r;
    if (i_grant_valid) slot_known_nxt[i_grant_slot] = 1'b0;

    if (i_restart) begin
      ctx_cut_nxt    = 1'b0;
      vc_cut_nxt     = '0;
      slot_known_nxt = '0;
    end else begin
      // Undo the state that a cancelled frame left behind, also when a flush meets the cancel
      if (cancel && slot_known_r[i_cancel_seq[SLOT_W-1:0]]) begin
        vc_cut_nxt[i_cancel_vc] = slot_cut_r[i_cancel_seq[SLOT_W-1:0]];
      end

      // Load the context of a resent START, which skips the decode stage
      if (i_flush) begin
        if (i_load_start) begin
          ctx_bcast_nxt = !i_load_holdable;
          ctx_vc_nxt    = i_load_vc;
          ctx_cut_nxt   = slot_cut_r[i_early_slot] && i_load_holdable;
        end
      end else if (push) begin
        case (decode_kind_r)
          FI_START: begin
            ctx_bcast_nxt = !decode_holdable_r;
            ctx_vc_nxt    = decode_vc_r;
            ctx_cut_nxt   = push_start_cut && decode_holdable_r;
            slot_known_nxt[decode_seq_r[SLOT_W-1:0]] = 1'b1;
            slot_cut_nxt[decode_seq_r[SLOT_W-1:0]]   = push_start_cut;
          end
          FI_DATA: begin
            if (!ctx_bcast_r) ctx_cut_nxt = (ctx_cut_r || decode_double) && !data_end;
          end
          default: begin
            if (!ctx_bcast_r) vc_cut_nxt[ctx_vc_r] = ctx_cut_r;
          end
        endcase
      end
    end
  end

  // Keep each entry's VC as a one-hot hold mask, zero for an item that is never held.
  // A select by VC number at the head sat in front of the framer's ready and made the
  // FIFO and cancel updates miss the clock at the slow corner.
  assign decode_hold_vcs = decode_holdable_r ? (NUM_VC'(1) << decode_vc_r) : '0;
  assign load_hold_vcs   = i_load_holdable ? (NUM_VC'(1) << i_load_vc) : '0;

  // Present the FIFO head only. The head is withheld while a RETRY is owed, because the
  // framer sends a valid item ahead of a waiting RETRY once an earlier RETRY has armed its
  // resend, and a NACK taken in or after that RETRY's cycle needs a RETRY of its own.
  assign head_valid    = count_r != '0;
  assign o_frame_valid = head_valid && !i_retry_wait && !(|(fifo_hold_vcs_r[0] & i_vc_hold));
  assign pop           = o_frame_valid && i_frame_ready;

  // Keep the entries ahead of the cancelled frame, which are the oldest ones
  always_comb begin
    count_cut = count_r;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if ((COUNT_W'(entry) < count_r) && (fifo_seq_r[entry] == i_cancel_seq)) begin
        count_cut = COUNT_W'(entry);
      end
    end
  end

  // Place the decode item for a pop and for none, and let the pop choose
  assign decode_cancelled = decode_seq_r == i_cancel_seq;
  assign push_if_pop      = decode_valid_r && !(cancel_if_pop && decode_cancelled);
  assign push_if_idle     = decode_valid_r && !(i_cancel_due && decode_cancelled);
  assign count_if_pop     = (cancel_if_pop ? count_cut : count_r) - 1'b1;
  assign count_if_idle    = i_cancel_due ? count_cut : count_r;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      write_if_pop[entry]  = push_if_pop && (COUNT_W'(entry) == count_if_pop);
      write_if_idle[entry] = push_if_idle && (COUNT_W'(entry) == count_if_idle);
    end
  end

  assign push            = pop ? push_if_pop : push_if_idle;
  assign count_after_pop = pop ? count_if_pop : count_if_idle;
  assign write           = pop ? write_if_pop : write_if_idle;

  // Shift out the head and append the decode stage
  always_comb begin
    fifo_kind_nxt     = fifo_kind_r;
    fifo_seq_nxt      = fifo_seq_r;
    fifo_first_nxt    = fifo_first_r;
    fifo_word_nxt     = fifo_word_r;
    fifo_hold_vcs_nxt = fifo_hold_vcs_r;
    if (pop) begin
      for (int entry = 0; entry < DEPTH - 1; entry++) begin
        fifo_kind_nxt[entry]     = fifo_kind_r[entry+1];
        fifo_seq_nxt[entry]      = fifo_seq_r[entry+1];
        fifo_first_nxt[entry]    = fifo_first_r[entry+1];
        fifo_word_nxt[entry]     = fifo_word_r[entry+1];
        fifo_hold_vcs_nxt[entry] = fifo_hold_vcs_r[entry+1];
      end
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (write[entry]) begin
        fifo_kind_nxt[entry]     = decode_kind_r;
        fifo_seq_nxt[entry]      = decode_seq_r;
        fifo_first_nxt[entry]    = decode_first_r;
        fifo_word_nxt[entry]     = decode_item_word;
        fifo_hold_vcs_nxt[entry] = decode_hold_vcs;
      end
    end
    count_nxt = count_after_pop + COUNT_W'(push);

    // Restart from the loaded START after a flush. Only the head and the count take the
    // flush, because the count falls to one or zero and leaves the other entries unused, and
    // the flush arrives late from the NACK match.
    if (i_flush) begin
      fifo_kind_nxt[0]     = FI_START;
      fifo_seq_nxt[0]      = i_flush_seq;
      fifo_first_nxt[0]    = i_load_first;
      fifo_word_nxt[0]     = i_load_word;
      fifo_hold_vcs_nxt[0] = load_hold_vcs;
      count_nxt            = COUNT_W'(i_load_start);
    end
  end

  // Load the early read into the read stage at a flush
  assign read_valid_nxt = i_flush ? i_load_word0 : issue;

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r   <= 1'b0;
      decode_valid_r <= 1'b0;
      count_r        <= '0;
      ctx_bcast_r    <= 1'b0;
      ctx_vc_r       <= '0;
      ctx_cut_r      <= 1'b0;
      vc_cut_r       <= '0;
      slot_known_r   <= '0;
      slot_cut_r     <= '0;
    end else begin
      read_valid_r   <= read_valid_nxt;
      decode_valid_r <= read_valid_r && !i_flush;
      if (cancel_read) decode_valid_r <= 1'b0;
      count_r        <= count_nxt;
      ctx_bcast_r    <= ctx_bcast_nxt;
      ctx_vc_r       <= ctx_vc_nxt;
      ctx_cut_r      <= ctx_cut_nxt;
      vc_cut_r       <= vc_cut_nxt;
      slot_known_r   <= slot_known_nxt;
      slot_cut_r     <= slot_cut_nxt;
    end
  end

  // Datapath registers are qualified by the valid bits and count_r
  always_ff @(posedge i_clk) begin
    if (i_flush) begin
      read_kind_r     <= FI_DATA;
      read_seq_r      <= i_flush_seq;
      read_first_r    <= i_load_first;
      read_holdable_r <= 1'b0;
    end else begin
      read_kind_r     <= gen_kind_r;
      read_seq_r      <= gen_seq_r;
      read_first_r    <= i_gen_first;
      read_holdable_r <= i_gen_holdable && (gen_kind_r == FI_START);
    end
    read_word_r       <= i_gen_start_word;
    read_vc_r         <= i_gen_vc;
    read_addr_r       <= o_rd_addr;
    decode_addr_r     <= read_addr_r;
    decode_kind_r     <= read_kind_r;
    decode_end_copies_r <= i_rd_data[CODEWORD_W+:END_COPIES];
    decode_seq_r      <= read_seq_r;
    decode_first_r    <= read_first_r;
    decode_word_r     <= read_word_r;
    decode_holdable_r <= read_holdable_r;
    decode_vc_r       <= read_vc_r;
    fifo_kind_r       <= fifo_kind_nxt;
    fifo_seq_r        <= fifo_seq_nxt;
    fifo_first_r      <= fifo_first_nxt;
    fifo_word_r       <= fifo_word_nxt;
    fifo_hold_vcs_r   <= fifo_hold_vcs_nxt;
  end

  assign o_frame_kind = fifo_kind_r[0];
  assign o_frame_word = fifo_word_r[0];
  assign o_frame_seq  = fifo_seq_r[0];
  assign o_head_start = head_valid && (fifo_kind_r[0] == FI_START);
  assign o_gen_seq    = gen_seq_r;
  assign o_pop        = pop;
  assign o_pop_kind   = fifo_kind_r[0];
  assign o_pop_seq    = fifo_seq_r[0];
  assign o_pop_first  = fifo_first_r[0];
  // Count a word once, as corrected when its code word or its end copies needed the fix
  assign o_ecc_single = decode_valid_r && (decode_kind_r == FI_DATA) && !decode_double &&
                        (decode_single || decode_end_split);
  assign o_ecc_double = decode_valid_r && (decode_kind_r == FI_DATA) && decode_double;
  assign o_ecc_addr   = decode_addr_r;

`ifndef SYNTHESIS
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && !i_flush |-> count_after_pop < COUNT_W'(DEPTH));

  a_hold_mask_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> $onehot0(
      fifo_hold_vcs_r[0]
  ));

  a_decoder_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decode_valid_r && (decode_kind_r == FI_DATA) |-> decoder_valid);

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && !pop && !i_flush && !cancel |=>
      head_valid && $stable(
      fifo_kind_r[0]
  ) && $stable(
      fifo_word_r[0]
  ) && $stable(
      fifo_seq_r[0]
  ));

  a_early_word_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_word0 |-> i_flush && i_load_start && i_early_en);

  // A cancelled frame has never been taken, and none of its items is left behind
  a_cancel_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cancel |-> !(pop && (fifo_seq_r[0] == i_cancel_seq)));

  a_cancel_leaves_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cancel && !i_flush && !i_restart |=>
      !(head_valid && (fifo_seq_r[0] == $past(
      i_cancel_seq
  ))) && !(read_valid_r && (read_seq_r == $past(
      i_cancel_seq
  ))) && !(decode_valid_r && (decode_seq_r == $past(
      i_cancel_seq
  ))));

  a_cut_only_data_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_bcast_r |-> !ctx_cut_r);

  // A resent START loaded at a flush always belongs to a frame whose START has been decoded
  a_load_cut_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush && i_load_start && !i_restart |-> slot_known_r[i_flush_seq[SLOT_W-1:0]]);

  // The context of a loaded START is read by the early slot, which names the same frame
  a_load_early_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush && i_load_start |-> i_early_slot == i_flush_seq[SLOT_W-1:0]);
`endif

endmodule
