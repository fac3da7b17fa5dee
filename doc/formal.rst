Formal proofs
=============

Five blocks carry SymbiYosys proofs of the retry and credit invariants and
of table forwarding: the retry receiver (``gsl_retry_rx``), the MAC grant
stage (``gsl_mac``), one VC receive buffer (``gsl_vc_rx``), the retry
transmitter (``gsl_retry_tx``) and the broadcast acceptance filter
(``gsl_bc_filter``). All five proofs are unbounded. The first three run on
the full-size RTL. The retry transmitter and the filter take their sizes as
parameters, and their proofs run at reduced sizes (see `Retry transmitter`_
and `Broadcast filter`_).

Each block has a harness in ``formal/`` that instantiates the unchanged RTL,
constrains its inputs to what its neighbours can legally drive, keeps a few
ghost registers written from the specification, and states every property as
an immediate assertion. The RTL is read with ``read_slang -D SYNTHESIS``, so
the RTL's own concurrent assertions are left out of the proofs. The main
properties of the retry receiver, the MAC, the VC receive buffer and the
filter also exist as concurrent SVA assertions
in ``formal/gsl_formal_sva.sv``, bound into the RTL module with ``bind``, so
that you can add the file to any Verilator build. The retry transmitter's
properties are written as concurrent SVA at the end of ``gsl_retry_tx``
itself, with the same names, so they run in its unit test and in every
top-level test. The helper assertions (``a_open_frame``, ``a_all_promised``,
``a_idle_rewound``, ``a_cut_alone``, ``a_read_ahead_fill``, ``a_fct_match``,
``a_granted_match`` and
the retry transmitter's ``h_*``) and ``a_accept_polarity``, ``a_promises``,
``a_committed_inside``, ``a_accept_in_promise``, ``a_newest_counted``,
``a_bcast_waiting``, ``a_outstanding``, ``a_cancel_unstarted``, the filter's
``h_valid`` and ``h_table`` and ``a_no_ecc_error`` are in the harnesses only.

Running the proofs
------------------

You run every proof with ``make formal`` or ``make -C formal``. Each ``.sby``
script has a proof task and a cover task (the retry transmitter has a second
cover task, ``window``), and the target fails unless every task reports PASS. A
failed assertion, an unreached cover statement, an induction that does not
close (UNKNOWN), an error or the time limit of a task fails the target. The
limit is 300 seconds, and 600 seconds for the retry transmitter proof. Work
directories are written to ``formal/`` in the build folder (``build/formal/``
unless you pass ``BUILD``).

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make -C formal``
     - Runs all eleven proof and cover tasks, two at a time
   * - ``make -C formal retry_rx.prove``
     - Runs one task (``<block>.<task>``)
   * - ``make -C formal lint``
     - Lints the bind file with ``-Wall`` against the whole design (``gsl_top``)
   * - ``make -C formal sim``
     - Builds and runs ``formal/sim/tb_formal_sva.sv`` with the bind file

The simulation test drives the retry receiver, the MAC and one VC receive
buffer together for 200,000 cycles with random legal stimulus (a sender that
answers NACKs, frame corruption, link drops with resume or restart, releases
of granted frames, FCTs, a stalling sink). It prints PASS only when every
bound assertion held and each property was exercised (at least 1,000 accepted
frames, 50 NACKs, 20 switches, 1,000 grants, 100 cycles with no free slot and
500 committed frames). A failing assertion stops it with a non-zero exit.

Results
-------

The run times below were measured with ``make BUILD=build-formal formal``
on a shared machine with a load average near 14 on its 8 cores. The eleven
tasks ran two at a time and took 2 minutes 33 seconds in all. The longest
were the MAC cover (136 s) and the retry transmitter proof (89 s), and the
makefile starts both first. An earlier run of the first nine tasks at a load
average near 20 took 5 minutes 18 seconds, with 228 s and 197 s for those
two.

.. list-table::
   :header-rows: 1
   :widths: 14 18 12 14 10

   * - Block
     - Engine
     - Result
     - Proof, cover
     - Cover depth
   * - ``gsl_retry_rx``
     - ``abc pdr``
     - proved
     - 19 s, 8 s
     - 60
   * - ``gsl_mac``
     - ``smtbmc yices``, 4-induction
     - proved
     - 7 s, 136 s
     - 64
   * - ``gsl_vc_rx``
     - ``smtbmc yices``, 4-induction
     - proved
     - 2 s, 3 s
     - 24
   * - ``gsl_retry_tx``
     - ``smtbmc --syn yices``, 4-induction
     - proved at reduced size
     - 89 s, 4 s and 20 s
     - 12, 30
   * - ``gsl_bc_filter``
     - ``smtbmc yices``, 6-induction
     - proved at reduced size
     - 3 s, 1 s
     - 16

Retry receiver
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``a_holdoff``
     - A NACK request of one polarity is never raised within 48 cycles of the
       last NACK of the other polarity, counted from the cycle that NACK went
       out
   * - ``a_accept_next``, ``a_last_good``
     - Each accepted frame has the sequence number of the last accepted frame
       plus one (127 after reset or restart), so none is lost or accepted
       twice, and ``o_last_good`` reports the last one
   * - ``a_accept_polarity``
     - An accepted frame carries the polarity Q
   * - ``a_no_old_accept``
     - In the error state no frame is accepted with the polarity that the
       episode flipped away from
   * - ``a_nack_old_polarity``
     - A NACK request always carries the old polarity (not Q)
   * - ``a_repeat_stops``
     - Once the sender's switch has been seen in the error state (a RETRY,
       good frame or SIF with polarity Q), no NACK is requested until a new
       episode starts
   * - ``a_ack_normal``
     - No ACK is requested in the error state

The environment drives at most one of frame end, SIF and RETRY in a cycle,
reports a NACK or ACK as sent only while it is requested, and resumes only
while the link is down and never together with a restart. Configuration
inputs are free.

MAC
~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``a_free_range``
     - The free-slot count stays within 0 to 16
   * - ``a_free_balance``
     - Free slots, plus granted frames not yet released or cancelled, plus a
       decided grant on its way to the port, always equal 16
   * - ``a_no_grant_at_zero``
     - No grant is decided while the free count is zero
   * - ``a_no_grant_on_tick``
     - No grant is made or decided in a tick cycle
   * - ``a_outstanding``
     - At most 16 granted frames are outstanding against releases and
       cancels
   * - ``a_newest_counted``
     - The newest grant, while it can still be cancelled, is counted as
       outstanding
   * - ``a_credit_model``, ``a_grant_credit``
     - Each VC's credit equals its latest FCT count taken while the link was
       up minus the frames granted since link-up and not cancelled (with the frames charged at a
       resynchronization), and a VC grant goes only to an enabled VC whose
       credit was 1 to 127
   * - ``a_bcast_waiting``
     - A broadcast grant is made only while a broadcast was waiting
   * - ``a_grant_paced``
     - A grant is made only while the send side is open and the link is up
   * - ``a_one_winner``
     - At most one VC wins a decision

The cover task also reaches a cancel with all 16 slots taken
(``c_cancel_at_full``), a broadcast grant (``c_bcast_grant``) and a decided
grant dropped by a tick before it reaches the port (``c_squash``). The
environment releases only granted frames that have started and none in a
restart cycle. It cancels only the newest grant not yet started, never a
broadcast and never in a grant, restart or resynchronization cycle. That is
the retry transmitter's rule, and simulation checks it in ``gsl_mac`` with
``a_cancel_newest``. VC buffer counts, FCTs, ticks, NACKs, the waiting
broadcast, resynchronization, restart and the bandwidth and schedule settings
are free.

VC receive buffer
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``a_buffer_bound``, ``a_committed_inside``
     - Committed plus speculative words never exceed the 256-word buffer
   * - ``a_promises``, ``a_promise_bound``
     - The FCT count minus the frames accepted against it equals the
       buffer's outstanding promises, which never exceed 4
   * - ``a_credit_invariant``
     - Committed words plus 64 for each outstanding promise never exceed 256
   * - ``a_frame_in_promise``, ``a_accept_in_promise``
     - A frame in progress or accepted holds a promise and has at most 64
       words
   * - ``a_fct_step``
     - The FCT count rises by at most one per cycle outside a restart or
       resynchronization, which zero it. With ``a_promises``, every rise is
       exactly one new promise

The helper assertions ``a_open_frame``, ``a_all_promised``,
``a_idle_rewound``, ``a_cut_alone`` and ``a_read_ahead_fill`` close the
induction and are proved with the rest. Only the words in the receive RAM
count against the credits. The last one ties the read-ahead count to the
words in the RAM output register, the decoder and the word FIFO. The
environment dispatches one of frame start, frame end and
data write per cycle, never an end with an abort, starts a frame only while
the buffer offers a credit (as ``gsl_vc_rx_bank`` does), and resynchronizes
credits only while no frame is open and nothing is dispatched, which holds
because the deframer aborts an open frame when the link drops and credits are
resynchronized at link-up.

Retry transmitter
~~~~~~~~~~~~~~~~~

The retry transmitter's window, slot size and sequence width are parameters
of ``gsl_retry_tx`` and ``gsl_retry_tx_send``. The slot of a frame is the low
bits of its sequence number, and the polarity bit sits above the sequence
number at every size. The proof shrinks all three.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Proof
   * - ``RETRY_SLOTS``
     - 16
     - 4
   * - ``SLOT_WORDS``
     - 64
     - 2
   * - ``SEQ_W``
     - 7
     - 4

The harness keeps a model of the sender written from the specification: E
and N, the sequence number the next SDF or SBF must carry, and for each slot
whether its frame is granted, has started and has ended. It also follows the
frame on the wire and counts its data words. The frame items that the framer
takes (START, DATA and END, where START becomes the SDF or SBF) are checked
against this model.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``a_outstanding_max``, ``a_outstanding``
     - At most 4 frames (the window) are outstanding, and ``o_outstanding``
       is N - A - 1
   * - ``a_next_seq``, ``a_owned_slots``, ``a_owned_window``
     - N follows grants and cancels, and the valid retry slots are exactly
       those of frames A+1 to N-1
   * - ``a_no_overwrite``
     - A grant never takes a slot that is still valid (unacknowledged)
   * - ``a_start_order``
     - Every START carries the next sequence number in order: the one after
       the last START, n+1 after a processed NACK n, G+1 after a resume from
       G, and 0 after a restart. Frames are therefore sent and resent in
       sequence order and none is skipped
   * - ``a_start_owned``
     - A START belongs to a granted frame that has not been released
   * - ``a_start_first``
     - A START is marked as a first transmission exactly when that frame's
       START has never gone out, so each frame is sent for the first time
       once and every later START of it is a resend
   * - ``a_start_outside``, ``a_item_inside``
     - A START is taken only outside a frame, and every DATA and END item
       belongs to the frame on the wire. A processed NACK, a resume or a
       restart ends the frame on the wire
   * - ``a_data_count``, ``a_end_count``
     - Every frame sent or resent carries exactly its granted number of data
       words (2 for a broadcast) before its END
   * - ``a_release_sent``, ``a_release_count``
     - A frame is released only while it is granted and not yet released,
       and only after its END has gone out, so each frame is released once.
       The release count equals the number of slots freed
   * - ``a_nack_match``
     - A NACK is processed exactly when one of the six sources carries
       polarity P and a sequence number in the window from A to E while the
       link is up and no restart or resume is in the cycle
   * - ``a_resend_cause``
     - The send side moves back to an earlier frame only at a processed NACK,
       a resume or a restart. With ``a_start_order`` and ``a_nack_match``, a
       NACK whose polarity is not P, or whose sequence number lies outside A
       to E, never causes a resend
   * - ``a_flip_cause``
     - P flips only in the cycle after a NACK of polarity P arrived on some
       source, or at a restart or resume
   * - ``a_retry_owed``
     - RETRY is requested only after a NACK-caused flip of P that has not yet
       been answered with RETRY. A RETRY sent in the cycle of the flip
       answers it, because it already carries the new P
   * - ``a_item_after_retry``
     - No frame item is taken while a RETRY is owed, so a NACK processed in
       or after the cycle of an earlier RETRY still gets its own RETRY in
       front of the resent frame
   * - ``a_cancel_newest``, ``a_cancel_returns_seq``, ``a_cancel_unstarted``
     - A tick cancel takes only the newest granted frame, whose START has
       never gone out, gives back its sequence number and frees its slot, and
       never falls in a cycle in which the framer takes a first START
   * - ``a_cancel_no_fill``, ``a_cancelled_no_fill``
     - No fill word of a cancelled frame is written into the retry buffer,
       in the cancel cycle or later, until its sequence number is granted
       again

The helper assertions close the induction at depth 4. ``h_stream`` and
``h_generator`` walk the items from the frame on the wire through the
four-entry item FIFO and the decode and read stages to the generator, and
require every valid stage to hold the next item of the stream and the
generator to point at the item after it. The others tie E, H, the fill
pointer, the MAC's count of slots and the owed RETRY to the model.

The environment grants like the MAC (only while fewer than 4 frames are
outstanding as seen through releases and cancels, only while the send side
is open, 1 or 2 words, 2 for a broadcast), never ticks in a grant cycle,
restarts, resumes and resynchronizes only while the link is down, and reports
RETRY as sent only while it is requested. ACK and NACK fields of all six
sources, the resume field, fill words, the framer's ready, VC credit and the
next slot's mask are free. When NACKs on several sources match in one cycle,
the model takes the lowest-numbered source (lane 0 to 4, then the deframer),
as the RTL does.

The ``cover`` task runs with the same free inputs and reaches a RETRY, a
cancel with a frame outstanding and a stale NACK. The ``window`` task keeps
the link up, the fill side and framer ready, and ACKs, ticks and the fast
path quiet. It reaches a full window (``c_full_window``) and a resent START
with the window full (``c_full_resend``), both at step 20.

Broadcast filter
~~~~~~~~~~~~~~~~

The acceptance filter (``gsl_bc_filter``) keeps its channel table in a RAM and
updates it by read, decide and write. A lookup reads the table three cycles
before it decides, so the entry it reads can be stale when an earlier lookup
of the same channel is still in the pipeline. The filter then takes the entry
from the results of its last four lookups instead. The proof checks that this
forwarding loses no update, in particular between two requests on one
channel in adjacent cycles.

The harness runs the filter with 4 channels, an 8-cycle time unit and a 4-bit
stamp, which its elaboration checks allow. The RAM is
replaced by ``formal/gsl_ram_1r1w_flops.sv``, which has the wrapper's timing
and keeps its words in visible flops, so the harness can tie them to its
model. The model holds, for every channel, the valid flag and entry that the
last lookup of that channel decided.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``a_no_lost_update``
     - Every lookup decides on exactly the valid flag and entry that the
       previous lookup of its channel left, whether it came from the RAM or
       was forwarded
   * - ``a_no_ecc_error``
     - No ECC error is reported, because nothing upsets the RAM in the proof

The helper assertions ``h_valid`` and ``h_table`` tie the valid bits and the
RAM words, one write behind, to the model, and the induction closes at depth
6. The environment keeps both limits within a quarter of the stamp range and
sends no request in the sweep slot, as the filter's own assertions require.
Ports, channels, stamps and tags are free. The cover task reaches two
accepted requests on one channel in adjacent cycles (``c_adjacent``).
``a_no_lost_update`` is also bound into ``gsl_bc_filter`` by the bind file,
where it leaves out a lookup that finds a double-bit error, because the
top-level tests place such errors on purpose.

What the proofs leave out
-------------------------

* The retry transmitter is proved with 4 slots of 2 words and 4-bit
  sequence numbers, not at its full size. The proof is unbounded, so it
  holds across every sequence wrap, but no cover trace shows a wrap, which
  needs about 16 frames and more than 90 cycles at that size. The
  top-level test ``seq_wrap`` covers wraps at full size in simulation. The
  frame length ports keep their full width, and the environment limits a
  grant to the 2-word slot.
* The filter is proved with 4 channels and a 4-bit stamp, with no RAM
  upsets, and only for forwarding. The acceptance rules and the age sweep
  run in the proof but are not checked by it.
* Except in the filter proof, the RAMs are replaced by
  ``formal/gsl_ram_1r1w_free.sv``, whose read data
  is free, and the VC receive buffer's stream output (``gsl_vc_axis_out``) is
  cut, so its pop is free. The proofs therefore cover pointers, credits and
  sequence state, not the data that comes out.
* Triplicated registers are proved without upsets, because every copy takes
  the same value after reset.
* The MAC's bandwidth counters and schedule table run in the proof, but no
  property checks the counts or that a grant keeps to the current slot's
  mask. The cancel is assumed to follow the retry transmitter's rule rather
  than proved against that block.
* Exactly-once delivery end to end, across the link and both retry units, is
  not proved here. It is model-checked at small sizes with rumur and checked
  by the scoreboards in simulation.

Observations
------------

Two contracts that the proofs need are met at the top level but not checked
inside the blocks themselves.

* ``gsl_retry_rx`` raises ``o_frame_accept`` for a good frame that arrives in
  the same cycle as ``i_resume``, but the resume keeps G, so the frame would
  be committed without G moving past it. The top level never does this,
  because resume happens only while the link is down and frames are accepted
  only while it is up. Without that constraint the proof fails at step 2.
* ``gsl_vc_rx`` marks a frame that is open at a credit resynchronization as
  unpromised and promises new credits around its current length. The frame
  can then grow by up to 64 more words, so the credit invariant fails (a
  counterexample of 7 steps). The deframer aborts every open frame when the
  link drops, so no frame is open at a resynchronization at the top level.
