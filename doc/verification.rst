Verification
============

The block is checked from the specification, at four levels.

* The back-to-back testbench (``dv/top``) joins two blocks through behavioral
  lane PHYs with latency, skew and symbol damage. Every packet offered to a
  transmit stream goes into one transaction-level reference model, and a
  scoreboard on the receive streams checks that each packet arrives exactly
  once, whole and in order. Only a packet that a reset cut may instead end
  early with EEP or be missing. A word checker taps each transmit port and
  rebuilds the link from the wire, so the credit, window, polarity and frame
  rules are checked in every cycle of every test.
* The partner testbench (``dv/partner``) joins one block to a link partner
  written from the specification. The partner runs its own lanes, deskew,
  framer, retry and credits, can lose, corrupt or inject any word, and reports
  a protocol fault whenever the block breaks a rule it can see.
* Unit testbenches (``dv/unit``) cover the hardest units against their own
  reference models: the framer and deframer, lane, link control, MAC,
  multi-lane, RAM and SECDED, registers, retry transmitter, retry receiver and
  the VC buffers.
* The retry protocol is model-checked in Murphi before its RTL (see the
  protocol model document), and the retry and credit invariants of four
  blocks are proved with SymbiYosys (see the formal proofs document).

Every RTL module that holds a handshake, FIFO or invariant carries concurrent
assertions, and every simulation is built with ``--assert``. The top-level
builds also bind the port checks of ``dv/top/gsl_tb_sva.sv`` and the formal
properties of ``formal/gsl_formal_sva.sv``. Mutants, one-line faults put
deliberately into copies of the RTL, show that the unit tests catch real
faults.

Every test starts from random initial state (``+verilator+rand+reset+2`` with
``--x-assign unique --x-initial unique``), runs on a fixed seed, reports its
progress and prints ``PASS`` or ``FAIL``. A failure ends it with ``$fatal``,
and a cycle watchdog ends a hung test as a failure.

Running the tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - What it runs
   * - ``make test``
     - Every unit, top-level and partner test
   * - ``make test-units``
     - Every unit testbench, each on seed 1
   * - ``make build/<unit>/pass``
     - One unit testbench, for example ``make build/mac/pass``
   * - ``make test-top``
     - Every test of ``dv/top/tests.txt`` on its seed
   * - ``make build/top/<name>@<seed>.pass``
     - One top-level test, for example ``make build/top/goodput@3.pass``
   * - ``make test-partner``
     - Every test of ``dv/partner/tests.txt`` on its seed
   * - ``make build/partner/<name>@<seed>.pass``
     - One partner test, for example
       ``make build/partner/partner_seq_wrap@11.pass``
   * - ``make -C formal``
     - The SymbiYosys proofs and their cover tasks
   * - ``make model``
     - The Murphi models, outside CI
   * - ``make mutants``
     - Every mutant of ``dv/mutants/mutants.tsv`` against its unit test

``make`` sets ``-j`` for Verilator from ``JOBS`` (4 unless you set it). Pass
``JOBS=2`` on a shared machine. A test log is written next to its pass file in
``build/``. After a top-level build you can also run a test by hand, and
``+TRACE_FROM=<cycle>`` and ``+TRACE_TO=<cycle>`` print every word on the
link in that window::

   build/top/Vtb_b2b +verilator+rand+reset+2 +TEST=lost_nack +verilator+seed+5

A test named in ``dv/known_failures.txt`` is reported as a known failure
with its reason and does not stop ``make``. Once it passes, ``make`` fails
until you take it off the list.

Requirement labels
------------------

The tables below name what each test covers with these labels. The review
rows are those of the design review document.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Label
     - Requirement or case
   * - I1
     - Every VC delivers each packet exactly once and in order
   * - I2
     - No stale-polarity NACK causes a resend
   * - I3
     - A receive buffer never overflows its credits
   * - C1
     - A lost NACK
   * - C2
     - Corruption of an end-of-frame word
   * - C3
     - A spare lane failing in one direction during promotion
   * - C4
     - Sequence wrap with the buffer full
   * - C5
     - A babbling broadcast source during a slot change
   * - T1
     - Goodput of at least 92% of 18.4 Gbit/s with eight saturated VCs
   * - T2
     - Each VC's share within 2% of its reservation over 100,000 words
   * - T3
     - Retransmission within 24 cycles of a NACK's arrival
   * - T4
     - At 25% offered load, at least half of the lane-cycles in standby, and
       no more than 64 cycles added to the PHY's wake time
   * - RST
     - Each reset alone and in mid-traffic, with an access in the first cycle
       after it
   * - R1 to R16
     - Rows of the design review table

Top-level tests
---------------

Every top-level test also runs the word checker and the scoreboard, so each
one checks I1, I3 (``a_credit``), the 16-frame window (``a_window``), I2
(``a_stale_nack``, a polarity change or RETRY without a NACK of the current
polarity) and frame structure and CRC-16 (``a_frame``, which also fails on any
word between RETRY and a resent SDF, R2). The table lists only what each test
adds. The tick source pulses every 1,000 cycles in every test, but the block
does not use it yet.

.. list-table::
   :header-rows: 1
   :widths: 18 6 56 20

   * - Test
     - Seed
     - What it checks
     - Covers
   * - ``one_lane``
     - 1
     - Random packets on all eight VCs in both directions over one lane, with
       source gaps and sink backpressure
     - I1, I3
   * - ``four_lanes``
     - 2
     - The same over four lanes, with 32 cycles of skew between two data
       lanes in each direction
     - I1, I3
   * - ``goodput``
     - 3
     - Eight saturated VCs on four lanes, first with 1 KB and then with
       256-byte packets. It prints the goodput and the ACK words per frame of
       each direction and fails below 92%
     - T1, R9
   * - ``nack_latency``
     - 4
     - One damaged data word on one to four lanes, at 0 and 32 cycles of skew
       and at four row phases of B against A. It times each NACK from its
       last symbol at A's receive port to the first symbol of the resent SDF
       at A's transmit port and fails above 24 cycles
     - T3, R6
   * - ``lost_nack``
     - 5
     - A damaged data word whose first NACK is lost. It fails if A resends
       before a second NACK and expects exactly one NACK episode
     - C1, I2
   * - ``bad_edf``
     - 6
     - An EDF damaged in each direction, by a bit flip and by a code error,
       each followed by a resend and exactly one episode
     - C2
   * - ``bad_retry``
     - 7
     - A damaged data word, then a damaged RETRY in answer to its NACK, with
       exactly one episode
     - I1, I2
   * - ``idle_after_retry``
     - 8
     - One NACK on four lanes with up to 24 cycles of skew, recovered in
       exactly one episode. Then, on an idle link, a damaged SIF whose NACK has
       nothing to resend, so RETRY is followed by an idle frame. The receiver
       must NACK, the sender must flip its polarity, and the NACKs must stop
       within 3,000 cycles
     - R2
   * - ``first_resent_error``
     - 9
     - Four lanes, no skew and a channel latency of 4 cycles. A damaged data
       word, then a damaged first resent SDF. It expects two episodes and
       fails if the second NACK's response exceeds 24 cycles
     - R1, T3
   * - ``seq_wrap``
     - 10
     - One direction with 1 KB packets at a channel latency of 40 cycles,
       losing ACKs in bursts of four and damaging a frame near a wrap. It
       polls the outstanding count in ``STATUS`` and fails above 16, if the
       window never fills, or if fewer than 256 frames are sent
     - C4, R4
   * - ``resets``
     - 11
     - A block reset of A, a link soft reset of A and a block reset of B, on
       an idle link and in mid-traffic. In the first cycle after each it
       checks a transfer on VC 0, the broadcast ``TREADY`` and an APB read of
       a reset value, with an APB read of the other side in the same cycle.
       Known failure, see below
     - RST, I1
   * - ``random_errors``
     - 12
     - Code errors and bit flips at 300 ppm each on every lane in both
       directions, four lanes and up to 32 cycles of skew, with every packet
       delivered
     - I1, I2, I3
   * - ``credit_upset``
     - 14
     - B's VC 0 sink is stalled until A's credits run out, then the PHY model
       raises B's next VC 0 FCT by one with a good CRC-8. A sends one frame
       past the real credit. It checks that B counts one credit violation and
       one resynchronization, A resumes once, no second violation follows,
       and every packet on every VC arrives once and in order
     - I3, R5, R12
   * - ``single_vc``
     - 15
     - VC 3 alone, four lanes, 1 KB packets, measured at the least channel
       latency the PHY model gives (5 cycles) with 0 and 32 cycles of skew,
       at the specification's limit of 17 cycles with 32 cycles of skew, and
       past it at 40 cycles. It fails below 92% at the first three points.
       Known failure, see below
     - R10

Partner tests
-------------

Every partner test ends by checking the scoreboard of both directions, the
AXI4-Stream rules, that the partner saw no receive error the test did not
cause, that no control word from the block carried an unnamed field bit, and
that the partner saw no protocol fault. The partner's faults are a frame
without a promised credit, a frame beyond the window, a RETRY reaching its
receiver in the normal state, a resume naming a frame outside the window, a
word before the acknowledging INIT, a K code in a committed word and a lost
row on a lane. Tests marked "drawn" run on one lane or on four lanes with up
to 32 cycles of skew, as the seed draws. The table gives what each seed
drew.

.. list-table::
   :header-rows: 1
   :widths: 26 6 50 18

   * - Test
     - Seed
     - What it checks
     - Covers
   * - ``partner_one_lane``
     - 1
     - One lane each way with traffic in both directions. The partner puts
       its unmapped lanes to sleep one row after its STANDBY word, and the
       block must not return them to ALIGNING. No CRC, structure error or
       NACK on a clean link
     - I1, I3
   * - ``partner_standby_prompt``
     - 12
     - The same, with the partner's lanes going quiet right after STANDBY
     - I1
   * - ``partner_four_lanes``
     - 2
     - Four lanes each way with up to 32 cycles of skew, on a clean link
     - I1, I3
   * - ``partner_stale_nack``
     - 3
     - Drawn, one lane. A NACK of the polarity the block does not hold, and
       later a replay of an old NACK after the block has switched, cause no
       RETRY and no resend. The first is counted in ``NACKS_IGNORED``
     - I2
   * - ``partner_ack_behind``
     - 4
     - Drawn, one lane. With 16 frames outstanding in ``STATUS``, an ACK behind
       and an ACK equal to the acknowledged point change nothing and no frame
       goes beyond the window. Every held frame is then resent after a NACK
     - R4, I2
   * - ``partner_nack_overtakes_ack``
     - 5
     - Drawn, four lanes. A NACK followed by an older ACK. Exactly one RETRY,
       one episode and one count in ``NACKS_RECEIVED``
     - I2
   * - ``partner_lost_nack``
     - 6
     - Drawn, four lanes. The partner loses its own first NACK. Recovery comes
       no earlier than the NACK repeat, in one episode
     - C1
   * - ``partner_bad_edf``
     - 7
     - Drawn, four lanes. The partner corrupts one of its end words. The block
       counts exactly one CRC error and starts exactly one NACK episode
     - C2
   * - ``partner_retry_then_idle``
     - 8
     - Drawn, four lanes. The partner sends eight idle words after its RETRY,
       with SIF reporting the NACK's sequence number. The block starts no
       second episode
     - R2
   * - ``partner_credit_overrun``
     - 9
     - Drawn, one lane. VC 0's credits are used up against a stalled sink and
       the partner sends one frame more. The block counts one credit violation
       and one resynchronization, sends INIT with the resync bit, and the link
       resumes rather than restarts, with every packet delivered
     - I3, R5, R12
   * - ``partner_reset``
     - 10, 5
     - Drawn, four lanes on both seeds. A link soft reset of the partner in
       mid-traffic. The block restarts exactly once and at least one packet to
       it ends with EEP
     - RST, I1
   * - ``partner_seq_wrap``
     - 11
     - Four lanes with skew drawn up to 32 cycles. The partner holds ACKs
       until the block's window is full, over at least
       two sequence wraps, and NACKs the first frame of a window across the
       wrap with 16 frames outstanding
     - C4, R4
   * - ``partner_restart_nack``
     - 13
     - Drawn, one lane. A NACK of frame 127 straight after a partner restart,
       recovered in one episode
     - I2
   * - ``partner_init_lost``
     - 14
     - Drawn, four lanes. The partner's acknowledging INIT after its soft reset
       is lost. The block times out and restarts exactly once
     - RST
   * - ``partner_block_standby``
     - 15
     - One lane fixed. The block must send STANDBY on lanes 1 to 4 and put
       their transmitters to sleep while the lanes stay ACTIVE. Known failure,
       see below
     - T4

Unit tests
----------

Every unit test runs on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 20 62 18

   * - Test
     - What it checks
     - Covers
   * - ``dv/unit/framer``
     - The framer and deframer against reference models: CRC units and the
       specification's worked words, INIT only before link-up, clean traffic
       on one to four lanes with embedded control words, heavy control
       traffic, a source running dry inside frames, link loss, flipped,
       errored, dropped and repeated words, and reset in mid-traffic. RETRY
       must be followed by a start word
     - C2, R2, R6, RST
   * - ``dv/unit/lane``
     - Alignment at every symbol offset, the NACK fast path within 3 cycles
       and its CRC-8 and code-error checks, ALIGN CRC-4, misplaced commas,
       crossed lanes, the leaky-bucket error counter, loss of signal, partner
       restart, the transmit standby handshake, a far end quiet right after
       STANDBY, and reset under traffic
     - RST
   * - ``dv/unit/link_ctrl``
     - The INIT handshake on two sides: fresh start, resume at up to 200
       cycles of latency, soft and partner resets, credit violations, link
       enable, stale and live INIT in UP, the protocol model's repeated INIT
       acknowledge, INIT time-outs, and 30% and 50% INIT loss
     - R5, RST
   * - ``dv/unit/mac``
     - Grants in the first cycle after reset and after a reset in
       mid-traffic, priority, round-robin fairness, credits and FCT wrap,
       free slots, pacing, the wait time-out, the maximum frame length,
       credit resynchronization, charged resends covered one FCT at a time,
       an FCT count of zero after a wrap, and random traffic
     - I3, R4, R12, RST
   * - ``dv/unit/ml``
     - Striping and deskew on one to four lanes at up to 32 cycles of skew,
       throughput and striper latency, lane count changes with an ALIGN row
       held back behind RETRY, a lane silent in one direction, flagged words,
       spare promotion, degraded three-lane operation and reset under traffic
     - R6
   * - ``dv/unit/ram``
     - The flop and macro RAM wrappers against a model, and SECDED single
       and double errors
     - RST
   * - ``dv/unit/regs``
     - Every register's reset value, read and write, byte strobes, unmapped
       addresses, status, counters, interrupts, the soft reset pulse, an
       access in the first cycle after reset and a reset in mid-traffic
     - RST
   * - ``dv/unit/retry_rx``
     - ACK by count, timer and SIF, NACK repeat and its stop at the switch,
       RETRY then SIF, the 48-cycle hold-off, errors in each state, link
       down, restart, resume, random traffic with faults against a model, and
       single upsets of the tripled registers
     - I1, I2, R1, R2, R13
   * - ``dv/unit/retry_tx``
     - RETRY timing on one, two and four lanes, an error in the first resent
       frame at zero reverse latency, stale NACKs and old ACKs, a NACK
       overtaking an ACK, a NACK with nothing to resend, sequence wrap with
       16 outstanding, 15 outstanding, resume, a resend held for credit,
       retry buffer ECC, random faults, single upsets of the tripled
       registers and restart
     - I1, I2, C4, R1, R4, R12, R13
   * - ``dv/unit/vc``
     - 160 packets per VC through the transmit and receive banks, single and
       double bit errors on both sides, one frame without credit followed by
       a resynchronization, and a link restart
     - I1, I3, R5

Cover points
------------

The cases below are those that a test requires to have happened. A test that
does not reach one of them fails.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Cases it must reach
   * - ``nack_latency``
     - A damaged data word in every configuration, a NACK with a good CRC-8
       at A's receive port, RETRY and a resent SDF
   * - ``lost_nack``
     - A damaged data word, a lost NACK, at least two NACKs before the resend
   * - ``bad_edf``
     - A damaged EDF and a resend in each direction
   * - ``bad_retry``
     - A damaged data word and a damaged RETRY
   * - ``idle_after_retry``
     - A resend, a damaged SIF, a NACK after it and a polarity flip at A
   * - ``first_resent_error``
     - A damaged data word, a damaged first resent SDF and a second resend
   * - ``seq_wrap``
     - Four lost ACKs in each round, 16 frames outstanding in ``STATUS`` and
       256 frames
   * - ``resets``
     - A transfer on VC 0 and an APB read in the first cycle after each block
       reset, and a transfer after the idle soft reset
   * - ``partner_one_lane``, ``partner_standby_prompt``
     - Packets delivered in both directions
   * - ``partner_stale_nack``
     - A NACK episode of the partner, and the wrong-polarity NACK counted as
       ignored
   * - ``partner_ack_behind``
     - 16 frames outstanding in ``STATUS`` and a RETRY after the NACK
   * - ``partner_nack_overtakes_ack``
     - A NACK sent and exactly one RETRY
   * - ``partner_lost_nack``
     - A dropped NACK and at least two NACK words
   * - ``partner_bad_edf``, ``partner_retry_then_idle``
     - A corrupted end word and a resend by the partner
   * - ``partner_credit_overrun``
     - VC 0 out of credit, a resume after the overrun and an INIT with the
       resync bit
   * - ``partner_reset``
     - A second partner restart and a packet to the block ended with EEP
   * - ``partner_seq_wrap``
     - A NACK across the wrap with 16 outstanding, a full window and 256
       accepted frames
   * - ``partner_restart_nack``
     - A second partner restart
   * - ``partner_init_lost``
     - A dropped acknowledging INIT and a third partner restart
   * - ``partner_block_standby``
     - The block's transmitters of lanes 1 to 4 in standby
   * - ``dv/unit/framer``
     - INIT before link-up, the worked frames on the wire, an IDLE inside a
       frame, a repeated end word, a waiting ACK moved and a NACK withdrawn,
       and every corruption that must be detected is detected
   * - ``dv/unit/lane``
     - A fast NACK at every offset, the bucket reaching its threshold, a
       receive standby request after STANDBY and data checked in every run
   * - ``dv/unit/link_ctrl``
     - An INIT time-out and an INIT with the resync bit after each violation
   * - ``dv/unit/mac``
     - Grants to the top priority, two grants after two releases, 406 grants
       across the FCT wrap and 150 grants in random traffic
   * - ``dv/unit/ml``
     - An ALIGN row held back behind RETRY, the silent lane unlocked and
       unmapped, lost and flagged words delivered as errors, and the spare
       promoted
   * - ``dv/unit/retry_rx``
     - 10,000 accepted frames, 100 episodes, a wait in the hold-off, a resume
       and 400 upsets in random traffic
   * - ``dv/unit/retry_tx``
     - Two RETRYs for an error in the first resent frame, a full window in
       each of 20 rounds, 300 frames through the window, a single and a
       double ECC error, 96 upsets and RETRY in the cycle after a NACK is
       accepted
   * - ``dv/unit/vc``
     - A frame started while its fill was streaming, corrected single errors,
       double errors on both sides, exactly one credit violation and the
       restart

``one_lane``, ``four_lanes``, ``goodput``, ``random_errors`` and
``partner_four_lanes`` require only delivery and their targets. Note that
``random_errors`` does not fail if no symbol is damaged or no NACK is sent.

Assertions at the top
---------------------

Both top-level testbenches are built with every RTL assertion and with the
bind file of the formal properties. The back-to-back testbench also binds
``gsl_tb_sva`` into each ``gsl_top`` and asserts the word checker's results.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Assertion
     - Property
   * - ``a_tx_closed_in_reset``, ``a_rx_quiet_in_reset``
     - No ``TREADY`` and no ``TVALID`` on any VC or broadcast port in reset
   * - ``a_phy_standby_in_reset``
     - Every PHY standby request is high in reset
   * - ``a_tx_open_after_reset``
     - Every VC ``TREADY`` is high in the first cycle after reset
   * - ``a_tx_zero_asleep``
     - A lane sends zero symbols while its transmitter sleeps or is in reset
   * - ``a_rx_hold``
     - A receive beat is held until it is taken
   * - ``a_apb_ready``, ``a_apb_quiet``, ``a_apb_ready_in_access``
     - ``PREADY`` is high outside reset only, ``PRDATA`` and ``PSLVERR`` are
       zero outside an access phase, and ``PSLVERR`` rises only in an access
       phase
   * - ``a_credit``, ``a_window``, ``a_stale_nack``, ``a_frame``
     - The word checker's credit, window, polarity and frame rules on each
       direction
   * - ``a_scoreboard``
     - No scoreboard mismatch
   * - Bind file, retry receiver
     - ``a_holdoff``, ``a_accept_next``, ``a_last_good``,
       ``a_no_old_accept``, ``a_episode_flips``, ``a_nack_old_polarity``,
       ``a_repeat_stops``, ``a_ack_normal``
   * - Bind file, MAC
     - ``a_free_range``, ``a_free_balance``, ``a_no_grant_at_zero``,
       ``a_outstanding``, ``a_credit_model``, ``a_grant_credit``,
       ``a_grant_paced``, ``a_one_winner``
   * - Bind file, VC receive buffer
     - ``a_buffer_bound``, ``a_promise_bound``, ``a_credit_invariant``,
       ``a_frame_in_promise``, ``a_fct_step``
   * - Bind file, retry transmitter
     - ``a_outstanding_max``, ``a_owned_slots``, ``a_no_overwrite``,
       ``a_flip_cause``, ``a_retry_owed``

The partner testbench asserts ``a_partner_protocol`` (no protocol fault),
``a_scoreboard``, ``a_tready_in_reset``, ``a_tvalid_in_reset`` and
``a_rx_hold``.

Formal properties
-----------------

The formal proofs document gives each property, its environment, the engines
and what the proofs leave out. In short:

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Block
     - Kind
     - Properties
   * - ``gsl_retry_rx``
     - Unbounded proof
     - Hold-off between NACKs of opposite polarity, each accepted frame is
       the next one, NACK polarity, NACK repeats stop at the switch, no ACK in
       the error state
   * - ``gsl_mac``
     - Unbounded proof
     - Free-slot count and balance, no grant at zero, at most 16 outstanding,
       credit model, pacing, one winner
   * - ``gsl_vc_rx``
     - Unbounded proof
     - Buffer bound, promises, the credit invariant, FCT steps
   * - ``gsl_retry_tx``
     - Bounded from reset
     - At most 16 outstanding, owned slots, no overwrite, polarity flips only
       on a NACK, RETRY only when owed

The same properties run in every top-level test through the bind file, and in
``make -C formal sim``.

Mutants
-------

The mutants are one-line faults put deliberately into the RTL. Each is
applied to a copy of the RTL and run against its unit test, which must fail.
The table is ``dv/mutants/mutants.tsv`` (old text, new text and the test that
catches it), and waivers with their reasons go in ``dv/mutants/waivers.tsv``.
``dv/mutants/draw.sh`` draws the lines and the faults, and
``dv/mutants/run.sh`` runs them.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit test
     - Mutants
     - Control, data
   * - ``lane``
     - M01 to M03
     - 2, 1
   * - ``ml``
     - M04 to M06
     - 2, 1
   * - ``vc``
     - M07 to M12
     - 3, 3
   * - ``ram``
     - M13
     - 1, 0
   * - ``framer``
     - M14 to M17
     - 2, 2
   * - ``link_ctrl``
     - M18, M19
     - 1, 1
   * - ``regs``
     - M20 to M23
     - 2, 2
   * - ``retry_tx``
     - M24 to M27
     - 2, 2
   * - ``retry_rx``
     - M28
     - 1, 0
   * - ``mac``
     - M29, M30
     - 1, 1

A survivor is either proved equivalent by eqy, with its script in
``dv/mutants/eqy/``, or waived with its reason in ``dv/mutants/waivers.tsv``.
``make mutants`` fails on any other survivor. In the last run every mutant was
killed except three equivalent ones: M29, a length compare in the MAC that
eqy proves equivalent, and the waived M22 and M26, each a loop bound raised
one past the end of an array, where the extra pass changes nothing.

Results
-------

The figures below are those printed by the named runs. You reproduce each
with the make target given.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Target and test
     - Result
     - Requirement
   * - ``make build/top/goodput@3.pass``
     - 94.42% with 1 KB packets and 93.35% with 256-byte packets in each
       direction, 0.249 ACK words per frame
     - At least 92% (T1)
   * - ``make build/top/nack_latency@4.pass``
     - Worst NACK to resent SDF 17 cycles on one lane, 13 on two, 11 on
       three and four, the same at 0 and 32 cycles of skew
     - At most 24 cycles (T3)
   * - ``make build/top/first_resent_error@9.pass``
     - 8 cycles for the first NACK and 8 cycles for the NACK of the first
       resent frame
     - At most 24 cycles (T3)
   * - ``make build/top/seq_wrap@10.pass``
     - 16 frames outstanding at most in ``STATUS``, 360 frames, 4 resent
     - At most 16 (C4)

Known failures
--------------

In the last run of the top-level and partner suites, every test passed except
the three below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``resets``
     - The broadcast unit is not built, so the broadcast ``TREADY`` is low in
       the first cycle after each reset. Every other check of the test passes
   * - ``partner_block_standby``
     - The lane-count policy and lane sleep are not built, so the block never
       puts a lane outside its map to standby
   * - ``single_vc``
     - One VC alone keeps the link full only up to a one-way channel latency
       of 12 cycles at 32 cycles of skew. At the specification's 17 cycles it
       reaches 91.16% of 18.4 Gbit/s, because the design's credit loop is
       about 10 cycles longer than the specification counts

Not verified yet
----------------

No test covers the following.

* Lane failure and spare promotion at the top level. The PHY model can fail a
  lane, but no top-level test does it. Only ``dv/unit/ml`` checks them. There
  a data lane silent in one direction leaves the map, and the spare is
  promoted when a lane fails in both directions. A spare failing in one
  direction during its promotion (C3) is not tested at any level.
* Sleep and wake of lanes: the wake intent, the join row, the wake lead, the
  join grace, recovery when no lane is left and the wake latency (T4, R7,
  R11, R15, R16). These are not built. The lane unit's standby handshake and
  a block receiver following the partner's STANDBY are tested.
* The lane-count policy, which is not built. Every test fixes the lane count.
* Broadcast, which is not built, with its filter, rate limit and the
  babbling source during a slot change (C5, R3).
* The schedule table and the tick, which are not built (R3).
* The bandwidth credit counters and the VC share target, which are not
  built (T2, R8), including the 2% share.
* Coverage. No line, branch or cover-point coverage is measured.
* Gate-level simulation of the synthesized netlist.
* Layout.
