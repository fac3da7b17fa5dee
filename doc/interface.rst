Grevillea-SLC interface specification
=====================================

Grevillea-SLC is a serial link controller that joins five lane PHYs to eight
virtual channels (VCs) and a broadcast channel. Four lanes carry data and the
fifth is a hot spare. Each lane moves one 8b/10b-decoded symbol per cycle, so
four lanes move one 36-bit link word per cycle at 575 MHz, which is
18.4 Gbit/s of raw link bandwidth. Every VC has its own AXI4-Stream port in each
direction, its own flow-control credits and a 256-word buffer on each side of
the link. Frames are protected by CRC-16 and resent on a NACK from the
receiver, so a packet reaches the far end exactly once and in order unless a
reset cuts it.

The block runs on one clock, ``i_clk``, with the synchronous active-low reset
``i_rst_n``. Every input is sampled and every output is driven on the rising
edge of ``i_clk``. This document describes what you see at the ports and on the
link, so that you can build a reference model and a link partner without the
RTL. The numbers it uses are collected in `Numbers`_ at the end. The register
fields are named in ``lower_case`` and are placed in `Registers`_.

::

   AXI4-S x8 --> VC TX buffers --> MAC --> retry TX --> framer --> ML TX --> lane TX x5 --> PHY
   bcast in  --> bcast TX -----/          (retry buffer)    ^                     |
                                                             | ACK, NACK, FCT      | NACK fast path
   AXI4-S x8 <-- VC RX buffers <-- deframer <-- ML RX (deskew) <-- lane RX x5 <-- PHY
   bcast out <-- bcast RX <------/    +--> retry RX
   APB4 <--> registers and statistics


Ports
-----

Clock, reset, tick and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Clock, 575 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - Block reset, active low, sampled on the clock edge.
   * - ``i_tick``
     - in
     - 1
     - Schedule tick. A one-cycle pulse advances the schedule slot. A tick
       held high for n cycles counts as n ticks.
   * - ``o_irq``
     - out
     - 1
     - Interrupt, active high level. It is high while any interrupt status bit
       is set together with its enable bit.

PHY lanes
~~~~~~~~~

Every PHY port is an array of five, indexed by lane number 0 to 4. Lane 4 is
the spare at start-up. One symbol is 8 bits and a K flag. Symbols of a lane are
sent and received in order, and byte 0 of a link word is the first symbol of
that word on the lane.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``o_phy_tx_symbol[l]``
     - out
     - 8
     - Transmit symbol, one per cycle while the lane transmitter is awake. It
       is zero while the transmitter is in standby or waking, and in reset
       except for the comma that marks a word cut by the reset (see
       `Block reset`_).
   * - ``o_phy_tx_k[l]``
     - out
     - 1
     - K flag of the transmit symbol. Zero while in standby or waking, and in
       reset except with the comma that marks a word cut by the reset.
   * - ``i_phy_rx_symbol[l]``
     - in
     - 8
     - Received symbol.
   * - ``i_phy_rx_k[l]``
     - in
     - 1
     - K flag of the received symbol.
   * - ``i_phy_rx_code_error[l]``
     - in
     - 1
     - The PHY could not decode the symbol (disparity or code error). The symbol
       value is then ignored and the word that holds it is a lane error.
   * - ``i_phy_rx_valid[l]``
     - in
     - 1
     - A symbol is present in this cycle. A cycle with valid low carries no
       symbol and is skipped. While a lane receiver is awake the PHY must keep
       valid high and may drop or repeat only SKIP words, as explained in
       `Clock tolerance`_.
   * - ``o_phy_tx_standby_req[l]``
     - out
     - 1
     - High asks the PHY transmitter to enter standby, low asks it to wake.
   * - ``i_phy_tx_standby_ack[l]``
     - in
     - 1
     - High means the PHY transmitter is in standby, low means it is awake and
       takes a symbol every cycle.
   * - ``o_phy_rx_standby_req[l]``
     - out
     - 1
     - High asks the PHY receiver to enter standby, low asks it to wake.
   * - ``i_phy_rx_standby_ack[l]``
     - in
     - 1
     - High means the PHY receiver is in standby, low means it is awake and
       delivers a symbol every cycle.
   * - ``i_phy_signal_detect[l]``
     - in
     - 1
     - The PHY receiver sees a signal. Low while the receiver is aligned makes
       the lane lose alignment.

The standby handshake is a four-phase handshake in each direction of each
lane. The block raises the request to ask for standby and the PHY raises the
acknowledge once it is in standby. The block drops the request to wake the PHY
and the PHY drops the acknowledge once it is awake. The block changes a request
only while the acknowledge equals it, so a request that changes its mind waits
for the PHY to finish the previous step. A transmitter sends symbols only while
its acknowledge is low, and a receiver uses symbols only while its acknowledge
is low. The PHY must send the symbol of every cycle in which its transmit
acknowledge is low, including the cycle in which the request rises.

The block holds every standby request high while it is in reset. After reset it
wakes every enabled lane by dropping both requests and waiting for both
acknowledges to fall. A disabled lane keeps both requests high.

VC streams
~~~~~~~~~~

There are eight AXI4-Stream slaves (transmit) and eight AXI4-Stream masters
(receive), indexed by VC number 0 to 7. The usual AXI4-Stream rules apply. A
transfer happens in a cycle in which TVALID and TREADY are both high, and a
master holds TVALID and its payload stable until the transfer.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_vc_tx_tvalid[v]``
     - in
     - 1
     - Transmit beat valid.
   * - ``o_vc_tx_tready[v]``
     - out
     - 1
     - The VC transmit buffer can take the beat. It is low while the buffer is
       full, so a VC whose words are not being sent takes 253 one-word beats
       before it falls. It does not depend on the link being up.
   * - ``i_vc_tx_tdata[v]``
     - in
     - 32
     - Beat data. ``tdata[7:0]`` is byte 0, the first byte of the beat.
   * - ``i_vc_tx_tkeep[v]``
     - in
     - 4
     - Byte enables. Must be ``1111`` on every beat but the last, where it is a
       run from byte 0 (``0001``, ``0011``, ``0111`` or ``1111``). Any other
       value is taken as ``1111``.
   * - ``i_vc_tx_tlast[v]``
     - in
     - 1
     - Last beat of a packet.
   * - ``i_vc_tx_tuser[v]``
     - in
     - 1
     - On the last beat, the packet ends in error (EEP). Ignored on other beats.
   * - ``o_vc_rx_tvalid[v]``
     - out
     - 1
     - Receive beat valid.
   * - ``i_vc_rx_tready[v]``
     - in
     - 1
     - The sink takes the beat.
   * - ``o_vc_rx_tdata[v]``
     - out
     - 32
     - Beat data, byte 0 in ``tdata[7:0]``.
   * - ``o_vc_rx_tkeep[v]``
     - out
     - 4
     - ``1111`` on every beat but the last, a run from byte 0 on the last.
   * - ``o_vc_rx_tlast[v]``
     - out
     - 1
     - Last beat of a packet.
   * - ``o_vc_rx_tuser[v]``
     - out
     - 1
     - On the last beat, the packet ended in error. Zero on other beats.

A packet has at least one byte. Each VC delivers its packets in the order they
were written, with the same bytes, and with ``tuser`` set on the last beat
exactly when the sender set it or the packet was cut (by a reset or an
uncorrectable memory error, see `Resets`_ and `Memory errors and upsets`_).

Broadcast streams
~~~~~~~~~~~~~~~~~

One AXI4-Stream slave takes local broadcasts and one master delivers
broadcasts from the link. A transfer is one whole broadcast. There is no TLAST
or TKEEP.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_bc_tx_tvalid``
     - in
     - 1
     - Local broadcast valid.
   * - ``o_bc_tx_tready``
     - out
     - 1
     - The broadcast unit takes the broadcast. Low while the transmit queue is
       full.
   * - ``i_bc_tx_tdata``
     - in
     - 64
     - Broadcast payload, 8 bytes, byte 0 in ``tdata[7:0]``.
   * - ``i_bc_tx_tuser``
     - in
     - 12
     - ``{type[2:0], LATE, channel[7:0]}``, that is channel in bits 7 to 0,
       LATE in bit 8 and type in bits 11 to 9.
   * - ``o_bc_rx_tvalid``
     - out
     - 1
     - Received broadcast valid.
   * - ``i_bc_rx_tready``
     - in
     - 1
     - The sink takes the broadcast.
   * - ``o_bc_rx_tdata``
     - out
     - 64
     - Broadcast payload as sent.
   * - ``o_bc_rx_tuser``
     - out
     - 12
     - ``{type[2:0], LATE, channel[7:0]}`` as sent.

APB4
~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_apb_psel``
     - in
     - 1
     - Select.
   * - ``i_apb_penable``
     - in
     - 1
     - Access phase.
   * - ``i_apb_pwrite``
     - in
     - 1
     - Write.
   * - ``i_apb_paddr``
     - in
     - 12
     - Byte address. Bits 1 and 0 are ignored.
   * - ``i_apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``i_apb_pstrb``
     - in
     - 4
     - Write byte strobes.
   * - ``i_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``o_apb_pready``
     - out
     - 1
     - High in every cycle outside reset, so every access has zero wait states.
   * - ``o_apb_prdata``
     - out
     - 32
     - Read data, valid in the access phase.
   * - ``o_apb_pslverr``
     - out
     - 1
     - High in the access phase of an access to an unmapped address.

Pin timing
~~~~~~~~~~

The layout is timed with these budgets at every pin of the block except
``i_clk``, in picoseconds from the rising edge of ``i_clk`` at the block's
flops. Your logic must meet them at both corners.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Budget
     - Value
   * - Input arrival, latest
     - 500 ps after the edge
   * - Input arrival, earliest (hold)
     - 50 ps after the edge
   * - Output required, latest (setup)
     - 500 ps before the next edge
   * - Output held, at least
     - 20 ps after the edge
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 4 fF


Link words
----------

A link word is 36 bits, ``{k[3:0], d[31:0]}``. Byte b is ``d[8b+7:8b]`` and
``k[b]`` is its K flag. Byte 0 goes first on a lane. In this document a word is
written as one hex digit for ``k`` and eight for ``d``, for example
``1_3D0000BC``.

A word that is not data starts with a comma in byte 0. There are three commas
and no other K code may appear in byte 0 of such a word.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Comma
     - Byte 0
     - Word
   * - K28.5
     - ``BC``
     - Control word. ``k`` is ``0001``.
   * - K28.1
     - ``3C``
     - ALIGN lane word. ``k`` is ``0001``.
   * - K28.7
     - ``FC``
     - End word (EDF after a data frame, EBF after a broadcast frame). ``k`` is
       ``0001``.

A comma symbol in byte 1, 2 or 3 of a word is an alignment error.

Control words
~~~~~~~~~~~~~

A control word carries a 4-bit type and a 12-bit field.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Byte
     - Contents
   * - 0
     - ``BC`` with K set
   * - 1
     - ``{type[3:0], field[11:8]}``
   * - 2
     - ``field[7:0]``
   * - 3
     - CRC-8 of ``{byte 2, byte 1, byte 0}``

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - Type
     - Code
     - Field
   * - IDLE
     - 0
     - zero
   * - SDF
     - 1
     - ``[2:0]`` VC
   * - SBF
     - 2
     - ``[7:0]`` broadcast channel, ``[8]`` LATE, ``[11:9]`` broadcast type
   * - SIF
     - 3
     - ``[7:0]`` sequence field of the last frame sent
   * - ACK
     - 4
     - ``[6:0]`` sequence number of the last good frame, ``[7]`` zero
   * - NACK
     - 5
     - ``[7]`` the polarity Q that the receiver expected, ``[6:0]`` sequence
       number of the last good frame
   * - FCT
     - 6
     - ``[10:8]`` VC, ``[7:0]`` cumulative FCT count
   * - RETRY
     - 7
     - ``[0]`` new polarity
   * - INIT
     - 8
     - ``[7:0]`` ``{Q, last good sequence number}``, ``[8]`` fresh, ``[9]``
       acknowledge, ``[10]`` credit resynchronization in a request or the
       echo of the partner's toggle in an acknowledge, ``[11]`` exchange
       toggle
   * - LANE_STATE
     - 9
     - ``[2:0]`` lane number, ``[6:4]`` lane state
   * - STANDBY
     - 10
     - zero
   * - SKIP
     - 11
     - zero

Types 12 to 15 are unknown codes, and a word with one of them is an error. Field
bits that the table does not name are sent as zero and ignored on receipt.
LANE_STATE, STANDBY and SKIP are lane words, consumed by the lane that receives them.
Every other control word belongs to the link layer. The lane states in
LANE_STATE words are DISABLED (0), WAKING (1), ALIGNING (2), STARTED (3) and
ACTIVE (4).

The CRC-8 uses the polynomial x^8+x^2+x+1 (``07``), an initial value of zero, no
reflection and no final XOR. The 24 bits ``{byte 2, byte 1, byte 0}`` are shifted
in most significant bit first, so bit 7 of byte 2 goes first and bit 0 of byte 0
(the comma) goes last. In each step the feedback is the CRC's bit 7 XOR the
input bit, the CRC shifts left by one, and it is XORed with ``07`` when the
feedback is one. A control word is good when its K flags are ``0001``, byte 0 is
``BC`` and byte 3 equals this CRC.

ALIGN words
~~~~~~~~~~~

An ALIGN word carries a 20-bit field in ``d[27:8]`` and a CRC-4 in
``d[31:28]``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Bits of d
     - Contents
   * - ``[7:0]``
     - ``3C`` with K set
   * - ``[12:8]``
     - Row index, the transmitter's row count modulo 32
   * - ``[17:13]``
     - Transmit lane map that applies from the next row, one bit per lane
   * - ``[22:18]``
     - Receive health bitmap of the sender, one bit per lane
   * - ``[27:23]``
     - Wake intent, the lanes the sender is waking
   * - ``[31:28]``
     - CRC-4 of ``d[27:8]``

The CRC-4 uses x^4+x+1 (``3``), initial value zero, no reflection and no final
XOR, with ``d[27]`` shifted in first and ``d[8]`` last, in the same way as the
CRC-8. An ALIGN word is good when its K flags are ``0001``, byte 0 is ``3C`` and
its CRC-4 matches.

The field has no room for a join row, so a lane's join is announced by the
ALIGN row that changes the map, as described in `Sleep and wake`_.

End words
~~~~~~~~~

An end word holds ``FC`` in byte 0, the frame's sequence field ``{polarity,
sequence number[6:0]}`` in byte 1, and the frame's CRC-16 in bytes 2 and 3
(``CRC[7:0]`` in byte 2, ``CRC[15:8]`` in byte 3). Its K flags are ``0001``.

Data words
~~~~~~~~~~

A data word has no comma in byte 0. A byte with its K flag clear is data. A
byte with its K flag set must be one of the packet markers below, and anything
else is a code error.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Marker
     - Code
     - Meaning
   * - EOP
     - K28.0, ``1C``
     - End of packet
   * - EEP
     - K28.2, ``5C``
     - End of packet in error
   * - FILL
     - K28.3, ``7C``
     - Unused byte after the end of a packet

Worked examples
~~~~~~~~~~~~~~~

The words below were computed by a short script that implements the rules
above, and the same values come out of the package's own functions in a
simulator.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Word
     - ``k_d`` in hex
   * - IDLE
     - ``1_3D0000BC``
   * - SDF for VC 3
     - ``1_D70310BC``
   * - NACK with Q = 1 and last good sequence number 5 (field ``085``)
     - ``1_FA8550BC``
   * - ACK of sequence number 5
     - ``1_A60540BC``
   * - SIF reporting polarity 0 and frame 127 (after a restart)
     - ``1_E47F30BC``
   * - FCT for VC 2 with count 4
     - ``1_490462BC``
   * - First INIT after block reset, fresh set, toggle 0, last good
       ``{0, 127}`` (field ``17F``)
     - ``1_BE7F81BC``
   * - The same with toggle 1 (field ``97F``)
     - ``1_167F89BC``
   * - ALIGN, row 0, map ``0F``, health ``1F``, intent ``00``
     - ``1_A07DE03C``
   * - ALIGN, row 5, map ``0F``, health ``1F``, intent ``10``
     - ``1_087DE53C``

Two complete data frames with their CRC-16:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Frame
     - Words
   * - VC 0, one data word ``04030201``, sequence field ``00``
     - ``1_6A0010BC``, ``0_04030201``, ``1_CCE600FC`` (CRC-16 ``CCE6``)
   * - VC 3, bytes ``11 22`` then EOP and FILL, sequence field ``85``
     - ``1_D70310BC``, ``C_7C1C2211``, ``1_09B585FC`` (CRC-16 ``09B5``)


Frames
------

The link layer sends three kinds of frame. Every word of the link stream
belongs to a frame, except the embedded control words described below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Frame
     - Words
   * - Data frame
     - SDF, 1 to 64 data words, EDF
   * - Broadcast frame
     - SBF, exactly 2 data words, EBF
   * - Idle frame
     - SIF, then IDLE words until the next frame, with SIF repeated at the SIF
       interval

Data and broadcast frames are sequenced, and they share one sequence space.
Control words are not sequenced. A data frame holds at most 64 data words
whatever the number of lanes.

ACK, NACK, FCT, RETRY, INIT and IDLE can be placed between any two words of a
frame as well as between frames. Such an embedded word carries its own CRC-8 and
is neither covered by the frame's CRC-16 nor counted in its length. The framer
embeds an IDLE word when a frame's next word is not ready, so you can see IDLE
inside a frame. SIF is never sent inside a frame.

RETRY aborts the frame in progress, which the receiver discards. The next frame
word after RETRY is the SDF or SBF of the resent frame.

CRC-16
~~~~~~

The CRC-16 uses x^16+x^12+x^5+1 (``1021``), an initial value of ``FFFF``, no
reflection and no final XOR. It runs over whole 36-bit words, bit 35 of
``{k, d}`` first and bit 0 last, in the same shift form as the CRC-8. It covers
the SDF or SBF word, every data word in order, and the end word with its two
CRC bytes taken as zero. Embedded control words are skipped. The frame's
receiver computes the same value and compares it with bytes 2 and 3 of the end
word.

Packets on the link
~~~~~~~~~~~~~~~~~~~

AXI4-Stream beats map one to one onto data words, ``tdata[7:0]`` onto byte 0. A
packet starts in byte 0 of a word. Frames do not align to packets, so a frame
can hold the end of one packet and the start of the next, and a long packet
spans several frames.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Last beat
     - Words on the link
   * - n = 1 to 3 bytes
     - One word: bytes 0 to n-1 data, byte n EOP (EEP when ``tuser`` is set),
       the rest FILL
   * - 4 bytes
     - The beat as a data word, followed by one extra word with EOP (or EEP) in
       byte 0 and FILL in bytes 1 to 3, that is ``k = 1111``,
       ``d = 7C7C7C1C``

The receive side holds one beat back, so it can set ``tlast`` and ``tkeep`` on
the right beat once it sees the word that ends the packet. The receiver takes
the first EOP or EEP in a word as the end of the packet and ignores the bytes
after it. An EOP or EEP in byte 0 of the word that follows a packet end marks
an empty packet, which the receiver drops. The block sends such a word only to
pad out a packet it has cut.

Framer word order
~~~~~~~~~~~~~~~~~

The framer sends one word whenever the multi-lane transmitter takes one. It
picks the first of these that is waiting:

#. RETRY
#. NACK
#. ACK
#. FCT
#. INIT
#. the next word of the current or next frame
#. the next idle word (IDLE inside a frame, SIF or IDLE outside)

There is one exception. Right after RETRY the framer sends the resent frame's
SDF or SBF, and any control word that is waiting goes out after it, embedded in
that frame. RETRY itself is held until the first word of the resent frame is
ready, so nothing lies between RETRY and that SDF in the word stream. From the
processing of a NACK until its RETRY has gone, the framer sends no SIF and
fills any gap with IDLE words. In the rows that the multi-lane transmitter
plans from the cycle in which a NACK is processed until the resent SDF has
gone, it starts no SKIP row and no ALIGN row other than a join (see
`Sleep and wake`_), and it starts no wake. A join goes at once, even between
RETRY and the SDF. Any other ALIGN row that falls due, the first row of a wake
included, waits until the SDF has gone. If the multi-lane transmitter has taken
no RETRY by the eighth row end after the cycle that follows the latest NACK's
processing, for example because the link has left UP, the wait ends at that
row end, and the rows that fell due are planned from the next one. A SKIP row
or an ALIGN row other than a join that would be planned in a cycle in which a
NACK word reaches the retry transmitter also waits, whether that NACK is
processed or not. A row planned before the processing cycle is sent as
planned, and the ALIGN row behind a SKIP row follows it. When there is nothing to resend, or the first
resend waits for credit after a resynchronization, RETRY goes at once and idle
frames or new frames may follow it.

The framer starts an idle frame with SIF whenever it has no frame word to send
outside a frame, and sends another SIF in place of the next idle word once the
SIF interval of IDLE words has gone since the last SIF. Embedded control words
do not count as idle words.

Before the link is up the framer sends only INIT and IDLE words, and no SIF,
because a partner that has already gone up would take the last-sent value of
the previous link as an error. The first idle word after link-up is an SIF.
The first word after block reset is IDLE. Frames
and the other link control words wait for the link to come up. A word chosen
while the link was up goes out only if it is taken in the first cycle after the
link leaves UP, and is otherwise replaced by IDLE unless it is INIT.

A word that the multi-lane transmitter takes starts on its lane's PHY at the
start of the first row that begins two or more cycles after it is taken. If
the lane has left ACTIVE, or its ``lane_enable`` bit has been cleared, by the
second cycle before that row starts, the word is not sent, and the lane sends
its own LANE_STATE word or nothing in its place. A write that clears the bit
therefore stops the word when its access phase is three or more cycles before
that row starts.


Retry protocol
--------------

The retry protocol recovers every lost or corrupted frame with NACKs from the
receiver. It follows the NACK-driven retry with a polarity bit described in
Quality of Service for High-Speed Interconnection Networks Onboard Spacecraft,
section 7.3.1.2, with the changes needed for lanes with skew and for a fast
NACK path.

The sequence field of a frame is 8 bits, a polarity bit in bit 7 and a 7-bit
sequence number. Sequence numbers count modulo 128 and at most 16 frames are
outstanding, so a window never wraps onto itself. Data frames and broadcast
frames share the sequence.

The sender holds a polarity P and every frame it sends, new or resent, carries
P. The receiver holds the polarity it expects, Q, and the sequence number G of
the last frame it accepted (the last good frame). In normal operation P equals
Q.

Sender
~~~~~~

The sender keeps these values.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Name
     - Meaning
   * - P
     - Sender polarity
   * - A
     - Last acknowledged sequence number
   * - E
     - Last sent sequence number, the last frame whose end word has gone out.
       After a NACK is processed it is the NACK's sequence number until resent
       frames go out again.
   * - S
     - Sequence number reported in SIF. It is the last frame whose SDF or SBF
       has gone out, and the NACK's sequence number after a NACK is processed
       until the first resent frame's SDF goes out.
   * - H
     - Newest frame whose SDF or SBF has gone out. A processed NACK resends
       every frame up to H.
   * - N
     - Next sequence number to assign to a grant

A NACK matches when its polarity equals P and its sequence number n lies in the
window from A to E, both included. An ACK matches when its sequence number lies
after A and no later than E. Windows are taken modulo 128.

.. list-table::
   :header-rows: 1
   :widths: 12 22 36 30

   * - State
     - Event
     - Action
     - Next state
   * - SEND
     - Grant of a new frame
     - The frame gets sequence number N and N advances.
     - SEND
   * - SEND
     - SDF or SBF of a frame goes out
     - S takes its sequence number.
     - SEND
   * - any
     - A tick cancels the newest grant, whose SDF has never gone out
     - N steps back to that frame's number and its slot is freed, so the
       sequence numbers on the link stay contiguous.
     - same
   * - any
     - Matching ACK a
     - Release frames A+1 to a and set A to a.
     - same
   * - any
     - ACK that does not match
     - Ignore it.
     - same
   * - any
     - Matching NACK n, frames n+1 to H exist
     - Release frames A+1 to n, set A, E and S to n, flip P, abort the frame
       on the wire and prepare to resend n+1 to H.
     - RESEND
   * - any
     - Matching NACK n, nothing after n has gone out
     - Release frames A+1 to n, set A, E and S to n, flip P, send RETRY(P).
     - SEND
   * - any
     - NACK that does not match
     - Ignore it and count it as ignored.
     - same
   * - RESEND
     - First resent frame ready at the framer, or waiting for credit
     - Send RETRY(P). A ready frame's SDF or SBF follows at once.
     - RESEND
   * - RESEND
     - SDF or SBF of a resent frame goes out
     - S takes its sequence number.
     - RESEND
   * - RESEND
     - End word of frame H goes out
     - Resume granted and new frames, which carry P.
     - SEND
   * - any
     - Link-up with resume, partner's last good ``{Q, G}``
     - Release frames up to G, set A, E and S to G, set P to Q and resend G+1
       to H. No RETRY is sent.
     - RESEND or SEND
   * - any
     - Link-up with restart
     - Drop every frame, set N to 0, P to 0 and A, E, S and H to 127.
     - SEND

A NACK at the acknowledged point frees nothing and resends every frame after it.
A frame granted before the NACK whose SDF has not gone out keeps its sequence
number and goes out after the resend as a first transmission with the new P.

A NACK can also be processed in the cycle a RETRY goes out, or after that RETRY
and before the resent SDF or SBF. The RETRY on the wire then carries the
polarity from before the flip, so the NACK is owed a RETRY of its own with the
new P. That RETRY goes out right in front of the first resent frame. When the
first resend waits for credit after a resynchronization, it goes at once like
the first one, and the resent frames follow later with no RETRY in front. The
partner's receiver discards the earlier RETRY because its polarity is old.
The retransmission starts within the time given in `Numbers`_, measured from the
last symbol of the NACK at the PHY receive port to the first symbol of the
resent frame's SDF at the PHY transmit port, for one to four lanes and any skew.

A NACK reaches the sender twice, once from the lane it arrived on (the fast
path) and once through deskew and the deframer, up to the skew plus 15 cycles
later. Each copy is checked on its own. Once the first copy has been processed
the second fails the polarity check and is counted as ignored, so the
ignored-NACK count rises by about one for every processed NACK.

Receiver
~~~~~~~~

An error is any of these: a code error or alignment error on a word, a control
word with a bad CRC-8, an unknown type, a frame structure error (data word
outside a frame, end word without a start, SDF or SBF inside a frame, SIF inside
a frame, a data frame with 0 or more than 64 data words, a broadcast frame
without exactly 2 data words), a frame with a bad CRC-16, and a credit violation
(`Flow-control credits`_). A frame is good when its structure and CRC-16 are
correct. The receiver acts on the polarity and sequence number in the end word
of a good frame.

The error action sends NACK(Q, G), that is the current Q in bit 7 and G in bits
6 to 0, flips Q, discards the frame in progress, withdraws any ACK that is
waiting and starts the repeat timer. The NACK goes out at once unless the
hold-off below delays it. The switch is a good RETRY, a good frame or an SIF
that carries the new polarity Q.

.. list-table::
   :header-rows: 1
   :widths: 13 30 37 20

   * - State
     - Event
     - Action
     - Next state
   * - NORMAL
     - Good frame, polarity Q, sequence G+1, credit present
     - Accept and commit it, set G, count it for ACK.
     - NORMAL
   * - NORMAL
     - Good frame with another polarity or sequence number
     - Error action.
     - WAIT
   * - NORMAL
     - Error
     - Error action.
     - WAIT
   * - NORMAL
     - SIF with polarity Q reporting G
     - Send ACK(G) when ``ack_on_sif`` is set.
     - NORMAL
   * - NORMAL
     - Other SIF
     - Error action.
     - WAIT
   * - NORMAL
     - RETRY
     - Error action. A correct sender never sends RETRY to a receiver in
       NORMAL.
     - WAIT
   * - WAIT
     - Frame, SIF or RETRY with the old polarity
     - Discard it silently.
     - WAIT
   * - WAIT
     - Error, including a bad frame
     - None, the NACK is already being repeated.
     - WAIT
   * - WAIT
     - Repeat timer expires
     - Send the same NACK again and restart the timer.
     - WAIT
   * - WAIT
     - RETRY with polarity Q
     - Stop repeating, discard the frame in progress.
     - SWITCHED
   * - WAIT or SWITCHED
     - Good frame, polarity Q, sequence G+1, credit present
     - Accept it.
     - NORMAL
   * - WAIT or SWITCHED
     - Good frame, polarity Q, other sequence number
     - Error action (a new episode).
     - WAIT
   * - WAIT or SWITCHED
     - SIF with polarity Q reporting G
     - Send ACK(G) when ``ack_on_sif`` is set.
     - NORMAL
   * - WAIT or SWITCHED
     - SIF with polarity Q reporting another frame
     - Error action.
     - WAIT
   * - SWITCHED
     - Frame, SIF or RETRY with the old polarity
     - Discard it silently.
     - SWITCHED
   * - SWITCHED
     - Error
     - Error action (a new episode).
     - WAIT
   * - SWITCHED
     - RETRY with polarity Q
     - Discard the frame in progress.
     - SWITCHED
   * - any
     - Link-up with restart
     - Set Q to 0 and G to 127, drop the frame in progress.
     - NORMAL
   * - any
     - Link-up with resume
     - Keep Q and G, drop the frame in progress, withdraw a NACK that has not
       gone out.
     - NORMAL

The protocol model document checks these two state machines against loss and
corruption of every word type, NACKs overtaking ACKs and each other, RETRY
followed by an idle frame, credit resynchronization and sequence wrap with the
window full. It also shows that a RETRY in NORMAL, and an old-polarity RETRY in
WAIT, cannot occur with a correct sender.

A frame counts as received only when its end word has been checked. Data words
are written into the VC's receive buffer as they arrive and are committed when
the frame is accepted, or dropped back to the last committed point when it is
not. Only committed words reach the AXI4-Stream master.

NACK hold-off and repeat
~~~~~~~~~~~~~~~~~~~~~~~~

The fast path lets a NACK on an early lane overtake an older NACK on a late
lane. To keep NACKs of the two polarities in order, the receiver never sends a
NACK within the NACK hold-off of its last NACK of the other polarity, counted
from the cycle that older NACK word went out. A new episode's NACK that falls
inside the hold-off waits for its end. Repeats of the same NACK need no
hold-off. The hold-off is longer than the lane skew plus the lag of the
deframer's copy of a NACK behind the fast path, so with this rule every older
NACK reaches the sender first. The sender can therefore act on each matching
NACK at once and has no guard time of its own. A link partner must follow the
same rule.

While in WAIT the receiver sends the episode's NACK again every ``nack_repeat``
cycles, counted from the last time it went out, so a lost NACK is repeated. It
stops once it has seen the switch.

ACK coalescing
~~~~~~~~~~~~~~

ACKs are cumulative and carry G. In NORMAL state the receiver asks for an ACK
when the first of these happens:

* ``ack_frames`` frames have been accepted since the last ACK went out,
* ``ack_timer`` cycles have passed since the first accepted frame that no ACK
  has covered yet,
* an SIF with polarity Q reports G and ``ack_on_sif`` is set.

The ACK carries G as it is when the word goes out. No ACK is sent in WAIT or
SWITCHED, because the NACK releases the same frames. The SIF rule also repairs a
lost ACK on an idle link, so clear ``ack_on_sif`` only in tests.

Idle frames and SIF
~~~~~~~~~~~~~~~~~~~

SIF reports ``{P, S}``. After a NACK is processed S is the NACK's sequence
number until the first resent frame's SDF goes out. An SIF that reports a frame
the receiver has not accepted is an error, so a frame lost without trace (for
example its SDF and end word both corrupted) is found at the next SIF.

Release of frames
~~~~~~~~~~~~~~~~~

Released frames free their retry slots. The slot of a frame in the retry
buffer is the low four bits of its sequence number.


Link start-up
-------------

The link layer runs a handshake of INIT words before it carries frames. It runs
it again after a loss of every lane in either direction, a link soft reset, a
partner reset and a credit violation. Each side keeps a fresh flag, which block
reset and link soft reset set and link-up clears.

The link state machine has three states, DOWN, INIT and UP. Each side keeps
its own exchange toggle T and the partner's toggle of the last handshake that
went up, PT, which may be unset. Block reset clears T and leaves PT unset.
Entering INIT flips T if a handshake has gone up with the current T, clears the
handshake flags (partner seen, partner fresh, acknowledge received,
acknowledge sent) and sends a request at once, or one cycle later when it
leaves UP, so that the request carries the settled last good field. A side that
enters INIT twice without going up therefore keeps its toggle.

Every INIT word carries the sender's own T in bit 11. A side sends requests
(acknowledge 0) until it has seen the partner, and acknowledges after that. An
acknowledge carries in bit 10 the partner's toggle that it answers (the echo),
and a request carries the resync bit there. A side goes up only on an
acknowledge whose echo equals its own T, and only after it has sent an
acknowledge that echoes the partner's latest toggle. Each side therefore knows
that the partner has taken a word of the exchange that it is in now.

An acknowledge whose toggle equals a set PT belongs to a handshake that has
already gone up, and it is stale unless its toggle is the one already taken in
the current exchange. A request is never stale. Words arrive in order, and a
side sends no request once it has seen the partner, so every request of a
finished handshake has arrived before the acknowledge that completed it.

.. list-table::
   :header-rows: 1
   :widths: 10 36 38 16

   * - State
     - Event
     - Action
     - Next state
   * - DOWN
     - ``link_enable`` set and lanes up
     - Enter INIT.
     - INIT
   * - INIT
     - ``init_interval`` cycles since the last INIT
     - Send a request if partner seen is clear, otherwise an acknowledge that
       echoes the partner's toggle and set acknowledge sent. Both carry fresh,
       T and last good ``{Q, G}``.
     - INIT
   * - INIT
     - INIT received that is not stale
     - Set partner seen, set partner fresh if its fresh bit is set, and keep
       its last good field and toggle. If the toggle differs from the one taken
       before, clear acknowledge sent. If the word is an acknowledge whose
       echo equals T, set acknowledge received. Answer a request, or any word
       while acknowledge sent is clear, at once with an acknowledge.
     - INIT
   * - INIT
     - Stale INIT received
     - Ignore it.
     - INIT
   * - INIT
     - Acknowledge received and acknowledge sent
     - Set PT to the partner's toggle. Restart if this side or the partner is
       fresh, otherwise resume. Clear fresh and resync.
     - UP
   * - INIT
     - INIT time-out since entering INIT or since the last time-out, with
       partner seen clear
     - Keep T, unset PT, clear the handshake flags and send a request at once.
     - INIT
   * - INIT
     - INIT with fresh 0 and a new toggle from a partner that was fresh in
       this exchange
     - The partner has already gone up and restarted. Flip T, unset PT, set
       fresh and clear the handshake flags, send a request, then take the
       word, so both sides restart again.
     - INIT
   * - UP
     - Request received
     - The partner has started a new handshake. Enter INIT and take the
       request, so a request and then an acknowledge are sent at once.
     - INIT
   * - UP
     - Stale acknowledge whose echo equals T
     - The partner has not received the last acknowledge. Answer with an
       acknowledge, at most once per INIT time-out.
     - UP
   * - UP
     - Any other acknowledge
     - Ignore it. Only a request starts a new handshake, because two
       time-outs that cross would otherwise make both sides go up and start
       again forever.
     - UP
   * - UP
     - Credit violation
     - Set resync and enter INIT.
     - INIT
   * - any
     - Lanes lost, or ``link_enable`` cleared
     - Fresh is kept, and set if partner fresh was set in the exchange given
       up.
     - DOWN
   * - any
     - Link soft reset
     - Set fresh and enter INIT (DOWN if the lanes are not up).
     - INIT

The lanes are up when the transmit map holds at least one usable lane and at
least one lane of the partner's announced map is locked (see `Multi-lane`_).
Outside UP the deframer passes on INIT words only and ignores every other word
without counting errors. A word that the deframer takes in the last cycle of UP
reaches the other units in the first cycle after it, so each of them applies
the link state to the deframer's events itself. Once the link has left UP, no
frame is accepted, no error, SIF, RETRY, ACK, NACK or FCT is taken and no
credit violation is reported. A frame whose end arrives then is dropped and its
receive buffer rewinds. The statistics still count a CRC-16, structure or CRC-8
error of a word taken in the last cycle of UP, because that word arrived while
the link was up. The resync bit of a request tells the partner that
the handshake was started by a credit violation. It changes nothing else,
because every link-up resynchronizes the credits.

A side never times out once it has seen the partner in the exchange, because
the partner may already have gone up on its acknowledge. A time-out at that
point would start a new exchange that the partner, still up, could join only
by going up a second time, while the side that timed out goes up once. If the
last acknowledge is lost instead, the side left in INIT repeats its
acknowledge every INIT interval and the side that is up answers it. The rate
limit on those answers stops two sides that are both up from answering each
other's tail words for ever. The protocol model document gives the two cases
that led to these rules.

The time-out covers a partner that is silent and a toggle that matches PT after
a block reset of the partner. Because it keeps T, a time-out never brings back
the toggle of a handshake that went up, which a partner that is still up would
take for a repeat. The time-out must exceed a round trip plus two INIT
intervals, which the default INIT interval allows for one-way channel
latencies up to about 400 cycles.

Restart
~~~~~~~

A restart happens at link-up when either side is fresh, so both sides restart
together. It loses the data in flight. A packet that lay wholly in frames not
yet acknowledged is lost, and a packet that those frames cut is ended with EEP.
On a restart:

* the sender drops every frame in the retry buffer, the next frame gets
  sequence number 0, P is 0 and SIF reports ``{0, 127}``,
* the receiver sets Q to 0 and G to 127, enters NORMAL and drops any frame it
  has not committed,
* the credits restart as described in `Credit resynchronization`_, with no
  frame to charge,
* each VC transmit buffer keeps the whole packets not yet sent. A packet that
  was partly sent is cut. Its remainder is dropped at the sender, including
  beats still to arrive at the AXI4-Stream port up to its ``tlast``, and the
  receiver ends it with EEP on its last delivered beat,
* each VC receiver delivers the packets it has committed and ends a packet that
  it has only partly received with ``tuser`` set on the beat it holds back,
* broadcasts already granted are dropped, and queued broadcasts are kept. The
  broadcasts granted and not yet acknowledged, including any whose words have
  not reached the retry buffer, are counted in BCAST_RESTART_DROPS.

Resume
~~~~~~

A resume happens at link-up when neither side is fresh. The sender takes the
partner's last good field ``{Q, G}`` from its INIT. The field is the partner's Q
and G after every word that its receiver took before the link left UP, a credit
violation's error action included, so it is the same in every INIT of the
exchange. The sender releases frames up to G if G lies in its window, sets
P to Q and resends every frame after G, without a RETRY because the partner's
receiver has dropped its frame in progress at link-up. The
receiver keeps Q and G and returns to NORMAL, because every word of the old
polarity reached it before the handshake. Then the credits are resynchronized. No data
is lost when every lane drops and comes back, unless a side is reset.

Credit resynchronization
~~~~~~~~~~~~~~~~~~~~~~~~

A credit violation means that the two sides disagree about a VC's credits, for
example after an upset in a credit counter. Resending the frame would fail
again, so the violation also sends the link through the INIT handshake, which
resumes it. Sequence numbers, polarity and the retry buffer are kept.

Every link-up resynchronizes the credits, on both sides and for both
directions.

* Each VC receiver zeroes its FCT count and its count of frames received
  against it, then promises only its real free space.
* The MAC zeroes its FCT counts. After the resume has released the frames up
  to the partner's G, it charges every data frame still unacknowledged in the
  retry buffer to its VC's new count, before it grants a new frame.
* The charged frames of a VC are taken in sequence order. A data frame of that
  VC, resent or new, may go only when the VC's FCT count covers the charges of
  every frame up to and including it. The first resend can therefore go as
  soon as one credit arrives, even when more frames were charged than the
  partner's buffer can promise at once. In normal operation this rule always
  holds.

No FCT is sent or taken outside UP, so every FCT that the MAC sees after its
link-up carries a count of the new epoch. The frames the sender charges are
exactly those after the partner's G, which are the frames the partner's
receiver will count in its new epoch. The same buffer space is therefore never
promised twice and no credit is lost. The protocol model document shows the
second credit violation that follows when the charge is left out. A side sends its acknowledging INIT as
soon as it sees the partner and goes up only after that, so in a handshake
without losses each side is up before the partner's first FCT arrives. An FCT
lost in any other way comes again with the refresh.


Flow-control credits
--------------------

A credit is 64 words of space in a VC receive RAM, enough for one frame of any
length. Each VC receiver keeps a cumulative 8-bit FCT count. The count starts at
zero at every link-up, and rises by one whenever the RAM space that has not yet
been promised reaches 64 words, so an empty 256-word RAM promises four credits.
An accepted frame releases its 64-word promise and occupies its real length. A
word leaves the count when it is read from the RAM into the stream stage, and
its space can then be promised again.

The stream stage sits between the RAM and the AXI4-Stream master and holds at
most six words of a VC. Four of them are read ahead (in the RAM read, the
decoder and a small FIFO), one is the beat held back until the next word shows
whether it is the last, and one is the beat on the port. These six words are
outside the credit promise. With its sink stalled, a VC therefore holds at most
262 words, 256 in the RAM and 6 in the stream stage. A word that the stream
stage drops (an end word that carries no byte, an empty packet or the rest of a
cut packet) holds no space, so a VC can take more words from the link than it
holds while the sink is stalled.

The receiver sends an FCT with a VC's count whenever the count changes. A count
of zero after a wrap is sent and taken like any other. It sends
the latest count again when none has gone for that VC for the FCT refresh
interval, so a lost FCT cannot stall the link. Each VC's refresh timer starts
from the FCT refresh stagger at block reset and restarts whenever an FCT of that
VC goes out. FCTs are idempotent and never resent by retry.

The sender's credit for a VC is its latest FCT count minus the frames it has
granted on that VC, modulo 256, and a VC is eligible only with a credit from 1
to 127. A grant takes one credit. A frame cancelled by a tick gives it back.

Credit invariant
~~~~~~~~~~~~~~~~

At every moment, for each VC, the words of accepted frames still in the receive
RAM plus 64 for each promise not yet used never exceed 256. Only an accepted
frame uses a promise, so a frame discarded for an error keeps it and its resend
needs no new credit. A frame that the receiver would otherwise accept, arriving
when every promised credit has been used, is a credit violation. It is
discarded and counted, and it starts a credit resynchronization through INIT.
The NACK episode it starts is withdrawn at link-up (see `Requests that meet`_).
A receive RAM can therefore never overflow.

Channel latency that one VC can fill
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four credits cover four frames, 4 x 68.25 = 273 cycles of link time at one
word per cycle (64 data words, SDF, EDF and about one and a quarter words of
FCT and ACK per frame). One VC alone keeps the link full only while a credit
returns within that time. The credit loop, from an SDF leaving the framer to
the SDF of the frame that the same credit later allows, adds up as follows,
with c the one-way channel latency and s the lane skew.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - Striper and lane transmit to the PHY
     - 6
   * - Channel
     - c
   * - Lane receive, alignment and word check
     - 6
   * - Deskew
     - s
   * - Frame body, SDF to end word
     - 65
   * - CRC check and commit
     - 2
   * - Sink drains 64 words, with the RAM read
     - 66
   * - FCT request to the framer
     - 2
   * - Striper and lane transmit of the FCT
     - 6
   * - Channel
     - c
   * - Lane receive
     - 6
   * - Deskew
     - s
   * - Deframer dispatch and credit update
     - 3
   * - Arbiter pipeline and grant
     - 4
   * - Fill start, retry RAM read and ECC to the framer
     - 9
   * - Total
     - 175 + 2s + 2c

At the 32 cycles of skew that the deskew allows, the loop is 239 + 2c cycles,
which stays within 273 cycles up to c = 17. One VC alone therefore fills the
link up to 17 cycles of one-way channel latency at full skew, and each cycle
of skew less allows one more cycle of channel latency. Beyond that a single VC
gets 273 / (239 + 2c) of the link, and several VCs together still fill it.


MAC
---

The MAC decides which frame goes out next and how long it is. It grants at
most one frame per cycle.

Eligibility and frame length
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A VC is eligible when all of these hold:

* its ``vc_enable`` bit is set and the link is up,
* it has a credit,
* the current schedule slot allows it,
* its buffer holds at least its maximum frame length in words, or an EOP or EEP
  word, or its oldest word not yet granted has waited ``wait_timeout`` cycles
  since it was written into the buffer,
* it was not granted in the last few cycles (a VC just granted is masked until
  its buffer and credit state have been recomputed).

The frame length is the smallest of 64, the VC's ``vc_max_frame`` and the
words in its buffer at the grant. ``vc_max_frame`` holds 1 to 64 and 0 is taken
as 64. A frame does not stop at a packet end.

A waiting broadcast frame goes ahead of every VC. It ignores the schedule and
credits, but it takes a retry slot from the same count as the VCs and waits for
the same pacing. Two broadcast grants are at least ``bc_tx_interval`` cycles
apart, which bounds the link time that broadcasts can take from the VCs, and a
value of 0 sets no spacing.

Precedence
~~~~~~~~~~

Among eligible VCs the one with the highest precedence wins. Precedence is the
priority ``vc_priority`` (0 to 7, 7 highest), then the whole-word part of the
bandwidth credit counter (higher wins). The whole-word part is the counter
rounded down to a whole word, so ``-8000`` (half a word below zero) counts as
-1. VCs equal in both go round-robin, in VC order starting after the VC last
granted at that priority. The decision is pipelined, so a grant compares
counters that do not yet hold the data words that the framer took in the five
cycles before the grant.

Pacing and retry slots
~~~~~~~~~~~~~~~~~~~~~~

The MAC grants the next frame only when no granted frame is waiting to start
and the frame being sent, new or resent, has at most the grant lookahead of
words left. The words left are the frame's data words and its end word that
the framer has not yet taken. A processed NACK, a resume or a restart ends the
frame being sent, and no words are left until the next SDF or SBF goes to the
framer. The retry slots therefore hold sent frames awaiting their ACK and at
most one frame being filled. A broadcast or a higher-priority frame waits for
at most the frame on the wire and the one already granted.

The grant stage is the only place that allocates a retry slot. It keeps one
count of free slots, shared by VCs and broadcasts, from 0 to 16. A grant takes
one, a release returns them, and no grant is made at zero, so at most 16 frames
are ever outstanding. A VC buffer releases a frame's words only when the
frame's SDF first goes out, so a cancelled grant only rewinds.

Bandwidth credit counters
~~~~~~~~~~~~~~~~~~~~~~~~~

Each VC has a bandwidth credit counter as in Quality of Service for High-Speed
Interconnection Networks Onboard Spacecraft, section 7.3.2.1, without a
multiplier. The counter is a saturating signed 24-bit number in units of 2^-16
word, so it spans -128 to just under +128 words, and it is zero after block
reset. Its reservation ``vc_bandwidth`` is a 16-bit fraction of the link in
the same units (``2000`` is one eighth).

For every data word of a first transmission of a data frame that the send side
passes to the framer, every counter adds its own reservation and the counter of
the frame's VC subtracts one word (``10000``). SDF, end words, resent frames and
broadcast frames do not change the counters, and neither does a grant or a
cancel. A counter saturates at ``7FFFFF`` and at ``800000``, and only a block
reset clears it. While a counter sits at ``800000`` its VC is babbling, which
shows in the ``vc_babbling`` status bit, and the rise of that bit sets the
interrupt status bit.

Each VC's share of the data words stays within 2% of its reservation over
100,000 words when the reservations add up to one and every VC is saturated,
provided each VC's ``vc_max_frame`` keeps one frame within 1.6% of its share
of that window (32 words for a 2% VC, 64 words from 4% up). The share is
measured as a fraction of the reservation, so a 2% VC must receive 1,960 to
2,040 of the 100,000 words.

Schedule table
~~~~~~~~~~~~~~

The schedule table has 256 entries, each an 8-bit VC mask in which bit v allows
VC v. ``sched_slots`` sets the number of slots in use, 1 to 256. The current
slot is 0 after block reset and can be read in ``sched_slot``. Each cycle in
which ``i_tick`` is high advances it by one, and it wraps from
``sched_slots`` - 1 to 0. A slot number that is already past a new, smaller
``sched_slots`` wraps to 0 at the next tick. The slot a tick selects is worked
out from the table and ``sched_slots`` as they were in the cycle before the
tick, and its mask decides grants from the cycle after the tick. After reset every entry is
``FF``, so the schedule allows every VC until you program it.

A VC frame never starts after the tick that ends its slot. In the cycle of a
tick the MAC makes no grant, broadcasts included, and discards its pipelined
decision. If a granted VC frame has not sent its SDF and the new slot does not
allow its VC, the tick cancels it. The cancel gives back the frame's retry
slot, its sequence number and its credit, and its words stay in the VC buffer
ahead of any later words, so they are granted again in the same order. A
frame whose SDF has gone out runs to its end. Broadcast frames are never
cancelled.


Broadcast
---------

A broadcast is 8 bytes with an 8-bit channel, a LATE flag and a 3-bit type. On
the link it is a broadcast frame, SBF with the channel, LATE and type in its
field, then the two data words (``tdata[31:0]`` first, byte 0 in
``tdata[7:0]``), then EBF. Broadcast frames are sequenced and resent like data
frames but take no flow-control credits.

Acceptance
~~~~~~~~~~

Local broadcasts and broadcasts from the link pass one acceptance filter. This
follows Review of the SpaceFibre standard draft, broadcast mechanism. The port
of arrival is the link or the local port. For each of the 256 channels the
filter keeps whether a broadcast was ever accepted, the port of the last
accepted one and its time. A broadcast is accepted when any of these holds:

* it is the first on its channel since block reset,
* it came from the same port as the last accepted one and its channel's age is
  at least ``bc_min_interval``,
* its channel's age is at least ``bc_timeout``.

A local broadcast arrives in the cycle it is taken from ``i_bc_tx_tdata``, and
a broadcast from the link arrives in the cycle after the retry receiver accepts
its frame, because the broadcast unit registers it first. Broadcasts are judged
one at a time in the order they arrived, as described in `Table lookups`_.
Every broadcast is judged against all broadcasts accepted before it on its
channel, however close they are, so two broadcasts in adjacent cycles see each
other. When a link and a local broadcast arrive in the same cycle, the link
broadcast is judged first (see `Requests that meet`_).

The age of a channel is counted in broadcast time units. A time unit counter
steps once every 256 cycles from block reset, and the age is the number of
steps between the arrival of the last accepted broadcast and the arrival of
the new one. A broadcast that arrives d cycles after the last accepted one on
its channel therefore sees an age of d / 256 rounded down or rounded up.
Where the two give different results, a test must accept either.

The age saturates, so a channel left idle for any length of time is accepted
as its age demands and never wraps into a false rejection. The filter stores
an 18-bit time stamp per channel. A background sweep visits one channel per
time unit and marks a channel idle for good once its age has passed 65,536
units, at the latest when it reaches 131,328 units, long before the stamp
could wrap at 262,144 units. The largest limit, 65,535 units, is below the
point at which a channel can be marked.

The port and time stamp of each channel are held in a RAM with SECDED, and
whether the channel was ever accepted is held in flops tripled with majority
voting. A broadcast whose channel entry is uncorrectable is rejected, and the
entry is rewritten with that broadcast's arrival time and no port, so that a
broadcast from either port then waits for ``bc_timeout``. A table error
therefore never lets through a broadcast that the filter would reject without
it. `Memory errors and upsets`_ gives the outcome of every table error.

The LATE flag is carried from input to output and never filtered, so it is
neither a cause of rejection nor of acceptance. A rejected broadcast is
counted in BCAST_LOCAL_REJECTED or BCAST_LINK_REJECTED by its port of arrival,
and an accepted one in BCAST_LOCAL_ACCEPTED or BCAST_LINK_ACCEPTED. An accepted
local broadcast is queued for the link, and an accepted broadcast from the link
is queued for ``o_bc_rx``.

Two parameters of ``gsl_top`` set the time base. You change them only to test
saturation in a short run, and the limits you program must then stay at or
below a quarter of the stamp range.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Parameter
     - Default
     - Function
   * - ``BC_TIME_UNIT``
     - 256
     - Cycles per broadcast time unit, at least 8, so that a broadcast is
       judged in the time unit it arrived in or the next.
   * - ``BC_STAMP_W``
     - 18
     - Width of the time stamp in bits, at least 10. Both limits must be at
       most 2^(``BC_STAMP_W`` - 2) units.

Table lookups
~~~~~~~~~~~~~

The table serves one lookup per cycle, called the table slot. In each cycle
the slot goes to the first of these:

#. the background sweep, in the cycle after each step of the time unit
   counter,
#. the oldest waiting broadcast,
#. a broadcast from the link that arrives in this cycle,
#. a local broadcast taken in this cycle.

A broadcast that does not get the slot in its arrival cycle waits. Waiting
broadcasts are served in the order they arrived, and of a link and a local
broadcast that arrived in the same cycle the link broadcast goes first. Up to
two broadcasts from the link and four local broadcasts can wait. A broadcast is
judged in the cycle in which it gets the slot, and its outcome takes effect at
the end of the third cycle after that one, as the queue rules below state. Its
age is still taken from the arrival times.

A broadcast is judged no later than 8 cycles after it arrives, which for a
broadcast from the link is 9 cycles after the retry receiver accepts its frame.
With four lanes a broadcast frame is at least four words, so broadcasts from
the link arrive at least four cycles apart and never more than two wait.

A broadcast from the link that does not get the slot in its arrival cycle is
dropped without being judged when two broadcasts from the link are still
waiting at the end of that cycle. It is counted in BCAST_DROPPED, and the
filter table is not changed. This can only happen when the link delivers
broadcasts faster than one every four cycles.

The sweep takes one slot in each time unit and every broadcast from the link
takes one, so a local source that never pauses sees ``o_bc_tx_tready`` fall
for about one cycle per time unit and per link broadcast.

Queues and rate limit
~~~~~~~~~~~~~~~~~~~~~

The transmit queue holds four local broadcasts and the receive queue holds
eight broadcasts from the link. Each queue delivers its broadcasts in the order
they arrived, with payload, type and LATE unchanged.

``o_bc_tx_tready`` is high in a cycle when fewer than four local broadcasts
were held at the end of the previous cycle. A local broadcast is held from the
cycle it is taken until one of these:

* the filter rejects it, at the end of the third cycle after the one in which
  it is judged,
* the MAC grants it to the link,
* an uncorrectable error in the queue drops it.

A local broadcast that the filter rejects is still taken from the port and
then dropped, and while it waits and while it is judged it holds a place in the
queue. An accepted local broadcast enters the transmit queue at the end of the
third cycle after the one in which it is judged.

Broadcasts have no flow control on the link. A broadcast from the link that
the filter accepts is dropped, and counted in BCAST_DROPPED, when the receive
queue holds eight at the end of the second cycle after the one in which it is
judged. An accepted broadcast is held from the end of the third cycle after the
one in which it is judged until the end of the cycle in which it is
transferred on ``o_bc_rx``.

Both queues carry SECDED. A single-bit error is corrected and not counted. A
double-bit error drops that one broadcast and counts it in BCAST_DROPPED,
which also sets ``irq_bcast_loss``. It does not count in the ECC counters and
does not set ``irq_ecc_double``, and the broadcasts around it are delivered as
usual. Both kinds of error are shown in ECC_CAPTURE (see `ECC error capture`_)
with source 4 for the transmit queue or 5 for the receive queue, and with the
queue entry as the address. Each queue fills its entries in turn from entry 0
after block reset.

The broadcast rate limit works per channel through the filter's minimum
interval, and a minimum interval of zero sets no limit. A local source cannot
place more than one broadcast per channel in each ``bc_min_interval``, or in
each ``bc_timeout`` when that is shorter, so a babbling source cannot flood the
link on one channel. The MAC's
``bc_tx_interval`` (see `MAC`_) bounds the broadcast traffic of all channels
together.


Lanes
-----

Each lane unit handles one PHY lane. It aligns the received symbols into words,
runs the lane state machine with the partner's lane, counts errors and drives
the standby handshake.

Alignment
~~~~~~~~~

The receiver looks for a comma symbol (``BC``, ``3C`` or ``FC`` with K set).
A comma always sits in byte 0. The receiver is aligned once it has seen commas
on the same symbol phase in two consecutive words without a code error. While
aligned, a comma in byte 1, 2 or 3 is an alignment error, which is counted like
any other lane error. The receiver gives up its alignment when the error count
reaches the threshold or signal detect falls.

Lane state machine
~~~~~~~~~~~~~~~~~~

The lane states are DISABLED, WAKING, ALIGNING, STARTED and ACTIVE. LANE_STATE
words carry the lane number and state, so each side learns how far the
partner's lane has come and finds lanes that are crossed between the two ends.

.. list-table::
   :header-rows: 1
   :widths: 12 26 44 18

   * - State
     - Lane sends
     - Event
     - Next state
   * - DISABLED
     - Nothing, both standby requests high (see `Block reset`_ for the comma
       that marks a word cut by the reset)
     - ``lane_enable`` set for the lane (block reset leaves every lane enabled)
     - WAKING
   * - WAKING
     - Nothing, both standby requests low
     - Both acknowledges low
     - ALIGNING
   * - ALIGNING
     - LANE_STATE(ALIGNING)
     - Receiver aligned and a good LANE_STATE received with this lane's number
     - STARTED
   * - STARTED
     - LANE_STATE(STARTED)
     - A good LANE_STATE reporting STARTED or ACTIVE, or a good ALIGN word
     - ACTIVE
   * - ACTIVE
     - Words from the multi-lane unit, IDLE when it has none
     - While the receiver is aligned, the error count reaches the threshold or
       signal detect falls. At any time, a good LANE_STATE reporting ALIGNING
       arrives.
     - ALIGNING
   * - any
     - 
     - ``lane_enable`` cleared, taken once the word being sent has gone
     - DISABLED

Once a lane has received a good STANDBY word, a fall of signal detect or of
``i_phy_rx_valid`` is the partner's transmitter going to sleep and not a loss
of signal. The lane stays ACTIVE, puts its receiver into standby, checks no
further word and counts no error until its receiver is awake again. The
partner may raise its transmit standby request in the cycle after the STANDBY
word's last symbol.

A sleeping receiver is woken, that is its receive standby request falls, in
three cases:

* A good ALIGN word on any active lane names the lane in its wake intent. The
  request falls by the fifth cycle after that word's last symbol, or once the
  PHY has acknowledged the standby if it has not yet.
* The receiver finds no healthy lane in the partner's map, as `Recovery when
  no lane is left`_ gives it.
* Signal detect rises again after it fell. The request falls in the fourth
  cycle after the edge that samples signal detect high, or once the PHY has
  acknowledged the standby if it has not yet. A receiver woken this way stays
  awake until a good STANDBY word arrives on its lane, even if the signal falls
  again before any word has arrived.

The block's own transmitter sends one more word after STANDBY, not counting a
SKIP word in between. Its symbols are zero from the next cycle on, and its
transmit standby request rises two cycles later. When a SKIP row falls right
after that word, the lane still sends its SKIP word, and the zero symbols and
the request follow the SKIP word instead, four cycles later. When the transmit
acknowledge falls again, the transmitter starts with byte 0 of a whole word, in
the first row that begins four or more cycles after the first cycle with the
acknowledge low.

A LANE_STATE word whose lane number differs from the receiving lane's number
shows a crossed lane. It is counted as an alignment error and does not let the
lane leave ALIGNING. A lane that returns to ALIGNING wakes both of its
directions and initializes again. A lane is active only while it is in ACTIVE,
and only an active lane carries words of the multi-lane unit.

Once a lane is ACTIVE each of its directions can sleep and wake on its own
(see `Sleep and wake`_) while the lane stays ACTIVE. A receiver that has just
woken aligns again on the words that arrive. Until it is aligned it counts no
errors and reports the lane unhealthy, and it does not move the lane out of
ACTIVE.

Error counting
~~~~~~~~~~~~~~

Each lane counts errors in a leaky bucket. A received word with a code error on
any byte, an alignment error, or a bad CRC on an ALIGN, LANE_STATE, STANDBY
or SKIP word adds one (at most one per word). Every ``error_leak`` received
words the count falls by one if it is above zero, and an ``error_leak`` of zero
stops the leak. When the count reaches ``error_threshold`` the lane is
unhealthy, gives up its alignment and returns to ALIGNING, and the count
clears. Errors are counted only while the receiver is aligned. Each error
kind is also counted in the lane's statistics.


Multi-lane
----------

Each direction has its own transmit lane map, chosen by its transmitter. The
multi-lane transmitter stripes link words over the mapped lanes and the
multi-lane receiver merges them back into one word stream.

Rows and striping
~~~~~~~~~~~~~~~~~

The transmitter works in rows of four cycles. In a row each active lane sends
one word, byte 0 in the first cycle of the row, and every lane starts its word
in the same cycle. A lane whose transmitter sleeps, or goes quiet after its
STANDBY word, sends nothing (see `Sleep and wake`_). With m mapped lanes the
transmitter takes m words from the framer per row and gives them to the mapped
lanes in ascending lane order, the first word to the lowest mapped lane. An
active lane that is not mapped (the hot spare or a waking lane) sends an ALIGN
word in every row, so the receiver can lock it without disturbing the data
lanes. The row counter counts every row, and an ALIGN word carries its row's
count modulo 32.

ALIGN rows
~~~~~~~~~~

In an ALIGN row every active lane sends an ALIGN word, except a lane outside
the map that sends its STANDBY word in that row, and no framer word is sent.
Such a lane is outside both the map in use and the map that the row announces.
A lane that entered ACTIVE in the cycle before the row starts sends its
LANE_STATE word, as in any row.

The transmitter sends an ALIGN row when 255 rows have gone since the last
ALIGN row, so one row in 256 is an ALIGN row, and at the next row whenever the
map, its own receive health bitmap or its wake intent changes. Every ALIGN
word of a row carries the same field. The row after an ALIGN row uses the map
that the ALIGN row announced.

Health and usable lanes
~~~~~~~~~~~~~~~~~~~~~~~

Bit k of a side's receive health bitmap is set while lane k is active, aligned,
below the error threshold and locked by deskew. Each side sends it in every
ALIGN word on every active lane. A transmitter treats lane k as usable only
while lane k is enabled and active, its transmitter is awake and not waiting
for its join (see `Sleep and wake`_), and the partner's latest bitmap marks k
healthy or the lane is within its join grace. A break in one direction is
therefore seen by the sender even while the other direction works, which covers
the one-way break of a hot redundant lane raised in Review of the SpaceFibre
standard draft, multilane. Until the first good ALIGN word from the partner
arrives, the partner's bitmap is taken as the set of active lanes.

The partner can mark a lane healthy only after it has locked the lane on ALIGN
words sent once the lane was ACTIVE, so its first bitmaps after a lane starts
name the lane unhealthy. The transmitter therefore gives every lane a start
guard. It begins in the cycle in which the lane enters ACTIVE. It ends at the
first bitmap received from the partner after that which marks the lane healthy,
or ``join_guard`` rows after it began if no bitmap has done so. While a lane is
in its start guard and in the transmit map, or in its start guard while the map
is empty, the transmitter takes the lane's bit in the partner's bitmap as set,
both for the usable lanes and for the wake intent. A lane in its start guard
outside a map that holds lanes waits for a bitmap that marks it healthy, like
any other lane, so the map never moves onto a lane that the partner has not yet
locked. After the guard the partner's latest bitmap decides, so a lane that the
partner has marked healthy is taken out of use by the first bitmap that marks
it unhealthy. A lane that leaves ACTIVE and enters it again gets a new start
guard. A ``join_guard`` of 0 gives no start guard.

The start guard keeps the transmit map from emptying while the partner's first
bitmaps arrive. Lanes that enter ACTIVE before the first good ALIGN word from
the partner are usable as active lanes and form the first map, and the guard
keeps them in it. An empty map would take the lanes down in the middle of the
first INIT exchange, and INIT words of the abandoned exchange still on the link
could then complete a second one, which restarts the link a second time and
drops the broadcasts granted after the first restart. The lanes are also down
when the map that the partner announces empties, so a link partner must follow
the same rule. The guard must last until the first bitmap that can mark the
lane healthy has come back from the partner, which is at most about
2c + 2s + 56 cycles after the lane entered ACTIVE for a one-way channel latency
of c cycles and a skew of s cycles, with a SKIP row sent at each end. When both
ends follow the rule and ``join_guard`` covers that round trip, a reset of
either end gives exactly one restart unless lanes are really lost during the
exchange.

A lane that never locks at the partner is used for at most ``join_guard`` rows
after it enters ACTIVE, and only if it is in the map by then. Its words are lost
until the guard ends and another usable lane takes its place.

Deskew
~~~~~~

The receiver keeps a 16-word deskew FIFO per lane. It locks each lane by the row
index of its ALIGN words and tolerates up to 32 cycles of skew between lanes.
It follows the partner's map as announced in ALIGN rows, merges each row back in
ascending lane order over that map, drops ALIGN words, and delivers at most one
word per cycle. A word that arrives with a lane error is passed on marked as an
error.

Lane maps, promotion and degraded operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are rules the block follows. The transmitter maps the m lowest-numbered
usable lanes, where m is the lane count (see `Lane-count policy`_). When fewer
than m lanes are usable and enabled lanes' transmitters sleep, it wakes the
lowest-numbered such lanes it lacks and maps each at its join, using the lanes
it has in the meantime. At start-up every enabled lane is awake, lanes 0 to 3
form the map and lane 4 is the hot spare.

When a mapped lane becomes unusable, the transmitter sends an ALIGN row whose
map holds the spare in its place, so the receiver knows the exact row from which
the spare carries data. This is the promotion of the spare, announced
explicitly as Review of the SpaceFibre standard draft, multilane, asks for hot
redundant lanes. When the spare
cannot be used either, the map shrinks to the usable lanes, for example to three
lanes (degraded operation), and striping continues over them. Words lost during
a change are recovered by retry. A lane that becomes usable again rejoins the
map at an ALIGN row, and the spare returns to being the spare. With a lane
count of 1 to 3, a lane that becomes able to carry data again while the map
already holds as many lanes as the count is put to sleep instead, and the map
keeps the lane that stood in for it.

Lane-count policy
~~~~~~~~~~~~~~~~~

These are rules the block follows. When ``lane_count_fixed`` is set, the lane
count is ``lane_count`` (1 to 4, 0 taken as 4). When it is clear, the policy
chooses the count between 1 and ``lane_count`` from the transmit demand. It
counts the frame words sent in each window of ``lane_window`` cycles and
compares them with the capacity of the current count m, which is m words per 4
cycles.

* It adds one lane when the words in a window exceed ``lane_up_threshold`` / 256
  of the capacity of m lanes.
* It removes one lane when the words in a window are below
  ``lane_down_threshold`` / 256 of the capacity of m - 1 lanes.
* It changes the count at most once in ``lane_dwell`` cycles.

A frame word is any word that the multi-lane transmitter takes from the framer
other than IDLE and SIF, so ALIGN rows, lane words and idle frames are not
demand. With w frame words in a window of N cycles the two tests are exact
integer comparisons, 1024 w > ``lane_up_threshold`` x m x N and
1024 w < ``lane_down_threshold`` x (m - 1) x N. Note the following details,
which a model of the policy needs:

* Windows run back to back from the first cycle after reset, whether the link
  is up or not.
* The decision of a window takes effect 12 cycles after its last cycle. If
  both tests pass, one lane is added.
* A decision takes effect only if more than ``lane_dwell`` cycles have passed
  since the count last changed, where the first cycle after reset counts as a
  change. A decision that comes too early is dropped, not delayed.
* A ``lane_window`` of 0 stops the policy and holds the count.
* Setting ``lane_count_fixed``, or lowering ``lane_count`` below the current
  count, changes the count in the next cycle, without waiting for the dwell. A
  read of ``lane_count_now`` whose setup phase is up to three cycles after the
  write's access phase still shows the old count, and one four cycles after
  shows the new count.

A lane that is neither mapped nor the hot spare is put to sleep. The spare is
kept awake only when four lanes are mapped, so with a count of 4 no lane
sleeps, and with a count of 1 to 3 every enabled lane outside the map sleeps.

Sleep and wake
~~~~~~~~~~~~~~

These are rules the block follows. Sleep and wake work on one direction of one
lane while the lane stays ACTIVE.

To put a lane's transmitter to sleep, the transmitter removes the lane from the
map with an ALIGN row, sends one STANDBY word on the lane and then raises its
transmit standby request. The STANDBY word goes no earlier than the second row
after that ALIGN row, and no earlier than 12 rows after the last ALIGN row that
named the lane in its wake intent. For 12 rows after the transmitter last had
no usable lane or an empty map, no STANDBY word is sent, because the partner's
receivers stay awake until they have deskewed a map that holds a lane and drop
a STANDBY word that arrives earlier. It also waits until a good ALIGN or STANDBY
word has arrived on the lane since the lane became ACTIVE, because only a
partner lane in ACTIVE sends those and acts on a STANDBY. No sleep starts while
a SKIP row is due (see `Clock tolerance`_) or the ALIGN row behind one is next,
so a STANDBY word never takes the place of the ALIGN word behind a SKIP word.
The words that follow STANDBY are given in `Lane state machine`_. When the partner's lane receives
STANDBY, it raises its receive standby request. A lane receiver that sleeps
counts no errors and reports the lane unhealthy, which is expected. The sleep
is orderly when the last good ALIGN word on the lane before its STANDBY word
left the lane out of the map. The fall of health after an orderly sleep is not
counted as a health loss, even while the deskewed map still holds the lane,
and `Recovery when no lane is left`_ gives how such a lane counts for the
receiver's wake of every lane. The receiver keeps the words already in its
deskew FIFO, so rows that another lane of the map delivers up to 32 cycles
later still merge.

A transmitter that has been put to sleep stays asleep for at least 12 rows
before it is woken with an intent. Because of these two holds, a wake intent
and a STANDBY word for the same lane never arrive in the wrong order, even when
one travels on a lane 32 cycles later than the other.

The transmitter wakes lanes in two cases. When fewer than m lanes are usable,
counting the lanes already waking, it wakes as many of the lowest-numbered
enabled lanes whose transmitters sleep as it lacks, all at the same row end.
Lanes that the join guard has withdrawn are chosen after every other sleeping
lane. When the count is 4, it wakes every sleeping lane at once, so that the
spare is awake. A wake never waits for the wake or join of another lane. A
lane in its sleep hold (see above) is not woken until the hold has ended, so
it can start later than the others. A waking lane whose transmit acknowledge
is still high 64 rows after the wake started no longer counts among the lanes,
so another sleeping lane is woken in its place. It stays in the wake intent
and joins if its PHY wakes later.

To wake lanes, the transmitter sends an ALIGN row with the lanes set in the
wake intent and drops their transmit standby requests only once that row has
been planned, so no PHY starts to wake before its intent is on the way. When
that ALIGN row waits, for a resend or behind a SKIP row, the requests wait with
it. The partner's lane receivers read the intent before deskew, and the partner
drops its receive standby request for each lane in it. Both PHYs then wake in
parallel, and the block assumes the two ends' PHYs take the same wake time.
Once the transmit acknowledge has fallen, the lane sends an ALIGN word in every
row. After ``wake_lead`` such rows the transmitter sends the ALIGN row that adds
the lane to the map and clears its intent bit. This map-changing ALIGN row is
the join, and the lane carries data from the next row. Both sides switch at that
row without waiting for a round trip. A lane that wakes as the spare clears its
intent bit in the same way without joining the map.

Lanes whose PHYs wake a row apart share one join row. When a lane reaches the
end of its lead, every waking lane that would reach it one row later joins in
the same row, one row early. Two join rows are therefore never sent back to
back, and at most one join delays a resent SDF.

While the count is 4, the wake intent also holds every awake, enabled lane
outside the map that the partner's bitmap marks unhealthy, outside its join
grace. A receiver that was left asleep, for example because a sleep was given
up after its STANDBY word had gone, is then woken by the next ALIGN row.

ALIGN and data words on the lane see the same PHY latency and skew, so the lead
covers only the partner's wake, alignment and deskew lock. The default lead is
13 rows (52 cycles): 5 cycles for the intent to be read and the receiver wake
to be asked, 32 cycles of skew in case the lane that carried the intent is the
late one, and 15 cycles from the fall of the receive acknowledge to alignment
on two ALIGN words and deskew lock. The lane receiver takes symbols from the
first cycle in which its acknowledge is low. A join row always leaves at least
4 x ``wake_lead`` cycles after the fall of the lane's transmit acknowledge, one
row early included, because the lane's first ALIGN word leaves 4 to 7 cycles
after that fall.

The controller's part of a wake of lane l is measured at the transmitter's PHY
ports. It starts in the first cycle in which ``i_phy_tx_standby_ack[l]`` is low
after ``o_phy_tx_standby_req[l]`` fell, and it ends in the cycle in which
``o_phy_tx_symbol[l]`` carries byte 0 of the first word after the join row. The
time from the fall of the request to the fall of the acknowledge is the PHY
wake time and is not counted. The controller's part is 4 x ``wake_lead`` + 8
to 4 x ``wake_lead`` + 11 cycles, depending on the row phase in which the
acknowledge falls, so it is 60 to 63 cycles with the default lead. A lane that
joins one row early takes 4 cycles less. A resend never delays the join.

After a join, the transmitter ignores the lane's unhealthy bit in the partner's
bitmap for ``join_guard`` rows, counted from the join row, which must exceed
the worst round trip of an ALIGN row. If the bit is still clear when that time
ends, the lane was not locked in time. The transmitter withdraws it with an
ALIGN row, and retry recovers its words. A health report that arrives within
the guard keeps the lane.

Standby is counted per direction. In every cycle in which
``i_phy_tx_standby_ack[l]`` is high, the transmitter of lane l is in standby,
and in every cycle in which ``i_phy_rx_standby_ack[l]`` is high, its receiver
is. Each such direction-cycle counts as half a lane-cycle, so the standby share
of a run at one end is the number of these direction-cycles over the five
lanes, divided by ten times the number of cycles in the run.

Recovery when no lane is left
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wake intent travels only on awake lanes, so two more rules keep a link from
being stranded when its last lane breaks.

* A receiver that has no healthy lane in the partner's announced map wakes every
  enabled lane receiver that sleeps, without an intent. The rule applies once
  the receive direction has been up (a locked lane in the announced map) since
  reset or since every lane last left ACTIVE, and it holds while the condition
  lasts, so a STANDBY word that arrives meanwhile does not put a
  receiver to sleep for more than a cycle. An empty announced map counts as
  having no healthy lane.
* A transmitter that has no usable lane wakes every enabled lane transmitter
  that sleeps, without the hold and without an intent. Once awake, each of
  these lanes sends ALIGN in every row, and the transmitter maps the lanes the
  partner reports healthy.

The announced map is the one the deskew has merged, and on a skewed link it
changes only when the late lane brings the ALIGN row. A lane that slept orderly
(see `Sleep and wake`_) has already received a newer map on its own ALIGN
words. While the announced map still holds such a lane, the first rule takes
the map of the last good ALIGN word on that lane in the lane's place. This
holds from the lane's STANDBY word until the lane is healthy again or a good
ALIGN word on it maps it, also when its receiver is woken or the lane is
disabled in the meantime. For example, when the partner moves its one-lane map
from lane 3 to lane 1 and then sleeps lane 3, and lane 3 arrives ahead of lane
1, the rule looks at lane 1 as soon as lane 3 sleeps. Lane 3's receiver stays
asleep while lane 1 is healthy, and every sleeping receiver wakes at once if
lane 1 is not.

An ALIGN row with an empty map means that no lane carries data from the next
row. The transmitter sends one whenever it has no usable lane, for example when
the start guards of all its lanes have ended and the partner has marked none of
them healthy.

While the transmitter has no usable lane or an empty map, before the first
good ALIGN word from the partner has arrived, or while a lane of its map is in
its start guard, it puts no lane to sleep. Once
its map holds a lane again, the lane-count policy puts the lanes it does not
need back to sleep. The map then holds the lowest-numbered lanes that the
partner reported healthy at that time, which need not be the lowest-numbered
lanes overall.


Clock tolerance
---------------

The two ends of a link run from their own oscillators, each within 100 ppm of
575 MHz, so one end can run up to 200 ppm faster than the other. Each PHY
receiver absorbs the difference in an elastic buffer that may drop or repeat
a SKIP word, and only a SKIP word. The block sends SKIP words often enough
and removes them on receipt, so rows stay aligned across lanes however each
lane's PHY treats them.

SKIP is a control word of type 11 with a zero field, ``1_7200B0BC`` (the CRC-8
of ``{00, B0, BC}`` is ``72``). Its four symbols are fixed, so a PHY can
recognize it without decoding the CRC.

Once 511 rows have gone since the last SKIP row, the multi-lane transmitter
sends a SKIP row right in front of its next ALIGN row. When no other ALIGN rows
are sent, every second periodic ALIGN row has a SKIP row in front of it. In a
SKIP row every lane whose transmitter is awake sends SKIP, mapped or not,
ACTIVE or still initializing, and no framer word is sent. A SKIP row is not
counted as a row, so it carries no row index and does not move the ALIGN
period. The SKIP row and its ALIGN row wait together while a resend holds ALIGN
rows (see `Framer word order`_), and once the SKIP row has gone its ALIGN row
follows at once.

A SKIP row never lengthens the controller's part of a wake. None is placed in
front of the ALIGN row that starts a wake, and none is sent during a waking
lane's ``wake_lead`` rows or right after its join. The SKIP row then goes in
front of the next ALIGN row. A waking lane whose transmit acknowledge has not
yet fallen holds back no SKIP row. When a wake is decided in the row end that
plans a SKIP row, the ALIGN row behind that SKIP row does not start it, and the
wake starts with the next row, its standby requests with it.

A PHY receiver's elastic buffer may drop a received SKIP word or send it twice,
on each lane on its own and at any SKIP row. It keeps ``i_phy_rx_valid`` high
and never splits a word. At 200 ppm one word slips in about 20,000 cycles.
SKIP rows come 512 rows apart in steady state, and the waits above can stretch
the gap to about 1,300 rows (5,200 cycles), which is about one symbol of drift,
so a buffer of two words is enough.

The lane skew that the deskew tolerates (see `Numbers`_) is measured at the
PHY receive ports and includes the elastic buffers. A two-word buffer moves its
lane by up to two words, so a lane that drops SKIP and another that repeats it
in the same SKIP row can end up 8 cycles further apart. With such buffers the
PHYs' own skew must stay within 24 cycles, because the NACK hold-off and the
wake lead allow for 32 cycles of skew in all.

The lane receiver removes every SKIP word that arrives whole (all four
symbols exactly as above, no code error) in any lane state. A removed word
is not counted as an error, does not change the leaky bucket, and is not
passed to the deskew. At a SKIP row a lane's word stream to the deskew
therefore has a gap of one word time, two where the PHY repeated SKIP and none
where it dropped it, and the deskew takes this as a change in that lane's skew.

A SKIP word damaged on the link is not removed. It reaches the deskew as a
lane error word and is read in the ALIGN row in place of the lane's ALIGN word.
It is passed on like any other error word, and retry recovers. The lane's
ALIGN word then arrives one row late, right after that error word. The deskew
takes it as the lane's ALIGN word of the row just read, so the lane stays
locked and healthy and its next word belongs to the next row. An ALIGN word
with any other unexpected row index still makes the lane lose its lock.

The SKIP rows cost one row in 513 of the link, 0.2%.

Memory errors and upsets
------------------------

Every RAM carries SECDED. A single-bit error is corrected and counted. A
double-bit error is counted and sets an interrupt status bit, and the packet
that holds the bad word ends with EEP at the receiver while the rest of that
packet is dropped. Other packets are not affected.

A VC transmit buffer makes this cut as it fills the retry buffer, and the retry
buffer makes it as the frames go out. The bad word is sent as
an EEP word (EEP in byte 0 and FILL in bytes 1 to 3, ``k = 1111``,
``d = 7C7C7C5C``), and so is every later data word of the same packet, in that
frame and in the following frames of its VC, up to and including the word that
holds the packet's own end. Frames keep their lengths, and a resent frame
carries the same words as its first transmission. Your receiver ends the packet
at the first EEP word and drops each further one as an empty packet, as
described in `Packets on the link`_. When the bad word is the first word of its
packet, no byte of that packet is delivered. The packet end of every stored word
is also kept in three copies outside its code word, so the cut stops at the
right word even when the bad word is the last of its packet.

A VC receive buffer makes the cut as the sink reads. The beat before the bad
word becomes the last beat of the packet, with ``tuser`` set and ``tkeep`` of
``1111``, and no byte of the bad word reaches the stream. The words after it,
up to and including the word that holds the packet's end, are dropped.

Each VC buffer counts an error on every read that finds it, in VC_ECC_SINGLE or
VC_ECC_DOUBLE of the word's VC, and reports it to ECC_CAPTURE with the word's
address. A receive word is read once. A transmit word is read again when a tick
cancel or a link restart rewinds the fill to a frame's first word, and a
restart also reads the last word released and the rest of a packet that it
cuts. Each of these reads counts the error again, and a frame filled again
carries the same cut. When several VCs of one buffer find errors in the same
cycle, the buffer reports the uncorrectable error of the lowest VC, or the
corrected error of the lowest VC when none is uncorrectable. Every one of them
is counted.

A word whose three packet-end copies disagree counts as a corrected error, also
when its code word is clean, and a read of it counts once when its code word
also has a single-bit error. The packet end is then taken from the code word,
and the vote of the copies is used only when the code word is uncorrectable. A
word with an uncorrectable code word counts only as an uncorrectable error,
whatever its copies hold.

The broadcast filter table is read once per lookup, and the entry's outcome
depends on whether the channel was accepted since block reset. An entry of a
channel that was never accepted is not decoded, so whatever the RAM holds
there is never counted. For a channel that was accepted, the table behaves as
below. Each error is counted once, because every lookup that finds an error
writes the entry and a lookup that follows within four cycles uses the entry
being written. Every counted error is also shown in ECC_CAPTURE with source 3
and the channel as the address.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Error found by
     - Outcome
     - Counted in, interrupt
   * - A broadcast, corrected
     - The broadcast is judged on the corrected entry, which is written back.
     - BCAST_ECC_SINGLE, ``irq_ecc_single``
   * - A broadcast, uncorrectable
     - The broadcast is rejected. Its entry is rewritten with the arrival
       time of that broadcast and no port.
     - BCAST_ECC_DOUBLE, ``irq_ecc_double``, and the rejection
   * - The sweep, corrected
     - The corrected entry is written back, marked idle if its age calls for
       it.
     - BCAST_ECC_SINGLE, ``irq_ecc_single``
   * - The sweep, uncorrectable
     - The entry is rewritten with the time unit before the one in which the
       sweep visits and no port.
     - BCAST_ECC_DOUBLE, ``irq_ecc_double``

An entry with no port passes a broadcast from either port only once its age
has reached ``bc_timeout``, and the sweep marks it idle like any other entry.
Its time is never earlier than the last broadcast accepted on the channel,
because broadcasts are judged in the order they arrived and every broadcast
judged after the sweep's visit arrived in the time unit before it or later.
Any broadcast that passes it would therefore also pass the entry that was
lost. A table error can delay broadcasts but never lets through a broadcast
that the filter would reject without it, so a babbling source gains nothing
from it.

The cost of an uncorrectable error is the broadcast that finds it, and the
broadcasts from either port on that channel for up to ``bc_timeout`` units
afterwards.

A soft error is gone once its entry is rewritten. A hard fault of two bits in
one entry can leave the rewritten entry uncorrectable, and whether it does
depends on the bits written. While it does, every broadcast on that channel
that reads the entry from the RAM is rejected and counted in
BCAST_ECC_DOUBLE. ECC_CAPTURE names the channel (see `ECC error capture`_), so
you can move its traffic to another channel. A lookup within four cycles of a
rewrite is judged on the rewritten entry as usual.

An upset in one copy of the tripled bits is repaired at the next clock edge.
Broadcasts waiting for the table slot and being judged are held for a few
cycles in flops without ECC.

An upset in any other control register is repaired by the protocol. Retry
repairs the data, the FCT refresh and the credit resynchronization repair the
credits, the periodic ALIGN rows repeat the map, and a lane realigns itself.
The sequence, polarity and sent-frame registers of the retry units are tripled
with majority voting, because the protocol cannot tell an upset in them from a
lost frame.


Resets
------

The block has one reset input. A link soft reset and a partner reset restart
only the link layer. No port accepts a transfer while the logic behind it is in
reset. The first cycle after reset is the cycle that follows the first rising
edge of ``i_clk`` at which ``i_rst_n`` is sampled high.

Block reset
~~~~~~~~~~~

Every register, buffer pointer, credit and counter returns to its reset value,
and the fresh flag is set. The broadcast filter forgets every channel, so the
first broadcast on each channel after reset is accepted. Its table RAM is not
cleared, and an entry is not read for a decision or counted as an ECC error
until a broadcast on its channel has been accepted after the reset. Waiting
broadcasts and broadcasts being judged are lost and not counted.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Port
     - During reset
     - First cycle after reset
   * - PHY transmit symbol and K
     - Zero, except the comma ``BC`` with K set in the first cycle on a lane
       whose word the reset cut
     - Zero, until the lane's transmitter is awake
   * - PHY standby requests
     - High
     - Still high or falling. Those of enabled lanes fall within 4 cycles.
   * - VC transmit ``tready``
     - Low
     - High, the buffers are empty
   * - VC receive ``tvalid``
     - Low
     - Low
   * - Broadcast ``tready``
     - Low
     - High
   * - Broadcast receive ``tvalid``
     - Low
     - Low
   * - ``i_tick``
     - Ignored, except that a tick sampled by the edge that first samples
       ``i_rst_n`` high is counted
     - Counted
   * - APB ``pready``
     - Low, no access completes
     - High. An access whose setup phase is in this cycle completes in the next
       and sees reset values.
   * - APB ``prdata``, ``pslverr``
     - Zero
     - Zero outside an access phase
   * - ``o_irq``
     - Low
     - Low

A reset can meet a lane in the middle of a word. Zero symbols after an ALIGN
comma would make a good ALIGN word with a zero field, whose CRC-4 is zero, so
the lane sends the comma ``BC`` with K set in place of the word's next byte, in
the cycle after the first edge that samples ``i_rst_n`` low. The partner takes
a comma in byte 1, 2 or 3 as an alignment error and counts it like any other
lane error. The standby requests rise in the same cycle, and the PHY sends the
symbol of that cycle, so the comma always reaches the partner. A reset that
meets a lane between words sends zero only. Zero symbols sent before the PHY
enters standby reach the partner as data words, which its deframer may take
as a structure error. At power-up the first cycle of reset follows unknown
flops, so its symbols are undefined, and they are zero from the second cycle.

Link soft reset
~~~~~~~~~~~~~~~

Writing ``link_soft_reset`` sends the link back to INIT with the fresh flag set.
The link layer restarts at the next link-up as described in `Restart`_, and the
partner learns of it from the fresh flag in INIT. Lanes, multi-lane, buffers,
registers, statistics, the schedule and the broadcast filter are not reset.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Port
     - Until the link is up again
     - First cycle after link-up
   * - PHY lanes
     - Keep running. The framer sends INIT and IDLE words.
     - Frames may start.
   * - VC transmit
     - Keeps taking beats while the buffer has room.
     - The rest of a cut packet is dropped, and its beats still to come are
       taken and dropped up to its ``tlast``.
   * - VC receive
     - Keeps delivering committed packets. A packet only partly received waits
       on its held beat.
     - The partly received packet ends with ``tuser`` set on the held beat.
   * - Broadcast
     - Queues keep their contents. The transmit side stops sending.
     - Granted broadcasts not yet acknowledged are dropped.
   * - ``i_tick``, APB, ``o_irq``
     - Unchanged
     - Unchanged

Partner reset
~~~~~~~~~~~~~

A partner that was reset, or that had a link soft reset, sends INIT with fresh
set and acknowledge clear. The block then behaves as after its own link soft
reset, from the cycle that INIT is received, except that its own fresh flag
stays clear (the partner's fresh flag forces the restart).

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Port
     - From the INIT until the link is up again
     - First cycle after link-up
   * - PHY lanes
     - Keep running. A partner lane that was reset returns to ALIGNING, and this
       side's lane follows the lane state machine.
     - Frames may start.
   * - VC transmit, VC receive, broadcast, ``i_tick``, APB, ``o_irq``
     - As for a link soft reset
     - As for a link soft reset


Requests that meet
------------------

This table gives the outcome wherever two requests can meet on one resource in
the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Requests
     - Outcome
   * - Two VCs eligible when one retry slot is free
     - At most one grant per cycle. The grant takes the slot and the count
       reaches zero, so the other VC waits for a release.
   * - A grant and a release of slots
     - Both apply. The count changes by the released number minus one.
   * - A broadcast and a VC waiting
     - The broadcast is granted first.
   * - ACK and NACK in one cycle
     - The NACK is processed first. The ACK is then checked against the new
       window and ignored if it is not after the new acknowledged point.
   * - Fast-path NACK and the same NACK from the deframer
     - Whichever comes first is processed. The other fails the polarity check
       and is counted as ignored. In one cycle, the lanes are taken in
       ascending order and the deframer last, and every copy that is not
       processed adds one to the ignored count.
   * - A tick and a grant in one cycle
     - The tick wins. No grant is made in that cycle, broadcasts included.
   * - A tick cancel and a release of slots
     - Both apply. The count rises by the released number plus one.
   * - A tick and a granted frame whose SDF has not gone out
     - The frame is cancelled if the new slot excludes its VC, and its slot,
       sequence number and credit are returned.
   * - A tick and the SDF of a granted frame in one cycle
     - The SDF wins and the frame runs to its end.
   * - A tick during a resend, or in the cycle a NACK is processed
     - Both apply. Only the newest grant can be cancelled, and only while its
       SDF has never gone out, so no resent frame is cancelled.
   * - An APB write to the schedule table and a tick
     - The tick reads the table as it was before the write.
   * - FCT refresh due and a new count for the same VC
     - One FCT goes, with the new count, and the refresh timer restarts.
   * - FCT received and a grant on the same VC
     - The grant is charged and the new count is taken, both in that cycle.
   * - Two control words waiting for one framer slot
     - Priority order RETRY, NACK, ACK, FCT, INIT. The other waits.
   * - RETRY sent and another control word waiting
     - The resent SDF goes next and the other word follows it.
   * - ALIGN row due between a NACK's processing and its resent SDF
     - A join goes at once. Any other ALIGN row, the first row of a wake
       included, waits as given in `Framer word order`_.
   * - Map change and a periodic ALIGN row due
     - One ALIGN row carries the new map.
   * - Credit violation and a NACK episode
     - The violating frame is rejected and starts a NACK episode like any
       error, and the link enters INIT in the same cycle. The NACK cannot go
       out before link-up and is withdrawn there, because the resume moves the
       sender to the receiver's polarity and the receiver returns to NORMAL. A
       violation in WAIT or SWITCHED also sends the link to INIT.
   * - Link soft reset and an INIT received in the same cycle
     - The soft reset wins and that INIT is dropped. The handshake goes on
       with the partner's next INIT.
   * - Several events of one statistics counter in one cycle
     - Every event is counted.
   * - APB write and a hardware update of the same statistics counter
     - The write wins. The events of that cycle are lost.
   * - APB write clearing an interrupt status bit and a new cause of that bit
     - The cause wins and the bit stays set, so no interrupt is lost.
   * - Link and local broadcast arriving in one cycle
     - The link broadcast is judged first and the local broadcast, judged in a
       later cycle, sees its outcome. If the link broadcast is accepted, the
       local one on the same channel has an age of zero from another port, so
       it is accepted only when ``bc_timeout`` is zero.
   * - Broadcasts and the sweep for one table slot
     - The sweep takes the slot and the broadcasts wait, oldest first, as
       given in `Table lookups`_.
   * - Two lookups of one channel up to four cycles apart, from either port or
       the sweep
     - The later lookup sees the outcome of the earlier one, exactly as if the
       table had been updated at once.
   * - A table error and a second lookup of the entry within four cycles
     - Only the first lookup finds the error. The second uses the entry the
       first writes, and the error is counted once.
   * - A broadcast from the link arriving while two wait
     - It gets the slot only when nothing waits. Otherwise it is dropped and
       counted in BCAST_DROPPED, unless the oldest waiting link broadcast gets
       the slot in that cycle.
   * - Several broadcast drops in one cycle
     - BCAST_DROPPED counts every one.


Register access
---------------

Every register is 32 bits wide and aligned on a 4-byte boundary. A write
changes only the bytes whose ``pstrb`` bit is set. Every access completes with
zero wait states. An access to an address that the map does not name sets
``pslverr``, and such a write changes nothing and such a read returns zero.
Interrupt status bits are set by hardware and cleared by writing one to them,
and ``o_irq`` is high while any status bit is set together with its enable bit.
A write clears a statistics counter.

.. include:: registers.rst


Numbers
-------

This table holds every number a test needs. Register defaults are the reset
values.

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - Parameter
     - Value
     - Source
   * - Clock
     - 575 MHz (1,739 ps)
     - fixed
   * - Lanes, data lanes at start-up, spare lane
     - 5, lanes 0 to 3, lane 4
     - fixed
   * - Virtual channels
     - 8
     - fixed
   * - Link word
     - 36 bits (4 bytes, 4 K flags)
     - fixed
   * - VC transmit and receive buffer
     - 256 words per VC
     - fixed
   * - Words a VC transmit buffer takes from its port
     - 253
     - fixed
   * - Data words per data frame
     - 1 to 64
     - fixed
   * - Data words per broadcast frame
     - 2
     - fixed
   * - Retry buffer
     - 1,024 words, 16 slots of 64
     - fixed
   * - Outstanding frames
     - at most 16
     - fixed
   * - Sequence number
     - 7 bits, modulo 128
     - fixed
   * - Credit
     - 64 words
     - fixed
   * - FCT count
     - 8 bits, modulo 256
     - fixed
   * - Credits of an empty receive buffer
     - 4
     - fixed
   * - FCT refresh interval
     - 1,024 cycles per VC
     - fixed
   * - FCT refresh stagger
     - VC v's timer starts at v x 128 cycles at reset, so it first falls due
       1,024 - v x 128 cycles after reset
     - fixed
   * - SIF interval
     - 64 IDLE words
     - fixed
   * - NACK hold-off
     - 48 cycles
     - fixed
   * - NACK repeat
     - 512 cycles
     - ``nack_repeat``
   * - ACK after accepted frames
     - 4
     - ``ack_frames`` (1 to 7, 0 taken as 1)
   * - ACK timer
     - 256 cycles
     - ``ack_timer``
   * - ACK on matching SIF
     - on
     - ``ack_on_sif``
   * - Deframer NACK behind the fast path
     - at most skew + 15 cycles
     - fixed
   * - INIT interval
     - 64 cycles
     - ``init_interval``
   * - INIT time-out
     - 16 INIT intervals
     - fixed
   * - Link enable
     - on
     - ``link_enable``
   * - Grant lookahead
     - 16 words
     - fixed
   * - Partial frame wait
     - 256 cycles
     - ``wait_timeout``
   * - Maximum frame length
     - 64 words per VC
     - ``vc_max_frame``
   * - VC enable, priority
     - all enabled, priority 0
     - ``vc_enable``, ``vc_priority``
   * - Bandwidth reservation
     - ``2000`` (1/8) per VC
     - ``vc_bandwidth``
   * - Bandwidth credit counter
     - 24-bit signed, units of 2^-16 word
     - fixed
   * - Schedule slots
     - 256, every entry ``FF``
     - ``sched_slots``, schedule table
   * - Broadcast time unit
     - 256 cycles
     - ``BC_TIME_UNIT``
   * - Broadcast time stamp
     - 18 bits
     - ``BC_STAMP_W``
   * - Broadcast minimum interval
     - 0 units
     - ``bc_min_interval``
   * - Broadcast time-out
     - 1,024 units, at most 2^(``BC_STAMP_W`` - 2)
     - ``bc_timeout``
   * - Broadcast grant interval
     - 64 cycles
     - ``bc_tx_interval``
   * - Broadcast transmit queue
     - 4 broadcasts
     - fixed
   * - Broadcast receive queue
     - 8 broadcasts
     - fixed
   * - Broadcasts waiting for the table slot
     - 2 from the link, 4 local
     - fixed
   * - Broadcast judged after its arrival
     - within 8 cycles
     - fixed
   * - Standby requests of enabled lanes fall after reset
     - within 4 cycles
     - fixed
   * - Lane enable
     - all five
     - ``lane_enable``
   * - Lane count
     - 4
     - ``lane_count``
   * - Fixed lane count (policy off)
     - set
     - ``lane_count_fixed``
   * - Policy window
     - 4,096 cycles
     - ``lane_window``
   * - Policy add threshold
     - 230 / 256 of the current capacity
     - ``lane_up_threshold``
   * - Policy remove threshold
     - 205 / 256 of the capacity with one lane fewer
     - ``lane_down_threshold``
   * - Policy dwell
     - 16,384 cycles
     - ``lane_dwell``
   * - Lane error threshold
     - 16
     - ``error_threshold``
   * - Lane error leak
     - one per 64 received words
     - ``error_leak``
   * - Alignment
     - commas in 2 consecutive words
     - fixed
   * - ALIGN row period
     - 1 row in 256
     - fixed
   * - Row index
     - 5 bits, modulo 32
     - fixed
   * - Deskew FIFO
     - 16 words per lane
     - fixed
   * - Lane skew
     - up to 32 cycles at the PHY receive ports, elastic buffers included
     - fixed
   * - SKIP row
     - in front of the next ALIGN row once 511 rows have gone since the last
     - fixed
   * - Wake lead
     - 13 rows
     - ``wake_lead``
   * - Join grace and longest start guard
     - 128 rows (512 cycles)
     - ``join_guard``
   * - One-way channel latency that the default start guard covers
     - 190 cycles at 32 cycles of skew
     - derived in `Health and usable lanes`_
   * - Sleep hold before a wake with an intent
     - 12 rows
     - fixed
   * - PHY wake after which another lane is woken in its place
     - 64 rows
     - fixed
   * - Policy decision after the end of its window
     - 12 cycles
     - fixed
   * - Goodput, eight saturated VCs, 64-word frames, no errors
     - at least 92% of 18.4 Gbit/s
     - target
   * - VC share over 100,000 words
     - within 2% of the reservation
     - target
   * - NACK to resent SDF at the PHY
     - at most 24 cycles
     - target
   * - Lane-cycles in standby at 25% offered load
     - at least half, all five lanes, both directions
     - target
   * - Controller's part of a wake
     - at most 64 cycles
     - target
   * - One-way channel latency that one VC fills
     - 17 cycles at 32 cycles of skew
     - derived above
