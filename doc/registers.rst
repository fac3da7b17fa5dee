Registers
---------

You configure and watch the block through its APB4 slave. The register block
holds the configuration that every unit reads, shows the link and lane status,
collects interrupt causes and keeps the statistics counters. The C header
``sw/gsl_regs.h`` gives every offset below, and a mask and a shift for every
field, under the same names in upper case with the prefix ``GSL_``.

After block reset every register holds its reset value. These values bring the
link up with no software: the link is enabled, all five lanes are enabled, four
lanes are mapped, every VC is enabled at priority 0 with 64-word frames, and
the schedule allows every VC in every slot.

Access
~~~~~~

Every register is 32 bits wide. ``i_apb_paddr`` is a byte address and its two
low bits are ignored. ``pprot`` is not decoded.

Every access completes with zero wait states once the block is out of reset.
``o_apb_pready`` is low during block reset and rises in the first cycle after
it, so an access whose setup phase is in the first cycle after reset completes
in the next cycle and sees the reset values. An access phase that is already
waiting when the reset ends completes one cycle later.

A read returns the register as it was in the cycle of the setup phase. A write
takes effect at the end of the access phase, and the units see the new value
from the next cycle. ``o_apb_prdata`` and ``o_apb_pslverr`` are zero outside
an access phase, and ``o_apb_prdata`` is zero during a write.

Accesses can follow each other with no idle cycle. A read whose setup phase
comes straight after the access phase of a write to the same register returns
the written value.

An address that the map below does not name sets ``o_apb_pslverr``. A read of
it returns zero and a write to it changes nothing. A write to a read-only
register is ignored and does not set ``o_apb_pslverr``.

The access types are:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RW
     - Read and write. A write changes only the bytes whose ``pstrb`` bit is
       set. Reserved bits read as zero and ignore writes.
   * - RO
     - Read only.
   * - WO
     - Write only. The field reads as zero.
   * - W1C
     - Set by hardware. Writing one clears the bit, in the bytes whose
       ``pstrb`` bit is set.
   * - RC
     - Counter. Any write clears the whole counter, whatever ``pwdata`` and
       ``pstrb`` hold.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 14 42

   * - Offset
     - Name
     - Type
     - Reset
     - Contents
   * - ``000``
     - ID
     - RO
     - ``4753_4C43``
     - Identification, "GSLC" in ASCII
   * - ``004``
     - VERSION
     - RO
     - ``0805_0100``
     - Version and sizes
   * - ``008``
     - CTRL
     - RW, WO
     - ``0000_0001``
     - Link enable and link soft reset
   * - ``00C``
     - LANE_ENABLE
     - RW
     - ``0000_001F``
     - Lane enables
   * - ``010``
     - LANE_COUNT
     - RW
     - ``0000_0104``
     - Mapped lane count
   * - ``014``
     - LANE_POLICY
     - RW
     - ``0000_CDE6``
     - Lane-count policy thresholds
   * - ``018``
     - LANE_TIMING
     - RW
     - ``4000_1000``
     - Lane-count policy window and dwell
   * - ``01C``
     - LANE_ERROR
     - RW
     - ``0000_4010``
     - Lane error threshold and leak
   * - ``020``
     - WAKE
     - RW
     - ``0000_800D``
     - Wake lead and join guard
   * - ``024``
     - VC_ENABLE
     - RW
     - ``0000_00FF``
     - VC enables
   * - ``028``
     - WAIT_TIMEOUT
     - RW
     - ``0000_0100``
     - Partial frame wait
   * - ``02C``
     - ACK
     - RW
     - ``0100_0104``
     - ACK coalescing
   * - ``030``
     - NACK_REPEAT
     - RW
     - ``0000_0200``
     - NACK repeat interval
   * - ``034``
     - INIT_INTERVAL
     - RW
     - ``0000_0040``
     - INIT interval
   * - ``038``
     - SCHEDULE_SLOTS
     - RW
     - ``0000_0100``
     - Schedule slots in use
   * - ``03C``
     - BCAST_ACCEPT
     - RW
     - ``0400_0000``
     - Broadcast acceptance limits
   * - ``040``
     - BCAST_RATE
     - RW
     - ``0000_0040``
     - Broadcast grant interval
   * - ``080``
     - STATUS
     - RO
     - ``0000_0002``
     - Link status
   * - ``084``
     - LANE_STATUS
     - RO
     - ``0000_0000``
     - Lane status and lane maps
   * - ``088``
     - LANE_PARTNER
     - RO
     - ``0000_0000``
     - Partner's receive health bitmap
   * - ``08C``
     - LANE_STATE
     - RO
     - ``0000_0000``
     - Lane states
   * - ``090``, ``094``
     - VC_CREDIT0, VC_CREDIT1
     - RO
     - ``0000_0000``
     - Flow-control credits of VCs 0 to 3 and 4 to 7
   * - ``098``
     - VC_STATUS
     - RO
     - ``0000_0000``
     - Babbling VCs
   * - ``09C``
     - LANE_POWER
     - RO
     - ``0004_1F1F``
     - Lanes in standby and lane count in use
   * - ``0A0``
     - IRQ_STATUS
     - W1C
     - ``0000_0000``
     - Interrupt status
   * - ``0A4``
     - IRQ_ENABLE
     - RW
     - ``0000_0000``
     - Interrupt enables
   * - ``0A8``
     - SCHEDULE_STATUS
     - RO
     - ``0000_0000``
     - Current schedule slot
   * - ``0AC``
     - ECC_CAPTURE
     - RO, W1C
     - ``0000_0000``
     - Location of an ECC error, see `ECC error capture`_
   * - ``100`` + 4n
     - VC_CONFIG(n)
     - RW
     - ``0000_4000``
     - Priority and maximum frame length of VC n, n = 0 to 7
   * - ``120`` + 4n
     - VC_BANDWIDTH(n)
     - RW
     - ``0000_2000``
     - Bandwidth reservation of VC n, n = 0 to 7
   * - ``200`` + 16n
     - LANE_CODE_ERRORS(n)
     - RC
     - ``0000_0000``
     - Code errors of lane n, n = 0 to 4
   * - ``204`` + 16n
     - LANE_ALIGN_ERRORS(n)
     - RC
     - ``0000_0000``
     - Alignment errors of lane n
   * - ``208`` + 16n
     - LANE_WORD_ERRORS(n)
     - RC
     - ``0000_0000``
     - Lane word check errors of lane n
   * - ``20C`` + 16n
     - LANE_HEALTH_LOSSES(n)
     - RC
     - ``0000_0000``
     - Health losses of lane n
   * - ``280`` to ``2D4``
     - Link counters
     - RC
     - ``0000_0000``
     - See `Statistics`_
   * - ``300`` + 32n to ``318`` + 32n
     - VC counters
     - RC
     - ``0000_0000``
     - See `Statistics`_, n = 0 to 7
   * - ``400`` + 4n
     - SCHEDULE(n)
     - RW
     - ``FFFF_FFFF``
     - Schedule entries 4n to 4n + 3, n = 0 to 63

Offsets and reset values are hexadecimal. Every other offset up to ``FFC`` is
unmapped, including ``250`` to ``27C``, ``2D8`` to ``2FC`` and ``31C`` + 32n.

Configuration
~~~~~~~~~~~~~

Bit ranges are given as high:low. The units that read each field are described
in the sections the field names lead to. The rules by which ``lane_count``,
``sched_slots`` and ``vc_max_frame`` store another value than the one written
apply to the field as the write leaves it after the byte strobes. Only
``sched_slots`` spans two bytes, so a one-byte write that would leave 257 to
511 there also stores 256.

.. list-table::
   :header-rows: 1
   :widths: 16 10 24 10 40

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - VERSION
     - 7:0
     - ``version_minor``
     - 0
     - Minor version
   * -
     - 15:8
     - ``version_major``
     - 1
     - Major version
   * -
     - 19:16
     - ``version_lanes``
     - 5
     - Lanes, the spare included
   * -
     - 27:24
     - ``version_vcs``
     - 8
     - Virtual channels
   * - CTRL
     - 0
     - ``link_enable``
     - 1
     - The link may start. Clearing it holds the link down.
   * -
     - 1
     - ``link_soft_reset``
     - 0
     - WO. Writing one gives a link soft reset. The block acts on it in the
       cycle after the access phase.
   * - LANE_ENABLE
     - 4:0
     - ``lane_enable``
     - ``1F``
     - Bit k enables lane k.
   * - LANE_COUNT
     - 2:0
     - ``lane_count``
     - 4
     - Mapped lane count, 1 to 4, and 0 is taken as 4. A write of 5 to 7 is
       stored as 4.
   * -
     - 8
     - ``lane_count_fixed``
     - 1
     - The lane count is fixed at ``lane_count``. When clear, the lane-count
       policy chooses it.
   * - LANE_POLICY
     - 7:0
     - ``lane_up_threshold``
     - 230
     - Add-lane threshold in 1/256 of the capacity of the current count
   * -
     - 15:8
     - ``lane_down_threshold``
     - 205
     - Remove-lane threshold in 1/256 of the capacity of one lane fewer
   * - LANE_TIMING
     - 15:0
     - ``lane_window``
     - 4,096
     - Policy window in cycles
   * -
     - 31:16
     - ``lane_dwell``
     - 16,384
     - Shortest time between two lane-count changes, in cycles
   * - LANE_ERROR
     - 7:0
     - ``error_threshold``
     - 16
     - Error count at which a lane is unhealthy
   * -
     - 15:8
     - ``error_leak``
     - 64
     - Received words per leak of one error, 0 for no leak
   * - WAKE
     - 7:0
     - ``wake_lead``
     - 13
     - Rows of ALIGN words on a waking lane before its join
   * -
     - 15:8
     - ``join_guard``
     - 128
     - Rows after a join, and after a lane enters ACTIVE, in which the
       partner's report of the lane is ignored
   * - VC_ENABLE
     - 7:0
     - ``vc_enable``
     - ``FF``
     - Bit v enables VC v for grants.
   * - WAIT_TIMEOUT
     - 15:0
     - ``wait_timeout``
     - 256
     - Cycles a partial frame waits before it is eligible
   * - ACK
     - 2:0
     - ``ack_frames``
     - 4
     - Accepted frames per ACK, 1 to 7, and 0 is taken as 1
   * -
     - 8
     - ``ack_on_sif``
     - 1
     - Send an ACK on a matching SIF.
   * -
     - 31:16
     - ``ack_timer``
     - 256
     - Cycles from the first unacknowledged frame to its ACK
   * - NACK_REPEAT
     - 15:0
     - ``nack_repeat``
     - 512
     - Cycles between repeated NACKs
   * - INIT_INTERVAL
     - 15:0
     - ``init_interval``
     - 64
     - Cycles between INIT words
   * - SCHEDULE_SLOTS
     - 8:0
     - ``sched_slots``
     - 256
     - Schedule slots in use, 1 to 256. A write of 0 or of more than 256 is
       stored as 256.
   * - BCAST_ACCEPT
     - 15:0
     - ``bc_min_interval``
     - 0
     - Minimum age of a channel, in broadcast time units, for a broadcast from
       the same port
   * -
     - 31:16
     - ``bc_timeout``
     - 1,024
     - Age of a channel, in broadcast time units, after which a broadcast from
       either port is accepted. The reset value is 2^(``BC_STAMP_W`` - 2) when
       that is less than 1,024.
   * - BCAST_RATE
     - 15:0
     - ``bc_tx_interval``
     - 64
     - Cycles between two broadcast grants
   * - VC_CONFIG(n)
     - 2:0
     - ``vc_priority``
     - 0
     - Priority of VC n, 7 highest
   * -
     - 14:8
     - ``vc_max_frame``
     - 64
     - Maximum frame length of VC n in words, 1 to 64. A write of 0 or of more
       than 64 is stored as 64.
   * - VC_BANDWIDTH(n)
     - 15:0
     - ``vc_bandwidth``
     - ``2000``
     - Bandwidth reservation of VC n as a fraction of the link, in units of
       2^-16
   * - SCHEDULE(n)
     - 8b+7:8b
     - ``sched_entry``
     - ``FF``
     - VC mask of schedule entry 4n + b, b = 0 to 3. Bit v allows VC v.

Status
~~~~~~

Status registers show the units' state as it was in the cycle of the setup
phase. Their reset values are the states that the units hold during block
reset, so LANE_POWER shows every lane in standby and four lanes in use until
the lanes wake.

.. list-table::
   :header-rows: 1
   :widths: 16 10 24 50

   * - Register
     - Bits
     - Field
     - Description
   * - STATUS
     - 0
     - ``link_up``
     - The link is up.
   * -
     - 1
     - ``link_fresh``
     - The fresh flag that this side sends in INIT.
   * -
     - 2
     - ``tx_polarity``
     - The sender's polarity P.
   * -
     - 3
     - ``rx_polarity``
     - The polarity Q that the receiver expects.
   * -
     - 4
     - ``rx_error_state``
     - The receiver is in a NACK episode.
   * -
     - 12:8
     - ``outstanding``
     - Frames in the retry buffer, 0 to 16.
   * - LANE_STATUS
     - 4:0
     - ``lane_active``
     - Bit k is set while lane k is ACTIVE.
   * -
     - 12:8
     - ``lane_rx_healthy``
     - This side's receive health of each lane.
   * -
     - 20:16
     - ``tx_map``
     - Transmit lane map.
   * -
     - 28:24
     - ``rx_map``
     - Receive lane map, as the partner announced it.
   * - LANE_PARTNER
     - 4:0
     - ``partner_health``
     - The partner's latest receive health bitmap.
   * - LANE_STATE
     - 4k+2:4k
     - ``lane_state``
     - State of lane k, k = 0 to 4, coded as in LANE_STATE words.
   * - VC_CREDIT0, VC_CREDIT1
     - 8v+7:8v
     - ``tx_credit``
     - Transmit credit of VC v (VC_CREDIT0) or VC v + 4 (VC_CREDIT1), FCT
       count minus frames granted, modulo 256.
   * - VC_STATUS
     - 7:0
     - ``vc_babbling``
     - Bit v is set while VC v's bandwidth credit counter is at its lower
       limit.
   * - LANE_POWER
     - 4:0
     - ``lane_tx_asleep``
     - Bit k is set while the PHY transmitter of lane k acknowledges standby.
   * -
     - 12:8
     - ``lane_rx_asleep``
     - Bit k is set while the PHY receiver of lane k acknowledges standby.
   * -
     - 18:16
     - ``lane_count_now``
     - Lane count that the transmitter uses now, 1 to 4, whether fixed or
       chosen by the lane-count policy.
   * - SCHEDULE_STATUS
     - 7:0
     - ``sched_slot``
     - Current schedule slot, 0 to ``sched_slots`` - 1.

Interrupts
~~~~~~~~~~

A cause sets its bit in IRQ_STATUS in the cycle after it occurs. IRQ_ENABLE has
the same layout, and ``o_irq`` is high in every cycle in which some bit is set
in both. A cause that occurs in the access phase of a write that clears its bit
leaves the bit set, so no interrupt is lost.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Bit
     - Field
     - Cause
   * - 0
     - ``irq_link_up``
     - The link came up.
   * - 1
     - ``irq_link_down``
     - The link left the up state.
   * - 2
     - ``irq_lane_unhealthy``
     - A lane's receive health loss was counted in LANE_HEALTH_LOSSES.
   * - 3
     - ``irq_ecc_double``
     - A double-bit ECC error in a VC buffer, in the retry buffer, in the
       broadcast filter table or in a broadcast queue.
   * - 4
     - ``irq_ecc_single``
     - A corrected ECC error in a VC buffer, in the retry buffer, in the
       broadcast filter table or in a broadcast queue.
   * - 5
     - ``irq_credit_violation``
     - A received frame exceeded its VC's credits.
   * - 6
     - ``irq_nack_received``
     - A NACK was received.
   * - 7
     - ``irq_nack_sent``
     - A NACK episode started.
   * - 8
     - ``irq_frame_error``
     - A frame CRC error, a structure error or a control word CRC error.
   * - 9
     - ``irq_restart``
     - The link layer restarted.
   * - 10
     - ``irq_resync``
     - A credit resynchronization took place.
   * - 11
     - ``irq_bcast_loss``
     - A broadcast from either port was rejected by the filter, or a
       broadcast counted in BCAST_DROPPED was dropped. Broadcasts that a
       restart drops raise ``irq_restart`` only.
   * - 12
     - ``irq_vc_babbling``
     - A VC's bandwidth credit counter reached its lower limit.

ECC error capture
~~~~~~~~~~~~~~~~~

ECC_CAPTURE names the RAM and the word of an ECC error, so you can find a
failing location that the counters only count. It captures an error while it
holds none or holds a correctable one, so it shows the latest correctable error
until an uncorrectable error arrives. An uncorrectable error is then held until
you clear the register, and a further uncorrectable error at another word sets
``ecc_overflow`` and is not captured. The held word found bad again, for
example when a frame is resent, does not set ``ecc_overflow``.

To clear the register, write back the value you read. A write with bit 31 set
and ``pstrb`` bit 3 set clears the whole register when its bits 30 and 29
equal ``ecc_uncorrectable`` and ``ecc_overflow`` in the access phase, and is
ignored otherwise. An uncorrectable error or an overflow that arrived after
your read is therefore kept, and you see it at the next read.

Errors are taken in the cycle after the RAM's read word is checked, and a read
whose setup phase is two or more cycles later shows them. An error taken in the
setup phase or the access phase of the clearing write is captured after the
clear, so it is not lost. When several units report an error in one cycle, an
uncorrectable error goes ahead of a correctable one, and then the lower
``ecc_source`` code goes first. A unit that sees several errors in one cycle
reports one of them by the same order, and then the lowest VC, and sets the
report's lost bit when it leaves an uncorrectable error out. An uncorrectable
error of that cycle that is
not captured sets ``ecc_overflow`` when the register then holds an
uncorrectable error. This includes an uncorrectable error that a unit leaves
out of its report because it reports another error of the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Description
   * - 9:0
     - ``ecc_address``
     - Word address in the RAM: the word of a VC buffer (0 to 255), the word of
       the retry buffer (0 to 1,023), the channel of the broadcast filter table
       (0 to 255) or the entry of a broadcast queue.
   * - 14:12
     - ``ecc_vc``
     - VC of a VC buffer, zero for every other RAM.
   * - 18:16
     - ``ecc_source``
     - 0 VC transmit buffer, 1 VC receive buffer, 2 retry buffer, 3 broadcast
       filter table, 4 broadcast transmit queue, 5 broadcast receive queue.
   * - 29
     - ``ecc_overflow``
     - An uncorrectable error was not captured, because one was held or
       another was captured in the same cycle.
   * - 30
     - ``ecc_uncorrectable``
     - The captured error was a double-bit error.
   * - 31
     - ``ecc_valid``
     - An error is captured. Writing one clears every field when bits 30 and
       29 of the write match the register, as described above.

A corrected error includes a word of a VC buffer or the retry buffer whose
three packet-end copies disagree while its code word is not uncorrectable. Such
a word counts once as a corrected error, whether or not its code word also had
a single-bit error. The broadcast queues' errors are shown here and set
``irq_ecc_single`` or ``irq_ecc_double`` in the cycle after the register takes
them, although no counter counts them.

Statistics
~~~~~~~~~~

Every counter is 32 bits and saturates at ``FFFF_FFFF``. It adds every event of
a cycle, so NACKS_IGNORED can rise by up to six in one cycle (one for each
lane's fast path and one for the deframer), BCAST_DROPPED by up to four (a link
broadcast without room to wait, a receive queue overflow and a double-bit error
in each broadcast queue) and BCAST_RESTART_DROPS by up to 16 (the retry slots), the most
broadcasts that one restart can drop. VC_ECC_SINGLE(n) and VC_ECC_DOUBLE(n)
rise by two when both buffers of VC n see an error in the same cycle. A write
to a counter clears it, and when the write's access phase falls in the cycle of
events, the write wins and those events are not counted. An event in the setup
phase of the write is counted and then cleared with the rest. An event in the
access phase of a read is counted, but the read returns the value from before
it.

VC_TX_FRAMES, BCAST_TX_FRAMES, FRAMES_RESENT and RETRIES_SENT count an SDF,
SBF or RETRY word when its lane starts it on the PHY, which is at the row after
the multi-lane transmitter takes the word from the framer. A word that the
framer replaces by IDLE at link-down, or that its lane does not send because
the lane has left ACTIVE or its ``lane_enable`` bit was cleared, is not
counted. When such a word was the SDF or SBF of a first transmission, the
frame's next SDF or SBF on the PHY counts as its first transmission and not in
FRAMES_RESENT. A restart drops the frame, so it is never counted.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Offset
     - Counter
     - Counts
   * - ``200`` + 16n
     - LANE_CODE_ERRORS(n)
     - Words received on lane n with a code error on any byte
   * - ``204`` + 16n
     - LANE_ALIGN_ERRORS(n)
     - Alignment errors on lane n
   * - ``208`` + 16n
     - LANE_WORD_ERRORS(n)
     - Lane words with a bad check on lane n
   * - ``20C`` + 16n
     - LANE_HEALTH_LOSSES(n)
     - Times lane n lost its receive health while in the receive map, or
       reached the error threshold
   * - ``280``
     - FRAME_CRC_ERRORS
     - Frames with a bad CRC-16
   * - ``284``
     - STRUCTURE_ERRORS
     - Frame structure errors and control words of an unknown type (12 to
       15). Data words and an end word that follow an error are skipped
       without counting, up to the next end word, SDF, SBF, SIF or RETRY. An
       SIF inside a frame ends the frame, so the next data word of that frame
       counts once more.
   * - ``288``
     - CTRL_CRC_ERRORS
     - Control words with a bad CRC-8
   * - ``28C``
     - NACKS_SENT
     - NACK episodes started by the receiver. A good frame, SIF or RETRY that
       the receiver treats as an error (a skipped sequence number, another
       polarity in NORMAL, an SIF that reports a frame not received, a RETRY
       in NORMAL) counts only here, and not in FRAME_CRC_ERRORS,
       STRUCTURE_ERRORS or CTRL_CRC_ERRORS.
   * - ``290``
     - NACKS_RECEIVED
     - NACKs processed by the sender
   * - ``294``
     - NACKS_IGNORED
     - NACKs ignored by the sender
   * - ``298``
     - RETRIES_SENT
     - RETRY words sent
   * - ``29C``
     - FRAMES_RESENT
     - Frames sent again after a NACK or a resume
   * - ``2A0``
     - RESTARTS
     - Link layer restarts
   * - ``2A4``
     - RESYNCS
     - Credit resynchronizations
   * - ``2A8``
     - RETRY_ECC_SINGLE
     - Corrected single-bit errors in the retry buffer
   * - ``2AC``
     - RETRY_ECC_DOUBLE
     - Double-bit errors in the retry buffer
   * - ``2B0``
     - BCAST_LOCAL_REJECTED
     - Local broadcasts rejected by the acceptance filter
   * - ``2B4``
     - BCAST_DROPPED
     - Broadcasts from the link dropped at a full receive queue or for want of
       the table slot, and broadcasts dropped for a double-bit error in a
       broadcast queue
   * - ``2B8``
     - BCAST_LINK_REJECTED
     - Broadcasts from the link rejected by the acceptance filter
   * - ``2BC``
     - BCAST_LOCAL_ACCEPTED
     - Local broadcasts accepted by the acceptance filter
   * - ``2C0``
     - BCAST_LINK_ACCEPTED
     - Broadcasts from the link accepted by the acceptance filter
   * - ``2C4``
     - BCAST_TX_FRAMES
     - Broadcast frames sent for the first time
   * - ``2C8``
     - BCAST_RX_FRAMES
     - Broadcast frames accepted by the retry receiver
   * - ``2CC``
     - BCAST_ECC_SINGLE
     - Corrected single-bit errors in the broadcast filter table
   * - ``2D0``
     - BCAST_ECC_DOUBLE
     - Double-bit errors in the broadcast filter table
   * - ``2D4``
     - BCAST_RESTART_DROPS
     - Broadcasts granted and not yet acknowledged when the link restarted,
       which the restart drops. The partner may have accepted some of them.
   * - ``300`` + 32n
     - VC_TX_FRAMES(n)
     - Data frames of VC n sent for the first time
   * - ``304`` + 32n
     - VC_RX_FRAMES(n)
     - Data frames of VC n accepted
   * - ``308`` + 32n
     - VC_TX_PACKETS(n)
     - Packets of VC n taken from its transmit port
   * - ``30C`` + 32n
     - VC_RX_PACKETS(n)
     - Packets of VC n delivered on its receive port
   * - ``310`` + 32n
     - VC_CREDIT_VIOLATIONS(n)
     - Credit violations on VC n
   * - ``314`` + 32n
     - VC_ECC_SINGLE(n)
     - Corrected single-bit errors in the buffers of VC n
   * - ``318`` + 32n
     - VC_ECC_DOUBLE(n)
     - Double-bit errors in the buffers of VC n
