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
  reference models: the broadcast unit, the framer and deframer, lane, link
  control, MAC, multi-lane, RAM and SECDED, registers, retry transmitter,
  retry receiver and the VC buffers.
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
     - Every test of ``dv/tests/cases/top_tests.txt`` on its seed
   * - ``make build/top/<name>@<seed>.pass``
     - One top-level test, for example ``make build/top/goodput@3.pass``
   * - ``make test-partner``
     - Every test of ``dv/tests/cases/partner_tests.txt`` on its seed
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
An entry may name one suite, in the form ``suite/test``.

The narrow suite builds the back-to-back bench with an 8-cycle broadcast time
unit and a 10-bit stamp, the smallest the specification allows, and runs the
tests of ``dv/tests/cases/narrow_tests.txt``. With this stamp the reset value
of ``bc_timeout`` is 256 units, and the filter's limit assertions run from
the first cycle after reset.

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
   * - R1 to R20
     - Rows of the design review table

Top-level tests
---------------

Every top-level test also runs the word checker and the scoreboard, so each
one checks I1, I3 (``a_credit``), the 16-frame window (``a_window``), I2
(``a_stale_nack``, a polarity change or RETRY without a NACK of the current
polarity) and frame structure and CRC-16 (``a_frame``, which also fails on any
word between RETRY and a resent SDF, R2). The table lists only what each test
adds. The tick source pulses every 1,000 cycles unless a test sets its own
period, and the schedule table at its reset value allows every VC in every
slot.

The broadcast model predicts each broadcast's outcome at the filter of its own
side and at the partner's filter from the arrival cycles, as the
specification's Broadcast section defines them. A local arrival is the cycle
the port takes the broadcast. A link arrival is estimated as the first symbol
of its EBF at the sender's PHY port plus the channel latency, the skew and 24
cycles. Where a limit falls within one time unit of the age, plus a margin
for these estimates (8 cycles between arrivals on one port, 64 between
ports), either outcome is accepted and the one seen on the wire or at
``o_bc_rx`` is kept. The scoreboard checks every broadcast frame on the wire
and every delivery on both ``o_bc_rx`` ports for payload, type, LATE and
channel, exactly once and in order, and fails on an accepted broadcast that
never arrives. Only a broadcast in flight at a reset may be missing. The
back-to-back build sets ``BC_TIME_UNIT`` to 16 and ``BC_STAMP_W`` to 12, so a
time stamp wraps in 65,536 cycles. A narrower stamp would not take the reset
value of ``bc_timeout``.

The schedule check follows each block's slot from its tick input, with the
slot count of the cycle before each tick, and takes an SDF as sent 6 cycles
before its first symbol at the PHY, from the credit loop steps in the
specification. A VC frame fails the check when its slot at that cycle does not
allow its VC.

The specification bounds the wait of a broadcast in frames (Pacing and retry
slots), not in cycles, so ``bcast_wait`` checks each wait against the sum of
the steps that the specification does give. These are the filter's verdict
(judged within 8 cycles and queued 3 cycles later, 11), a tick (1), the
arbiter, fill and striper steps of the credit loop table (4, 9 and 6), the
testbench's sampling (1), a row phase (3), one ALIGN row and one SKIP row (8),
and the grant lookahead of 16 words, one whole frame of 66 words and every
control word that A sent during the wait, each at one word time (1 cycle on
four lanes and 4 on one lane). The bound is therefore 125 cycles plus one per
control word on four lanes, and 371 cycles plus four per control word on one
lane.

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
       a reset value, with an APB read of the other side in the same cycle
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
   * - ``bcast_accept``
     - 31
     - Broadcasts on both ports placed one time unit inside and one unit past
       ``bc_min_interval`` and ``bc_timeout``, the first broadcast on a
       channel, port changes from local to link and back, and LATE on
       accepted broadcasts. It checks every broadcast counter and
       ``irq_bcast_loss`` on both sides against the model. Each limit is
       set to the same span of cycles at every time unit (40, 100 and 30
       units at 16 cycles, 80, 200 and 60 at 8), because the model settles
       an outcome 256 cycles after its arrival whatever the unit
     - Broadcast acceptance
   * - ``bcast_age_wrap``
     - 32
     - Two channels left idle for more than one wrap of the time stamp, then
       a broadcast on the same port and one on the other port, each of which
       a wrapped age would reject
     - Broadcast acceptance
   * - ``bcast_babble_slot``
     - 33
     - A flood of local broadcasts on one channel for 20,000 cycles, with VC
       traffic and other channels from both sides, while ticks every 100
       cycles move an eight-slot schedule. The flooded channel must stay
       within one broadcast per minimum interval, and no VC frame may start
       after its slot
     - C5, I1
   * - ``bcast_retry``
     - 34
     - Broadcast frames damaged on the link at an EBF and at a data word, with
       no other traffic, then damaged end words among data frames and
       broadcasts from both sides. Each broadcast is delivered once
     - C2, I1
   * - ``bcast_seq_wrap``
     - 35
     - The ``seq_wrap`` run with a broadcast for every lost ACK, losing six
       ACKs in a row because broadcast frames are short, across two sequence
       wraps with the window full
     - C4
   * - ``bcast_overflow``
     - 36
     - B's broadcast sink is stalled for 3,000 cycles while A sends. The
       receive queue must keep eight broadcasts, drop and count the rest,
       and set ``irq_bcast_loss``, while VC traffic goes on
     - Broadcast queues, I1
   * - ``bcast_resets``
     - 37
     - A block reset of A, a link soft reset of A and a block reset of B in
       mid-traffic with broadcasts from both sides. A broadcast waiting at
       the reset side's port must be taken in the first cycle after a block
       reset and must arrive
     - RST
   * - ``bcast_wait``
     - 61
     - Eight saturated VCs each way with 1 KB packets, first on one lane and
       then on four lanes with up to 16 cycles of skew. A local broadcast of
       A is offered alone, after A's last SBF and the grant interval, at a
       random phase of the frames, 100 times on one lane and 200 times on
       four. Its wait runs from its transfer at ``i_bc_tx`` to the first
       symbol of its SBF at A's PHY transmit ports and must stay within the
       bound above. At most one VC frame may reach the PHY more than 7 cycles
       after the transfer and before the SBF, the retry window must never
       fill, and the broadcast counters of A and B must match each part. It
       prints the worst and the mean wait
     - R3
   * - ``bcast_table_upset``
     - 53
     - Broadcasts from both sides on other channels while a single-bit error
       is placed in a stamp bit of one entry of B's filter table and a
       double-bit error in another. B's next local broadcast on the first
       channel must be rejected as before, and on the second accepted as the
       first on its channel and then rejected at A. BCAST_ECC_SINGLE and
       BCAST_ECC_DOUBLE must read one at B and zero at A, with
       ``irq_ecc_single`` and ``irq_ecc_double`` set at B only
     - Memory errors
   * - ``vc_share``
     - 38
     - Eight saturated VCs at one priority, for reservations of one eighth
       each, of 40, 20, 10, 10, 5, 5, 5 and 5%, and of two VCs at 2% with
       32-word frames and six at 16%. It prints each VC's share of 100,000
       data words and its error, and fails beyond 2%
     - T2, R8
   * - ``vc_priority``
     - 39
     - A VC at priority 7 with 1.56% reserved must take at least 90% of the
       data words, be flagged in ``VC_STATUS`` and raise ``irq_vc_babbling``
       and ``o_irq``, and clear its flag once it stops. Four VCs at one
       priority with no reservation must then take turns in VC order, with
       none of the lower priority sent
     - MAC precedence
   * - ``sched_tick``
     - 40
     - An eight-slot schedule with saturated traffic, ticks every 1,000, 150,
       97 and 40 cycles, and the slot count cut to three and restored in
       mid-traffic. Then a tick in the first cycle after a block reset of A,
       which ``SCHEDULE_STATUS`` and the VCs sent must show
     - R3, RST
   * - ``lane_fail_oneway``
     - 41
     - Each of the five lanes in turn is broken in one direction, from A and
       then from B, by loss of signal, by loss of signal with valid kept high,
       or by code errors on every symbol. The receiver must clear its own
       health bit, the sender must see the bit clear in ``LANE_PARTNER``, and
       both transmit maps must drop the lane, because the lane leaves ACTIVE.
       A data lane is replaced by the spare. Once mended, the lane must rejoin
       and the spare stand back
     - I1
   * - ``lane_fail_twoway``
     - 42
     - Lane 1 broken in both directions under traffic, then the spare broken
       in both directions. The spare stands in for lane 1, and a lost spare
       leaves both maps at lanes 0 to 3
     - I1
   * - ``lane_recover``
     - 43
     - Lanes 3 and then 2 broken in both directions with code errors and
       mended 2,000 cycles later. The lane must rejoin on the wire, every
       lane must be ACTIVE again in ``LANE_STATE``, and the partner's health
       of the rejoined lane and of the spare must be set
     - I1
   * - ``spare_promotion``
     - 44
     - Lane 2 broken from A, then lane 0 broken from B. A monitor on each
       transmit port checks that the spare carries ALIGN words until the
       ALIGN row that adds it to the map, and a framer word in the next row.
       A monitor on the far receive port checks that the spare's words from
       that ALIGN word on arrive as they were sent
     - I1
   * - ``spare_fail_promotion``
     - 45
     - Lane 1 broken one way, and the spare broken the same way during its
       promotion, at 0, 2, 4, 8 and 16 symbols after the start of its
       announcing ALIGN word, from A and then from B. Both maps must shrink to
       lanes 0, 2 and 3, and every packet must arrive once, in order, within
       the drain limit
     - C3, I1
   * - ``degraded_three``
     - 46
     - Saturated traffic while lane 2 and then the spare are lost in both
       directions. The maps must shrink to lanes 0, 1 and 3. The goodput on
       three lanes is printed against 18.4 Gbit/s and against three quarters
       of it
     - I1
   * - ``standby_quarter``
     - 47
     - The lane-count policy on with its default settings and 25% offered
       load in each direction (VCs 0 to 4 at 5% each, 1 KB packets). Once
       both maps hold two lanes, it counts at each end over 40,000 cycles the
       direction-cycles in standby as the specification's Sleep and wake
       section defines them, and fails if either end's share is below half.
       It also prints how long the policy took to settle
     - T4
   * - ``wake_latency``
     - 48
     - One fixed lane, lane 0, skewed 32 cycles behind the others, so every
       wake intent travels on the late lane, and PHY wake times drawn between
       40 and 240 cycles. Lane 1 is woken and put back to sleep six times on
       both sides, then three lanes are woken at once. At each transmit port
       it counts the controller's part of each wake as the specification's
       Sleep and wake section defines it, from the first cycle with the
       acknowledge low to byte 0 of the first word after the join row, both
       included, and fails above 64 cycles. The woken lane must be lane 1 and
       must still be mapped once the join guard has passed
     - T4, R7, R16
   * - ``load_steps``
     - 49
     - The policy on with a window of 1,024 cycles and a dwell of 4,096,
       offered load 25%, then 100% on all eight VCs, then 25% again. It waits
       for two, four and again two lanes and fails if the goodput at full load
       is below 92%
     - T1, T4
   * - ``last_lane_break``
     - 50
     - One fixed lane, lane 0, the others asleep. Lane 0 breaks from A to B,
       then in both directions. Each side must move to one other lane and
       deliver every packet. Once lane 0 is mended it must be ACTIVE again, and
       both ends must put every lane outside each map back to sleep
     - R11, I1
   * - ``join_guard``
     - 51
     - Lane 1 from A to B carries only code errors when A wakes it. It must
       join, be withdrawn between 128 and 144 rows later and be replaced by
       lane 2. Then, at a channel latency of 100 cycles, a woken lane must
       stay in the map
     - R15
   * - ``clock_offset``
     - 52
     - Saturated traffic on four lanes, 28 cycles of skew between the PHYs,
       with the PHY model dropping SKIP words from A to B and repeating them
       from B to A as at 200 ppm, then the other way round. Each lane slips
       at its own SKIP rows, and the spread at the receive ports stays within
       32 cycles. Over each 60,000-cycle window it fails on any NACK episode
       or RETRY in ``NACKS_SENT`` and ``RETRIES_SENT``, a goodput below 92%,
       or a lane that never slipped. Both ends share one clock here, so a
       drop shortens the lane's channel by one word and a repeat lengthens it
     - R14, R17
   * - ``skip_in_wake``
     - 56
     - One fixed lane, lane 0, 32 cycles behind the others, and PHY wake times
       of 100 to 103 cycles, so the acknowledge falls in every row phase. Each
       side in turn wakes lane 1 nine times, each time a set number of rows
       before its next SKIP row falls due, so the due point lands on the ALIGN
       row that starts the wake, in the PHY wake and in the lead rows, and
       then puts it back to sleep. The row monitor fails the test on a SKIP
       row in front of the ALIGN row that starts a wake, in a lead row or
       right after a join, and on any other ALIGN row that goes without a SKIP
       row in front once 511 rows have gone since the last one. The test also
       fails on a gap of more than 1,400 rows between SKIP rows, on a NACK
       episode or RETRY, and on a controller's part outside the
       specification's 60 to 63 cycles
     - T4, R19
   * - ``clock_domains_fast_slow``
     - 57
     - Each side on its own clock, A 100 ppm fast and B 100 ppm slow, so the
       ends are 200 ppm apart. Every lane's elastic buffer in the PHY model is
       written in the transmitter's clock and read in the receiver's, and it
       drops a whole SKIP word when it runs 3 symbols over its centre of 8 and
       repeats one when it runs 3 under. Four lanes, PHY skew of 24 cycles
       plus the buffers, eight saturated VCs with 1 KB packets both ways. Over
       100,000 cycles it measures each direction's goodput in the receiving
       end's cycles and fails below 92%. It also fails on any NACK episode or
       RETRY in ``NACKS_SENT`` and ``RETRIES_SENT``, a buffer that runs dry or
       over, or a data lane with fewer than three slips
     - T1, R14, I1
   * - ``clock_domains_slow_fast``
     - 58
     - The same with A slow and B fast. ``+PPM_A`` and ``+PPM_B`` set other
       offsets for either test
     - T1, R14, I1
   * - ``vc_rx_upsets``
     - 62
     - One bit, then two bits, flipped in every word of B's VC 5 receive RAM
       while it holds a known packet behind a stalled sink. After a
       single-bit upset the packet must arrive whole. After a double-bit
       upset it must end with EEP or be missing, and a packet stored after
       the upset must arrive whole. VC_ECC_SINGLE(5) or VC_ECC_DOUBLE(5) and
       ``irq_ecc_single`` or ``irq_ecc_double`` of B must rise, and no other
       ECC counter or ECC interrupt bit of either side. The packet ends with
       EEP after its first 24 bytes, and no byte of the bad word is delivered
     - Memory errors, I1
   * - ``vc_tx_upsets``
     - 68
     - The same in A's VC 6 transmit RAM, with the VC held back from grants
       in ``VC_ENABLE`` while the packet is stored
     - Memory errors, I1
   * - ``vc_tx_end_copy_upsets``
     - 70
     - Two of the three packet end copies upset in every word of A's VC 6
       transmit RAM while it holds a packet, with the code words clean. Both
       packets must arrive whole, VC_ECC_SINGLE(6) of A must rise by at least
       the 21 words of the upset packet with ``irq_ecc_single`` of A, and no
       other ECC counter or interrupt bit of either side may move
     - Memory errors, I1
   * - ``ecc_capture_vc_rx``, ``ecc_capture_vc_tx``, ``ecc_capture_retry``,
       ``ecc_capture_bcast_table``
     - 71 to 74
     - Single-bit, double-bit and packet end copy upsets on chosen words of a
       VC receive RAM, a VC transmit RAM, the retry RAM and the broadcast
       filter table. ECC_CAPTURE must name the source, VC and word of the
       upset, with ``ecc_uncorrectable`` and ``ecc_overflow`` as the register
       map gives them, and must clear on a write-back of its value. In the
       filter table the broadcast that finds an uncorrectable entry must be
       rejected and never sent, counted in BCAST_LOCAL_REJECTED and once in
       BCAST_ECC_DOUBLE, with ``irq_ecc_double``, ``irq_bcast_loss`` and
       ``o_irq``. The rewritten entry must count no further error. A
       broadcast from the partner, which sent the last one accepted, must be
       rejected inside ``bc_timeout`` after the rewrite and delivered after it
     - ECC error capture, Broadcast acceptance, Memory errors
   * - ``restart_per_reset``
     - 75
     - Six block resets in mid-traffic, alternating between the two ends.
       Each end must go up exactly once and count exactly one restart per
       reset, with no loss beyond what the Restart section allows
     - Restart, start guard
   * - ``sched_tick_races``
     - 76
     - A's tick is driven cycle by cycle against ``sched_slots`` and schedule
       table writes. A slot count write from four cycles before a tick to two
       after it, among held and back-to-back ticks, must leave in
       ``SCHEDULE_STATUS`` the slot that the count of the cycle before each
       tick gives, also at 1, 255 and 256 slots and with the slot past the
       new count. A tick held for n cycles must count n. With VC 0 alone in
       two slots, a write that clears slot 1's entry in the cycle of the tick
       that selects it or in the cycle before must not cancel the granted
       frame waiting. A tick held for 700 cycles must let no frame or
       broadcast start from 200 cycles into the hold until it ends. In 150
       tick bursts among table and slot count writes, under saturated traffic
       with symbol errors from A, no VC frame may start after its slot, by the
       entry as the tick read it. The same holds for 45 ticks from a slot that
       allows no VC, with every VC waiting, so the first grant shows the mask
       that the tick selected through back-to-back ticks, a slot count write
       at the wrap or a write of the next entry. Ticks held through a block
       reset must count only from the first edge that samples ``i_rst_n``
       high
     - Schedule table, RST
   * - ``retry_upsets``
     - 69
     - The same in A's retry RAM, between a frame's first transmission and
       its resend after a damaged EDF, with RETRY_ECC_SINGLE or
       RETRY_ECC_DOUBLE of A
     - Memory errors, I1
   * - ``statistics``
     - 63
     - ID, VERSION and six unmapped addresses on both sides, then random
       traffic both ways with one damaged data word each way. VC_TX_PACKETS
       and VC_RX_PACKETS must equal the packets taken at the transmit stream,
       VC_TX_FRAMES and VC_RX_FRAMES the first transmissions on the wire.
       Each receiver must count one CRC or structure error, one NACK episode
       and no control word CRC error, and each sender one NACK processed and
       the RETRY words seen on the wire. FRAMES_RESENT must lie between the
       whole resends on the wire and that number plus the RETRY words,
       because a frame cut by RETRY in its first transmission counts as
       resent when it goes again
     - Registers and statistics
   * - ``frame_length_lanes``
     - 64
     - Eight saturated VCs with 1 KB packets both ways on one, two, three
       and four lanes. First transmissions must average at least 63.9 data
       words per frame on every lane count, at least half of the ACK, NACK
       and FCT words must go inside frames, and on four lanes the ACK words
       per frame must lie between 0.24 and 0.26. It prints the goodput of
       each lane count
     - Frame length, ACK coalescing
   * - ``priority_levels``
     - 65
     - Eight saturated VCs of A, VC v at priority v. Over 20,000 data words
       the highest VC still offering must take at least 85%, and no VC below
       the two highest may send. The highest is then stopped, down to two
       VCs left
     - MAC precedence
   * - ``sched_full_table``
     - 66
     - A 256-slot schedule, each slot allowing its own pair of VCs and every
       sixteenth none, with saturated traffic from A and a tick every 60
       cycles through two wraps. No VC frame may start after its slot, and
       ``SCHEDULE_STATUS`` must match the slot counted from the ticks
     - Schedule table
   * - ``crossed_lanes``
     - 67
     - Lanes 1 and 2 from A to B swapped in the PHY model from reset. Both
       must count alignment errors at B and stay out of ACTIVE on both sides,
       and both maps must hold lanes 0, 3 and the spare while traffic flows.
       Once the lanes are put right, every lane must be ACTIVE and both maps
       must return to lanes 0 to 3
     - Crossed-lane detection, I1

The lane tests from ``lane_fail_oneway`` on also run a row monitor on both
transmit ports. It rebuilds each row and fails the test if the ALIGN words of a
row differ, a mapped lane sends ALIGN in a data row, a lane outside the map
sends a framer word, or a SKIP row is not followed at once by an ALIGN row. It
learns the map from ALIGN rows only, and a test that waits for a map in
``LANE_STATUS`` also checks that the same map is on the wire, so every map
change is seen to go through an ALIGN row. The first map after start-up holds
whichever lanes the partner reported healthy first, so the tests that need
lane 0 as the only lane disable lanes 1 to 4 for a moment after link-up.

The corner cases of the requirements are each covered by these tests.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Corner case
     - Tests
   * - A lost NACK (C1)
     - ``lost_nack``, ``partner_lost_nack``
   * - Corruption of an end-of-frame word (C2)
     - ``bad_edf``, ``partner_bad_edf``
   * - A spare lane failing in one direction during promotion (C3)
     - ``spare_fail_promotion``, ``partner_spare_fail_promotion``
   * - Sequence wrap with the buffer full (C4)
     - ``seq_wrap``, ``partner_seq_wrap``
   * - A babbling broadcast source during a slot change (C5)
     - ``bcast_babble_slot``, ``partner_bcast_babble``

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

The partner also checks the block's lane rules on its receive side. A fault is
raised when the ALIGN words of one row differ, when a row mixes ALIGN and
framer words (so a spare that starts one row early or late is caught), when a
lane joins the map after link-up with its wake intent still set or while the
partner's receiver sleeps without an intent, and when STANDBY arrives on a
lane that the block's map still holds. A tap on each of the block's transmit
lanes fails the test when a transmitter that was sending words is put to
sleep without STANDBY among its last two words, not counting SKIP words. A
partner lane receiver that goes to sleep keeps the words already queued for
deskew while the block's map still holds the lane, so the rows it sent before
STANDBY still merge when another lane is up to 32 cycles late. Every test
also runs a model of the block's broadcast acceptance filter. It judges each
broadcast at its arrival, the cycle it is taken at ``i_bc_tx`` or the
partner's end word plus the channel delay, and keeps every state a channel
may be in when a verdict falls within the time unit's uncertainty. Each
broadcast the model accepts must arrive exactly once and in order with its
channel, LATE and type, no broadcast it rejects may arrive, and the accept and
reject counters must fall between the model's sure and possible counts.

Partner tests count goodput in payload bytes as they reach the receiving
sink, beat by beat, at the partner for the block's transmit direction and at
the block's VC ports for the other. A count of whole packets is not used,
because each of the eight VCs has a packet in progress at both ends of a
window, so with 1 KB packets the count can be up to 8 KB off.

``partner_bcast_flood`` checks ``o_bc_tx_tready`` in every cycle against the
rule of Queues and rate limit in the specification. Grants cannot be seen at
the ports, so the test counts the local broadcasts taken, the rejected ones
that may or must have left the queue (3 to 11 cycles after the transfer, from
Table lookups), and the block's SBFs at its transmit ports. An SBF proves a grant before it, and a grant shows as an SBF
within 64 cycles on four lanes (the fill and striper steps, the grant
lookahead, two ALIGN or SKIP rows and control words). TREADY must be high
where fewer than four can be held and low where at least four must be held.
In between, either value passes.

A reset of either side can make the link restart twice, as the Link start-up
rules of the specification allow. After the reset the block maps every active
lane until the partner's first ALIGN word arrives, so its lanes can be up and
an INIT exchange can start before the partner's receiver has locked. The
partner's first health report then names no lane, the block's map falls to
empty, and both sides drop to DOWN in the middle of the exchange. The
partner's INIT words that are still on their way reach the block after it is
back in INIT, and it can go up with a restart on the partner's acknowledge of
the abandoned exchange. The partner, which had seen a fresh side, keeps or
sets its own fresh flag and starts again with a request. The block takes that
request in UP as a new handshake and restarts a second time, and the partner
restarts again too if it had gone up in between. You can see this in
``partner_bcast_flood_reset`` with seed 3 after both resets. The test counts
the INIT exchanges that the partner gives up for a lane loss after each reset
and fails on more than two restarts, or on two when no exchange was broken.

In the lane tests the partner chooses its own map from the block's health
reports (the m lowest usable lanes, with the hot spare), wakes a lane with an
intent and a join row, and follows the recovery rules when no lane is left.
In every partner test the partner sends SKIP rows and removes those of the
block, and it raises a fault when a SKIP of the block on an active lane is not
followed by an ALIGN word or when an active lane carries 1,400 rows without a
SKIP. A LANE_STATE word after the SKIP passes, because the partner's lane can
reach ACTIVE a few rows before the block's, which still sends LANE_STATE in
the ALIGN row. Give ``+NO_SKIP`` to run a test without the partner's SKIP rows.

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
       is lost. The partner goes up and must answer the block's repeated
       acknowledge without an INIT time-out, and each side restarts exactly
       once
     - RST
   * - ``partner_init_timeout_ack``
     - 16
     - Drawn. The partner starts its exchange so that its first request
       reaches the block just before the block's INIT time-out. Once up, the
       partner takes a link soft reset and its first request is lost. Both
       sides must restart the same number of times, the block at least once
     - RST
   * - ``partner_init_timeout_restart``
     - 17
     - Drawn. The partner takes a link soft reset while the block's link is
       disabled, and the block starts just before the partner's INIT
       time-out. The partner's first acknowledge is lost. Both sides must
       restart the same number of times, the block at least once
     - RST
   * - ``partner_block_standby``
     - 15
     - One lane fixed. The block must send STANDBY on lanes 1 to 4 and put
       their transmitters to sleep while the lanes stay ACTIVE
     - T4
   * - ``partner_bcast``
     - 21
     - Four lanes, 8 cycles of skew, a minimum interval of 4 units and a
       time-out of 12. First broadcasts on fresh channels from both ports,
       then the same port one unit before and after the minimum interval, then
       a change of port before and after the time-out, each way. LATE is drawn
       at random and must neither reject nor pass a broadcast. The model's
       verdict must be the one the test placed
     - I1
   * - ``partner_bcast_retry``
     - 22
     - Drawn. The partner's SBF corrupted, then lost, then its EBF corrupted.
       The partner refuses one of the block's broadcast frames, then a block
       EBF is hit on the wire, then a data word among mixed traffic. Every
       broadcast arrives once after the resend
     - I1
   * - ``partner_bcast_babble``
     - 23
     - Four slots of half the VCs each, a tick every 300 cycles, minimum
       interval 2 units. A local source offers channel 7 in every cycle while
       four local and four link channels send at a legal rate and every VC
       carries traffic both ways. Taken at their cycles at ``i_bc_tx``, the
       channel 7 broadcasts that reach the partner must be between one per
       three units and one per 1.5 units and never closer than 257 cycles,
       and every other broadcast and packet must arrive once
     - C5, R3
   * - ``partner_bcast_reset``
     - 24
     - Four lanes. A block reset among local and link broadcasts, with a local
       broadcast waiting, which must be taken in the first cycle after reset.
       Then a partner soft reset among broadcasts, and a broadcast from each
       side offered as the link comes up, which must arrive
     - RST
   * - ``partner_bcast_overflow``
     - 25
     - Four lanes, traffic on every VC both ways. With ``i_bc_rx_tready`` held
       low the partner sends twelve broadcasts on fresh channels, and four
       local broadcasts go the other way. The block must keep the first eight,
       count four in BCAST_DROPPED and none rejected, deliver the eight in
       order once the sink is released, and deliver four more afterwards
     - I1
   * - ``partner_bcast_seq_wrap``
     - 26
     - Drawn skew. Local broadcasts among data frames while the partner holds
       its ACKs until 16 frames are outstanding, until 180 frames are accepted
       and with windows straddling the wrap. Every broadcast and packet must
       arrive exactly once and in order
     - C4, I1
   * - ``partner_bcast_flood``
     - 27
     - Four lanes, drawn skew up to 16 cycles, a minimum interval of 0 and the
       longest time-out. Each port first claims 32 channels. The partner then
       sends a broadcast frame in every row while a local broadcast waits at
       ``i_bc_tx`` in every cycle, one in ten of each on a channel that the
       other port claimed. Four parts of 8,000 cycles run with a grant
       interval of 64 and of 0, each with a ready sink and with one ready 10%
       of the time. Every local broadcast taken must reach the partner or be
       rejected, every link broadcast must be accepted or rejected, every
       accepted one must be delivered or dropped in a slow-sink part, and
       each broadcast counter must equal the model's count. ``o_bc_tx_tready``
       is checked in every cycle, as described below
     - I1
   * - ``partner_bcast_flood_reset``
     - 28, 3
     - The flood with a grant interval of 0 and a ready sink. A block reset of
       10 cycles in mid-flood, with no transfer on either broadcast port while
       the block is in reset and a local broadcast taken in the first cycle
       after it, which must be accepted and arrive once. Then a reset of the
       partner as at power-up, with a partner broadcast queued in its first
       cycle, which must be accepted and delivered once. The block must count
       one restart after each reset, or two after a broken INIT exchange as
       described above. Either broadcast may then be missing, because a
       restart drops granted broadcasts that were not acknowledged, and the
       test says so. Other broadcasts may be missing only if they were in
       flight at a reset. With the start guard seeds 28 and 3 restart once
       after each reset
     - RST
   * - ``partner_bcast_flood_reset_strict``
     - 3, 22
     - The same flood and resets. Each reset must give exactly one partner
       restart, one block link-up and one RESTARTS count, no accepted
       broadcast may be lost away from the resets, and at most 16 local
       broadcasts may be lost at the partner's reset (the retry slots)
     - RST, start guard
   * - ``partner_bcast_restart_drops``
     - 49
     - BCAST_RESTART_DROPS must read 0 after a block reset, a partner soft
       reset and a partner reset with no broadcast traffic. After a partner
       reset and a block link soft reset during a local broadcast flood, it
       must be at least the broadcasts lost and at most those plus the ones
       the partner received without acknowledging
     - Restart, statistics
   * - ``partner_lane_fail``
     - 31
     - Four lanes with skew drawn up to 32 cycles and traffic both ways. Each
       lane, the spare included, breaks toward the partner and then toward the
       block, by a loss of signal, a loss with valid kept high, or code errors.
       The sender must see the break (``LANE_PARTNER`` for its transmit
       direction, ``LANE_STATUS`` and an ALIGN word from the block for its
       receive direction), both maps must take the spare, and the lane must
       rejoin once mended
     - I1
   * - ``partner_promotion``
     - 32
     - Skew drawn up to 32 cycles. For each data lane the partner reports it
       unhealthy, so the block promotes its spare, then the partner stops
       using it, so the partner promotes its own. No error may occur, and the
       row after each join must carry a framer word on the new lane
     - I1
   * - ``partner_spare_fail_promotion``
     - 33
     - Skew drawn up to 32 cycles. The block promotes its spare for lane 2 and
       the spare breaks toward the partner, and then toward the block, up to
       40 symbols before the announcing ALIGN row reaches the partner. Then
       the partner promotes its spare and it breaks as the announcing row
       leaves, each way. Each time the map must fall to lanes 0, 1 and 3 and
       come back
     - C3, I1
   * - ``partner_degraded``
     - 34
     - Lanes 1 and 4 broken both ways. Both maps must fall to lanes 0, 2 and 3
       and carry 160 packets each way, then take four lanes again
     - I1
   * - ``partner_wake``
     - 35
     - One lane, 32 cycles of skew with lane 0, the only awake lane and so the
       intent lane, late, and a PHY wake time of 100 cycles. The block's lane
       count goes from one to four. At the block's transmit port the
       controller's part of each wake (first framer word on the lane less the
       fall of the transmit standby acknowledge) must be at most 64 cycles.
       Then the block returns to one lane and the partner wakes one of its own
     - T4, R7, R16
   * - ``partner_standby_quarter``
     - 36
     - The lane-count policy on with its defaults and 25% offered load each
       way (31 words per 1,000 cycles on each VC, and 256-byte packets from
       the partner, which keeps two lanes). After three dwell times it counts
       over 32,768 cycles the lane-cycles with the block's transmit and receive
       standby acknowledges high, and fails if either is below half. Every
       packet must arrive, and the NACK episodes of both sides are printed
     - T4
   * - ``partner_last_lane``
     - 37
     - One lane. The only awake lane breaks toward the partner, then toward
       the block, then both ways. The link must resume within 60,000 cycles
       and deliver every packet once, with no restart
     - R11, I1
   * - ``partner_join_guard``
     - 38
     - One lane, lane 1 dead toward the partner when the block wakes it. It
       must join and be withdrawn between 128 rows and 128 rows plus a round
       trip later. Then, at 100 cycles of channel latency each way, a woken
       lane must stay in the map for three join guards with no error
     - R15
   * - ``partner_clock_offset``
     - 41
     - Four lanes, PHY skew of 24 cycles each way, channel latency 16, eight
       saturated VCs with 1 KB packets both ways. The PHY model runs at +200
       and -200 ppm, then the other way round. Over 60,000 cycles each way
       the goodput must be at least 92%, SKIP words must slip, no elastic
       buffer may overflow and no frame may be resent
     - T1, R17
   * - ``partner_skip_damage``
     - 42
     - Four lanes, 24 cycles of skew. One SKIP word is damaged on each data
       lane each way. The lanes must stay locked and healthy on both sides,
       the partner must see the block's ALIGN word one row late after its
       damaged SKIP, and retry must recover
     - R18, R20
   * - ``partner_skip_damage_one_lane``
     - 44
     - One lane each way, the others asleep. A SKIP word is damaged each way,
       once with a code error and once with a flipped bit in byte 2. Lane 0
       must stay mapped, locked and healthy at both ends, the partner must see
       the block's ALIGN word one row late, and each damaged SKIP toward the
       block must add exactly one to the lane's code or word error counter and
       start exactly one NACK episode. The block must answer each of the
       partner's NACKs with one RETRY, and every packet must arrive once
     - R18, R20, I1
   * - ``partner_skip_damage_waking``
     - 45
     - Block on lane 0. The partner wakes lane 1 four times and puts one SKIP
       row into the lead at rows 2, 6, 10 and 13, the last right in front of
       the join row, each damaged on lane 1. The lane must join, stay in the
       block's receive map and be reported healthy after twice the join
       guard, with at most one lane error per damaged word and no loss. The
       partner breaks its own SKIP rule here, which the specification's lane
       receiver must tolerate, because the block never sends SKIP in a lead
     - R18, R20, I1
   * - ``partner_load_steps``
     - 43
     - The lane-count policy on with ``lane_window`` 1,024 and ``lane_dwell``
       4,096. Offered load each way steps through 25%, 50%, 75%, 100%, 50% and
       25%, with the partner on two lanes except at full load, where it takes
       four. At full load the block must reach four lanes, its transmit
       goodput over 16,384 cycles must be at least 92%, and no frame may be
       resent and no restart happen in that window. The test prints where the
       word slots of the block's mapped transmit lanes went in the window and
       how many whole packets reached the partner in it. Back at 25% the count
       must fall below four and at least half of the block's transmit
       lane-cycles must be in standby. Every packet must arrive exactly once
     - T1, T4
   * - ``partner_restart_retry_owed``
     - 46
     - One lane. The partner rejects a frame, and ``link_soft_reset`` is
       written one cycle later after its NACK on each attempt, from 4 to 40
       cycles, until the block has processed the NACK and sent no RETRY when
       it leaves UP. Each attempt must restart the link once with at most one
       NACK processed, and ``RETRIES_SENT`` must match the RETRY words on the
       link. No RETRY may follow the restart, and every packet must arrive
       once unless the restart cut it
     - RST, I1
   * - ``partner_nack_retry_owed``
     - 47
     - One lane. The partner breaks the NACK hold-off on purpose. Its NACK is
       followed at once by the NACK of a second episode, which carries the
       polarity the block holds after the first. The block must process both,
       so the RETRY right in front of the first resent frame carries the
       polarity of two flips, and every packet must arrive once. Known
       failure, see below
     - I1, I2
   * - ``partner_rx_full``
     - 48
     - Four lanes. VC 0's sink is stalled while the partner sends a first
       frame of 1 to 8 words, or a whole frame, and then whole frames until
       the credits run out, once for each length. VC 0 must hold at least the
       first frame and three whole frames, never more than 256 words, and
       deliver every word once the sink is released. It holds 193 to 200
       words after a short first frame and 256 after a whole one
     - I3, I1
   * - ``partner_soft_reset_in_flight``
     - 51
     - Four lanes at 20 cycles of latency. The partner streams 200 to
       300-byte packets to the block while ``link_soft_reset`` is written 50
       times. Every INIT of an exchange must carry one last good field, and no
       word that arrives after the link left UP may start a NACK episode or
       count as a frame or control error
     - RST, I1
   * - ``partner_credit_violation_init``
     - 52
     - VC 0's sink is stalled until the partner's credit on it has stood at
       zero for 2,000 cycles, then the partner sends one more frame on it.
       Every INIT of the exchange that the violation starts must carry the
       field after the violation's error action
     - I3, R5
   * - ``partner_lanes_cut_in_frame``
     - 53
     - The block streams 200 to 400-byte packets on every VC at 10 cycles of
       latency, and every lane is cut in both directions in the middle of a
       block frame for 50 to 400 cycles, 12 times. The block may send only
       INIT and IDLE words until its link is up again
     - I1
   * - ``partner_spare_disable``
     - 51
     - Four lanes with traffic and lane 4 the spare. ``LANE_ENABLE`` is
       written with ``0F`` and back 16 times, with a spare PHY that takes 4
       to 12 cycles to enter standby. No cut word may decode as a good word
       at the partner, and the partner's link must stay up
     - C3
   * - ``partner_skewed_sleep``
     - 52
     - Latency 6 cycles, and the partner's lanes 1 to 4 arrive 32 cycles
       before lane 0. The partner lowers its lane count to 1 with an ALIGN row
       and STANDBY two rows later. ``LANE_HEALTH_LOSSES`` must stay 0 and
       ``irq_lane_unhealthy`` clear
     - T4
   * - ``partner_aligned_sleep``
     - 53
     - The same with no skew
     - T4
   * - ``partner_wake_after_nack``
     - 54
     - Lane count fixed at 1, 200 to 1,000-byte packets and a PHY wake time of
       64 to 67 cycles. The partner refuses a frame, and ``LANE_COUNT`` is
       written with ``102`` 0 to 120 cycles later, 160 times. Each wake's
       controller part must be 60 to 63 cycles and each NACK answered within
       24 cycles. The wakes take 60 to 63 cycles, 9 of them with a RETRY in
       the 16 cycles before the join, and the worst NACK response is 18
       cycles
     - T3, T4, R7
   * - ``partner_wake_raise``
     - 56
     - Lane 0 alone, lanes 1 to 4 asleep for more than 12 rows, skew drawn up
       to 32 cycles, and PHY wake times of 20 to 60 cycles drawn for each
       lane and raise, no two alike. ``LANE_COUNT`` goes from ``101`` to
       ``104`` three times, from ``101`` to ``103`` and from ``102`` to
       ``104``, then from ``101`` and from ``102`` to ``104`` with the wake
       times within 5 cycles of each other, back to fewer lanes in between.
       It fails when a transmit
       standby request that the new count needs does not fall, when a lane
       carries its first word after the join row later than its own PHY wake
       time plus 64 cycles after the first request that fell, when a
       controller's part is outside 60 to 63 cycles (56 to 59 for a lane
       whose PHY woke a row after another lane's, which joins one row
       early), or when the map at both
       ends and the awake spare are not reached within 4,000 cycles
     - T4, R7
   * - ``partner_wake_raise_stuck``
     - 57
     - The same raises, all to four lanes, each with one transmit PHY that
       never drops its acknowledge (lanes 1, 2, 3, 4, 4, 2 and 3). The last
       PHY stays held for another 6,000 cycles, so the partner's check of a
       SKIP row every 1,400 rows also covers an open wake. It fails when any
       other lane misses the limits above or when the map does not reach the
       four lowest lanes that woke, with the spare in place of the held lane
     - T4, R7
   * - ``partner_nack_joins``
     - 58
     - The partner on four lanes whose skews toward the block are 0 to 3
       cycles, and no skew toward the partner. ``LANE_COUNT`` goes from
       ``101`` or ``102`` to ``104`` 264 times with PHY wake times within 8
       cycles of each other, so the joins fall in neighbouring rows. A damaged
       data word makes the partner send a NACK that reaches the block from
       about 26 cycles before the first join to 6 cycles after it, one cycle
       further each time. The partner sends a NACK on the lowest lane of its
       map, so it bars its lanes below lane 1, 2 and 3 in turn to make the
       NACK arrive in every row phase. It fails when a NACK's last symbol and
       the first symbol of the resent SDF are more than 24 cycles apart, when
       a round gives no response, when no NACK has two or more joins before
       its resent SDF, or when a row phase is never hit
     - T3, T4
   * - ``partner_nack_joins_skewed``
     - 59
     - The same with skews of 0, 9, 18, 31 and 4 cycles toward the block and
       lane 0, which carries the wake intent, 32 cycles late toward the
       partner
     - T3, T4
   * - ``partner_reset_mid_word``
     - 55
     - Four lanes with the block's traffic and lane 4 the spare. The block is
       held in reset for 2 to 6 cycles after 0, 1, 2 or 3 symbols of the
       spare's word, at least 16 times and until every lane has been cut at
       every phase, with PHYs that take 4 to 12 cycles to enter standby. At
       the block's transmit pins, no word begun before the reset may become a
       good word through the zero symbols of the reset, and no good ALIGN word
       with an empty map may end during the reset or in the 8 cycles after it
     - RST, C3, I1
   * - ``partner_skewed_orderly_sleep``
     - 56
     - The partner carries data on lane 3 alone and keeps lane 1 awake and
       healthy at the block, with lanes 0, 2 and 4 asleep. One-way latency to
       the block is 10, 31, 27, 13 and 30 cycles on lanes 0 to 4, so lane 3
       arrives 18 cycles before lane 1. The partner's ALIGN row r moves its
       map to lane 1, and lane 3 sends STANDBY in row r + 2. The block's
       receive standby request of lane 3 must be high from 100 cycles after
       the STANDBY word reaches the block's port through the 30,000 cycles
       watched, the requests of lanes 0, 2 and 4 must never fall, and
       ``LANE_HEALTH_LOSSES`` must stay 0
     - T4
   * - ``partner_aligned_orderly_sleep``
     - 57
     - The same at 10 cycles of latency on every lane
     - T4
   * - ``partner_counters_after_reset``
     - 58, 59
     - Drawn, one lane (58) and four lanes with up to 20 cycles of skew
       (59). The block streams packets of 1 to 100 bytes on every VC and a
       local broadcast every 300 to 600 cycles while the partner is reset as
       at power-up 40 times, so every lane of the block leaves ACTIVE and the
       link restarts. The reset moves over 300 cycles from one round to the
       next, and every other round it follows the partner's NACK by 0 to 200
       cycles, so the link can leave UP among the resent frames. A
       monitor at the block's transmit pins merges the words of the
       announced map and counts the data frames of each VC and the broadcast
       frames whose start word went out for the first time, the RETRY words
       and the resends. A frame cut after its start word went out counts as
       sent, with the sequence number that follows the frame before it or,
       right after RETRY, the last NACK at the block's receive pins. A slot
       of the map left empty in a row that carries framer words cuts the
       open frame, as the receiver discards it, and an IDLE word inside a
       frame does not.
       ``VC_TX_FRAMES(n)``, ``BCAST_TX_FRAMES``, ``RETRIES_SENT`` and
       ``FRAMES_RESENT`` must equal those counts in every round once the
       lanes of the map have left ACTIVE, and again after the traffic drains.
       The test also fails when a whole frame ends with a sequence number
       other than the one the monitor predicted, or when a lane of the map
       sends no LANE_STATE word within 5,000 cycles of a reset
     - RST
   * - ``partner_counters_lane_enable``
     - 60, 61
     - Four lanes fixed (``LANE_COUNT`` 104) with lane 4 the spare, 0 to 32
       cycles of skew, ``vc_max_frame`` 1 on every VC and packets of 1 to 200
       bytes on all eight VCs, so every third word is a start word. The
       partner refuses one frame every 1,500 to 5,000 cycles. Forty times one
       of lanes 0 to 3 is cleared in ``LANE_ENABLE`` and set again 300 to
       1,000 cycles later, and the test waits until both maps are 0F again.
       After the drain, the sum of ``VC_TX_FRAMES(n)``, ``BCAST_TX_FRAMES``
       and ``FRAMES_RESENT`` must equal the SDF and SBF words at the transmit
       pins, ``RETRIES_SENT`` the RETRY words, and each VC's count the frames
       whose start word went out, with a frame whose end word went out
       without its start word counted at its next start word. The link must
       not leave UP
     - R52, R62
   * - ``partner_counters_nack_link_down``
     - 1, 38
     - Three lanes fixed (``LANE_COUNT`` 103), 5 cycles each way with no
       skew, ``vc_max_frame`` 1 and traffic on all eight VCs. 120 times the
       partner refuses a frame, and ``CTRL`` is written with 0 with its access
       phase 2 to 24 cycles after the NACK's last symbol reaches the block,
       stepping one cycle a round, and with 1 180 cycles later. The link must
       resume each time. ``VC_TX_FRAMES(n)`` and ``FRAMES_RESENT`` are read in
       a quiet moment of each round and must match the first and repeated
       start words at the transmit pins, and every sent-frame counter must
       match after the drain
     - R52, R65
   * - ``partner_counters_same_frame_row``
     - 62
     - Four lanes fixed, 5 cycles each way with no skew and VC 0 limited to
       one-word frames. Each trial starts on a row boundary after a quiet
       spell, puts a code error on the next IDLE or SIF word of lane 1 toward
       the partner, so the partner NACKs its last good frame, and offers one
       packet a swept 16 cycles before to 24 cycles after the damage. Where
       a probe without a disable starts one frame twice around a RETRY, the
       offset is run again with lane 0 cleared in ``LANE_ENABLE`` at each
       cycle from 16 before to 2 after that row, and the lane is enabled
       again until both maps are 0F. After every trial the rise of each
       sent-frame counter must match the words at the transmit pins, and the
       first-transmission counters the frames the partner accepted. The test
       also fails when no probe starts a frame twice or no disable empties a
       slot of a RETRY row
     - R61
   * - ``partner_counters_twice_in_row``
     - 63
     - The channel and traffic of ``partner_counters_same_frame_row``. Each
       trial starts on a row boundary after a quiet spell, offers one packet
       and writes ``CTRL`` with 0 a swept 0 to 48 cycles later and with 1
       180 cycles after that, so the link resumes. The latest four of those
       cycles whose first frame sent no start word before the link-down are
       run again with the partner taking an error at its link-up and holding
       its NACK until a swept 40 cycles to 0 cycles before the first start
       word after the resume, so the resumed start word, RETRY and the
       resent start word of one frame can share a row. After every trial the
       rise of each sent-frame counter must match the words at the transmit
       pins, and the first-transmission counters the frames the partner
       accepted. The test also fails when no trial starts a resumed frame
       twice in one row
     - R61
   * - ``partner_nack_align_join``
     - 63, 64
     - The block on lane 0 alone and the partner on four lanes whose skews
       toward the block are 0, 1, 6 and 3 cycles. ``LANE_COUNT`` goes from
       ``101`` to ``104`` 168 times with every waking transmit PHY held in
       standby, so no ALIGN row follows the wake's first row until the
       periodic one 256 rows later. Lane 1's PHY is freed so that its join
       is one, two or three rows after that ALIGN row, and a damaged data
       word makes the partner send a NACK
       that reaches the block from 22 cycles before the ALIGN row to 4 cycles
       after it, in every row phase. The NACK offsets for which the ALIGN row
       is held show the first one for which it is sent as planned, which is
       the NACK taken in the cycle after the row was planned. It fails when a
       NACK's last symbol and the first symbol of its resent SDF are more
       than 24 cycles apart, when no round places that NACK with the join
       between RETRY and its resent SDF, or when fewer than half of the
       rounds are measured. If the sweep misses that case, up to 32 more
       rounds aim at it
     - T3, R53, R56
   * - ``partner_skip_row_sleep``
     - 65, 66
     - Four lanes each way with traffic and ``LANE_COUNT`` fixed at 4. The
       next SKIP row is predicted from the last SKIP and ALIGN rows at the
       transmit pins, and ``LANE_COUNT`` is written to 2 from 34 cycles
       before to 6 cycles after it, one cycle later in each of 41 rounds,
       then back to 4. Rounds whose map change has no SKIP row in front give
       the delay from the write to the row end that decides the sleep. At the
       pins every SKIP word must be followed by an ALIGN word
       on its lane, lanes 2, 3 and 4 must each send one STANDBY word, lanes
       2 and 3 no earlier than the second row after the ALIGN row that
       unmaps them, and lanes 0 and 1 none. It also fails when no sleep is
       decided in the row end that plans a SKIP row
     - R54
   * - ``partner_lane_error_kinds``
     - 67, 68, 69
     - Four lanes each way with traffic, ``error_threshold`` 3 and
       ``error_leak`` 0. Toward the block on the hot spare, two words and then
       a third carry the same damage, one kind at a time: a code error flag on
       byte 1, 2 or 3 with the symbol kept, so no CRC fails, a comma in byte
       1, 2 or 3 of an IDLE or SIF control word, a flipped bit 20 in an ALIGN
       word and in a SKIP word, a bad CRC-8 on a LANE_STATE word that reports
       ALIGNING for lane 4 and on a STANDBY word, a LANE_STATE word with
       another lane's number, an ALIGN word with both a comma in byte 1 or 2
       and a bad CRC-4, and an IDLE or SIF control word with a comma in one
       byte and a code error flag on another. Each word must add exactly one
       to the bucket. After two words the lane must still be ACTIVE in
       ``LANE_STATE``, with the counter of the kind up by exactly two and the
       other counters unchanged. The word with a comma and a bad CRC-4 must
       raise both the alignment and the word error counter, and the word with
       a comma and a code error both the code and the alignment error counter.
       The third word must make the block send LANE_STATE(ALIGNING) on lane 4
       within 400 cycles, show ALIGNING in ``LANE_STATE``, add one health loss
       and send the partner's lane back to ALIGNING, and the lane must be
       ACTIVE and healthy again afterwards. With ``error_leak`` 16, two
       batches of two words 64 words apart must leave the lane ACTIVE, and
       once the leak is stopped the lane must give up within three more words.
       Every damaged word must reach the block's receive port, and the data
       lanes must see no NACK and lose no packet. The block must also keep the
       spare's receive standby request low for the whole test
     - R20, I1

Requirements and their top-level tests
--------------------------------------

Every requirement that can be seen at the block's ports is exercised by at
least one back-to-back or partner test. The table gives the test and the check
in it that fails when the requirement is broken. The invariants (I1 to I3) are
checked in every test as described above, and the corner cases (C1 to C5) are
in the table at the end of `Top-level tests`_.

.. list-table::
   :header-rows: 1
   :widths: 28 26 46

   * - Requirement
     - Tests
     - Check that fails
   * - Four active lanes at 5.75 Gbaud, 18.4 Gbit/s raw
     - ``goodput``
     - Goodput below 92% of 18.4 Gbit/s in either direction (T1)
   * - Eight VCs, each with a 32-bit AXI4-Stream port each way
     - ``one_lane``, ``four_lanes``, ``random_errors``
     - The scoreboard on a packet that is missing, repeated, out of order or
       changed, the sink monitor on a wrong ``TKEEP``, and ``a_rx_hold``
   * - Bandwidth reservation and the per-VC bandwidth credit counter
     - ``vc_share``
     - A VC's share of 100,000 data words more than 2% from its reservation
       (T2)
   * - Eight priority levels
     - ``priority_levels``, ``vc_priority``
     - A word from a VC below the two highest that offer, the highest below
       85% of the words, or a VC served out of turn within one level
   * - Time-slot schedule of up to 256 slots, advanced by the tick, with a
       configurable slot count
     - ``sched_tick``, ``sched_full_table``, ``bcast_babble_slot``,
       ``sched_tick_races``
     - A VC frame that starts after the tick that ended its slot, with 8, 3
       and 256 slots, and ``SCHEDULE_STATUS`` away from the slot counted
       from the ticks
   * - Link-level retry with a polarity bit in the 8-bit sequence field
     - ``nack_latency``, ``lost_nack``, ``bad_edf``, ``random_errors``,
       ``partner_stale_nack``
     - The scoreboard, the count of NACK episodes, ``a_stale_nack``, and a
       RETRY or resend after a stale NACK at the partner
   * - Retransmission within 24 cycles of a NACK's arrival
     - ``nack_latency``, ``first_resent_error``, ``partner_nack_joins``,
       ``partner_nack_joins_skewed``
     - A resent SDF more than 24 cycles after the NACK's last symbol (T3)
   * - Receiver polarity state machine, repeated NACKs until recovery
     - ``lost_nack``, ``idle_after_retry``, ``partner_lost_nack``
     - A resend before the second NACK, more than one episode for one damaged
       word, or NACKs that go on after the sender has switched
   * - Idle frame that reports the last sequence sent
     - ``idle_after_retry``, ``partner_retry_then_idle``
     - NACKs that do not stop within 3,000 cycles, or a second episode after
       RETRY and idle words
   * - ACK coalescing
     - ``frame_length_lanes``
     - ACK words per frame outside 0.24 to 0.26 on four lanes under
       saturation
   * - Data, broadcast and idle frames with CRC-16, and control words inside
       frames
     - Every test, ``bad_edf``, ``bcast_retry``, ``frame_length_lanes``
     - ``a_frame`` on a wrong CRC-16, a wrong length or a word between RETRY
       and the resent SDF, and fewer than half of the ACK, NACK and FCT words
       inside frames under saturation
   * - A data frame stays at 64 words whatever the lane count
     - ``frame_length_lanes``
     - First transmissions averaging below 63.9 data words on one to four
       lanes, and ``a_frame`` on a frame longer than 64 words
   * - Retry buffer of 1,024 words with SECDED, 16 frames in flight
     - ``seq_wrap``, ``partner_seq_wrap``, ``retry_upsets``
     - More than 16 frames outstanding (``a_window`` and ``STATUS``), a
       window that never fills, and a wrong outcome or count after a retry
       RAM upset
   * - VC buffers of 256 words with SECDED
     - ``vc_rx_upsets``, ``vc_tx_upsets``, ``credit_upset``
     - A corrected upset that changes a packet, an uncorrectable one that
       leaves its packet whole, a later packet that is cut, or an ECC counter
       or interrupt bit other than the upset one
   * - Per-VC credits in 64-word units, and a receive buffer that never
       overflows them
     - Every test, ``credit_upset``, ``partner_credit_overrun``
     - ``a_credit`` on a frame without credit, the receive buffer assertions
       of the bind file, and a violation not counted once and resynchronized
   * - Broadcast acceptance by port of arrival and time-out, LATE carried and
       never filtered
     - ``bcast_accept``, ``bcast_age_wrap``, ``partner_bcast``
     - A verdict other than the model's at either filter, a broadcast counter
       outside the model's range, and a LATE flag changed on delivery
   * - Per-channel broadcast rate limit against a babbling source
     - ``bcast_babble_slot``, ``partner_bcast_babble``
     - More than one broadcast of the flooded channel per minimum interval
       (C5)
   * - Lane initialization, alignment and lane state words
     - ``lane_recover``, ``last_lane_break``, ``crossed_lanes``,
       ``partner_lane_fail``
     - A mended lane that is not ACTIVE again in ``LANE_STATE`` or does not
       rejoin the map, and a crossed lane that becomes ACTIVE or counts no
       alignment error
   * - Lane error counting
     - ``partner_skip_damage_one_lane``, ``lane_fail_oneway``,
       ``partner_lane_error_kinds``
     - A damaged word that does not add exactly one lane error, a lane
       with code errors on every symbol that keeps its health, and an error
       kind alone on a word, or two kinds on one word, that does not bring
       the spare to ALIGNING at the threshold, or does so one word early
   * - Standby and wake handshake with the PHY
     - ``wake_latency``, ``partner_wake``, ``partner_wake_raise``,
       ``partner_wake_raise_stuck``, every test
     - The controller's part of a wake above 64 cycles (T4), and
       ``a_tx_zero_asleep`` on a symbol sent while the transmitter sleeps
   * - Striping and deskew across up to 32 cycles of skew
     - ``four_lanes``, ``random_errors``, ``partner_four_lanes``
     - The scoreboard with 32 cycles of skew between two data lanes
   * - Spare promotion announced at an exact row
     - ``spare_promotion``, ``partner_promotion``
     - A framer word on the spare before its announcing ALIGN row, none in the
       row after it, or a word on the spare that arrives changed
   * - Lane health reported both ways, so a one-way break is seen by the
       sender
     - ``lane_fail_oneway``, ``partner_lane_fail``
     - The lane's bit still set in the sender's ``LANE_PARTNER``, or a
       transmit map that keeps the lane
   * - Degraded three-lane operation
     - ``degraded_three``, ``partner_degraded``
     - Maps other than the three usable lanes, or a packet lost
   * - Lane-count policy driven by demand, lanes that sleep at light load
     - ``standby_quarter``, ``load_steps``, ``partner_standby_quarter``
     - Less than half of the lane-cycles in standby at 25% load (T4), or a
       lane count that does not reach two, four and again two
   * - APB4 registers with per-lane and per-VC statistics
     - ``statistics``, ``partner_skip_damage_one_lane``, ``bcast_accept``,
       ``retry_upsets``
     - A VC counter that differs from the packets at the streams or the
       first transmissions on the wire, a link counter that differs from the
       damage placed, a wrong ID or VERSION, or an unmapped address without
       ``PSLVERR``
   * - Each reset alone and in mid-traffic, with an access in the first
       cycle after it
     - ``resets``, ``bcast_resets``, ``sched_tick``, ``partner_reset``,
       ``partner_bcast_flood_reset``
     - No VC 0 transfer, no broadcast ``TREADY`` or a wrong APB read in the
       first cycle after a block reset, a tick there that does not count, a
       port open during reset (``a_tx_closed_in_reset``), and a restart
       count other than one (``restart_per_reset`` and
       ``partner_bcast_flood_reset_strict`` count exactly one per reset, and
       ``partner_bcast_flood_reset`` still allows a second one after a
       broken INIT exchange)
   * - Register header where software sees the block
     - ``dv/unit/regs_header``
     - A macro of ``sw/gsl_regs.h`` whose value differs from the register
       package, a macro the test does not know, or a register, counter,
       interrupt bit or field of the package missing from the header. A
       register added to the package alone, with no field, is not caught

One check is weaker than the requirement. After a link soft reset in
mid-traffic, ``resets`` checks the APB read in the first cycle but not a VC
transfer, because the VC 0 buffer may be full then. It checks the transfer on
an idle link only.

Unit tests
----------

Every unit test runs on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 20 62 18

   * - Test
     - What it checks
     - Covers
   * - ``dv/unit/bc``
     - The broadcast unit against a filter and queue model, with a time unit
       of 8 cycles and a 10-bit stamp. It tries both limits one unit either
       side of their value, the minimum interval also exactly at its value,
       a time-out shorter than the minimum interval, zero limits, port
       changes and first broadcasts. Link and local broadcasts meet on one
       channel in the same cycle, in adjacent cycles and two or three cycles
       apart. Idle channels must be accepted after one, two and three stamp
       wraps, and accepts are placed in the cycles around their channel's
       sweep visit. It also checks LATE carried unfiltered, ``TREADY``
       against the transmit queue's fill in every cycle, receive overflow,
       sink backpressure, single and double errors in both queues, a restart
       with two broadcasts granted, a block reset in mid-traffic with a
       transfer in the first cycle after it, and twelve rounds of random
       traffic. A second instance at the default 256-cycle unit and 18-bit
       stamp is checked around limits of 2 and 4 units. The model follows
       the time unit counter and the table slot rules exactly, so every
       decision must come 4 cycles after the slot the arrival order gives,
       within 8 cycles of its arrival, with the age counted exactly. It also
       places two broadcasts on one channel one to six cycles apart for
       every pair of ports, a local broadcast queued behind the sweep ahead
       of a later link broadcast, and a link broadcast in every cycle against
       a local stream, which must drop link broadcasts at the wait queue and
       count two drops in one cycle. Single-bit errors in a stamp, port and
       check bit and double-bit errors are placed in table entries before a
       broadcast, before the sweep, before two broadcasts in adjacent cycles
       and in entries never accepted, and the decision, the ECC events and
       their count are checked against the specification
     - Broadcast acceptance, table lookups and queues, memory errors, RST
   * - ``dv/unit/framer``
     - The framer and deframer against reference models: CRC units and the
       specification's worked words, INIT only before link-up, clean traffic
       on one to four lanes with embedded control words, heavy control
       traffic, a source running dry inside frames, link loss, flipped,
       errored, dropped and repeated words, and reset in mid-traffic. The
       link is also dropped as an end word is classified, whose end must come
       out unchanged after the link state has fallen, and with the pulls
       stopped and a frame or control word waiting, after which only IDLE and
       INIT may be taken. RETRY
       must be followed by a start word. No SIF may go out from a processed
       NACK (``i_nack_taken``) until its RETRY, ``o_busy`` is checked on every
       pull, and broadcast frames, resent ones included, are checked at the
       deframer's ``o_bc_data`` and ``o_bc_field``
     - C2, R2, R6, RST
   * - ``dv/unit/lane``
     - Alignment at every symbol offset, the NACK fast path within 3 cycles
       and its CRC-8 and code-error checks, ALIGN CRC-4, misplaced commas,
       crossed lanes, the leaky-bucket error counter, loss of signal, partner
       restart, the transmit standby handshake, a far end quiet right after
       STANDBY, and a reset held one and six cycles at each phase of an ALIGN
       word, which must send the bytes before it, the comma BC and then zero
       symbols only. Ten sleeps and wakes with random PHY
       delays must each ask for the receive wake within 3 cycles of the wake
       intent and align with no error counted. A mapped lane that loses its
       health must raise one unhealthy event and an unmapped one none. Twenty
       SKIP rows must be removed with no error counted, while a SKIP word with
       a bad CRC-8 (``1_7204B0BC``) and one with a code error must each be
       passed on as a lane error word and counted. With the leak stopped,
       each error kind on a word fills the bucket twice: a code error, a
       misplaced comma on IDLE, a bad CRC on ALIGN, SKIP, LANE_STATE and
       STANDBY, and a crossed-lane LANE_STATE. Words with two errors fill it
       the same way and must count once each: a SKIP with a misplaced comma
       and a bad CRC, and an IDLE or data word with a code error on byte 1
       and a good comma in byte 2 or 3. One word below the threshold the
       lane must stay ACTIVE with one statistics event of each of its kinds
       per word. The next word must take it to ALIGNING within a 64-cycle
       time-out, and the cycles taken are printed. The lane must then
       realign and carry data. When the signal is cut after two bad STANDBY
       words, the lane must take it as a loss of signal and leave ACTIVE
       with no receive standby request
     - RST, R14, R20
   * - ``dv/unit/link_ctrl``
     - The INIT handshake on two sides: fresh start, resume at up to 200
       cycles of latency, soft and partner resets, credit violations, link
       enable, the protocol model's repeated INIT acknowledge, INIT time-outs,
       and 30% and 50% INIT loss. In UP a repeated acknowledge must be answered
       once with the partner's toggle echoed, an acknowledge with a new toggle
       or of another exchange must be ignored, and a new request must start a
       new handshake. The two protocol model counterexamples, in which a
       time-out falls between an answer and the partner's answer, must end
       with both sides restarted the same number of times. After a credit
       violation or a soft reset whose last good field changes one cycle
       later, every INIT of the exchange must carry the changed field. A lost last
       acknowledge must be recovered by the side that is up, with no time-out
       at the other side. A time-out must come after 16 intervals and keep the
       toggle, and a side that enters INIT twice without going up must keep
       its toggle. It also runs a channel of 400 cycles and a side kept silent
       for longer than the time-out under random loss
     - R5, RST
   * - ``dv/unit/mac``
     - Grants in the first cycle after reset and after a reset in
       mid-traffic, priority, round-robin fairness, credits and FCT wrap,
       free slots, pacing, the wait time-out, the maximum frame length,
       credit resynchronization, charged resends covered one FCT at a time,
       a NACK that restarts the resend of charged frames after a
       resynchronization, an FCT count of zero after a wrap, and random
       traffic
     - I3, R4, R12, RST
   * - ``dv/unit/ml``
     - Striping and deskew on one to four lanes at up to 32 cycles of skew,
       throughput and striper latency, lane count changes with an ALIGN row
       held back behind RETRY, a lane silent in one direction, flagged words,
       spare promotion, degraded three-lane operation and reset under traffic.
       The lane-count policy runs at the default window, thresholds and dwell
       through counts of one, three, four and two lanes, and every window's
       decision is checked against a model, then fixed mode must hold its
       count. Six wakes carry their intent on a lane 32 cycles late, and each
       must wake the lowest sleeping lane and reach its first data word within
       60 cycles of the modelled PHY acknowledge. A wake given up before its
       join must leave that lane first for the next wake. The join guard must
       withdraw a lane that never locks, no earlier than the guard, and keep a
       lane whose health report is 300 cycles late. When the only mapped lane
       stops in either direction, the map must move to another lane and the
       other lanes go back to sleep. When two lanes withdrawn by the join
       guard are the only sleeping lanes and two lanes are lacking, both
       transmit standby requests must fall in the same cycle. When the old
       lane of a one-lane map breaks after its own ALIGN word carried the new
       map, but before the late lane merges it, the receiver must wake every
       sleeping receiver. SKIP rows run for 60,000 cycles with the
       PHY model dropping and repeating SKIP words at PHY skews up to 24
       cycles, and no lane may lose its lock. A damaged SKIP on lane 2 must
       give exactly one error word and keep the lane locked
     - R6, R7, R11, R14, R15, R16, R17, R18
   * - ``dv/unit/ram``
     - The flop and macro RAM wrappers against a model, and SECDED single
       and double errors
     - RST
   * - ``dv/unit/regs``
     - Every register's reset value, read and write, byte strobes, status
       (``LANE_POWER`` and ``SCHEDULE_STATUS`` included), interrupts with
       every broadcast loss cause, the soft reset pulse, an access in the
       first cycle after reset and a reset in mid-traffic. Each counter is
       checked with one event and with the most events it can see in one
       cycle (two ECC events of one VC count two, six ignored NACKs count
       six), at saturation, with a write that wins over events in its access
       phase, and with a read against events. 3,000 cycles of random events
       on every counter are mixed with reads and clears. Every unmapped word
       of the 4 KB space must answer with ``PSLVERR``
     - RST
   * - ``dv/unit/retry_rx``
     - ACK by count, timer and SIF, NACK repeat and its stop at the switch,
       RETRY then SIF, the 48-cycle hold-off, errors in each state, link
       down with every kind of word offered and none taken, restart, resume, random traffic with faults against a model, and
       single upsets of the tripled registers
     - I1, I2, R1, R2, R13
   * - ``dv/unit/retry_tx``
     - RETRY timing on one, two and four lanes, an error in the first resent
       frame at zero reverse latency, stale NACKs and old ACKs, a NACK
       overtaking an ACK, a NACK with nothing to resend, sequence wrap with
       16 outstanding, 15 outstanding, resume, a resend held for credit,
       retry buffer ECC, random faults, single upsets of the tripled
       registers and restart. A double-bit error must cut its packet with
       EEP at the receiver, also when the packet runs on into the next frame
       of its VC, when the error is in its last word, and in resends after a
       NACK. A packet whose first word is hit must be dropped whole. Several
       NACKs in one cycle must be counted one by one in ``o_nack_ignored``.
       A tick is placed in each cycle from a grant to its SDF, and random
       ticks fall during resends, with every cancel checked against a model
       and a stray fill word of a cancelled frame now and then. Each
       bandwidth word and each broadcast frame's SBF field and length are
       checked
     - I1, I2, C4, R1, R3, R4, R12, R13
   * - ``dv/unit/vc``
     - 160 packets per VC through the transmit and receive banks, single and
       double bit errors on both sides, one frame without credit followed by
       a resynchronization, a credited frame and a frame without credit that
       end with the link down and must leave no words and no credit
       violation, and a link restart. Every fill word from a transmit double
       error to its packet's end must be an EEP word. After the random
       traffic, VC 0 takes 69 words of one packet in two frames with its sink
       stalled, then the link restarts, a frame is rejected and the link
       restarts again. The latest FCT of VC 0 must carry 3 after each
       restart, because its RAM holds 64 words, and 4 once the sink has taken
       the cut packet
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
   * - ``bcast_accept``
     - Every step judged by the model with the certain outcome the step was
       placed for, and both sides rejecting at least one broadcast
   * - ``bcast_retry``
     - A damaged EBF, a damaged broadcast data word and a damaged end word in
       each direction, each followed by a resend, and a broadcast frame resent
   * - ``bcast_seq_wrap``
     - 16 frames outstanding in ``STATUS`` and 256 frames
   * - ``bcast_overflow``
     - At least one broadcast dropped at B, and eight kept
   * - ``bcast_resets``
     - A waiting broadcast taken in the first cycle after each block reset
   * - ``bcast_wait``
     - At least one VC frame ahead of a broadcast on one lane and on four
       lanes
   * - ``vc_share``
     - A full window of 100,000 data words for each set
   * - ``vc_priority``
     - A babbling VC in ``VC_STATUS`` and in ``IRQ_STATUS``, and 160 frames of
       the round-robin group
   * - ``sched_tick``
     - At least 200 VC frames checked against the schedule, and VC 1 frames
       after the tick in the first cycle after reset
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
   * - ``partner_restart_retry_owed``
     - A restart with the NACK processed and no RETRY sent before it
   * - ``partner_nack_retry_owed``
     - Two NACK words sent and a resent frame behind a RETRY
   * - ``partner_rx_full``
     - VC 0 without credit against its stalled sink for each length of the
       first frame
   * - ``partner_init_lost``
     - A dropped acknowledging INIT and a third partner restart
   * - ``partner_block_standby``
     - The block's transmitters of lanes 1 to 4 in standby
   * - ``partner_bcast``
     - Every first broadcast delivered, and each placed broadcast judged as
       placed (five rejections and four acceptances at the limits)
   * - ``partner_bcast_retry``
     - Three damaged partner broadcast frames, one refused and one hit block
       broadcast frame, at least three NACKs from the block and three
       episodes of the partner
   * - ``partner_bcast_babble``
     - Forty link broadcasts delivered and the babbling channel delivered
       within its rate limits
   * - ``partner_bcast_reset``
     - A local broadcast taken in the first cycle after the block reset, and
       both broadcasts offered at the partner's link-up delivered
   * - ``partner_bcast_flood``
     - Rejections on both ports, at least one broadcast dropped at the full
       receive queue, and cycles in which TREADY had to be high and had to be
       low
   * - ``partner_bcast_flood_reset``
     - A local broadcast taken in the first cycle after the block reset, and
       the partner's broadcast queued in its first cycle after its reset
       delivered
   * - ``partner_lane_fail``
     - Every lane broken each way, seen by its sender, left out of both maps
       and back in them
   * - ``partner_promotion``
     - Eight promotions with a framer word checked on the new lane
   * - ``partner_spare_fail_promotion``
     - Four spare breaks during a promotion, each ending in three lanes
   * - ``partner_wake``
     - Three wakes measured at the block's transmit port and one wake of the
       partner joined
   * - ``partner_join_guard``
     - One join withdrawn and one slow join kept
   * - ``partner_clock_offset``
     - At least one dropped or repeated SKIP word
   * - ``partner_skip_damage``
     - Eight damaged SKIP words and four late ALIGN words taken by the partner
   * - ``partner_lane_error_kinds``
     - Three damaged words of each of the nine kinds at the block's receive
       port on lane 4, ten returns of the lane to ALIGNING and ACTIVE again,
       and a leak between two batches
   * - ``dv/unit/bc``
     - Exactly three overflow drops with the sink stalled, and one
       double-bit drop in each queue
   * - ``dv/unit/framer``
     - INIT before link-up, the worked frames on the wire, an IDLE inside a
       frame, a frame end passed on after link loss, a pull while the link is down, a repeated end word, a waiting ACK moved and a NACK withdrawn,
       every corruption that must be detected is detected, a SIF falling due
       between a processed NACK and its RETRY, and a resent broadcast frame
       accepted
   * - ``dv/unit/lane``
     - A fast NACK at every offset, the bucket reaching its threshold with
       dense code errors and twice with each error kind, a signal cut after
       bad STANDBY words taken as a loss of signal, a receive standby request
       after STANDBY, ten wakes, one unhealthy event,
       two damaged SKIP words passed as errors and data checked in every run
   * - ``dv/unit/link_ctrl``
     - An INIT time-out, one with a side kept silent under random loss, an
       INIT with the resync bit after each violation, and an INIT sent after
       each of the four changed last good fields
   * - ``dv/unit/mac``
     - Grants to the top priority, two grants after two releases, 406 grants
       across the FCT wrap and 150 grants in random traffic
   * - ``dv/unit/ml``
     - An ALIGN row held back behind RETRY, at least four joins sent between
       RETRY and the next word with no wake past 60 cycles, the silent lane
       unlocked and unmapped, lost and flagged words delivered as errors, the
       spare promoted, at least six policy changes, and SKIP words both
       dropped and repeated by the PHY model
   * - ``dv/unit/retry_rx``
     - 10,000 accepted frames, 100 episodes, a wait in the hold-off, a resume
       and 400 upsets in random traffic
   * - ``dv/unit/retry_tx``
     - Two RETRYs for an error in the first resent frame, a full window in
       each of 20 rounds, 300 frames through the window, a corrected single
       ECC error, at least six uncorrectable reads in the packet cut cases,
       96 upsets and RETRY in the cycle after a NACK is accepted. Ticks after
       a grant must cancel at least one grant and leave at least one frame
       whose SDF had gone, random ticks must cancel grants and bring a stray
       fill word, and at least one bandwidth word and one resent broadcast
       frame must occur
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
     - A lane sends zero symbols while its transmitter sleeps or is in reset,
       after the first cycle of the reset
   * - ``a_tx_cut_marked``
     - In the first cycle of a reset a lane sends zero, or the comma BC with
       K set where a word was cut. The word phase is followed from the commas
       at the pins
   * - ``a_rx_hold``
     - A receive beat is held until it is taken
   * - ``a_apb_ready``, ``a_apb_quiet``, ``a_apb_ready_in_access``
     - ``PREADY`` is high outside reset only, ``PRDATA`` and ``PSLVERR`` are
       zero outside an access phase, and ``PSLVERR`` rises only in an access
       phase
   * - ``a_credit``, ``a_window``, ``a_stale_nack``, ``a_frame``
     - The word checker's credit, window, polarity and frame rules on each
       direction
   * - ``a_scoreboard``, ``a_bcast_scoreboard``
     - No mismatch in the packet scoreboard or in the broadcast scoreboard
   * - ``a_bc_rx_hold``
     - A received broadcast is held until it is taken
   * - ``a_bc_open_after_reset``
     - The broadcast ``TREADY`` is high and the broadcast receive ``TVALID``
       low in the first cycle after reset
   * - Bind file, retry receiver
     - ``a_holdoff``, ``a_accept_next``, ``a_last_good``,
       ``a_no_old_accept``, ``a_episode_flips``, ``a_nack_old_polarity``,
       ``a_repeat_stops``, ``a_ack_normal``
   * - Bind file, MAC
     - ``a_free_range``, ``a_free_balance``, ``a_no_grant_on_tick``,
       ``a_no_grant_at_zero``, ``a_outstanding``, ``a_credit_model``,
       ``a_grant_credit``, ``a_grant_paced``, ``a_one_winner``
   * - Bind file, VC receive buffer
     - ``a_buffer_bound``, ``a_promise_bound``, ``a_credit_invariant``,
       ``a_frame_in_promise``, ``a_fct_step``
   * - Bind file, retry transmitter
     - ``a_outstanding_max``, ``a_owned_slots``, ``a_no_overwrite``,
       ``a_flip_cause``, ``a_retry_owed``, ``a_item_after_retry``,
       ``a_cancel_returns_seq``, ``a_cancel_no_fill``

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
     - Free-slot count and balance with cancels, no grant at zero or on a
       tick, at most 16 outstanding, credit model, pacing, one winner, a
       broadcast grant only while a broadcast waits
   * - ``gsl_vc_rx``
     - Unbounded proof
     - Buffer bound, promises, the credit invariant, FCT steps
   * - ``gsl_retry_tx``
     - Unbounded proof at 4 slots, 2-word slots, 4-bit sequence numbers
     - Frames sent and resent in sequence order with their granted word
       count, each sent first once, released once and only after its end
       word, a NACK processed exactly when it has polarity P and lies from A
       to E, no resend without one, owned slots and no overwrite, polarity
       flips only on a NACK, RETRY only when owed, and the tick cancel rules
   * - ``gsl_bc_filter``
     - Unbounded proof at 4 channels and a 4-bit stamp
     - Table forwarding loses no update, so every lookup decides on the
       entry that the previous lookup of its channel left, also for two
       requests in adjacent cycles

The main properties of the first three blocks run in every top-level test
through the bind file, and in ``make -C formal sim``. The filter's property
runs in every top-level test through the bind file. Those of the retry
transmitter are concurrent assertions in ``gsl_retry_tx`` itself and run in
its unit test and every top-level test. The formal proofs document lists
those that are in the proof harnesses only.

Mutants
-------

The mutants are one-line faults put deliberately into the RTL. Each is
applied to a copy of the RTL and run against its unit test, which must fail.
The table is ``dv/mutants/mutants.tsv`` (old text, new text and the test that
catches it), and waivers with their reasons go in ``dv/mutants/waivers.tsv``.
``dv/mutants/draw.sh`` draws the lines and the faults, and
``dv/mutants/run.sh`` runs them. The product RTL is never changed to lose a
mutant. Rows M122 to M127 are written by hand, not drawn. They put faults on
the line that adds a lane's error words to its leaky bucket. M122 counts a
misplaced comma or a lane-word CRC error only when both are on the word, M123
to M126 each drop one error kind, and M127 counts a word with both a code
error and a misplaced comma as no error. Dropping a term and the exclusive
OR are outside ``draw.sh``'s operator list.

.. list-table::
   :header-rows: 1
   :widths: 14 38 8 12 8 20

   * - Unit test
     - Mutants
     - Rows
     - Control, data
     - Killed
     - Not killed
   * - ``lane``
     - M01 to M03, M50, M51, M88, M89, M98, M99, M105 to M108, M122 to
       M127
     - 19
     - 8, 11
     - 19
     - none
   * - ``ml``
     - M04 to M06, M46 to M49, M72, M73, M82, M83, M93, M94, M102 to M104,
       M121
     - 17
     - 10, 7
     - 15
     - M47 and M82 proved equivalent
   * - ``vc``
     - M07 to M12, M58 to M60, M74 to M77, M86, M87, M97
     - 16
     - 9, 7
     - 15
     - M74 proved equivalent
   * - ``ram``
     - M13
     - 1
     - 1, 0
     - 1
     - none
   * - ``framer``
     - M14 to M17, M41, M42, M90
     - 7
     - 4, 3
     - 7
     - none
   * - ``link_ctrl``
     - M61 to M63, M92, M109, M110
     - 6
     - 4, 2
     - 5
     - M63 proved equivalent
   * - ``regs``
     - M20 to M23, M43 to M45, M80, M81
     - 9
     - 5, 4
     - 8
     - M22 proved equivalent
   * - ``retry_tx``
     - M24 to M27, M37 to M40, M78, M79, M100, M101, M111
     - 13
     - 6, 7
     - 12
     - M26 proved equivalent
   * - ``retry_rx``
     - M28, M95, M96
     - 3
     - 2, 1
     - 3
     - none
   * - ``mac``
     - M29, M30, M52 to M57, M91
     - 9
     - 4, 5
     - 8
     - M29 proved equivalent
   * - ``bc``
     - M31 to M33, M65 to M71, M84, M85, M112 to M114
     - 15
     - 8, 7
     - 15
     - none
   * - ``tx_count``
     - M115 to M120
     - 6
     - 3, 3
     - 6
     - none
   * - Total
     -
     - 121
     - 64, 57
     - 114
     - 7 proved equivalent, none waived

Each run is judged by its test's own verdict. It survives when a line of its
log begins with PASS and no line begins with FAIL, ``%Error`` or ``%Fatal``,
and it is killed when such a line appears, the cycle watchdog's included. A
build error, a run without a verdict or a wall-clock time-out is neither, and
``make mutants`` fails on it. Before the mutants, every test that the table
names is run on the unmutated RTL with the same build options and seed, and
``make mutants`` stops unless each survives there. The script deletes each
build once its test has run and keeps the logs, because the builds of the
whole table would take about 20 GB of disk. It prints the end of the build
log of a mutant that does not build. At the end it prints the count of rows
for each verdict (killed, equivalent, survivors waived and not waived, and
each kind of failed run), and it fails when the count of verdicts differs
from the count of rows it ran. The last run of the whole table, by
``make mutants`` within ``.ci/run`` on a clean clone of ``977e1ce`` with
every baseline surviving, printed ``mutants: 121 rows, 114 killed, 7
equivalent``.

Proofs of equivalence
~~~~~~~~~~~~~~~~~~~~~

A survivor counts as equivalent only when a tool proves it. Where
``dv/mutants/proof/proofs.tsv`` has a row for it, ``run.sh`` runs
``dv/mutants/proof/prove.sh`` on the mutant's RTL copy and takes the row as
equivalent when every task of that row ends in ``DONE (PASS``. Otherwise it
runs ``dv/mutants/eqy/<id>.eqy`` and takes the row on ``DONE (PASS``.
``make mutants`` fails on any other survivor that ``waivers.tsv`` does not
list. No row is waived today.

The miter proofs (M63, M74 and M82) start both designs in reset and prove
with SymbiYosys, without a depth bound, that every output of the unit is
equal in every cycle after that. ``prove.sh`` first refuses a copy that
changes any RTL file but the modules its row of ``proofs.tsv`` names, and
renames those modules in the mutant's copy so that both copies elaborate
side by side. Each proof keeps its harness (for example
``gsl_m63_proof.sv``) and its SymbiYosys script (``<id>.sby``) in the same
folder. The harness
drives both copies from the same free inputs, and the only assumption is
reset in the first cycle. Asserted invariants tie the two copies' registers
together so that k-induction closes, and they are proved along with the
outputs. None of them is assumed.

* M63 sets the link control's ``seen_r`` in reset. After reset the state is
  DOWN, and both ways out of DOWN clear ``seen_r`` before any term that reads
  it is enabled. The proof runs in about 2 s.
* M74 sets the VC transmit bank's drop serial valid bit in reset or
  restart. The harness replaces each VC buffer by one free model shared by
  both copies, and asserts that both copies drive every buffer input alike.
  It also assumes that both copies power up with equal registers. The proof
  runs in about 10 s with its cover task, which reaches a cancel of the
  first grant after a restart.
* M82 loads the ALIGN word of a lane outside the data lanes in phases 1 to 3
  of a row in place of phase 0. The harness holds both multi-lane
  transmitters, each with its own five lane transmitters. It compares the
  lane words only at the row strobe, because the lane and ``gsl_tx_count``
  read them only there, and compares every other output of the multi-lane
  transmitter and the lane transmitters in every cycle. Each copy starts
  from its own power-up state, so the PHY symbol outputs, which hold a
  power-up value through the first reset cycle, are compared from the third
  cycle. The proof takes about 90 s of one core.

Each miter proof was shown to fail on faults that do show at the ports. The
M63 proof fails on a copy whose ``link_up_r`` is set in reset and on one
whose ``toggle_r`` is. The M74 proof fails on the drop flags set in reset,
on the fill's valid bit cleared and on the fill's serial forced to zero.
The M82 proof fails on the phase compare of the lane word's valid bit
inverted. These checks were run by hand and are not part of CI.

eqy proves M22 (a loop bound one past the last lane statistic, which no
address selects), M26 (a loop bound one past the last VC in the retry
transmitter's hold update, whose extra pass reads and writes nothing), M29 (a
length compare in the MAC that gives the same length when the words equal the
limit) and M47 (the count of lanes a raise lacks, which is zero in both forms
when the lanes held equal the count). The sat strategy passes a partition
only on a proved induction step. The M26 script reads the retry RAM macros as
black boxes, so eqy checks that both designs drive them alike and takes their
outputs as equal.

Note that eqy, as these scripts run it, passes a fault in a reset value that
shows at the ports. The M63 script, which eqy passed, also passed a copy of
the link control whose ``link_up_r`` is set in reset, although
``o_link_up`` then rises in the first cycle after reset. So no eqy script is
used for a fault in a reset value. Each remaining script was run on a
non-equivalent fault on or beside its row's line: eqy failed on the M26, M29
and M47 faults (a loop bound one short, the compare turned round, and a count
of 1 where 0 is due). On the M22 fault (a loop bound one short) eqy had
neither proved nor failed after 15 minutes. These runs were made by hand and
are not part of CI.

History of the table
~~~~~~~~~~~~~~~~~~~~

A row whose line moves is pointed at its new line with the same fault. Some
rows lost their lines when the RTL was rewritten, and in five rows the fault
itself was rewritten. The faults of the lost and rewritten rows were put back
as new rows on the lines that now do their jobs, where such a line exists:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Row
     - What happened to it
     - Its original fault now
   * - M18
     - Left the table when the INIT handshake was rewritten.
     - M109, the toggle compare of a stale INIT word.
   * - M19
     - Left the table with it.
     - M110, the term that takes the partner's ACK of this side's request.
   * - M27
     - Its line, the default of the START load in the old resend block, went
       when the NACK path was restructured, and M27 was rewritten onto the
       new load term.
     - M111, the new load term, high in every cycle without a resend as the
       old default made it.
   * - M34
     - Left the table when the broadcast filter took its table into RAM.
     - M112, the compare of the request's port with the entry's last port.
   * - M35
     - Left the table with it.
     - M113, the drop count of the broadcast unit.
   * - M36
     - Left the table with it.
     - Not restored. The filter now takes one request per lookup, and no
       loop over ports is left for its loop bound fault.
   * - M47
     - Rewritten when the simultaneous wake replaced the one-wake rule, onto
       the count of lanes a raise lacks.
     - M121, the pick of the lanes a raise wakes, which wakes one lane too
       many as the original did.
   * - M64
     - Left the table when the broadcast wait queues moved into the VC
       buffers' small FIFO.
     - M114, the valid output of that FIFO.
   * - M91
     - Its line, the link-up gate on the deframer's CRC error output, was
       removed, and M91 was rewritten onto the MAC's link-up gate on the FCT,
       a new line.
     - Not restored. The gate is gone, and the specification now counts an
       error of a word classified in the last cycle of UP.
   * - M93, M94
     - Their lines, the one-wake rule and its join gap, were removed by the
       simultaneous wake. M93 was rewritten onto the wake time-out's compare
       and M94 onto the term that lets a lane join one row early, both new
       lines.
     - Not restored. The rule is gone.

So M27, M47, M91, M93 and M94 now name faults other than those first drawn
under their ids. M109 to M114 and M121 were written by hand from the old
rows and run, and each was killed. M115 to M120 were drawn by ``draw.sh``
from ``gsl_tx_count``, the unit that holds the sent-frame counting, and
``tb_tx_count`` kills them. Waivers were removed over time as their rows
were killed (M79, M87) or proved (M22, M26, and now M63, M74 and M82). The
table held four waived rows at two earlier points of its history, above the
two that the requirement allows.

The changed lines of the deframer and of the MAC schedule held no candidate
for ``draw.sh``, so those draws added no row. Note that the fault of M97
falls on the frame-active term of its line and not on the link-up term. The
VC unit test ends two frames with the link down, and it failed on a copy of
the RTL without that term, which was run by hand and is not a table row.

Coverage
--------

Every unit, back-to-back and partner build is compiled with
``--coverage-line`` and ``--coverage-user``, so each test run writes its own
coverage data next to its log: ``build/<unit>/coverage.dat``,
``build/top/<test>@<seed>.dat`` and ``build/partner/<test>@<seed>.dat``. The
builds also take ``dv/cover/gsl_cover_exit.cpp`` in place of Verilator's own
fatal handler, so a run that ends in ``$fatal`` or a failed assertion still
writes its data. A test that writes no data fails, a known failure included.

``make coverage`` runs every test, merges their data with
``verilator_coverage --write``, writes the merged lines as lcov with
``verilator_coverage --write-info`` and checks the result with
``dv/cover/gsl_cover_check.py``. The report, one row per unit of the README
and one for the block, is written to ``build/coverage/report.txt``. Only the
files of ``rtl/gsl.f`` are counted, not the macro models, the testbenches or
the bind files.

Lines and branches are counted as follows.

* A line is one DA record of the lcov output. Verilator gives a line a record
  when a statement block, an arm of an ``if`` or ``case`` or a ternary
  starts on it or spans it. A line is covered when its count is at least one.
* A branch is one coverage point of kind ``if``, ``else``, ``elsif``,
  ``case`` (every case item, the default included), ``cond_then`` or
  ``cond_else`` in the merged data, summed over every instance and every
  test. A branch is covered when it was taken at least once. The BRDA
  records of the lcov output are not used, because they leave out case items
  and count a branch only from ten hits.
* Verilator puts no point on a continuous assignment without a condition, or
  in a package.

The target fails when the block's line or branch coverage is below 90%, when
a file of ``rtl/gsl.f`` has no section in the data and no exclusion row, when
a line of the data, the lcov file or an exclusion cannot be parsed, when the
text of an exclusion is not found exactly once, or when a cover point of
``dv/cover/cover_points.tsv`` is missing from the data, is not hit, or is not
hit by the test named for it.

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/cover/exclusions.tsv`` with the file, the
line, the kinds of point it removes, the text of the line and the reason. A
row is found again by its text when its line moves.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Excluded
     - Reason
   * - ``rtl/gsl_pkg.sv`` and ``rtl/gsl_regs_pkg.sv``, whole files
     - Packages of types, constants and functions. Verilator 5.052 puts no
       coverage point in a package.
   * - ``rtl/gsl_tmr_reg.sv``, whole file
     - Three register copies and a continuous vote, which carries no point.
   * - The constant functions of ``gsl_crc8``, ``gsl_crc16``,
       ``gsl_secded_enc``, ``gsl_secded_dec`` and ``gsl_regs``
       (``cfg_reset_value``), eight rows
     - Each is evaluated at elaboration to build a constant table and never
       runs in simulation.
   * - The case items of ``times_lanes`` in ``gsl_ml_policy``
     - Each item is a ``return``, and Verilator 5.052 never counts a case
       item that returns from a function. The function runs whenever the
       policy passes ``PS_CAPACITY``, which is counted.

Cover points
~~~~~~~~~~~~

The cover points of the verification plan are SVA cover properties in bind
modules under ``dv/cover``, which every test build binds into the RTL, so
they see internal signals. Verilator counts them with ``--coverage-user``. A
point is counted over every instance of its module, so a lane state is hit
when any lane reaches it. ``dv/cover/cover_points.tsv`` names the test that
must hit each point, and the target checks that test's own data file.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Where and what
     - Test
   * - ``c_rx_normal``
     - ``gsl_retry_rx``, receiver in NORMAL
     - ``dv/unit/retry_rx``
   * - ``c_rx_wait``
     - ``gsl_retry_rx``, receiver in the error state before the switch
     - ``dv/unit/retry_rx``
   * - ``c_rx_switched``
     - ``gsl_retry_rx``, receiver in the error state after the switch
     - ``dv/unit/retry_rx``
   * - ``c_rx_q_one``
     - ``gsl_retry_rx``, receiver in NORMAL with Q at one
     - ``dv/unit/retry_rx``
   * - ``c_rx_normal_to_wait``
     - ``gsl_retry_rx``, an error flips Q and starts an episode
     - ``dv/unit/retry_rx``
   * - ``c_rx_wait_to_switched``
     - ``gsl_retry_rx``, a word of polarity Q before recovery
     - ``dv/unit/retry_rx``
   * - ``c_rx_wait_to_normal``
     - ``gsl_retry_rx``, recovery on the first word after the switch
     - ``dv/unit/retry_rx``
   * - ``c_rx_wait_new_episode``
     - ``gsl_retry_rx``, an error in the error state starts a new episode
     - ``dv/unit/retry_rx``
   * - ``c_rx_switched_to_normal``
     - ``gsl_retry_rx``, recovery after the switch
     - ``dv/unit/retry_rx``
   * - ``c_rx_switched_to_wait``
     - ``gsl_retry_rx``, an error after the switch starts a new episode
     - ``dv/unit/retry_rx``
   * - ``c_rx_resume_in_episode``
     - ``gsl_retry_rx``, a resume in an episode
     - ``dv/unit/retry_rx``
   * - ``c_rx_restart_in_episode``
     - ``gsl_retry_rx``, a restart in an episode
     - ``dv/unit/retry_rx``
   * - ``c_rx_nack_repeated``
     - ``gsl_retry_rx``, a NACK repeated in the same episode (C1)
     - ``lost_nack``
   * - ``c_rx_lost_nack_recovered``
     - ``gsl_retry_rx``, recovery after a repeated NACK (C1)
     - ``lost_nack``
   * - ``c_tx_retry_resend``
     - ``gsl_retry_tx``, a NACK taken with frames to resend
     - ``dv/unit/retry_tx``
   * - ``c_tx_retry_only``
     - ``gsl_retry_tx``, a NACK taken with nothing to resend
     - ``dv/unit/retry_tx``
   * - ``c_tx_retry_sent``
     - ``gsl_retry_tx``, RETRY sent ahead of a resend
     - ``dv/unit/retry_tx``
   * - ``c_tx_retry_only_sent``
     - ``gsl_retry_tx``, RETRY sent with nothing to resend
     - ``dv/unit/retry_tx``
   * - ``c_tx_nack_while_retry_owed``
     - ``gsl_retry_tx``, a NACK taken while a RETRY is still owed
     - ``partner_nack_retry_owed``
   * - ``c_tx_resume_drops_retry``
     - ``gsl_retry_tx``, a resume while a RETRY is owed
     - ``dv/unit/retry_tx``
   * - ``c_tx_restart_drops_retry``
     - ``gsl_retry_tx``, a restart while a RETRY is owed
     - ``partner_restart_retry_owed``
   * - ``c_tx_polarity_to_one``
     - ``gsl_retry_tx``, polarity flipped from zero
     - ``dv/unit/retry_tx``
   * - ``c_tx_polarity_to_zero``
     - ``gsl_retry_tx``, polarity flipped from one
     - ``dv/unit/retry_tx``
   * - ``c_tx_nack_resend_0``
     - ``gsl_retry_tx``, a second NACK source in the cycle a NACK is taken
     - ``dv/unit/retry_tx``
   * - ``c_tx_nack_resend_1``
     - ``gsl_retry_tx``, a NACK in the first cycle after one is taken, before the resent START goes
     - ``dv/unit/retry_tx``
   * - ``c_tx_nack_resend_2``
     - ``gsl_retry_tx``, the same in the second cycle
     - ``dv/unit/retry_tx``
   * - ``c_tx_nack_resend_3``
     - ``gsl_retry_tx``, the same in the third cycle
     - ``dv/unit/retry_tx``
   * - ``c_tx_nack_resend_4``
     - ``gsl_retry_tx``, the same in the fourth cycle
     - ``dv/unit/retry_tx``
   * - ``c_tx_wrap_full``
     - ``gsl_retry_tx``, 16 frames outstanding across the sequence wrap (C4)
     - ``seq_wrap``
   * - ``c_tx_tick_cancels``
     - ``gsl_retry_tx``, a tick cancels a granted frame
     - ``sched_tick``
   * - ``c_tx_tick_at_sdf``
     - ``gsl_retry_tx``, a tick in the cycle the frame's START is taken
     - ``dv/unit/retry_tx``
   * - ``c_tx_tick_waiting_kept``
     - ``gsl_retry_tx``, a tick that keeps a waiting frame of a VC the next slot allows
     - ``dv/unit/retry_tx``
   * - ``c_send_cancel_at_gen``
     - ``gsl_retry_tx_send``, a cancel before the generator has issued the frame
     - ``dv/unit/retry_tx``
   * - ``c_send_cancel_past_gen``
     - ``gsl_retry_tx_send``, a cancel after the generator has issued part of the frame
     - ``dv/unit/retry_tx``
   * - ``c_send_cancel_at_read``
     - ``gsl_retry_tx_send``, a cancel with the frame in the read stage
     - ``dv/unit/retry_tx``
   * - ``c_send_cancel_at_decode``
     - ``gsl_retry_tx_send``, a cancel with the frame in the decode stage
     - ``dv/unit/retry_tx``
   * - ``c_send_cancel_in_fifo``
     - ``gsl_retry_tx_send``, a cancel with the frame in the item FIFO
     - ``dv/unit/retry_tx``
   * - ``c_send_cancel_at_head``
     - ``gsl_retry_tx_send``, a cancel with the frame's START at the FIFO head
     - ``dv/unit/retry_tx``
   * - ``c_send_fifo_full``
     - ``gsl_retry_tx_send``, item FIFO full
     - ``dv/unit/retry_tx``
   * - ``c_lane_disabled``
     - ``gsl_lane``, lane in DISABLED
     - ``dv/unit/lane``
   * - ``c_lane_waking``
     - ``gsl_lane``, lane in WAKING
     - ``dv/unit/lane``
   * - ``c_lane_aligning``
     - ``gsl_lane``, lane in ALIGNING
     - ``dv/unit/lane``
   * - ``c_lane_started``
     - ``gsl_lane``, lane in STARTED
     - ``dv/unit/lane``
   * - ``c_lane_active``
     - ``gsl_lane``, lane in ACTIVE
     - ``dv/unit/lane``
   * - ``c_lane_lost``
     - ``gsl_lane``, lane from ACTIVE back to ALIGNING
     - ``lane_fail_oneway``
   * - ``c_ml_spare_promoted``
     - ``gsl_ml_tx``, the ALIGN row that maps the spare in place of a data lane
     - ``spare_promotion``
   * - ``c_ml_spare_lost_in_promotion``
     - ``gsl_ml_tx``, the spare lost in one direction while promoted (C3)
     - ``partner_spare_fail_promotion``
   * - ``c_ml_degraded_three``
     - ``gsl_ml_tx``, the ALIGN row that maps three lanes
     - ``degraded_three``
   * - ``c_deframer_end_crc_error``
     - ``gsl_deframer``, an end word with a CRC-16 error (C2)
     - ``bad_edf``
   * - ``c_deframer_end_code_error``
     - ``gsl_deframer``, an end word with a code error (C2)
     - ``bad_edf``
   * - ``c_mac_tick_in_arbiter``
     - ``gsl_mac``, a tick with requests in the arbiter
     - ``dv/unit/mac``
   * - ``c_mac_tick_at_decision``
     - ``gsl_mac``, a tick in the cycle a grant would be decided
     - ``dv/unit/mac``
   * - ``c_mac_tick_at_grant``
     - ``gsl_mac``, a tick that withdraws a grant at the port
     - ``dv/unit/mac``
   * - ``c_mac_no_free_slot``
     - ``gsl_mac``, a winner held with no free retry slot (retry buffer full)
     - ``seq_wrap``
   * - ``c_mac_bcast_first``
     - ``gsl_mac``, a broadcast granted ahead of a waiting VC
     - ``dv/unit/mac``
   * - ``c_vc_tx_full``
     - ``gsl_vc_tx``, VC transmit buffer full
     - ``dv/unit/vc``
   * - ``c_vc_rx_full``
     - ``gsl_vc_rx``, 256 words counted against the credits, in the RAM and
       the stream stage, none of them taken by the sink
     - ``partner_rx_full``
   * - ``c_bc_local_accept``
     - ``gsl_bc``, filter accepts on the local port
     - ``dv/unit/bc``
   * - ``c_bc_local_reject``
     - ``gsl_bc``, filter rejects on the local port
     - ``dv/unit/bc``
   * - ``c_bc_link_accept``
     - ``gsl_bc``, filter accepts on the link port
     - ``dv/unit/bc``
   * - ``c_bc_link_reject``
     - ``gsl_bc``, filter rejects on the link port
     - ``dv/unit/bc``
   * - ``c_bc_tx_queue_full``
     - ``gsl_bc``, broadcast transmit queue full
     - ``bcast_babble_slot``
   * - ``c_bc_rx_queue_full``
     - ``gsl_bc``, broadcast receive queue full
     - ``bcast_overflow``
   * - ``c_bc_rx_overflow``
     - ``gsl_bc``, a broadcast dropped at the full receive queue
     - ``bcast_overflow``
   * - ``c_top_block_reset_in_traffic``
     - ``gsl_top``, block reset within 256 cycles of a VC beat
     - ``resets``
   * - ``c_top_soft_reset_in_traffic``
     - ``gsl_top``, link soft reset within 256 cycles of a VC beat
     - ``resets``
   * - ``c_top_partner_reset_in_traffic``
     - ``gsl_top``, a restart caused by the partner within 256 cycles of a VC beat
     - ``resets``
   * - ``c_top_apb_after_reset``
     - ``gsl_top``, an APB access in the first cycle after block reset
     - ``resets``
   * - ``c_top_vc_beat_after_reset``
     - ``gsl_top``, a VC beat in the first cycle after block reset
     - ``resets``
   * - ``c_top_bcast_beat_after_reset``
     - ``gsl_top``, a broadcast taken in the first cycle after block reset
     - ``bcast_resets``
   * - ``c_top_babble_at_slot_change``
     - ``gsl_top``, a local broadcast rejected within 32 cycles of a tick (C5)
     - ``bcast_babble_slot``

Every point is hit by its test. A point that no test hits gets the reason in
place of a test in ``dv/cover/cover_points.tsv``, and the check reports it as
a known gap and fails once it is hit. Three points need a test of their own.

* ``c_tx_nack_while_retry_owed``. The receiver sends the polarity that the
  sender holds after a NACK only once it has seen the RETRY or a resent frame,
  so a partner that follows the specification never has a second NACK taken
  while the RETRY is owed. ``partner_nack_retry_owed`` breaks the NACK
  hold-off on purpose to place one.
* ``c_tx_restart_drops_retry``. The window from a processed NACK to its RETRY
  is a few cycles long. ``partner_restart_retry_owed`` moves the block's link
  soft reset through it one cycle at a time.
* ``c_vc_rx_full``. A word counts against the credits until the sink takes
  it, and each frame takes one 64-word credit, so the buffer counts 256 words
  only when four whole frames arrive against a stalled sink.
  ``partner_rx_full`` ends with a whole first frame for this.

Measured coverage
~~~~~~~~~~~~~~~~~

The figures below were printed by the check of ``make coverage`` within
``.ci/run`` on a clean clone of ``977e1ce``, over the runs of every unit,
back-to-back and partner test, with 112 lines excluded.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines covered
     - Branches covered
   * - ``lane``
     - 98.6% (288 of 292)
     - 97.4% (149 of 153)
   * - ``ml``
     - 99.8% (477 of 478)
     - 99.6% (228 of 229)
   * - framer/deframer
     - 98.7% (308 of 312)
     - 99.1% (116 of 117)
   * - ``retry_tx``
     - 99.8% (478 of 479)
     - 99.5% (182 of 183)
   * - ``retry_rx``
     - 100.0% (109 of 109)
     - 94.9% (56 of 59)
   * - ``link_ctrl``
     - 99.0% (190 of 192)
     - 98.4% (60 of 61)
   * - ``mac``
     - 100.0% (244 of 244)
     - 97.4% (114 of 117)
   * - ``vc``
     - 100.0% (475 of 475)
     - 99.2% (247 of 249)
   * - ``bc``
     - 100.0% (228 of 228)
     - 100.0% (86 of 86)
   * - regs/stats
     - 100.0% (386 of 386)
     - 100.0% (124 of 124)
   * - ``tx_count``
     - 100.0% (104 of 104)
     - 100.0% (49 of 49)
   * - ``common``
     - 100.0% (81 of 81)
     - 100.0% (12 of 12)
   * - Block
     - 99.6% (3,368 of 3,380)
     - 98.9% (1,423 of 1,439)

No test takes the following branches of the RTL.

* A data word past the 64th of a frame in ``gsl_deframer``.
* A lane leaving STARTED for ALIGNING on a loss or a crossed lane, the error
  bucket at its limit, and the defaults of the lane and alignment state
  machines, which only an upset of the state register reaches.
* The INIT time-out forced by the partner's toggle in ``gsl_link_ctrl``.
* The release of a charged credit in ``gsl_mac`` and a slot count of zero in
  ``gsl_mac_sched``.
* The default of the policy state machine in ``gsl_ml_policy``.
* A NACK repeat interval or ACK timer of zero and a saturated count of
  unacknowledged frames in ``gsl_retry_rx``.
* The early load of a resent frame of one word in ``gsl_retry_tx_send``, and
  its branch for a loaded START without word 0, which ``gsl_retry_tx`` never
  drives, because it sets both together.
* One ``else`` arm each in ``gsl_vc_rx`` and ``gsl_vc_tx``.

Synthesis, layout and gate level
--------------------------------

These runs are outside CI. They need the OpenROAD flow scripts, which you
name with ``FLOW_HOME``, and they take the ASAP7 register-file macro models
from ``rtl/macros/``.

``make synth`` synthesizes the whole block, keeps every unit and the
broadcast filter as a module of its own, prints the cells of each unit, times
the netlist before placement at the slow and fast corners, and writes a port
budget for every unit and for the modules one level below it.

The block is far larger than one layout run can take, so ``make pnr
UNIT=<module>`` lays out one unit alone (for example ``make pnr
UNIT=gsl_retry_rx``), from the same flow configuration and constraints. A
unit's clock is ``i_clk`` at 1,739 ps. Each port between units takes its
maximum delay from the synthesized block. The port time is the latest arrival
at the port's driver plus half of the worst slack of its loads, so the units
on the two sides keep equal shares and a path that crosses both fits one
cycle. A port that reaches a pin of the block keeps the block's 500 ps
budget. A port with no timed path gets 35% of the cycle for the logic before
it and 60% for the logic after it. The minimum delays assume that an input
changes no earlier than 20 ps after the edge, and every output must hold that
long. All port times follow the clock at one flop of the unit, because after
clock tree synthesis a neighbouring unit sees the same insertion delay. The
run fails on a missing report, an unrouted net, a router DRC violation, or a
negative setup or hold slack at either corner.

``make gate`` simulates the netlist that ``make synth`` leaves in the build
folder's ``synth/results``. The Yosys script ``dv/gate/gate_netlist.tcl``
writes it in two forms.

The first form keeps the library cells, and Icarus runs it with the cell
models of the flow's ASAP7 platform. It starts from unknown state, holds
reset for 16 cycles, and checks every control output (valid, ready,
interrupt, PHY standby and symbol, APB response) against the reset table of
the specification in the last reset cycle and the first cycle after it, and
for known values over the next 64 cycles.

The second form is flat. Every cell is replaced by the logic function of its
liberty entry and every library flop by a plain flop, because a Verilator
build of the back-to-back bench on the library's cell models (about 200,000
instances per block) had not left its front end after 72 minutes.
The register-file macros stay black boxes and bind to the project's own
models in ``rtl/macros/``. Verilator builds the link partner bench on this
netlist with ``GSL_GATE_LEVEL`` defined and ``dv/gate/gsl_top_gate.sv`` in
place of ``gsl_top``, and runs the partner tests below on their suite seeds
(``GATE_TESTS`` picks others). A test passes only if the scoreboard, the
partner's protocol checks and the bench's own assertions find no fault. Note
that the assertions inside the RTL are not part of a netlist, and that the
flat netlist runs in two-state logic from random initial values, so only the
Icarus run looks for unknown values. ``GSL_GATE_LEVEL`` makes the one
partner test that reads the RTL hierarchy (``partner_init_timeout_ack``) fail
at once.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - What it carries
   * - ``partner_four_lanes`` (2)
     - Link start, 30 packets each way on every VC, four lanes with up to
       32 cycles of skew
   * - ``partner_one_lane`` (1)
     - 12 packets each way on every VC over one lane, the other lanes asleep
   * - ``partner_lost_nack`` (6)
     - A lost NACK and the repeated NACK that recovers it
   * - ``partner_reset`` (10)
     - A link soft reset of the partner in mid-traffic
   * - ``partner_bcast`` (21)
     - Broadcasts both ways through the acceptance filter

Each unit except ``gsl_tx_count`` and the VC banks is laid out alone with
``make pnr UNIT=<module>``, with the port budgets of a ``make synth`` run. The
VC banks are laid out at reduced size, one VC buffer at a time, and their own
logic outside the VC buffers is in no layout. The lane is laid out as lane 0. The README's layout section
gives the figures of every unit, with the commit of its RTL and budgets.

The first runs of the retry receiver and the framer missed setup at the slow
corner (−60 ps and −45 ps). Their worst paths had no flop inside the unit and
passed through it between two neighbours (``i_frame_violation`` to
``o_frame_accept`` in the retry receiver, ``i_nack_req`` to
``o_frame_ready`` in the framer). The second runs take the output budgets
that give back the clock uncertainty, which the capturing unit already
charges. The same kind of path, from the lane words through the multi-lane
receiver to ``o_lane_rx_wake``, is why that unit misses. A budget only splits
a path's slack between its two end units, so a unit in the middle of the path
keeps its delay before placement and no margin.

The last ``make gate`` ran on the netlist that ``make synth`` wrote from
commit ``f96d974``, whose RTL is the RTL as committed, on a machine that was
also running a layout, mutant proofs and partner test builds.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
     - Peak memory
   * - Both netlist forms from Yosys
     - Written, no library cell left in the flat form
     - 156 s
     - 4.8 GB
   * - Reset from unknown state (Icarus)
     - PASS, every control output known in the last reset cycle, the first
       cycle after it and 64 idle cycles
     - 31 s
     -
   * - Verilator build of the partner bench on the flat netlist
     - Built
     - 49 min 44 s
     - 4.2 GB
   * - ``partner_four_lanes`` (2)
     - PASS
     - 6.5 s
     -
   * - ``partner_one_lane`` (1)
     - PASS
     - 7.1 s
     -
   * - ``partner_lost_nack`` (6)
     - PASS
     - 9.9 s
     -
   * - ``partner_reset`` (10)
     - PASS
     - 12.8 s
     -
   * - ``partner_bcast`` (21)
     - PASS
     - 6.5 s
     -

The log of ``partner_four_lanes`` on the netlist matched that of the RTL
line for line, apart from the run times.

An earlier netlist failed the reset check. ``o_vc_tx_tready`` of VC 1
became unknown from the third cycle after reset, because the unreset entries
of the VC's release FIFO reached the next release pointer along two paths that
met in one gate, one of them inverted. The gate gives zero for either value of
the entry, but the simulation keeps the unknown. The entries of that FIFO and
of the bank's grant FIFO are now reset.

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
     - 94.23% with 1 KB packets and 93.13% with 256-byte packets in each
       direction, 0.249 ACK words per frame with either
     - At least 92% (T1)
   * - ``make build/top/nack_latency@4.pass``
     - Worst NACK to resent SDF 17 cycles on one lane, 13 on two, 11 on
       three and four, the same at 0 and 32 cycles of skew
     - At most 24 cycles (T3)
   * - ``make build/top/first_resent_error@9.pass``
     - 8 cycles for the first NACK and 8 cycles for the NACK of the first
       resent frame
     - At most 24 cycles (T3)
   * - ``make build/partner/partner_wake@35.pass``
     - Controller's part of the wakes of lanes 1, 2 and 3, 32 cycles of skew
       with the intent lane late, 63 cycles each
     - At most 64 cycles (T4)
   * - ``make build/partner/partner_wake_raise@56.pass``
     - 18 wakes in raises of ``LANE_COUNT`` by up to four lanes, every
       request of a raise in one cycle, controller's part 57 to 63 cycles,
       at most 63 cycles added to a lane's own PHY wake time
     - At most 64 cycles (T4)
   * - ``make build/partner/partner_wake_raise_stuck@57.pass``
     - 19 wakes beside a transmit PHY that never wakes, the same figures, the
       map reached with the spare in place of the held lane, and no gap of
       1,400 rows without SKIP
     - At most 64 cycles (T4)
   * - ``make build/partner/partner_nack_joins@58.pass`` and
       ``partner_nack_joins_skewed@59``
     - 264 NACKs each, 66 in every row phase, worst NACK to resent SDF 19 and
       21 cycles, with up to four lanes joining in at most two join rows
       before one resent SDF
     - At most 24 cycles (T3)
   * - ``make build/partner/partner_nack_align_join@63.pass`` and ``@64``
     - 168 NACKs each, worst NACK to resent SDF 21, 21 and 24 cycles with
       the join one, two and three rows after the ALIGN row. The periodic
       ALIGN row is held for NACKs 17 to 9 cycles before it at the pins and
       first sent for one 8 cycles before it. Of the 2 rounds there with a
       join before the resent SDF, the one with the join between RETRY and
       the SDF gives 24 cycles and the other 20
     - At most 24 cycles (T3)
   * - ``make build/partner/partner_skewed_orderly_sleep@56.pass``
     - Lane 3's receive standby request high through the 30,000 cycles after
       its STANDBY, no other receiver woken, no health loss counted
     - Standby share (T4)
   * - ``make build/partner/partner_counters_after_reset@58.pass`` and ``@59``
     - 40 partner resets each, the four sent-frame counters equal to the
       words at the transmit pins in every round and after the drain
     - Statistics as specified
   * - ``make build/partner/partner_standby_quarter@36.pass``
     - 60.0% of lane-cycles in standby each way, two lanes mapped each way,
       one NACK episode of the block during the run
     - At least half (T4)
   * - ``make build/partner/partner_clock_offset@41.pass``
     - 94.25% toward the partner and 94.21% toward the block at +200 ppm
       toward the partner and -200 ppm toward the block, 94.24% and 94.27%
       the other way round, with no NACK and no resend
     - At least 92% (T1)
   * - ``make build/partner/partner_load_steps@43.pass``
     - 94.26% toward the partner and 93.18% toward the block at full load,
       with no idle word, no short frame and no resend. Of the block's
       transmit word slots, 0.35% went to packet end words, 2.95% to SDF and
       EDF, 1.48% to FCT, 0.37% to ACK and 0.59% to ALIGN and SKIP rows. The
       57 whole packets that reached the partner in the window would give
       89.06%
     - At least 92% (T1)
   * - ``make build/partner/partner_skip_damage_one_lane@44.pass``
     - Each damaged SKIP toward the block counted once, as a code error or a
       word error, with one NACK episode. Each toward the partner arrived with
       the block's ALIGN word one row late and was answered with one RETRY.
       Lane 0 kept locked and healthy at both ends, no packet lost
     - One retry per damaged SKIP, no loss (R18)
   * - ``make build/partner/partner_skip_damage_waking@45.pass``
     - Lane 1 joined and stayed healthy in all four wakes. The damaged SKIP
       in lead rows 6, 10 and 13 was counted as one lane error, the one in
       lead row 2 came before the receiver was aligned and was not counted.
       No NACK episode, no packet lost
     - Lane kept at its join (R18)
   * - ``make build/partner/partner_lane_error_kinds@67.pass``
     - For each of the nine error kinds, two words left lane 4 ACTIVE with
       only that kind's counter up by two (both the alignment and the word
       error counter for the comma with a bad CRC-4, both the code and the
       alignment error counter for the comma with a code error), and the
       third sent the lane to ALIGNING 11 cycles after it reached the receive
       port, with one health loss. The lane was ACTIVE and healthy again 48
       cycles later. With the leak on, four words did not take the lane down,
       and with the leak stopped it went down at the third word after. No
       NACK, no packet lost
     - Error counting as specified (R20)
   * - ``make build/partner/partner_join_guard@38.pass``
     - The dead lane is withdrawn 516 cycles after its join
     - After the 512-cycle join guard (R15)
   * - ``make build/top/seq_wrap@10.pass``
     - 16 frames outstanding at most in ``STATUS``, 360 frames, 4 resent
     - At most 16 (C4)
   * - ``make build/top/vc_share@38.pass``
     - Worst share error 0.78% over the three reservation sets. The two 2% VCs
       got 1,984 and 2,016 of 100,000 data words
     - Within 2% (T2)
   * - ``make build/top/sched_tick@40.pass``
     - 753 VC frames checked, 42 of them started within 16 cycles before the
       tick that ended their slot, none after it
     - No frame after its slot (R3)
   * - ``make build/top/standby_quarter@47.pass``
     - 60.0% of lane-cycles in standby at each end, with 24.8% and 25.2%
       offered. The policy reached two lanes 36,646 cycles after it was
       turned on
     - At least half (T4)
   * - ``make build/top/wake_latency@48.pass``
     - Controller's part at most 64 cycles over 20 wakes, PHY wake times up
       to 216 cycles, wake intent on a lane 32 cycles late
     - At most 64 cycles (T4)
   * - ``make build/top/join_guard@51.pass``
     - A lane that never locks is withdrawn 516 cycles after its join
     - After 128 rows (R15)
   * - ``make build/top/load_steps@49.pass``
     - 94.22% in each direction at full load after the step up from 25%
     - At least 92% (T1)
   * - ``make build/top/clock_offset@52.pass``
     - 94.21% to 94.26% with SKIP words dropped one way and repeated the other
       as at 200 ppm, three slips per lane per 60,000 cycles, no NACK episode
       and no RETRY
     - At least 92% (T1), no retry (R14)
   * - ``make build/top/skip_in_wake@56.pass``
     - 18 wakes, with the SKIP row due on the ALIGN row that starts the wake
       in 4, in the PHY wake in 4 and in the lead rows in 8. No SKIP row went
       there or right after a join, the longest gap between SKIP rows was 806
       rows, and there was no NACK episode or RETRY. Controller's part 60 to
       63 cycles from the first cycle with the acknowledge low to byte 0, or
       61 to 64 with both counted
     - At most 64 cycles (T4), no SKIP row in a wake (R19)
   * - ``make build/top/clock_domains_fast_slow@57.pass``
     - 94.26% from A to B and 94.23% from B to A, each in the receiving end's
       cycles, with A 100 ppm fast and B 100 ppm slow. 5 or 6 SKIP words
       dropped on every lane one way and repeated the other way, no NACK
       episode and no RETRY, up to 28 cycles of spread at the receive ports
     - At least 92% (T1), no retry (R14)
   * - ``make build/top/clock_domains_slow_fast@58.pass``
     - 94.23% from A to B and 94.27% from B to A with A slow and B fast, the
       same slips, no NACK episode and no RETRY
     - At least 92% (T1), no retry (R14)
   * - ``make build/top/frame_length_lanes@64.pass``
     - 64.00 data words in every first transmission on one to four lanes.
       79.9%, 98.3%, 85.5% and 99.7% of control words inside frames, and
       0.986, 0.493, 0.332 and 0.249 ACK words per frame, on one to four
       lanes. Goodput 91.18%, 92.99%, 94.14% and 94.25% of the mapped lanes'
       rate
     - 64-word frames, ACK coalescing
   * - ``make build/top/priority_levels@65.pass``
     - The highest VC still offering took 100% of the data words at each of
       the seven steps
     - Eight priority levels
   * - ``make build/top/sched_full_table@66.pass``
     - 452 VC frames checked over 546 ticks of a 256-slot table, none after
       its slot, ``SCHEDULE_STATUS`` 34 as counted
     - Up to 256 slots
   * - ``make build/top/retry_upsets@69.pass``
     - RETRY_ECC_SINGLE 41 with the packet whole, then RETRY_ECC_DOUBLE 41
       with the packet lost and the next one whole
     - Memory errors
   * - ``make build/top/degraded_three@46.pass``
     - 70.60% and 70.49% of 18.4 Gbit/s on three lanes, 94.14% and 93.98% of
       three quarters of the link
     - Reported

Known failures
--------------

In the last run of the top-level and partner suites, every test passed except
those below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``single_vc``
     - At the specification's 17 cycles of one-way channel latency and 32
       cycles of skew, one VC alone reaches 91.61% of 18.4 Gbit/s, because
       the design's credit loop is about 6 cycles longer than the
       specification counts

Not verified yet
----------------

No test covers the following.

* A due SKIP row when another ALIGN row follows right after a join, for
  example on a change of health. ``skip_in_wake`` checks that no SKIP row goes
  right after a join, but no ALIGN row comes there in that test.
* A damaged SKIP word on a lane that the block itself wakes, because the block
  never sends SKIP in a lead. ``partner_skip_damage_waking`` damages one that
  the partner puts into its own lead.
* Separate clocks against the link partner. The partner testbench runs both
  ends from one clock and models the offset in the PHY model. The elastic
  buffers of the back-to-back clock tests keep their lanes within one word of
  each other, so the 8 cycles that a drop on one lane and a repeat on another
  can add are not reached, and the spread at the receive ports stays below
  32 cycles.
* The broadcast receive queue overflow and its drop counter, and the ECC of
  the broadcast queues, at the partner level.
* The SECDED of the broadcast queues at the top level.
* A tick that cancels a granted frame is not seen directly on the wire. The
  schedule check and the scoreboard show that no frame starts late and none
  is lost or sent twice, but not how many grants were cancelled. Only the
  retry transmitter's unit test checks each cancel, against its own model of
  the MAC.
* A partner that follows the start guard. The link partner model keeps no
  start guard and its reset tests keep a fixed map, so they exercise only the
  block's side of the rule.
* The 50 paths that cross a unit between two others without a flop (see the
  design review). They are listed by ``make synth`` and not yet registered.
* A VC transfer in the first cycle after a link soft reset in mid-traffic.
* A NACK response with a SKIP row planned just before a NACK taken in row
  phase 0, with or without a wake decided in that row end, and with a
  ``wake_lead`` below 5 rows (design review rows 55 and 67).
* A sleep decided while a SKIP row is due (design review row 54), and a raise
  of the lane count while a lane is still in its 12-row sleep hold (row 59).
* The last cycle at which a cleared ``lane_enable`` bit or a lane leaving
  ACTIVE still lets the row word go (Framer word order). The partner counter
  tests compare the counters with the pins, which agree on either side of
  that cycle.
* A STANDBY word in an ALIGN row. Neither the partner model nor the
  back-to-back row merge checks which word an unmapped lane sends there.
* Lane errors outside an ACTIVE lane's aligned receiver.
  ``partner_lane_error_kinds`` and the lane test's bucket cases damage words
  only on an ACTIVE lane, so neither shows that errors before alignment are
  not counted, and no top-level test fills the bucket of a mapped data lane
  with one error kind.
* The leak period. ``partner_lane_error_kinds`` shows that a leak of one per
  16 words keeps the spare up across 64 words and that an ``error_leak`` of
  zero stops it, but a leak of one per 32 words would also pass.
* A STANDBY word with a bad CRC-8 taken as good. The lane test's signal cut
  after such words has not been shown to catch a fault, because the one
  fault tried already fails the check below the threshold.
* Layout of the VC banks' own logic outside their VC buffers, of the
  sent-frame counting unit ``gsl_tx_count``, and of the whole block.
