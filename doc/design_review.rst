Design review
=============

Before design work the plan was checked by working concrete cases through it,
with operations meeting on the same state, full queues, errors and resets in
mid-operation, and by recomputing its budgets. Each row below is a fault shown
on such a case, with the fix now in the design and the test or model run that
covers it. A row marked not covered yet has no test so far, and the reason is
given.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - No.
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - A sender guard time of 48 cycles after a processed NACK drops a valid
       NACK for an error in the first resent frame, which arrives 30 to 45
       cycles later at short channel latency. Recovery then waits for the
       NACK repeat and the 24-cycle response is missed.
     - Target miss
     - No guard at the sender. The receiver stops repeating once it sees the
       switch and keeps a 48-cycle hold-off between NACKs of opposite
       polarity, so older NACKs always arrive first, even over the fast path.
     - Protocol model (message model), with a NACK overtaking the word ahead
       of it and its cover of an error in the first resent frame.
       ``top first_resent_error``, four lanes at a channel latency of 4
       cycles, which damages the first resent SDF and fails if the second
       NACK's response exceeds 24 cycles. ``dv/unit/retry_tx``, error in the
       first resent frame at zero reverse latency. ``dv/unit/retry_rx``,
       hold-off cases
   * - 2
     - On four lanes the first resent word is ready 5 cycles after RETRY, so
       the framer fills the gap with an idle frame whose SIF reports the last
       frame sent before the NACK. The receiver, having seen the switch,
       takes it as a new error, and every retry repeats this (livelock).
     - Deadlock
     - SIF reports the NACK's sequence number after a NACK is processed until
       the first resent frame goes out. RETRY is held until the first resent
       word is ready, so nothing falls between RETRY and the resent SDF.
     - Protocol model case RETRY followed by an idle frame.
       ``top idle_after_retry``, one NACK on four lanes with up to 24 cycles of
       skew and exactly one episode, and the top-level wire check that fails on
       any word between RETRY and a resent SDF. ``partner retry_then_idle``.
       ``dv/unit/framer``, which fails on a SIF sent between a processed NACK
       and its RETRY and requires a SIF to fall due in that time
   * - 3
     - The fill side copies granted frames into the retry buffer faster than
       the wire drains them, so up to 15 sequenced frames queue ahead of the
       wire. A tick cannot stop them, and broadcasts and higher-priority
       frames wait thousands of cycles.
     - Target miss
     - Grants are paced with a 16-word lookahead on the frame being sent. A
       tick cancels a granted frame whose SDF has not gone out if the new slot
       excludes its VC. VC buffers release words at the first SDF and
       bandwidth counters count words as first sent, so a cancel only rewinds.
     - ``dv/unit/retry_tx``, a tick in each cycle from a grant to its SDF on
       one to four lanes and random ticks during resends, with each cancel
       checked against a model and every frame delivered once and in order.
       ``top sched_tick``, ticks every 1,000, 150, 97 and 40 cycles under
       saturated traffic, which fails on a VC frame started after its slot.
       The MAC proof of no grant on a tick and of the free-slot balance with
       cancels, and the retry transmitter's cancel properties to a depth of
       16 cycles. ``dv/unit/mac``, pacing case. ``top bcast_wait``, the wait
       of a lone broadcast behind saturated VC frames on one lane and on four
       lanes, checked against the bound given in the verification plan
   * - 4
     - Free-slot eligibility registered several stages before the grant lets
       two back-to-back grants take the last free slot. The second overwrites
       an unacknowledged frame, which is later resent with another VC's data.
     - Data loss
     - Only the grant stage allocates slots, from one free-slot count shared
       by VCs and broadcasts, with no grant at zero. An assertion checks that
       at most 16 frames are outstanding.
     - Outstanding-frame assertions in every top-level test (``a_window`` on
       the wire, and ``a_outstanding`` and ``a_no_grant_at_zero`` bound into
       the MAC), with the MAC properties proved formally. ``dv/unit/mac``,
       free-slots case with 15 outstanding frames and two VCs eligible
       together. ``dv/unit/retry_tx``, fifteen-outstanding case. Pipeline
       model cover of two requests meeting the last free slot
   * - 5
     - A credit mismatch, for example an upset in a credit counter, makes the
       receiver discard a frame and NACK it. The sender resends the same frame
       and the link livelocks for as long as the VC's sink is stalled.
     - Deadlock
     - A credit violation also resynchronizes the credits through the INIT
       handshake. Both sides zero their credit counts, the receiver promises
       only its real free space, and sequence numbers, polarity and the retry
       buffer are kept.
     - Protocol model case with a credit upset. ``partner credit_overrun``,
       a frame beyond the credit of a VC whose sink is stalled, followed by
       one resynchronization, a resume and delivery of every packet.
       ``dv/unit/vc``, credit violation phase. ``dv/unit/link_ctrl``, credit
       violation cases. ``top credit_upset``, an FCT raised on the wire with a
       good CRC-8 so the sender overruns the real credit, followed by exactly
       one resynchronization and delivery of every packet
   * - 6
     - After RETRY the fixed control-word order puts waiting ACK, FCT (eight
       refresh timers due together) and INIT words and a due ALIGN row ahead
       of the resent SDF. On one lane each costs 4 cycles, giving 28 to 48
       cycles of response.
     - Target miss
     - The resent SDF goes straight after RETRY and other control words are
       embedded in the frame. A due ALIGN row waits for that SDF. FCT refresh
       timers are staggered.
     - ``top nack_latency``, on one to four lanes at 0 and 32 cycles of skew
       and at four row phases, with traffic both ways. ACK and FCT words are
       not forced to be waiting at the NACK. ``dv/unit/ml``, ALIGN row held
       back behind a RETRY
   * - 7
     - Waiting for the partner's health report before mapping a woken lane
       adds 70 to 120 cycles to the wake when the lane is 32 cycles late,
       because the channel latency counts twice.
     - Target miss
     - ALIGN words on the waking lane lead to a map-changing ALIGN row a fixed
       lead after the local PHY's wake acknowledge, and both sides switch at
       that row. A lane not locked by then is withdrawn and retry recovers its
       words.
     - ``top wake_latency``, 19 wakes measured at the transmit PHY ports with
       the wake intent on a lane 32 cycles late and PHY wake times of 40 to
       240 cycles, which fails above 64 cycles. ``dv/unit/ml``, six wakes with
       the intent on a lane 32 cycles late and a wake given up before its
       join. ``top join_guard`` and ``dv/unit/ml``, a woken lane that never
       locks withdrawn after the join guard. ``partner wake`` is a known
       failure, because the block wakes lane 1 within 63 cycles but never a
       third lane. ``partner join_guard``, a woken lane dead toward the partner
       joined and withdrawn after the join guard
   * - 8
     - With 64-word frames a VC reserved 2% gets 31 or 32 frames in 100,000
       words, 1,984 or 2,048 words, outside 2% of its reservation.
     - Target miss
     - A maximum frame length per VC keeps one frame within 1% of the VC's
       share of the window. Goodput is still measured with 64-word frames.
     - ``top vc_share``, three reservation sets on eight saturated VCs, one
       of them with two VCs at 2% and 32-word frames, which fails if any
       VC's share of 100,000 data words is more than 2% off its reservation.
       ``dv/unit/mac``, maximum frame length case
   * - 9
     - A 64-cycle ACK timer is shorter than the 68-cycle frame period under
       saturation, so it fires once per frame and goodput falls to 93.4% with
       1 KB packets and 92.3% with 256-byte packets.
     - Minor
     - The ACK timer defaults to 256 cycles so four frames coalesce. Expected
       goodput is 94.4% with 1 KB packets.
     - ``top goodput``, which reports ACK words per frame and the goodput at
       1 KB and 256-byte packets
   * - 10
     - One saturated VC's credit loop is about 239 cycles plus twice the
       channel latency at 32 cycles of skew, against 273 cycles covered by
       four credits, so one VC alone cannot fill the link beyond about 17
       cycles of one-way channel latency.
     - Minor
     - None, because the 256-word buffer is required. The specification
       states the channel latency up to which one VC fills the link.
     - ``top single_vc``, which measures one VC alone at the least channel
       latency and at the stated limit. It fails at the limit and is a known
       failure (87.56% at the limit), because the design's credit loop is
       about 6 cycles longer than the specification counts and the last word
       of a frame inside a packet is released only when the next frame's
       first word reaches the receive stream stage
   * - 11
     - When the only awake lane breaks, the sleeping lanes can never be woken,
       because the wake intent travels only on awake lanes.
     - Deadlock
     - A receiver with no healthy lane in the partner's map wakes all its lane
       receivers without an intent. A transmitter with no usable lane wakes
       all its lanes and sends ALIGN on them.
     - ``partner last_lane``, the only awake lane broken toward the partner,
       toward the block and both ways, with the link resumed within 60,000
       cycles, no restart and every packet delivered once. ``dv/unit/ml``, the
       only mapped lane stopped in each direction, after which the map moves
       to another lane and the other lanes sleep again. ``top last_lane_break``,
       the only awake lane broken one way and both ways with the other lanes
       asleep, after which the link recovers, every packet arrives once and
       the lanes outside the map sleep again
   * - 12
     - A credit resynchronization promises the same buffer space twice,
       because resent frames were charged to the erased counts.
     - Data loss
     - At the resynchronization the sender first releases the frames up to
       the partner's last good frame, then charges every unacknowledged data
       frame to its VC's new count before any new grant, and holds a resend
       until its credit exists.
     - Protocol model case credit resynchronization. ``dv/unit/mac``, resync
       case. ``partner credit_overrun``. ``dv/unit/retry_tx``, resume cases
   * - 13
     - One upset in a sequence, polarity or sent-frame register loses a frame
       silently or hangs the link.
     - Data loss
     - These registers are tripled with majority voting.
     - ``dv/unit/retry_tx`` and ``dv/unit/retry_rx``, single upsets of every
       tripled register in traffic with errors
   * - 14
     - No word can be dropped or repeated to absorb a clock difference between
       the two ends.
     - Minor
     - SKIP rows. The transmitter sends a SKIP row on every awake lane once in
       512 rows, a PHY elastic buffer may drop or repeat only SKIP words, and
       the lane receiver removes them, as the specification's Clock tolerance
       section describes.
     - ``top clock_offset`` and ``partner clock_offset``, saturated traffic
       while the PHY model drops and repeats SKIP words as at 200 ppm each
       way, which fail on a resend or a goodput below 92%. Both ends share one
       clock in these tests. ``top clock_domains_fast_slow`` and ``top
       clock_domains_slow_fast``, the two ends on clocks 200 ppm apart with an
       elastic buffer per lane between them, no resend and at least 92% each
       way in the receiving end's cycles. ``dv/unit/lane``, SKIP rows removed
       with no error counted. ``dv/unit/ml``, SKIP rows at the specification's
       period with drops and repeats on every lane and no lock lost
   * - 15
     - After a wake, an old health report that still marks the lane unhealthy
       cannot be told from a lane that failed to lock.
     - Target miss
     - The transmitter ignores the lane's unhealthy bit for a configured grace
       time after the join, longer than the worst round trip, and withdraws
       the lane if the bit is still clear at its end.
     - ``top join_guard``, a woken lane carrying only code errors, which must
       join and be withdrawn 128 to 144 rows later, then a woken lane kept at
       100 cycles of channel latency. ``dv/unit/ml``, a lane that never locks
       withdrawn no earlier than the guard and a lane kept whose health report
       is 300 cycles late. ``partner join_guard``, lane 1 woken while it is dead
       toward the partner, joined and withdrawn after the join guard
   * - 16
     - The default wake lead is too short when the lane that carried the wake
       intent is the late one.
     - Target miss
     - The default lead is 13 rows, which includes 32 cycles of skew.
     - ``top wake_latency`` and ``dv/unit/ml``, wakes whose intent is carried
       on a lane 32 cycles behind the waking lane, at most 64 cycles at the
       PHY port and at most 60 cycles in the unit test. ``partner wake``, the
       same case at the block's transmit port, is a known failure because the
       block wakes lane 1 but no third lane
   * - 17
     - Lanes 0 and 3 of one direction are 32 cycles apart, the deskew's limit.
       In one SKIP row the PHY drops SKIP on lane 0 and repeats it on lane 3,
       so lane 3 is now 40 cycles late. A NACK on lane 0 then reaches the
       deframer up to 55 cycles after its fast-path copy, later than a NACK of
       the other polarity sent 48 cycles after it, and the stale copy matches
       the sender's polarity again and causes a resend. A wake intent carried
       on the late lane also arrives 8 cycles later than the 13-row lead
       allows, so the woken lane misses its join.
     - Target miss
     - The 32 cycles of lane skew are measured at the PHY receive ports and
       include the elastic buffers. Two-word buffers can move two lanes 8
       cycles against each other, so the PHYs' own skew must stay within 24
       cycles. The NACK hold-off and the wake lead keep their values.
     - ``top clock_offset``, PHY skew of 28 cycles, where a slip that would
       take the spread at the receive ports past 32 cycles waits for a later
       SKIP row, and no NACK episode or RETRY. ``partner clock_offset``, PHY skews up to 24
       cycles with SKIP words slipping and no resend. ``dv/unit/ml``, PHY
       skews up to 24 cycles with drops and repeats and no lock lost. No test
       carries a wake intent on a late lane while SKIP words slip
   * - 18
     - A code error hits the SKIP word on lane 2 of four mapped lanes between
       two ALIGN rows. The word reaches the deskew as an error word and lane 2
       runs one row behind for up to 255 rows, so every frame in that time
       fails. At the next ALIGN row lane 2 loses its lock and is reported
       unhealthy, and the partner promotes the spare and later maps lane 2
       back. On the only mapped lane the partner has no usable lane left, and
       the link goes down with every lane woken. On a waking lane right before
       its join, the lane is not locked at the join and is withdrawn.
     - Target miss
     - A SKIP row is always sent right in front of an ALIGN row. When a lane's
       ALIGN word arrives one row late right after a lane error word, the
       deskew takes it as that lane's ALIGN word of the row just read and
       keeps the lane locked and healthy. A damaged SKIP then costs one retry,
       as any damaged word does.
     - ``partner skip_damage``, one SKIP word damaged on each data lane each
       way, with every lane kept locked and healthy on both sides, the block's
       ALIGN word one row late after its damaged SKIP, and at most one NACK
       episode of the block per damaged SKIP. ``dv/unit/ml``, a damaged SKIP
       on lane 2 of four giving one error word with the lane still locked.
       ``partner skip_damage_one_lane``, a damaged SKIP each way on the only
       mapped lane, with the lane kept locked, one lane error and one NACK
       episode per damaged word and no loss. ``partner skip_damage_waking``, a
       damaged SKIP in the lead of a lane the partner wakes, the last right
       in front of its join row, with the lane joined and kept
   * - 19
     - A SKIP row falls among the 13 lead rows of a waking lane, or right
       after its join. SKIP rows are not counted, so the join and the first
       data word come one row later. The lead and the join take 56 cycles and
       reaching the first lead row after the acknowledge takes 2 to 5, so the
       controller's part of the wake goes from 58 to 61 cycles to 62 to 65,
       past the limit of 64.
     - Target miss
     - No SKIP row is placed in front of the ALIGN row that starts a wake, and
       none is sent during a waking lane's lead rows or right after its join.
       The SKIP row goes in front of the next ALIGN row instead.
     - ``top skip_in_wake``, 18 wakes whose SKIP row falls due on the ALIGN
       row that starts the wake, in the PHY wake or in the lead rows, with no
       SKIP row in those places or right after the join, the SKIP row in front
       of the next ALIGN row, and the controller's part within 60 to 63
       cycles. ``top wake_latency`` measures every wake at 64 cycles or less
       with the block's SKIP rows running
   * - 20
     - A flipped bit in byte 2 of a SKIP word gives ``1_7204B0BC``, which has
       no code error but a bad CRC-8. Error counting makes a bad CRC a lane
       error only on ALIGN, LANE_STATE and STANDBY words, while Clock
       tolerance passes a damaged SKIP on as a lane error word, so the error
       count, the leaky bucket and the deskew's handling of the next ALIGN
       word depend on which text a model follows.
     - Minor
     - A bad CRC on a SKIP word is a lane error, as on the other lane words.
     - ``dv/unit/lane``, a SKIP word with a bad CRC-8 (``1_7204B0BC``) passed
       on as a lane error word and counted as one CRC error
   * - 21
     - Broadcast filter table in a RAM, first plan. Broadcasts were stamped
       with the time unit of their table slot. A local broadcast taken in the
       last cycle of a time unit together with a link broadcast waits past the
       sweep slot and is judged two units after a broadcast accepted 256 cycles
       earlier, so it passes a minimum interval of two units. In the other
       direction a broadcast 512 cycles later is judged one unit old.
     - Wrong decision
     - Every broadcast carries the time unit of its arrival through the wait
       queues and the pipeline, and ages are taken between arrivals as
       before. This needs the arrival order of row 22.
     - ``dv/unit/bc``, whose model takes every age from arrival times while
       the sweep takes a slot every 4 cycles, in every directed test, the
       random rounds and ``test_wait_bound``
   * - 22
     - Broadcast filter table in a RAM, first plan. The link took the slot
       unless a local broadcast had already been passed over once. A local
       broadcast A waits behind the sweep, a local broadcast L on channel 9
       arrives next and waits behind A, and a link broadcast K on channel 9
       arrives a cycle later and is judged before L. K is accepted and L
       rejected, the reverse of their arrival order.
     - Wrong decision
     - The slot goes to the oldest waiting broadcast, with the link first
       among arrivals of one cycle and the sweep after each step. A shared
       queue of ports keeps the arrival order. A broadcast is judged within 8
       cycles of its arrival, and with four lanes at most two link broadcasts
       wait.
     - ``dv/unit/bc`` ``test_order``, this case with the link broadcast two to
       four cycles after L, and the model's check that each decision comes 4
       cycles after the slot the arrival order gives and within 8 cycles of
       the arrival
   * - 23
     - Broadcast filter table in a RAM, first plan. Two stuck bits in one
       entry stay uncorrectable after every rewrite, so a broadcast on that
       channel is accepted whenever the entry is read from the RAM and the
       channel loses its rate limit for good.
     - Minor
     - No change in the design, because a hard fault cannot be repaired by
       rewriting. The specification states the outcome, and BCAST_ECC_DOUBLE
       keeps rising, which shows the fault to software.
     - Not covered yet, because no test holds a bit stuck in the RAM model
   * - 24
     - Broadcast filter table in a RAM, first plan. The plan claimed the local
       port keeps one broadcast per cycle with every broadcast rejected, but
       the sweep slot and each link broadcast hold one local broadcast back,
       so ``o_bc_tx_tready`` falls once per time unit and per link broadcast.
     - Minor
     - The specification states the held rule with the judging cycle and
       names the slots that the sweep and the link take.
     - ``dv/unit/bc``, which checks ``o_bc_tx_tready`` in every cycle against
       the held count of its model, and ``test_wait_bound`` with a link
       broadcast in every cycle
   * - 25
     - BCAST_DROPPED rose by one when a receive queue overflow and a double-bit
       drop in a broadcast queue fell in one cycle.
     - Minor
     - The broadcast unit reports the number of drops in a cycle, and the
       statistics add it.
     - ``dv/unit/bc`` ``test_wait_bound``, which fails unless some cycle has
       two drops (a link broadcast without room to wait and a receive queue
       overflow) and checks the count of every cycle against the model
   * - 26
     - A double-bit error in a word of a VC transmit buffer. The bad word
       went out with EEP in byte 3 beside its own three bytes, so a packet
       whose first word was bad reached the sink as 3 wrong bytes with EEP.
       The packet end of a bad word was read from its wrong data, so the
       padding and the restart scan could stop at the wrong word.
     - Data corruption
     - The bad word and the rest of its packet go out as EEP words. Each
       word's packet end is stored in three copies beside its code word, and
       the copies are voted when the code word is uncorrectable.
     - ``top vc_tx_upsets`` and ``dv/unit/vc``. The review also worked the
       bad word as the first, a middle and the last word of a packet, a
       one-word packet, two bad words in one packet, a bad word met by the
       restart check and scan, a frame with a bad word resent or cancelled
       by a tick, and a restart during the EEP padding, and found no fault
       in the cut
   * - 27
     - Two of the three packet end copies of a stored VC transmit word are
       upset while its code word is clean. The packet still arrives whole,
       but the assertion ``a_end_copies_agree`` fails and stops the
       simulation. No counter shows the upset, and a later double-bit error
       in the same code word then ends the cut at the wrong word.
     - Minor
     - The assertion is removed, because end copies that disagree with a
       clean code word are an upset the buffer tolerates. Each read of such a
       word now counts once as a corrected error of its buffer and is shown
       in ECC_CAPTURE (row 33). A double-bit error that later meets two upset
       copies of the same word still ends the cut at the wrong word.
     - ``top vc_tx_end_copy_upsets``, which now expects the sending VC's
       corrected count to rise
   * - 28
     - A double-bit error in a word of a VC receive buffer let that word's
       own 4 bytes reach the stream on the beat that carried EEP. Words read
       from the receive RAM into the stream stage no longer counted against
       the credits, so a VC took up to 262 words against a stalled sink.
     - Data corruption
     - The beat before the bad word becomes the last beat with ``tuser``,
       and the packet end of each word is kept in three copies beside its
       code word. A word counted against the credits until the sink took its
       beat, which row 29 then replaced by row 38.
     - ``top vc_rx_upsets`` and ``partner_rx_full``. The review also worked
       frames of 1 to 64 words against a stalled and a draining sink, a
       restart and a credit resynchronization with words in the stream
       stage, and a bad word that is the first word, the separate end word,
       a restart's cut word or an EEP padding word, and found no fault. A
       promise needs at most 192 words counted and a commit never raises the
       count, so no more than 256 words are ever held
   * - 29
     - One VC alone, 1 KB packets. The last word of a frame that ends inside
       a packet is held until the next frame's first word is read, and that
       word is read only once the next frame has been committed. With the
       fix of row 28 the held word still counts, so the promise for the
       first frame's space waits for the whole next frame, and the credit
       loop grows whenever frames are not back to back.
     - Target miss
     - No change, because every word must count for an empty buffer to
       promise four credits and for a stalled sink to hold at most 256
       words. The credit loop table in the specification still counts 66
       cycles for the sink and leaves out this wait.
     - Replaced by row 38. ``top single_vc`` gave 87.56% at the stated limit
       with this rule, and ``partner_load_steps`` failed
   * - 30
     - A NACK processed in the cycle its predecessor's RETRY goes out, or
       after that RETRY and before the resent SDF, got no RETRY of its own,
       so the resent frame followed a RETRY of the old polarity.
     - Protocol
     - The retry transmitter withholds its frame items while a RETRY is
       owed, so the owed RETRY with the new polarity goes out right in front
       of the first resent frame.
     - ``partner_nack_retry_owed``. The review also worked the second NACK
       in the RETRY's cycle, in the cycle after it, in the cycle of the
       resent SDF and later in that frame, with the resent frame waiting for
       credit, and with a restart or a resume between the two NACKs,
       against the sender's state table, and found no fault. The item valid
       falls only in the cycle after a NACK is taken, and a RETRY that goes
       out clears the wait in the next cycle, so the resent SDF still
       follows it at once
   * - 31
     - ECC_CAPTURE holds a corrected error and software reads it. An
       uncorrectable error arrives before software's clearing write, and the
       clear wipes it, so ``irq_ecc_double`` is set while the register reads
       zero. An overflow that arrives in the same window is lost the same
       way.
     - Minor
     - A clearing write must carry the kind and overflow bits that the
       register holds in its access phase, and is ignored otherwise. Software
       writes back the value it read.
     - ``dv/unit/regs``, a stale clear after a new uncorrectable error and
       after a new overflow
   * - 32
     - A unit that sees several ECC errors in one cycle reports one of them,
       but no order was given. The broadcast unit could report a corrected
       table error ahead of an uncorrectable queue error, which then left no
       trace, and a test could not predict which VC a bank reports.
     - Minor
     - A unit picks by the register's own order (uncorrectable first, then
       the lower source, then the lowest VC) and sets the lost bit whenever
       it leaves an uncorrectable error out. ``ecc_overflow`` covers an
       uncorrectable error not captured for either reason.
     - ``dv/unit/bc`` report order test, ``dv/unit/vc`` errors of several
       VCs in one cycle, ``dv/unit/regs`` lost bits
   * - 33
     - Packet-end copies that disagree under a clean code word were counted
       by the capture's description but not by row 27 or by
       ``top vc_tx_end_copy_upsets``, which required every counter to stay
       at zero.
     - Minor
     - Every read of such a word counts once as a corrected error of its
       buffer, in the counter, ``irq_ecc_single`` and the capture, and the
       clean code word gives the packet end. A word with an uncorrectable
       code word counts only as uncorrectable.
     - ``top vc_tx_end_copy_upsets``, ``dv/unit/vc`` and
       ``dv/unit/retry_tx`` end copy cases
   * - 34
     - A retry buffer word with a double-bit error is resent twice. The
       second read reports the same word again, and ECC_CAPTURE sets
       ``ecc_overflow`` although no second location failed.
     - Minor
     - An uncorrectable error at the held source, VC and address does not set
       ``ecc_overflow``.
     - ``dv/unit/regs``, the held word reported again and then a word beside
       it
   * - 35
     - A double-bit error in a broadcast queue is captured but raises no ECC
       interrupt, so it can hold ECC_CAPTURE while a later retry buffer error
       that does raise one is lost to an overflow.
     - Minor
     - The broadcast queues' errors set ``irq_ecc_single`` and
       ``irq_ecc_double`` when the register takes them.
     - ``dv/unit/regs``, queue reports of both kinds
   * - 36
     - After a reset of either end, the partner's first health report names
       no lane, so the lane map empties in the middle of the first INIT
       exchange and INIT words of the abandoned exchange complete a second
       one. The link restarts twice and broadcasts granted in between are
       dropped (3 of 30 seeds after the block's reset, 13 of 30 after the
       partner's).
     - Data loss
     - A lane that enters ACTIVE has a start guard, in which the partner's
       bitmap cannot take it out of use until a bitmap received after it
       entered ACTIVE marks it healthy or ``join_guard`` rows have passed.
       The guard keeps a lane only while it is in the map or the map is
       empty, and no lane sleeps while a mapped lane is in its guard.
     - ``top restart_per_reset``, ``partner_bcast_flood_reset_strict`` and
       ``dv/unit/ml`` start guard cases
   * - 37
     - The start guard keeps only this end's map. A partner without the guard
       still empties its own map on the block's first bitmap after a reset,
       which takes the lanes down at the block in the same way.
     - Data loss
     - The specification makes the start guard a rule that a link partner
       must follow, and claims one restart per reset only when both ends do.
       The link partner model of the partner testbench does not follow it
       yet, and its reset tests keep a fixed map, so they exercise only the
       block's side.
     - ``top restart_per_reset`` (both ends follow the rule). Not covered
       against the partner model
   * - 38
     - One VC alone at the stated channel latency fell from 91.55% to 87.56%
       of the link once a receive word counted against the credits until the
       sink took it, and ``partner_load_steps`` failed.
     - Target miss
     - Only the words in the receive RAM count. The specification states that
       the stream stage holds at most 6 more words with a stalled sink,
       outside the credit promise, so a VC holds at most 262 words. Words
       the stream stage drops hold no space.
     - ``top single_vc`` (91.55%, still a known failure below 92%),
       ``partner_load_steps`` and ``partner_rx_full`` with its limit of 262
       words, and the VC receive buffer proof
   * - 39
     - The default ``join_guard`` of 128 rows covers the round trip of the
       partner's first healthy bitmap only up to a one-way channel latency
       of about 190 cycles at 32 cycles of skew. Above it the guard ends
       first and a reset can restart the link twice.
     - Minor
     - The specification states the condition (about 2c + 2s + 56 cycles)
       and the latency that the default covers.
     - Not covered by a test, because no reset test runs above 190 cycles of
       channel latency
   * - 40
     - After an uncorrectable filter table entry is rewritten by the sweep, a
       copy of a link broadcast arriving on the local port passes, where the
       lost entry would have held it for the time-out. A stuck two-bit fault
       in one entry let every broadcast on that channel through.
     - Minor
     - A broadcast that finds its entry uncorrectable is rejected, and the
       entry is rewritten with that arrival time and no port, so both ports
       wait for the time-out. The sweep rewrites it the same way.
       ``BC_TIME_UNIT`` must be at least 8 cycles.
     - ``dv/unit/bc`` stuck-bit test and ``top bcast_table_upset``, the
       broadcast filter proof
   * - 41
     - With the link request registered in the broadcast unit, a link
       broadcast reaches the filter one cycle after the retry receiver
       accepts its frame, while the specification placed it in the accept
       cycle, so the order of a link and a local broadcast on a fresh channel
       in that cycle was reversed.
     - Minor
     - The specification places a link broadcast's arrival in the cycle after
       the accept and bounds its judgement at 9 cycles from the accept.
     - ``dv/unit/bc`` meeting cases, ``top bcast_wait``
   * - 42
     - A VC transmit word of a cancelled frame is read again, and the VC unit
       test counted 13 double-bit events for 12 placed errors on seed 7.
     - Minor
     - Every read that finds an error counts, which the specification now
       says, because an upset that lands between two reads would otherwise
       never be counted. The unit test bounds each transmit count by the
       reads that the fill port shows.
     - ``dv/unit/vc`` on seeds 1 to 5 and 7
   * - 43
     - The synthesized block has 55 combinational paths that enter a unit
       from one neighbour and leave it towards another without a flop, most
       through the framer's requests and sent flags, the retry
       transmitter's NACK acceptance and the retry receiver's frame accept.
       Such a path cannot be budgeted between the units it crosses.
     - Target miss (layout)
     - Not fixed yet. ``make synth`` lists them, and the SDC gives each its
       budget and reason.
     - ``make synth`` through-path report
   * - 44
     - With the link-down gates in the deframer, the retry receiver and the
       framer, a word chosen at the last pull of UP can still go out in the
       first cycle after it, and an SDF or data word classified then reaches
       the VC receive buffer before its abort, so two sentences of the
       specification were untrue for that cycle.
     - Minor
     - The specification states both under Framer word order and Link
       start-up. The protocol is not affected, because a partner still in UP
       takes such a word before the INIT behind it and a partner in INIT drops
       it.
     - ``dv/unit/framer`` link-down phases, partner
       ``partner_lanes_cut_in_frame``
   * - 45
     - A block reset asserted while a lane sends a word cuts the word after
       its comma, and the partner decodes a good ALIGN word with map 00.
     - Minor
     - Left at first, because the same reset raises every standby request
       and restarts the link. Settled later by the comma that marks a cut
       word (row 50).
     - See row 50
   * - 46
     - In a skewed orderly sleep, a sleeping lane whose own ALIGN word of the
       row that unmaps it fails its CRC-4 counts a health loss when it
       sleeps.
     - Minor
     - Not fixed. The lane has also counted a word error, and the
       specification names the last good ALIGN word on the lane as the one
       that decides.
     - ``dv/unit/lane`` orderly sleep case, listed in the known issues
   * - 47
     - The multi-lane transmitter registered the NACK's processing, so a SKIP
       row, or an ALIGN row planned in the processing cycle, still fell
       between the NACK and its resent SDF, and a join behind it gave 25
       cycles from the NACK to the SDF on one lane.
     - Target miss
     - The row planned in the cycle in which a NACK word arrives from a lane
       or the deframer is held as well, and the specification states the
       rule in rows planned from that cycle.
     - ``dv/unit/ml`` hold check, top ``nack_latency``
   * - 48
     - Two or three lanes that join within one NACK window each put a row
       without data ahead of the resent SDF, 25 and 29 cycles on one lane.
     - Target miss
     - Lanes woke with an intent one at a time, and not within three rows of
       the last join. Replaced by the rule of row 53, because the rule held
       back every lane behind another lane's wake.
     - ``dv/unit/ml`` join count check, partner ``partner_wake_after_nack``
   * - 49
     - With the link-down gates moved from the deframer's outputs to the
       units that take its events, a credit violation's flag in the VC
       receive bank gated with the link state of the next cycle is never
       counted, because link control leaves UP in the cycle in which the
       violating frame ends. The MAC's credit is also modelled twice for the
       proofs, and a model that still takes an FCT outside UP fails the credit
       match.
     - Minor
     - The flag is set only when the frame ends while the link is up, and
       both credit models take an FCT only while the link is up. A frame that
       ends in the first cycle after UP is not accepted, takes no error and
       rewinds its buffer. Its CRC-16, structure or CRC-8 error is counted, as
       Link start-up states.
     - Partner ``partner_credit_violation_init`` and
       ``partner_soft_reset_in_flight``, ``dv/unit/framer`` link-down phases,
       ``dv/unit/mac``, the MAC proof
   * - 50
     - A block reset that meets a lane in the middle of a word cuts it, and
       zero symbols after an ALIGN comma form a good ALIGN word with map 00.
       Finishing the word through reset instead drove word bytes while the
       lane was DISABLED and after a short reset, still let a PHY that enters
       standby within three cycles cut the word, and left the symbol flops
       without reset. With the comma ``BC`` sent in place of the next byte,
       ``a_tx_cut_marked`` accepts zero or the comma on every lane, so the old
       RTL passes it. A PHY that sleeps in the cycle in which the request rises
       drops the comma, and a partner whose signal detect lags then completes
       the cut word with the zero symbols sent after the wake. At power-up the
       first reset cycle carries an unknown symbol or a stray comma, and the
       back-to-back bench, whose reset history starts random, stops at
       ``a_tx_zero_asleep`` on most seeds of ``one_lane``. Zero symbols sent
       before the PHY sleeps still reach an aligned partner as data words, and
       the partner counts one alignment error on every lane whose word was
       cut.
     - Minor
     - In the first reset cycle the lane sends ``BC`` with K set in place of
       the next byte of a word already started, then zero, and the standby
       requests rise in that cycle. A word holding a comma in byte 1, 2 or 3
       is never good, and every flop is reset. The PHY lanes section now
       requires the PHY to send the symbol of the cycle in which its request
       rises. The bench's reset history starts known, and
       ``a_tx_cut_marked`` follows the shared word phase from the commas, so
       a comma at a word boundary fails it. The lane's DISABLED check allows
       the comma only after a reset of one cycle. Block reset states the
       undefined first cycle at power-up, the partner's alignment error and
       the zero data words sent before the PHY sleeps, and the DISABLED and K
       port rows name the comma.
     - ``dv/unit/lane`` reset at each phase of a word, held one and six
       cycles, top ``a_tx_cut_marked`` and ``a_tx_zero_asleep`` in every test
       that resets a side, partner ``partner_reset_mid_word``. The gate-level
       reset check has not run with this design
   * - 51
     - One-way latencies of 10, 31, 27, 13 and 30 cycles on lanes 0 to 4. The
       partner moves its one-lane map from lane 3 to lane 1 with an ALIGN row
       and sends STANDBY on lane 3 two rows later. Lane 3 takes the STANDBY
       and sleeps while the deskew still waits 19 cycles for the row on lane
       1, so the deskewed map names lane 3 alone and no lane of it is healthy.
       The receiver then wakes every sleeping receiver, lane 3 included, and
       they stay awake while the partner's transmitters sleep. The earlier
       repair of the same lag covered only the health count.
     - Target miss (standby share)
     - Each lane passes the map of its latest good ALIGN word and marks an
       orderly sleep to the multi-lane receiver from flops. For the
       no-healthy-lane rule a marked lane of the deskewed map is replaced by
       its own map, so the rule decides on the newer map at once. A lost late
       lane therefore still wakes every receiver without delay. The mark
       survives a wake and a disable and falls once the lane is healthy or its
       own ALIGN word maps it.
     - ``dv/unit/ml`` orderly sleep cases, with the late lane kept, lost
       after the merge and lost with the new map. ``dv/unit/lane`` mark and
       map through a wake and a disable. No top-level test of the case yet
   * - 52
     - The block streams on every VC and the partner goes through a block
       reset. The retry transmitter hands the framer the SDF of a new VC 1
       frame, and VC_TX_FRAMES(1) counts it. Every lane then leaves ACTIVE
       before the multi-lane transmitter takes the word, the link leaves UP
       and the framer replaces the SDF by IDLE. After the restart
       VC_TX_FRAMES(1) reads 31 while 30 VC 1 frames went out for the first
       time. BCAST_TX_FRAMES, FRAMES_RESENT and RETRIES_SENT counted at the
       same point, when the framer chose the word.
     - Minor
     - The four counters count a word when a lane in ACTIVE starts it on the
       PHY. The top level follows the word waiting in the framer, keeps a tag
       for every SDF or SBF that the multi-lane transmitter takes, and matches
       the tags with the START words that the lanes start at the next row. A
       first transmission whose SDF or SBF the framer replaced, or a lane
       that left ACTIVE did not send, is owed to its frame, and the frame's
       next SDF or SBF on the PHY counts as the first transmission. The
       retry transmitter, the framer and the multi-lane transmitter are
       unchanged.
     - Partner ``partner_lanes_cut_in_frame`` compares the sent-frame counters
       with the frames the partner accepted after 12 cuts of every lane that
       the link resumes from. The ``gsl_top`` assertions that tie the tags to
       the framer's word and to the lane words run in every top and partner
       test. The case itself, a partner block reset under traffic compared
       with the frames on the wire, has no test yet.
   * - 53
     - With lanes woken one at a time, a raise of the lane count from 1 to 4
       wakes lane 2 about 108 cycles and lane 3 about 224 cycles after lane
       1, so the controller adds up to about 300 cycles to their wakes, and a
       lane whose PHY never wakes keeps every other lane asleep. Waking every
       needed lane at once instead lets lanes whose PHYs wake a row apart join
       in back-to-back rows. Counted row by row through the framer's pulls,
       two such joins in one NACK window put the resent SDF 25 cycles after
       the NACK on one lane, three put it 29 cycles after, and a periodic
       ALIGN row or a wake start in the same window adds 3 to 4 more. A stuck
       wake also blocked SKIP rows for good.
     - Target miss
     - Every lane the count lacks is woken at the same row end. A lane that
       would reach the end of its lead one row after another joins with it,
       one row early, so two join rows are never back to back. The first row
       of a wake waits in a resend like any other ALIGN row, and the PHY's
       standby request falls only once that row is planned. A waking lane
       whose PHY has not acknowledged holds back no SKIP row, and after 64
       rows it no longer counts as a lane. Counted the same way, the worst
       NACK response is then 24 cycles on one lane, with an ALIGN row planned
       just before the NACK and a join in its window.
     - ``dv/unit/ml`` raise from one lane, NACK response across joins (the
       framer's pulls modelled, an ALIGN row just before the NACK not
       forced) and transmit PHY that never wakes, top ``nack_latency``,
       ``wake_latency``, ``skip_in_wake``, partner ``partner_wake`` and
       ``partner_wake_after_nack``. Partner ``partner_nack_align_join``
       places the NACK taken in the cycle after the ALIGN row was planned,
       with the join between RETRY and the resent SDF, and measures 24
       cycles at the pins. A join planned before the framer takes RETRY
       costs no time, because the joined lane carries data from the next
       row, so a join in the row after the ALIGN row gives 20 cycles
   * - 54
     - A lane put to sleep in the row end that plans a SKIP row, or the ALIGN
       row behind one, sends its STANDBY word in that ALIGN row, because the
       lane defers STANDBY past a SKIP row. The partner then sees a SKIP word
       followed by STANDBY instead of ALIGN. Seen on the spare when the count
       fell from 4 to 2 just after a raise to 4, with a SKIP row due.
     - Minor
     - No sleep starts while a SKIP row is due or the ALIGN row behind one
       is next. The sleep waits for the SKIP row, which goes in front of the
       ALIGN row that changes the map.
     - ``dv/unit/ml`` check of the word after every SKIP row. Partner
       ``partner_skip_row_sleep`` sweeps a fall of the lane count across a
       due SKIP row, decides the sleep in the row end that plans the SKIP row
       in 24 of 41 rounds on each of its two seeds, and checks that ALIGN
       follows every SKIP word at the pins
   * - 55
     - One lane mapped, a SKIP row due, and a wake decided in the same row end
       in which the SKIP row is planned, with a NACK taken in the next cycle.
       The SKIP row and the ALIGN row forced behind it were planned outside
       the hold, the ALIGN row behind a SKIP withholds the new intent, and
       the first row of the wake then passed the hold in the row after. Three
       rows without data lay between the NACK and the resent SDF, 28 cycles
       on one lane, 24 on two and 20 on three.
     - Target miss
     - The first row of a wake waits in a resend like any other ALIGN row, and
       the lanes' transmit standby requests wait with it. Only a join passes
       the hold, so the case gives 24 cycles on one lane.
     - Not covered by a test of the project. The case needs a wake decided in
       the row end of a due SKIP row and a NACK one cycle later, which no top,
       partner or unit test places
   * - 56
     - With the early START load, RETRY is ready in the cycle after the NACK
       is taken, so for a NACK taken in phase 0 the row planned in the phase
       3 before it holds the first pull that could take RETRY. A health ALIGN
       row planned there and one join in the window give 24 cycles on one
       lane, 20 on two and 16 on three. The target is met with no margin, and
       the first design figures (21, 17 and 15) had left that row out.
     - Minor
     - The specification's worst case is 24 cycles on one lane. Any further
       row let through the hold would miss the target.
     - Partner ``partner_nack_align_join`` places a periodic ALIGN row
       planned right before a NACK taken in phase 0, with one join in the
       window, and measures 24 cycles on one lane at the pins when the join
       falls between RETRY and the resent SDF
   * - 57
     - With a count below 4, a waking lane whose PHY never acknowledges counted
       as a lane in ``have`` for good, so a raise from one lane to two or
       three with lane 1 stuck never woke the lane that replaces it.
     - Target miss
     - A wake whose PHY has not acknowledged 64 rows after it started no
       longer counts, and the next lane is woken. That lane still starts about
       256 cycles late (map 01101 410 cycles after a raise to three), because
       the specification gives no PHY wake time from which a shorter time-out
       could be derived.
     - ``dv/unit/ml`` stuck case at a count of 3 with lane 1 stuck
   * - 58
     - A SKIP row planned in the row end that decides a wake pushes the ALIGN
       row with the intent one row later, and with the requests now following
       that row, the PHY requests fall two rows (8 cycles) later. Clock
       tolerance said that a SKIP row never delays a wake.
     - Minor
     - The specification now says that a SKIP row never lengthens the
       controller's part, and that a wake decided in the row end of a SKIP row
       starts with the next row, its requests with it.
     - Not covered exactly. ``skip_in_wake`` places the due SKIP point on the
       ALIGN row that starts a wake and on the rows around it. Whether one of
       its cases lands in the row end that decides the wake was not checked
   * - 59
     - A lane still inside its 12-row sleep hold when the count is raised is
       woken up to 11 rows after the other lanes of the same write, so its
       first data word comes up to about 44 cycles later than its PHY wake
       time plus 64 cycles, counted from the first request of the write.
     - Minor
     - No change to the hold, which keeps a wake intent from passing a STANDBY
       word. The specification states that such a lane is woken when its hold
       ends and can start later than the others.
     - Not covered by a test
   * - 60
     - Orderly sleep on a skewed link, first design of the repair, with a mark
       that fell at the receiver's wake. A disable of the slept lane, or a
       signal detect that falls and rises again, inside the deskew's lag (up to
       the skew plus 3 cycles) cleared the mark. The check went back to the
       lagging map, and every other sleeping receiver was woken and stayed
       awake.
     - Minor
     - The mark stays through a wake and a disable and falls only when the lane
       is healthy again or a good ALIGN word on it maps it.
     - ``dv/unit/lane`` mark through a wake and a disable. The ML orderly
       sleep case runs neither inside the lag
   * - 61
     - Two SDF or SBF words of one retry slot can start in one row. On four
       lanes the framer takes the first SDF of frame s in cycle P, the last
       pull of a row, a NACK naming frame s-1 is taken in P or P+1, and the
       early START load puts the resent SDF of s right behind RETRY. Lane 0
       takes the first SDF in P+1, lanes 1 and 2 RETRY and the resent SDF
       (data word 0 of the cut frame, RETRY and the resent SDF on lanes 1 to 3
       when the NACK came in P+1), and all start at the strobe in P+5. When
       lane 0 does not start its word (its ``lane_enable`` bit cleared after
       the row was planned, or the lane out of ACTIVE), the row marks the
       first transmission owed for slot s from its first START, but classifies
       the second START with the slot's mark from the flop, which is still
       clear. The SDF on the PHY counts in FRAMES_RESENT and the frame is
       never counted in VC_TX_FRAMES. With the mark already set, for example
       after the framer replaced the first SDF of s by IDLE at link-down and
       the resume resends s, both SDFs start and VC_TX_FRAMES counts the frame
       twice. Main has the case, and the change to ``o_tx_row_sent`` and
       ``o_sdf_slot`` keeps it.
     - Minor
     - Fixed. When the two STARTs of a row carry the same slot, the second
       one reads the mark as the first one leaves it (not started and a first
       transmission) in place of the slot's flop. This is one slot compare on
       flops in the cycle of the classification.
     - ``partner_counters_same_frame_row`` (seed 62) reaches the case. Before
       the fix 7 of its 307 trials counted the frame in FRAMES_RESENT only,
       and after it every trial agrees with the pins. Its port monitor now
       cuts a frame at an empty slot, and the test passes.
       ``partner_counters_twice_in_row`` (seed 63) starts a resumed frame
       twice in one row, with no start word of it before the link-down, in
       16 of 173 trials, and the counters agree with the pins in every
       trial. The unit test
       ``tb_tx_count`` drives the first and the resent START of one slot in
       one row, with the first one sent or lost by its lane
   * - 62
     - The change stops counting a word that a lane does not start after its
       ``lane_enable`` bit was cleared, but Statistics in the register
       specification says that such a word is counted, and the README and the
       verification plan list it as a known issue. A test written from the
       specification would fail the corrected design. The wording "a lane in
       ACTIVE starts it" also differs from the new flag in one case. A lane
       whose state leaves ACTIVE in the cycle before the strobe still shows
       ``o_active``, starts its row word and is counted.
     - Minor
     - Fixed with the RTL. Statistics counts a word when its lane starts it
       on the PHY, and a word that its lane does not send because the lane has
       left ACTIVE or its ``lane_enable`` bit was cleared is not counted.
       Framer word order gives the last cycle in which a lane that leaves
       ACTIVE or loses its enable still sends the word taken for it.
       The sentence on a cleared ``lane_enable`` bit and the known issue are
       gone.
     - ``partner_counters_lane_enable`` (seeds 60 and 61), which counted 2 to
       7 more SDF and SBF words than left the pins on the old RTL, on nine
       seeds
   * - 63
     - Question on the lane flag ``o_tx_row_sent``: can it disagree with the
       word started on the PHY? Cases worked through ``gsl_lane`` and
       ``gsl_lane_tx``: a block reset in the strobe cycle (no word, flag
       reset), a reset in mid-word (the word is cut, and the counters are
       reset with it), a strobe with STANDBY pending and the quiet rows after
       it, a SKIP row, ``lane_enable`` falling in the strobe cycle
       (``tx_on_r`` is a flop, so the word starts and the flag is high) or
       earlier (no word, ``o_active`` still high), the bit written back while
       ``stopping_r`` holds (still no word), the state leaving ACTIVE in the
       cycle before the strobe (``o_active`` still high, the row word starts),
       and a lane entering ACTIVE (its own LANE_STATE word until
       ``o_active`` rises).
     - No fault
     - No change to the lane part. The flag is the row-word select of the word
       mux taken with ``start``, so the flag and the symbols follow one term.
       ``gsl_top`` must register its per-lane START and RETRY decode in the
       strobe cycle. Decoding the lane words one cycle later reads the next
       row, because on four lanes the phase-0 pull reloads lane 0 in the
       strobe cycle and every lane outside the row's data lanes is loaded with
       its ALIGN word then.
     - ``dv/unit/lane`` compares the flag with the PHY symbols on every row
       of its three lanes, and its row sent case covers data, SKIP and
       STANDBY rows, rows without a word, the enable cleared at each phase
       and resets around a strobe. ``a_row_sent_word`` and
       ``a_row_word_flagged`` in ``gsl_lane`` and ``a_row_sent`` in
       ``gsl_top`` (now in ``gsl_tx_count``) run in every lane, top and
       partner test
   * - 64
     - Question on the tag FIFO popped one cycle after the strobe: can a tag
       meet the wrong lane word? On four lanes the pulls of the next row begin
       in the strobe cycle, so one START can be pushed before the pop. It goes
       behind the row's tags, and the pop takes the registered count from the
       front. The FIFO then holds at most three tags, within its four entries
       and the room assertion, and ``a_row_tags`` still holds at the strobe. A
       block reset clears the tags, the marks and the counters together. A
       restart or resume comes only at the entry to UP after an INIT exchange,
       so none falls between the strobe and the classification of a START
       taken before the link left UP. A mark set after the restart's clear
       would be overwritten by the first START of the next frame of that slot
       before it is read. A START that the framer replaces by IDLE never
       enters the FIFO and sets its mark directly.
     - No fault
     - No change beyond row 61. The event registers must take the delayed
       strobe in place of ``row_strobe``.
     - Worked through ``gsl_top``, ``gsl_ml_tx``, ``gsl_framer`` and
       ``gsl_link_ctrl`` on main. ``a_row_tags`` checks the tag count at each
       pop and ``a_tag_room`` the depth in every top and partner test. Both
       moved with the counting into ``gsl_tx_count``, whose unit test
       ``tb_tx_count`` also runs them
   * - 65
     - Question on ``o_sdf_slot``. On main a NACK taken in the cycle in which
       the framer takes a START sets ``last_sent`` to the NACK's base, so the
       START is tagged with the slot before its own (the NACK names frame s-1,
       the first SDF of s is taken, and the tag reads s-1). A first SDF of s
       lost by its lane then leaves the mark on slot s-1, and the frame's next
       SDF counts in FRAMES_RESENT.
     - Minor
     - Fixed by the change. ``o_sdf_slot`` is registered from the slot of the
       popped item beside ``o_sdf_vc`` and ``o_sdf_bcast``, and a NACK does
       not change it. A restart or resume never meets a pop, because the
       framer takes items only while the link is up and both come only while
       it is down. Two START pops are at least two cycles apart, with RETRY
       between them, and each has its own registered slot. An SBF carries its
       slot in the same way.
     - ``partner_counters_nack_link_down`` (seeds 1 and 38), which failed on
       the old RTL with a frame of VC 5 or 7 counted in FRAMES_RESENT. The
       retry transmitter's unit test checks ``o_sdf_slot`` on every START,
       24 of them popped in the cycle of a processed NACK
   * - 66
     - Question: do the same causes occur elsewhere? ``o_last_sent`` otherwise
       feeds only the framer's SIF, where the NACK's base after a processed
       NACK is the protocol's rule. ``o_active`` otherwise feeds the
       multi-lane transmitter's start guard and wake logic, the multi-lane
       receiver and the status register, none of which counts started words.
       The VC buffer release and the MAC's bandwidth counters act on the
       framer's take of a first START, where the interface specification
       places them, and the retry buffer keeps the frame.
     - No fault
     - No change.
     - Searched in ``rtl/`` on main
   * - 67
     - ``wake_lead`` below 5 rows. A SKIP row is planned in the row end just
       before a NACK taken in phase 0, with the ALIGN row forced behind it.
       A lane whose PHY wakes after the SKIP row was planned reaches the end
       of its short lead within the next three rows, and its join falls
       between RETRY and the resent SDF. Three rows without data then lie
       in the NACK's window, 28 cycles on one lane.
     - Target miss below the default setting
     - None. At the default of 13 rows no SKIP row is planned while a waking
       lane's PHY is awake, and a lead cannot end inside the window. Listed
       in the README's known issues.
     - Worked from the RTL, not simulated. No test places the case
