Giessen-PTP interface specification
===================================

Giessen-PTP sits between the eight MACs of a 25 Gb/s bridge and its switch fabric. Every frame from a MAC passes through
the engine on its way to the fabric, and every frame from the fabric passes through it on its way to a MAC. The engine
stamps PTP event frames as they arrive, sends a record with each frame to the fabric, and rewrites the correctionField
of one-step event frames as they leave, so that the correction carries the time the frame spent in the bridge.

This document specifies what is seen at the ports and registers. It is written so that a testbench can predict every
output bit from the inputs. Where two requests can meet on one register or resource, the outcome is stated, or the
document says that the order is free.

Two-step forwarding (tracker), peer delay and the servo are specified in the last section as rules for the parts that
are not built yet. Until they are, two-step frames pass through untouched and are counted.

Clock and reset
---------------

The engine has one clock (``clk``, 425 MHz) and one active-low asynchronous reset (``rst_n``). Reset release is
synchronized inside the engine. ``engine_ready`` is low while ``rst_n`` is low and while the synchronized reset is
held, and rises a few cycles after ``rst_n`` rises.

Cycle 0 is the first cycle in which ``engine_ready`` reads 1. Time in this document is counted in cycles from cycle 0.
In cycle ``n`` the exported ``cycle_count`` reads ``n mod 256``.

While ``engine_ready`` is low, no port accepts a transfer:

* ``fab_tx_tready`` and ``pready`` are low, and ``fab_rx_tvalid`` and ``mac_tx_tvalid`` are low.
* The MACs deliver no receive beat. A frame is delivered to the engine only if its first beat comes while
  ``engine_ready`` is high. A MAC drops the frames that start on its wire while ``engine_ready`` is low.
* The fabric closes any frame it was receiving from the engine as errored when ``engine_ready`` falls, and it discards
  the egress metadata of every frame it queued before the reset, because records and stamps do not survive a reset.
* After reset, the egress path ignores fabric beats until a beat with ``fab_tx_meta_valid`` arrives.

All registers return to their reset values, and all frames inside the engine are lost. The first APB access and the
first frame may come in cycle 0.

Ports
-----

All signals are synchronous to ``clk`` except ``rst_n``, ``capture_in`` and ``link_up``. Per-port signals are packed
arrays indexed by port number (0 to 7).

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``mac_rx_tvalid``, ``mac_rx_tdata``, ``mac_rx_tkeep``, ``mac_rx_tlast``
     - in
     - 1, 64, 8, 1
     - Receive stream from the MAC, no ready
   * - ``mac_rx_terror``
     - in
     - 1
     - MAC error, valid with any beat
   * - ``mac_rx_sof_cycle``, ``mac_rx_sof_subns``
     - in
     - 8, 10
     - Start-of-frame tag, valid with the first beat
   * - ``mac_tx_tvalid``, ``mac_tx_tdata``, ``mac_tx_tkeep``, ``mac_tx_tlast``
     - out
     - 1, 64, 8, 1
     - Transmit stream to the MAC
   * - ``mac_tx_tready``
     - in
     - 1
     - Slot grant, ready latency RL
   * - ``mac_tx_slot_subns``
     - in
     - 10
     - Sub-cycle offset of the granted slot, valid with ``mac_tx_tready``
   * - ``fab_rx_tvalid``, ``fab_rx_tdata``, ``fab_rx_tkeep``, ``fab_rx_tlast``, ``fab_rx_tready``
     - out/in
     - 1, 64, 8, 1, 1
     - Ingress stream to the fabric (AXI4-Stream)
   * - ``fab_rx_record``
     - out
     - ``gi_ing_rec_t``
     - Ingress record, valid with the last beat
   * - ``fab_tx_tvalid``, ``fab_tx_tdata``, ``fab_tx_tkeep``, ``fab_tx_tlast``, ``fab_tx_tready``
     - in/out
     - 1, 64, 8, 1, 1
     - Egress stream from the fabric (AXI4-Stream)
   * - ``fab_tx_meta_valid``, ``fab_tx_meta``
     - in
     - 1, ``gi_egr_meta_t``
     - Egress metadata, valid with a first beat
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB4 slave, 12-bit address, 32-bit data
   * - ``link_up``
     - in
     - 8
     - Link state per port, asynchronous
   * - ``cycle_count``
     - out
     - 8
     - Cycle counter for the receive tags
   * - ``engine_ready``
     - out
     - 1
     - High while the engine accepts transfers
   * - ``pps_out``
     - out
     - 1
     - Pulse per second of the hardware clock
   * - ``capture_in``
     - in
     - 2
     - Time capture inputs, asynchronous
   * - ``irq``
     - out
     - 1
     - Interrupt, active high

The struct types are defined in ``rtl/gi_pkg.sv``. Byte lane ``i`` of a beat is ``tdata[8*i+7:8*i]`` and is qualified
by ``tkeep[i]``. Lane 0 holds the earliest byte. Frames on every stream carry their 4-byte FCS.

Time formats
------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Hardware clock (PHC)
     - 48-bit seconds, 30-bit nanoseconds (0 to 999,999,999), 32 fractional bits
   * - Free-running time (FRT)
     - 80-bit count of 2^-32 ns, never stepped or steered
   * - FRT stamp
     - unsigned 64 bits in 2^-16 ns, modulo 2^64
   * - Timestamp (``gi_ts_t``)
     - 48-bit seconds, 32-bit nanoseconds field, 16 fractional bits, 2-bit step epoch
   * - correctionField
     - signed 64 bits in 2^-16 ns
   * - Rate ratio (rr)
     - unsigned Q2.40 (``rr = value / 2^40``)
   * - Latency, asymmetry, link delay
     - 32 bits in 2^-16 ns (asymmetry signed, the others unsigned)
   * - Sub-cycle offsets
     - unsigned 10 bits in 2^-8 ns, below one cycle (0 to 602)

The nominal increment per cycle is 40/17 ns, held as ``IncNom = 0x2_5A5A_5A5A`` in 2^-32 ns.

The free-running time is the engine's measure of intervals. In cycle ``n`` it reads ``FRT(n) = n * IncNom`` (in 2^-32
ns), and its stamp is ``S(n) = floor(FRT(n) / 2^16) mod 2^64``. Residences are measured on it, so neither the frequency
word, a slew nor a step of the PHC changes a correction. The PHC carries the time of day.

Receive stream and ingress stamp
--------------------------------

A MAC presents one beat per cycle at most and may leave idle cycles inside a frame. The first beat of a frame is the
first beat after reset or after a last beat. A frame starts on lane 0 (``tkeep = 0xFF``) or lane 4 (``tkeep = 0xF0``).
Every later beat except the last is full, and the last beat holds its bytes from lane 0 upward. A frame of one beat that
starts on lane 4 holds 4 bytes or fewer, from lane 4 upward. ``mac_rx_terror`` on any beat marks the frame as errored.

The tag gives the cycle ``c`` in which the start of frame crossed the MAC's reference plane, as the value of
``cycle_count`` in that cycle, and the offset ``s`` in 2^-8 ns from the start of that cycle. When the first beat is seen
in cycle ``n``, the age is ``a = (n - c) mod 256``. A tag with ``a > 15`` is too old, and the frame has no stamp. The
ingress FRT stamp of port ``p`` is::

   T_in = S(n - a) + s * 2^8 - RX_LATENCY(p) + ASYMMETRY(p)     (mod 2^64)

For example, a tag of cycle 7 and offset 256 (1 ns) seen in cycle 10, with no calibration, gives
``T_in = S(7) + 65536``.

The receive latency is the delay from the wire to the MAC's reference plane and is subtracted. The asymmetry register
holds the correction for an asymmetric link (minus the delayAsymmetry of IEEE 1588). It enters the stamps used for
residences and for the servo offset, but not the stamps used as t2 and t4 of a peer-delay exchange, because the
peer-delay equations would halve it.

Frame classification
--------------------

Every received frame is forwarded to the fabric unchanged, realigned to lane 0, with its ingress record. The engine
walks the headers as follows:

#. After the MAC addresses, up to two VLAN tags with TPID 0x8100 or 0x88A8 are skipped.
#. EtherType 0x88F7 is PTP over Layer 2. The PTP header follows.
#. EtherType 0x0800 is IPv4. The header must have version 4, IHL of at least 5, a correct header checksum, MF clear and
   fragment offset 0. Options (IHL above 5) are skipped. Protocol 17 with UDP destination port 319 or 320 is PTP over
   UDP, and the PTP header follows the 8-byte UDP header.
#. Anything else is not PTP.

The PTP header must have versionPTP 2 (low nibble of byte 1), a known messageType (0, 1, 2, 3, 8, 9, 0xA, 0xB, 0xC,
0xD), and a messageLength of at least the minimum for its type: 44 for Sync, Delay_Req, Follow_Up and Signaling, 48 for
Management, 54 for Delay_Resp, Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up, and 64 for Announce.

Each frame gets one class. The first that applies, in this order, wins:

.. list-table::
   :header-rows: 1

   * - Class
     - Code
     - Condition
   * - Overflow
     - 7
     - the frame was cut or dropped by the ingress FIFO
   * - MacError
     - 5
     - ``mac_rx_terror`` on any beat
   * - FcsError
     - 6
     - the FCS does not match
   * - Truncated
     - 3
     - the frame (without its FCS) ends before the walk has read the headers it needs, or a PTP frame ends before
       the PTP header start plus messageLength
   * - Malformed
     - 4
     - an IPv4 header fails a check of step 3, or a PTP header fails a check above
   * - UnknownDomain
     - 2
     - a PTP frame whose domainNumber is not in the domain table
   * - Ptp
     - 1
     - a PTP frame whose domainNumber is in the table
   * - NonPtp
     - 0
     - anything else

Note that an IPv4 fragment is classed Malformed, whatever its protocol, because the engine cannot look inside it. The
domain table has four entries (``DOMAIN_CFG``). A frame's domain index is the lowest index whose entry is valid and
holds the frame's domainNumber.

Ingress record
--------------

``fab_rx_record`` is valid with the last beat of each frame on ``fab_rx``. For a frame of class Ptp every field is
specified. For any other class only ``cls``, ``port`` and ``action`` (Forward) are specified.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``cls``
     - the class
   * - ``msg_type``
     - messageType
   * - ``udp``
     - 1 for PTP over UDP
   * - ``domain_idx``
     - domain index
   * - ``two_step``
     - twoStepFlag (bit 1 of flagField byte 0, the sixth byte of the header)
   * - ``port``
     - ingress port
   * - ``stamp_valid``, ``stamp``
     - 1 and ``T_in``, or 0 when the tag was too old (``stamp`` is then unspecified)
   * - ``cf_in``
     - correctionField of the frame
   * - ``rr``
     - ``DOMAIN_RR`` of the domain index
   * - ``link_delay``
     - ``LINK_DELAY(port)`` for a Sync or Follow_Up on a port whose ``PORT_MODE.p2p`` is set, otherwise 0
   * - ``action``
     - Discard for Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up on a p2p port, otherwise Forward
   * - ``handle_valid``, ``handle``
     - 0 and unspecified until the tracker is built

Registers that feed the record (domain table, rate ratios, port mode and calibration) are read while the frame is
received. A write that lands while a frame is received may give that frame either the old or the new value. The order
is free.

The ingress FIFO absorbs backpressure from the fabric. It holds 49 beats (a queue of 48 and the beat last received) of up to 6 frames, which covers the wait for
the tracker at line rate and short pauses of the fabric. The fabric must accept at line rate on average. When it cannot take a beat, the frame in progress is cut. Its
last beat already written becomes its last beat, carrying a record of class Overflow, and the rest of the frame is
dropped. A frame that arrives while the FIFO has no room to start it is dropped whole. Each cut or dropped frame
advances ``rx_overflow``. Frames that are not cut leave unchanged and in order.

Egress stream and metadata
--------------------------

The fabric sends frames realigned to lane 0, each with ``fab_tx_meta_valid`` and ``fab_tx_meta`` on its first beat.
The metadata is the frame's ingress record as the engine sent it, with the destination mask. Within a frame the fabric
must present a beat in every cycle in which ``fab_tx_tready`` is high, from the first beat to the last, because the MAC
cannot pause a frame on the wire. A missing beat is a protocol violation. The engine then counts ``tx_fabric_underrun``
and poisons the frame, and its assertions flag the violation in simulation. The granted slot of the missing beat stays empty,
so the MAC sees a hole in the frame. Such a frame may leave with its correctionField already rewritten, and may then
also advance ``tx_corrected``, because the beats ahead of the gap have left before it is seen.

A first beat without ``fab_tx_meta_valid`` (other than after reset, where such beats are ignored) passes its frame
untouched and counts ``tx_metadata_missing``.

For each frame the engine walks the headers again, by the rules above, and decides what to do:

.. list-table::
   :header-rows: 1

   * - Frame (by its metadata)
     - Action
   * - class Ptp, action Forward, Sync with twoStepFlag 0, Delay_Req, Pdelay_Req, or Pdelay_Resp with twoStepFlag 0
     - one-step correction
   * - class Ptp, two-step Sync or Pdelay_Resp, Follow_Up, Pdelay_Resp_Follow_Up
     - pass untouched, count ``tx_two_step_unhandled`` (until the tracker is built)
   * - anything else
     - pass untouched

If the walk disagrees with the metadata for a frame marked for correction, the frame passes untouched and
``tx_header_mismatch`` advances. The walk disagrees when the frame is not PTP, carries another messageType or comes
over another transport, when its versionPTP is not 2 or its messageLength is below the minimum for its type, or when
the frame ends before the 34-byte PTP header and the FCS after it. The egress walk does not compare messageLength with
the length of the frame, because the end of a long frame comes too late to hold back its rewrite. For example, a Sync
whose frame was cut by the fabric 12 bytes into the PTP header passes untouched, while a Sync whose messageLength was
changed to 300 is corrected.

While the synchronized ``link_up[p]`` is low, frames for port ``p`` are taken from the fabric at one beat per cycle and
discarded. The decision is made on the first beat, so a frame is sent or discarded whole, and each discarded frame
advances ``tx_link_down_discard``. ``link_up`` passes through a two-stage synchronizer.

Transmit stream and egress stamp
--------------------------------

The transmit side uses a fixed ready latency ``RL`` (``PARAMS.rl``, 19 in this build). ``mac_tx_tready`` high in cycle
``t`` grants the beat slot of cycle ``t + RL``, and ``mac_tx_slot_subns`` in cycle ``t`` gives the offset ``o`` in
2^-8 ns at which a start of frame placed in that slot would cross the reference plane. The engine presents a beat only
in granted slots, and the MAC never refuses one. ``RL`` is the engine's launch-to-MAC depth:
``RL = 1 + 7 + L + 1 + (6 - 2 - k)`` with the correction latency ``L = 8`` and the rewrite stage ``k = 2``.

The MAC cannot know, when it grants a slot, where the previous frame's gap and preamble end. The engine therefore keeps
its own account of the wire at 25 Gb/s (0.32 ns per byte). A start of frame is placed in a granted slot only if its
crossing time is at or after the end of the previous frame plus 20 bytes of gap and preamble:

   ``T_cross(next) >= T_cross(prev) + (bytes(prev) + 20) * 0.32 ns``

where ``T_cross`` of a slot ``u`` is the start of cycle ``u`` plus its offset ``o``, and ``bytes`` counts the whole
frame with its FCS. The engine's arithmetic rounds toward a later start, by less than 1 ns over a maximum-size frame,
so a start may come one slot later than the rule alone allows. Within a frame, the engine presents a beat in every
granted slot.

The egress FRT stamp of a frame placed in slot ``u`` with offset ``o`` on port ``p`` is::

   T_eg = S(u) + o * 2^8 + TX_LATENCY(p)     (mod 2^64)

Correction rule
---------------

For a one-step correction the residence in 2^-16 ns is ``R = (T_eg - T_in) mod 2^64``, read as a signed value. The frame
is poisoned when any of these holds:

* the ingress stamp is missing (``stamp_valid`` 0);
* ``R < 0`` or ``R >= 2^40`` (about 16.7 ms);
* ``rr`` is outside ``[2^39, 3 * 2^39)``, that is, the ratio is not within 0.5 of 1.

Otherwise the new correctionField is::

   CF_out = sat64( RHE( CF_in + R * rr / 2^40 + LD ) )

where ``LD`` is the record's ``link_delay``, ``RHE`` rounds the exact rational value to the nearest integer with ties
to the even integer, and ``sat64`` clamps to ``[-2^63, 2^63 - 1]``. The sum is exact up to the single rounding. For
example, ``R = 1,000,000`` and ``rr = 2^40 + 2^19`` (ratio ``1 + 2^-21``) give ``R * rr / 2^40 = 1,000,000.476837...``,
so with ``CF_in = 0`` and ``LD = 0`` the result is 1,000,000. A product of exactly ``x.5`` rounds to the even neighbour.

A correction that saturates is written as the clamp value and advances ``tx_saturated``. A poisoned frame is never
counted as saturated.

The same pipeline will serve the tracker and peer delay with two further kinds of request. A residence request returns
``sat64(RHE(R * rr / 2^40))``. A turnaround request returns ``sat64(CF_in + R)``, with the ratio taken as exactly 1, so
it is never poisoned by ``rr``.

Rewriting the frame
-------------------

A corrected frame leaves with its eight correctionField bytes replaced (big endian). A corrected UDP frame also leaves
with its UDP checksum set to zero. Every other byte is unchanged, and the FCS is rewritten as::

   FCS_out = FCS_in XOR CRC(frame_in) XOR CRC(frame_out)

where CRC is the Ethernet CRC of the bytes before the FCS. A frame that arrived with a good FCS therefore leaves with a
good one, and a frame that arrived with a bad FCS leaves with a bad one, wrong by the same bits.

A poisoned frame leaves with its correctionField unchanged, its UDP checksum zeroed if it is UDP, and the bitwise
inverse of the FCS it would otherwise carry, so every receiver drops it. It advances ``tx_poisoned``. A frame that
passes untouched leaves exactly as it came from the fabric.

Hardware clock
--------------

The PHC keeps the time of day. It runs a lead counter ``RL`` cycles ahead of its published time, so that the stamps of
slots granted ``RL`` cycles ahead are known when the slot is granted. In cycle ``n`` the published time is
``P(n) = Lead(n - RL)``. The lead counter starts at ``Lead(0) = RL * IncNom`` and advances as::

   Lead(m + 1) = Lead(m) + IncNom + PHC_FREQ(m) + slew(m) + step(m)

where ``PHC_FREQ(m)`` is the register value in cycle ``m``, ``slew(m)`` is the slew word while a slew runs, and
``step(m)`` is a commanded step. For ``0 <= n < RL`` the published time is ``n * IncNom``. A register write in access
cycle ``w`` is in force from cycle ``w + 1``, so it reaches the published time from cycle ``w + 2 + RL`` on. The
nanoseconds stay below 10^9, and the carry goes into the seconds.

A write of ``N`` to ``PHC_SLEW_CYCLES`` in access cycle ``w`` adds ``PHC_SLEW_WORD`` (signed, 2^-32 ns) to the
increment in cycles ``w + 1`` to ``w + N``. A new write replaces a running slew, and a write of 0 stops it. Reading
``PHC_SLEW_CYCLES`` in access cycle ``r`` returns the number of cycles from ``r`` on in which the word is still added
(``w + N - r + 1`` while the slew runs, then 0).

A write of 1 to ``PHC_CMD`` bit 0 in access cycle ``w`` steps the clock by ``PHC_STEP_SEC`` seconds (signed, 48 bits)
plus ``PHC_STEP_NS`` nanoseconds (below 10^9). The step enters ``Lead(w + 2)``, and the step epoch advances by one
(modulo 4) at the same time. The fraction is not changed. A step command with ``PHC_STEP_NS`` of 10^9 or more is refused
with PSLVERR.

``pps_out`` rises in the first cycle whose published seconds differ from those of the cycle before, and stays high for
``PPS_WIDTH`` cycles (at least one). A new rise while it is high restarts the count. ``INT_STATUS.pps`` reads 1 from the
cycle after ``pps_out`` rises.

Each capture input passes through a two-stage synchronizer. Its rising edge is stamped with the published time (and
epoch) of the cycle during which the input rose, that is, the cycle that ends at the first clock edge that samples it
high. The stamp is held in the ``CAPn`` registers, with 16 fractional bits, and sets ``INT_STATUS.capture<n>``. A
pulse must stay high and then low for at least two cycles each to be seen, and a level that is already high when the
reset ends is not an edge.

The PHC never runs backward except on a commanded step, because the frequency and slew words together can take at
most 1 ns from the increment.

Registers
---------

Registers are 32 bits wide at byte addresses. APB accesses complete in one access cycle, with ``pready`` high whenever
the engine is out of reset. Read data is the value held at the start of the access cycle, and a written value is in
force from the next cycle. ``PPROT`` is ignored.

An access to an unmapped address (including an address that is not a multiple of 4), a write to a read-only register other than a counter, and a write with ``PSTRB`` other
than ``0xF`` are answered with PSLVERR and change nothing. Reads of unmapped addresses return 0.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x47505450
     - identifier
   * - 0x004
     - ``PARAMS``
     - RO
     - 0x00130408
     - [7:0] ports, [11:8] domains, [23:16] rl
   * - 0x010
     - ``PHC_TIME_SEC_LO``
     - RO
     - 0
     - seconds [31:0]; reading it takes the snapshot
   * - 0x014
     - ``PHC_TIME_SEC_HI``
     - RO
     - 0
     - [15:0] seconds [47:32], [25:24] epoch
   * - 0x018
     - ``PHC_TIME_NS``
     - RO
     - 0
     - [29:0] nanoseconds
   * - 0x01C
     - ``PHC_TIME_FRAC``
     - RO
     - 0
     - fraction, 32 bits
   * - 0x020
     - ``FRT_LO``
     - RO
     - 0
     - FRT stamp [31:0]
   * - 0x024
     - ``FRT_HI``
     - RO
     - 0
     - FRT stamp [63:32]
   * - 0x030
     - ``PHC_FREQ``
     - RW
     - 0
     - signed frequency word, 2^-32 ns per cycle
   * - 0x034
     - ``PHC_SLEW_WORD``
     - RW
     - 0
     - signed slew word, 2^-32 ns per cycle
   * - 0x038
     - ``PHC_SLEW_CYCLES``
     - RW
     - 0
     - write starts a slew, read gives cycles remaining
   * - 0x040
     - ``PHC_STEP_SEC_LO``
     - RW
     - 0
     - step seconds [31:0]
   * - 0x044
     - ``PHC_STEP_SEC_HI``
     - RW
     - 0
     - [15:0] step seconds [47:32]
   * - 0x048
     - ``PHC_STEP_NS``
     - RW
     - 0
     - [29:0] step nanoseconds
   * - 0x04C
     - ``PHC_CMD``
     - WO
     - 0
     - bit 0 step; reads 0
   * - 0x050
     - ``PPS_WIDTH``
     - RW
     - 0
     - high time of ``pps_out`` in cycles
   * - 0x060 to 0x06C
     - ``CAP0_SEC_LO``, ``CAP0_SEC_HI``, ``CAP0_NS``, ``CAP0_FRAC``
     - RO
     - 0
     - capture 0 stamp, laid out as the snapshot, fraction in [15:0]
   * - 0x070 to 0x07C
     - ``CAP1_*``
     - RO
     - 0
     - capture 1 stamp
   * - 0x080
     - ``INT_STATUS``
     - W1C
     - 0
     - bit 0 pps, bit 1 capture 0, bit 2 capture 1
   * - 0x084
     - ``INT_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x100 + 0x10 * d
     - ``DOMAIN_CFG(d)``
     - RW
     - 0
     - [7:0] domainNumber, [31] valid
   * - 0x104 + 0x10 * d
     - ``DOMAIN_RR_LO(d)``
     - RW
     - 0
     - rr [31:0]
   * - 0x108 + 0x10 * d
     - ``DOMAIN_RR_HI(d)``
     - RW
     - 0x100
     - [9:0] rr [41:32]; the reset rr is 1.0
   * - 0x200 + 0x20 * p
     - ``PORT_MODE(p)``
     - RW
     - 0
     - bit 0 p2p, bit 1 two-step responder
   * - 0x204 + 0x20 * p
     - ``RX_LATENCY(p)``
     - RW
     - 0
     - unsigned, 2^-16 ns
   * - 0x208 + 0x20 * p
     - ``TX_LATENCY(p)``
     - RW
     - 0
     - unsigned, 2^-16 ns
   * - 0x20C + 0x20 * p
     - ``ASYMMETRY(p)``
     - RW
     - 0
     - signed, 2^-16 ns
   * - 0x210 + 0x20 * p
     - ``LINK_DELAY(p)``
     - RW
     - 0
     - unsigned, 2^-16 ns
   * - 0x400 + 0x80 * p + 4 * i
     - ``COUNTER(p, i)``
     - RO, write clears
     - 0
     - see the counter table

Reading ``PHC_TIME_SEC_LO`` copies the published PHC time, its epoch and the FRT stamp of the access cycle into the
snapshot, and returns the snapshot seconds. The other snapshot registers return the snapshot, so a read of
``PHC_TIME_SEC_LO`` followed by the other words gives one consistent time. The snapshot FRT stamp of access cycle
``n`` is ``S(n)``.

``irq`` is high while any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``. It follows the registers with one cycle
of delay.

Counters are 32 bits, saturate at 2^32 - 1, and clear on any write. Indices 17 to 31 of each port are unmapped.

.. list-table::
   :header-rows: 1

   * - i
     - Counter
     - Advances for
   * - 0
     - ``rx_ptp_frames``
     - each received frame of class Ptp or UnknownDomain
   * - 1
     - ``rx_truncated``
     - each received frame of class Truncated
   * - 2
     - ``rx_malformed``
     - each received frame of class Malformed
   * - 3
     - ``rx_mac_error``
     - each received frame of class MacError
   * - 4
     - ``rx_fcs_error``
     - each received frame of class FcsError
   * - 5
     - ``rx_unknown_domain``
     - each received frame of class UnknownDomain
   * - 6
     - ``rx_overflow``
     - each frame cut or dropped by the ingress FIFO
   * - 7
     - ``rx_stamp_missing``
     - each received PTP frame whose tag was too old
   * - 8
     - ``tx_launched``
     - each frame sent to the MAC
   * - 9
     - ``tx_link_down_discard``
     - each frame discarded because the link was down
   * - 10
     - ``tx_fabric_underrun``
     - each frame with a missing fabric beat
   * - 11
     - ``tx_header_mismatch``
     - each frame whose headers disagree with its metadata
   * - 12
     - ``tx_metadata_missing``
     - each frame without metadata
   * - 13
     - ``tx_two_step_unhandled``
     - each two-step frame passed untouched
   * - 14
     - ``tx_corrected``
     - each frame whose correctionField was rewritten (saturated ones included)
   * - 15
     - ``tx_poisoned``
     - each poisoned frame
   * - 16
     - ``tx_saturated``
     - each correction that saturated

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A counter write and an increment in one cycle
     - the counter reads 1 afterwards
   * - A hardware set and a W1C of the same ``INT_STATUS`` bit in one cycle
     - the bit stays set
   * - A capture and a read of its registers in one cycle
     - the read returns the previous capture
   * - A snapshot read and a step command or frequency write in one cycle
     - the snapshot takes the published time of that cycle, which the command reaches only ``RL + 2`` cycles later
   * - A slew write while a slew runs
     - the new slew replaces the old one from the next cycle
   * - Correction requests of several ports in one cycle
     - served one per cycle in round-robin order; the results do not depend on the order, so the order is free
   * - A register write while a frame is received or sent
     - the frame may see the old or the new value of the calibration, mode, domain and rate registers; the order is
       free
   * - A ``link_up`` change while a frame is sent
     - the frame is sent or discarded whole, by the synchronized value at its first beat

Parts not built yet
-------------------

The following rules bind the tracker, peer delay and the servo when they are built.

* Two-step Syncs are tracked by domainNumber, ingress port, sourcePortIdentity and sequenceId. Each Follow_Up copy
  carries ``sat64(CF_in + residence + LD)``, where the residence is ``RHE(R * rr / 2^40)`` of its own Sync's copy on the
  same port. A Sync whose key is already live gets no entry, and later Follow_Ups of that key miss.
* Peer-delay intervals and rate ratios are measured on the FRT, with stamps that exclude the asymmetry.
* meanLinkDelay takes the correctionFields of Pdelay_Resp and Pdelay_Resp_Follow_Up into account:
  ``((t4 - t1) * nRR - (t3 - t2) - CF_resp - CF_follow_up) / 2``. The engine, as a two-step responder, carries the
  sub-nanosecond parts of t2 and t3 in those correctionFields. A response with zero timestamps does not update
  neighborRateRatio.
* The servo pairs a Sync with its Follow_Up by sequenceId and sourcePortIdentity. A domain's rate window is anchored
  to a sourcePortIdentity. When the master changes, the window restarts and the last valid ratio stays in use until the
  new window is full.
* The servo error is ``x = -offset`` with ``offset = t2 - t1 - pathDelay`` (slave minus master), and its output is added
  to the PHC increment as the frequency word.
