Giessen-PTP interface specification
===================================

Giessen-PTP sits between the eight MACs of a 25 Gb/s bridge and its switch fabric. Every frame from a MAC passes through
the engine on its way to the fabric, and every frame from the fabric passes through it on its way to a MAC. The engine
stamps PTP event frames as they arrive, sends a record with each frame to the fabric, and rewrites the correctionField
of one-step event frames as they leave, so that the correction carries the time the frame spent in the bridge. A
two-step Sync leaves untouched, and its residence on each port is carried over to the matching Follow_Up. The engine
also measures the link to each neighbor with peer-delay exchanges and steers its own hardware clock to an upstream
grandmaster.

This document specifies what is seen at the ports and registers. It is written so that a testbench can predict every
output bit from the inputs. Where two requests can meet on one register or resource, the outcome is stated, or the
document says that the order is free.

Clock and reset
---------------

The engine has one clock (``clk``, 425 MHz) and one active-low asynchronous reset (``rst_n``). Reset release is
synchronized inside the engine. ``engine_ready`` falls with ``rst_n``, stays low while the synchronized reset is held,
and rises at the third rising clock edge that samples ``rst_n`` high.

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
first frame may come in cycle 0. An APB access whose ``psel`` and ``penable`` are held high across the reset takes
cycle 0 as its access cycle.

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

Every output is driven from a flop or from logic that only flops feed, so no input reaches an output in the same
cycle. In particular ``fab_tx_tready`` does not depend on ``mac_tx_tready`` or ``fab_tx_tvalid`` of the same cycle,
and ``prdata``, ``pslverr`` and ``pready`` do not depend on the APB inputs of the same cycle.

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

The PHC stamp, which the servo takes as ``t2``, is formed as ``T_in`` is: the published PHC time of cycle ``n - a`` in
2^-16 ns, plus ``s * 2^8``, minus ``RX_LATENCY(p)``, plus ``ASYMMETRY(p)``, carried into the seconds, with the epoch of
cycle ``n - a``.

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
specified. For a frame of class UnknownDomain every field but ``domain_idx`` and ``rr`` is specified as for class
Ptp. For any other class only ``cls``, ``port`` and ``action`` (Forward) are specified.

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
     - 1 and ``T_in``, or 0 when the tag was too old, and ``stamp`` is then formed as ``T_in`` with ``a`` taken
       modulo 16
   * - ``cf_in``
     - correctionField of the frame
   * - ``rr``
     - the rate ratio in force for the domain index (see the rate ratio rules under the servo)
   * - ``link_delay``
     - the link delay in force for the port, for a Sync or Follow_Up on a port whose ``PORT_MODE.p2p`` is set,
       otherwise 0
   * - ``action``
     - Discard for Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up of class Ptp or UnknownDomain on a p2p port,
       otherwise Forward
   * - ``handle_valid``, ``handle``
     - the tracker's answer for a two-step Sync, a two-step Pdelay_Resp, a Follow_Up or a Pdelay_Resp_Follow_Up
       (see two-step forwarding), otherwise 0. The value of a handle is unspecified.

The link delay in force for port ``p`` is ``LINK_DELAY(p)``, or the measured meanLinkDelay when
``PORT_MODE.ld_measured`` is set (0 until the first exchange completes). The rate ratio in force for domain ``d`` is
``DOMAIN_RR(d)``, or the ratio the servo measured when ``DOMAIN_CFG.rr_measured`` is set and a measured ratio exists.

Registers that feed the record are read while the frame is received: ``RX_LATENCY`` and ``ASYMMETRY`` from the
cycle of its first beat to the cycle of its last beat, and the domain table, the rate ratios, the port mode and the
link delay from the cycle of its first beat to the fifth cycle after its last beat, because the record is formed at the
end of the ingress pipeline. A write whose value comes into force inside that span may give the frame either the old
or the new value. The order is free.

The ingress FIFO absorbs backpressure from the fabric. It holds 49 beats (a queue of 48 and the beat last received) of up to 6 frames, which covers the wait for
the tracker at line rate and short pauses of the fabric. The fabric must accept at line rate on average. When it cannot take a beat, the frame in progress is cut. Its
last beat already written becomes its last beat, carrying a record of class Overflow, and the rest of the frame is
dropped. A frame that arrives while the FIFO has no room to start it is dropped whole. Each cut or dropped frame
advances ``rx_overflow``. Frames that are not cut leave unchanged and in order.

Egress stream and metadata
--------------------------

The fabric sends frames realigned to lane 0, each with ``fab_tx_meta_valid`` and ``fab_tx_meta`` on its first beat.
Every beat of a frame but the last carries all 8 bytes, because the engine counts wire time from whole beats. The
metadata is the frame's ingress record as the engine sent it, with the destination mask. Within a frame the fabric must
present a beat in every cycle in which ``fab_tx_tready`` is high, from the first beat to the last, because the MAC
cannot pause a frame on the wire. A missing beat is a protocol violation. The engine then counts ``tx_fabric_underrun``
and poisons the frame, and its assertions flag the violation in simulation. The granted slot of the missing beat, or of
the beat before it, stays empty, unless the engine already holds the late beat ahead of that slot. Such a frame may
leave with its correctionField already rewritten, and may then also advance ``tx_corrected``, because the beats ahead of
the gap have left before it is seen.

A first beat without ``fab_tx_meta_valid`` (other than after reset, where such beats are ignored) passes its frame
untouched and counts ``tx_metadata_missing``.

For each frame the engine walks the headers again, by the rules above, and decides what to do:

.. list-table::
   :header-rows: 1

   * - Frame (by its metadata)
     - Action
   * - class Ptp, action Forward, Sync with twoStepFlag 0, Delay_Req, Pdelay_Req, or Pdelay_Resp with twoStepFlag 0
     - one-step correction
   * - class Ptp, action Forward, two-step Sync or two-step Pdelay_Resp, with a handle
     - pass untouched, residence to the tracker
   * - class Ptp, action Forward, two-step Sync or two-step Pdelay_Resp, without a handle
     - pass untouched, count ``tx_two_step_unhandled``
   * - class Ptp or UnknownDomain, action Forward, Follow_Up or Pdelay_Resp_Follow_Up, with a handle
     - Follow_Up update, or drop
   * - class Ptp, action Forward, Follow_Up or Pdelay_Resp_Follow_Up, without a handle
     - drop, count ``tx_follow_up_dropped``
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
discarded. A frame is decided once and is then sent or discarded whole. A discarded frame advances
``tx_link_down_discard``, and also ``tx_metadata_missing`` when it came without metadata, and no other transmit
counter. Frames the engine generates itself are sent, discarded and counted in ``tx_launched`` and
``tx_link_down_discard`` by the same rules.

``link_up`` passes a two-stage synchronizer, so a change of ``link_up[p]`` first present in cycle ``k`` takes effect in
cycle ``k + 2``, or in ``k + 3`` when the change meets the clock edge that ends cycle ``k``. Let ``a`` be the cycle in
which the fabric hands over a frame's first beat (``fab_tx_tvalid``, ``fab_tx_tready`` and ``fab_tx_meta_valid``
high), or in which the engine takes the first beat of a frame it generated. The outcome is exact, except for one
cycle of freedom when the change meets a clock edge:

* When ``link_up[p]`` falls in cycle ``k``, a frame whose start of frame is placed in a slot granted in cycle ``k + 1``
  or earlier is sent, and a frame that would start in a slot granted in cycle ``k + 2`` or later is discarded. When
  the change meets the clock edge that ends cycle ``k``, the frame of the slot granted in cycle ``k + 2`` may be
  either.
* When ``link_up[p]`` rises in cycle ``k``, a frame with ``a <= k`` is discarded and a frame with ``a >= k + 1`` is
  sent. When the change meets the clock edge that ends cycle ``k``, a frame with ``a = k + 1`` may be either. A
  Follow_Up copy with a handle that was still waiting for a residence write of port ``p`` in cycle ``k + 1`` is sent,
  or may be either when the change meets that clock edge.

A Pdelay_Req discarded for a down link takes no sequenceId, is not counted in ``pdly_req_sent`` and leaves the open
exchange as it was.

For example, with ``link_up[p]`` low from cycle 100, a frame handed over in cycle 95 whose slot is granted in cycle 101
appears on ``mac_tx`` from cycle 120 (``RL = 19``), while a frame with no slot granted by cycle 101 is discarded and
counted. With ``link_up[p]`` high again from cycle 200, a frame handed over in cycle 200 is discarded and one handed
over in cycle 201 is sent. In both cases the change is taken to come between clock edges.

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
frame with its FCS. The engine's arithmetic rounds toward a later start, by less than 1 ns over a maximum-size frame. A
frame starts in the first slot granted in cycle ``a + 1`` or later that meets the rule (``a`` as under "Egress stream
and metadata"). A granted slot whose crossing time is less than 1 ns past the end the rule gives may be skipped, and
the frame then starts in the next granted slot. Within a frame, the engine presents a beat in every granted slot.

These frames have a later earliest slot:

* A frame that needs a correction result (a one-step correction, a two-step Sync or Pdelay_Resp with a handle, or a
  generated one-step Pdelay_Resp) starts no earlier than in the slot granted 8 cycles after that of the previous such
  frame of its port. Only a frame shorter than 64 bytes makes this bind.
* A Follow_Up copy with a handle that reads its slot starts no earlier than in the slot granted in cycle ``s + 6``,
  where ``s`` is the cycle in which it sends the read. That is the first cycle that is at least ``h + 2``, in which no
  residence write of the port is open, and which follows the cycle in which the frame ahead of it on the port has left.
  Here ``h`` is the cycle in which the fabric hands over the beat that holds the fourth byte after the copy's PTP
  header.
  A residence write opens when a two-step Sync or Pdelay_Resp copy with a handle starts, and it is closed from cycle
  ``M - 5``, where ``M`` is the cycle of the copy's last beat on ``mac_tx`` (at the latest from ``M - 1`` for a copy
  shorter than 64 bytes). A frame that is sent has left ``RL - 1`` cycles before its last beat is on ``mac_tx``. A
  frame of ``n`` beats that is discarded or dropped has left in the later of the cycle ``d + n - 1``, with ``d`` the
  cycle in which it was decided (see "Counter timing"), and the cycle after its last beat was handed over.
* A Follow_Up copy with a handle whose headers disagree with its metadata sends its release instead of a read, in
  the cycle ``s`` that is the first at least ``b + 2`` with no residence write of the port open and after the frame
  ahead has left, and starts no earlier than in the slot granted in cycle ``s + 1``. Here ``b`` is the cycle in which
  the fabric hands over the first beat that shows the disagreement: the beat with the PTP header's first byte for
  messageType or versionPTP, the beat with messageLength, the beat with the fourth byte after the last header the walk
  reads for a frame that is not PTP or comes over another transport, or the last beat of a frame that ends too early.

For example, with no other traffic, a Follow_Up copy over UDP without VLAN tags that the fabric hands over in cycle
1,846 and then one beat a cycle has ``h = 1,855`` and sends its read in cycle 1,857, so its first slot is the one
granted in cycle 1,863, which is slot 1,882. A Follow_Up copy over Layer 2 whose messageType the fabric changed,
handed over from cycle 1,845, has ``b = 1,846``, sends its release in cycle 1,848 and starts in slot 1,868.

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

where ``CF_in`` is the record's ``cf_in``, ``LD`` the record's ``link_delay``, ``RHE`` rounds the exact rational value
to the nearest integer with ties to the even integer, and ``sat64`` clamps to ``[-2^63, 2^63 - 1]``. The sum is exact up
to the single rounding. For example, ``R = 1,000,000`` and ``rr = 2^40 + 2^19`` (ratio ``1 + 2^-21``) give
``R * rr / 2^40 = 1,000,000.476837...``, so with ``CF_in = 0`` and ``LD = 0`` the result is 1,000,000. A product of
exactly ``x.5`` rounds to the even neighbour.

A correction that saturates is written as the clamp value and advances ``tx_saturated``. A poisoned frame is never
counted as saturated.

The same pipeline will serve the tracker and peer delay with two further kinds of request. A residence request returns
``sat64(RHE(R * rr / 2^40))``. A turnaround request returns ``sat64(CF_in + R)``, with the ratio taken as exactly 1, so
it is never poisoned by ``rr``.

Two-step forwarding
-------------------

A two-step Sync leaves every port untouched, and its Follow_Up carries the Sync's residence on that port. The
tracker links the two. It holds 256 entries, each keyed by the message kind, domainNumber, ingress port,
sourcePortIdentity and sequenceId of a two-step Sync. The kind is 0 for Sync and Follow_Up and 1 for Pdelay_Resp and
Pdelay_Resp_Follow_Up. Pdelay messages of kind 1 are tracked only where they are forwarded, that is on ports whose
``PORT_MODE.p2p`` is clear. Everything below that says Sync and Follow_Up holds for kind 1 in the same way.

At ingress, before the frame's last beat leaves toward the fabric:

* A Sync of class Ptp with twoStepFlag 1 asks for an entry. The frame's record carries the handle of the new entry,
  or no handle when the tracker refuses.
* A Follow_Up of class Ptp or UnknownDomain looks up the entry of its key, whatever the domain table holds. The
  record carries the entry's handle on a hit, and no handle on a miss.

On egress port ``j``, a two-step Sync copy with a handle passes untouched and its residence
``sat64(RHE(R * rr / 2^40))`` is stored in slot ``j`` of its entry, where ``R`` and ``rr`` are taken exactly as for a
one-step correction. A copy that would be poisoned, or whose headers disagree with its metadata, stores nothing. A
Follow_Up copy with a handle waits until no residence write of port ``j`` is open, reads the slot and leaves with::

   CF_out = sat64( CF_in + residence + LD )

where ``CF_in`` and ``LD`` are the ``cf_in`` and ``link_delay`` of the Follow_Up's own record. A slot that was never
stamped, or was already read, drops the copy. Every dropped Follow_Up copy advances ``tx_follow_up_dropped``. A
Follow_Up copy that saturates advances ``tx_saturated``, and every updated copy advances ``tx_corrected``. A Follow_Up
copy whose headers disagree with its metadata passes untouched and advances ``tx_header_mismatch``. The fabric keeps
each domain's Syncs and Follow_Ups in ingress order on every egress port, so a Follow_Up copy always reaches port
``j`` after the Sync copy it belongs to.

The port cannot tell which open residence write belongs to a Follow_Up copy's own Sync, so the copy waits for all of
them, its own Sync's write among them. It takes its headers up to the fourth byte after the PTP header, waits for
those writes, reads its slot and sums its correction before it may start, as the start rule under "Transmit stream
and egress stamp" states. A copy whose Sync never reached port ``j`` reads its slot without waiting for
a write of its own, and the slot, never stamped, drops it.

Every tracker operation of a copy has a limited age. A Sync copy's residence write is sent in the cycle before it
closes, and a Follow_Up copy's slot read or release in the cycle ``s`` of the start rule under "Transmit stream and
egress stamp". The operation is sent only when, in the cycle ``t`` before that, ``(S(t + RL) - stamp) mod 2^64``, read
as a signed value with ``stamp`` from the copy's record, lies in ``[-2^40, 2^40)`` (2^40 is about 16.7 ms). Otherwise
a Sync copy stores nothing, and a Follow_Up copy sends nothing to the tracker. Such a Follow_Up copy is dropped where it
would read its slot, and it is discarded for a down link or passes untouched on a header mismatch as any other copy.
Neither the fabric nor the MAC can therefore hold a copy long enough for its handle to meet a later allocation of its
entry. With aging off, an entry whose Follow_Up copy was too old stays live, as one whose Follow_Up never comes.

Tracker rules
~~~~~~~~~~~~~

The signature of a key is its kind, domainNumber, ingress port and sequenceId, exactly, plus an 8-bit hash of the
sourcePortIdentity: the XOR of its ten bytes. An entry is live from its allocation until it retires or ages out.
For an event the first row of the table below that applies gives the outcome, so a Sync whose key is live is
ambiguous even when the table is full.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Sync asks for an entry, a live entry has the same key
     - no handle, ``trk_ambiguous``; the live entry is marked ambiguous, and later lookups of it miss. Follow_Ups
       that already hold its handle keep it.
   * - Sync asks for an entry, a live entry has the same signature and another key
     - no handle, ``trk_refused_collision``; the live entry is unchanged
   * - Sync asks for an entry, all 256 entries are live
     - no handle, ``trk_refused_full``
   * - Sync asks for an entry otherwise
     - a free entry is allocated with a new handle, ``trk_alloc``
   * - Follow_Up lookup, a live entry has its key and is not ambiguous
     - the entry is marked matched and its handle returned, ``trk_lookup_hit``
   * - Follow_Up lookup otherwise
     - no handle, ``trk_lookup_miss``
   * - Sync copy stamped on port ``j``
     - slot ``j`` holds the residence and is marked stamped
   * - Follow_Up copy read on port ``j``
     - hit when slot ``j`` is stamped and not read before; slot ``j`` is marked read and port ``j`` done
   * - Follow_Up copy dropped, discarded for a down link, or passed untouched on port ``j``
     - port ``j`` done
   * - every port of the Follow_Up's destination mask done, entry matched
     - the entry retires and is free, ``trk_retired``
   * - a handle of an entry that has retired or aged out since
     - the operation changes nothing, ``trk_stale``; a Follow_Up copy is dropped
   * - a live entry older than ``TRK_AGE_LIMIT`` ticks
     - the entry ages out and is free, ``trk_aged``

A tick is 256 cycles. An entry ages out between ``TRK_AGE_LIMIT`` and ``TRK_AGE_LIMIT + 2`` ticks after its
allocation, by the limit in force at that time. A limit of 0 turns aging off. A live entry is never taken by a new
Sync, so an ambiguous entry that was never matched stays live until it ages out. An ambiguous entry that was matched
before it became ambiguous retires as usual. The number of live entries reads in ``TRK_LIVE``.

A handle names its entry and one allocation of it, so a stale handle never acts on a later allocation of its entry.
This holds for every copy whose operation comes within 2^47 ns (about 39 hours) of its ingress stamp, beyond which the
stamps wrap, and no handle outlives a reset, because the fabric discards the metadata of the frames it queued before
it. A two-step Sync whose frame the
ingress FIFO cuts may still take an entry, which then ages out. A second residence written to one slot is not
defined, because every Sync copy leaves a port once.

A frame for a down link is discarded and counts as under "Egress stream and metadata" whatever else applies to it, and
a two-step Sync copy or a Follow_Up copy whose headers disagree with its metadata counts ``tx_header_mismatch``.

Tracker unit interface
~~~~~~~~~~~~~~~~~~~~~~

The tracker's own testbench drives the unit ``gi_trk`` at its ports. Its ingress side has a request stream per port
(``req_valid``, ``req``, ``req_ready``, with ``gi_trk_req_t``: op ``TrkAlloc`` or ``TrkLookup`` and the key), of
which at most one is accepted per cycle, and an answer per request (``rsp_valid``, ``rsp``), in request order for each port, at most 24 cycles after the
request's handshake. A request is held until ``req_ready``. Its egress side takes at most one operation per port and
cycle (``egr_valid``, ``egr`` with ``gi_trk_egr_t``) and never stalls: ``TrkEgrStamp`` with a residence,
``TrkEgrRead`` and ``TrkEgrRelease``, each with the handle and the Follow_Up's destination mask. A read is answered
on ``slot_valid`` and ``slot`` of the same port exactly ``TrkReadLatency`` (2) cycles later.

Operations take effect in the order they are accepted: an ingress request in the cycle of its handshake, after the
egress operations of that cycle, and egress operations in the cycle they are presented, in port order. A retirement
takes effect in the cycle of the operation that completes it, so a request accepted in the next cycle can reuse the
entry. Aging takes effect in a cycle of its window.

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

where ``PHC_FREQ(m)`` is the frequency word in force in cycle ``m`` (the register, or the servo's output while the
servo is enabled), ``slew(m)`` is the slew word while a slew runs, and ``step(m)`` is a commanded step. For ``0 <= n < RL`` the published time is ``n * IncNom``. A register write in access
cycle ``w`` is in force from cycle ``w + 1``, so it reaches the published time from cycle ``w + 2 + RL`` on. The
nanoseconds stay below 10^9, and the carry goes into the seconds.

A write of ``N`` to ``PHC_SLEW_CYCLES`` in access cycle ``w`` adds ``PHC_SLEW_WORD`` (signed, 2^-32 ns) to the
increment in cycles ``w + 1`` to ``w + N``, the word that ``PHC_SLEW_WORD`` holds in access cycle ``w``. A new write replaces a running slew, and a write of 0 stops it. Reading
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

Peer delay
----------

Each port whose ``PORT_MODE.p2p`` is set runs the peer-delay mechanism toward its neighbor. The engine consumes every
Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up received on such a port (record action Discard), answers the
requests, and, where ``PDLY_CFG.enable`` is set, sends its own requests and measures meanLinkDelay and
neighborRateRatio. On a port whose ``PORT_MODE.p2p`` is clear, Pdelay messages are forwarded like other frames and
the engine neither answers nor sends any.

All peer-delay stamps of the engine are FRT stamps without the asymmetry: ``t1`` and ``t3`` are the egress stamps
``T_eg`` of the frames it sends, and ``t2`` and ``t4`` the ingress stamps of the frames it receives, taken as
``T_in`` without the ``ASYMMETRY`` term. A step of the PHC therefore never disturbs an exchange. A timestamp read from
a received message is ``(seconds * 10^9 + nanoseconds) * 2^16``. A timestamp the engine writes into a message is its
FRT stamp ``T`` split as seconds ``floor(T / (10^9 * 2^16))`` and nanoseconds ``floor(T / 2^16) mod 10^9``, and the
fraction ``T mod 2^16`` goes into a correctionField as stated below.

Generated frames
~~~~~~~~~~~~~~~~

The engine builds its Pdelay frames itself, with a correct FCS, and sends each on its port ahead of the next fabric
frame. They carry no VLAN tag. Over Layer 2 the destination is 01-80-C2-00-00-0E and the EtherType 0x88F7. Over UDP
the destination is 01-00-5E-00-00-6B, followed by an IPv4 header (0x45, DSCP 0, total length, identification 0,
flags and fragment offset 0, TTL 1, protocol 17, header checksum, source ``IPV4_ADDR``, destination 224.0.0.107) and
a UDP header (source and destination port 319 for Pdelay_Req and Pdelay_Resp and 320 for Pdelay_Resp_Follow_Up,
length, checksum 0). The source address is ``MAC_ADDR(p)``. A request goes out in
the transport of ``PDLY_CFG.udp``, and a response in the transport of the request it answers.

The PTP header of a generated message has transportSpecific 0, versionPTP 2, messageLength 54, domainNumber 0 for a
request and the request's domainNumber for a response, flagField 0 except twoStepFlag as below, sourcePortIdentity
``CLOCK_ID`` with portNumber ``p + 1``, controlField 5 and logMessageInterval 0x7F. All reserved bytes are 0. A
request carries a zero originTimestamp. Its sequenceId starts at 0 after reset and advances by one with every request
the port sends.

Responder
~~~~~~~~~

A Pdelay_Req of class Ptp or UnknownDomain with a stamp, received on a p2p port, is answered on the same port with a
Pdelay_Resp carrying the request's sequenceId and domainNumber and, as requestingPortIdentity, the request's
sourcePortIdentity. ``PORT_MODE.two_step_responder`` selects the form, as it is in force when the port starts to
answer the request:

* One-step (the default): twoStepFlag 0, requestReceiptTimestamp 0, and the correctionField
  ``sat64(CF_req + t3 - t2)``, where ``CF_req`` is the request's correctionField. This is a turnaround request to the
  correction pipeline, so it follows the correction rule with the ratio exactly 1 and no link delay, and a
  turnaround that is negative or reaches 2^40 poisons the response.
* Two-step: the Pdelay_Resp has twoStepFlag 1, requestReceiptTimestamp ``t2`` and correctionField
  ``-(t2 mod 2^16)``. Once it has left, a Pdelay_Resp_Follow_Up follows with the same sequenceId, domainNumber and
  requestingPortIdentity, responseOriginTimestamp ``t3`` and correctionField ``CF_req + (t3 mod 2^16)`` (modulo
  2^64). A
  Pdelay_Resp discarded for a down link gets no Pdelay_Resp_Follow_Up.

A request that arrives while the port still answers an earlier one waits. The port holds two requests, the one it is
answering included. A request whose record arrives in cycle ``L + E`` (see "Timing") finds room when fewer than two
are held in that cycle, or when that cycle is ``F - 1`` of the last frame the port sends for its oldest request: the
Pdelay_Resp, or with the two-step responder the Pdelay_Resp_Follow_Up (or the Pdelay_Resp when it was discarded for
a down link). A request that finds no room is not answered and advances ``pdly_discarded``. Every Pdelay_Resp that
leaves advances ``pdly_resp_sent``. A one-step Pdelay_Resp counts in ``tx_corrected``, ``tx_saturated`` and
``tx_poisoned`` as a one-step correction does.

Requester
~~~~~~~~~

A port with ``PDLY_CFG.enable`` sends a Pdelay_Req every ``PDLY_INTERVAL`` cycles, the first one ``PDLY_INTERVAL``
cycles after the enable is written, and counts each that leaves in ``pdly_req_sent``. An interval of 0 sends no
requests. Let ``g`` be the cycle in which the request's first slot was granted. Its exchange opens in cycle ``g + 3``
and stays open until its response is complete or the timeout closes it. A completion (in cycle ``L + E``) up to cycle
``g + PDLY_TIMEOUT + 1`` counts. Otherwise the timeout advances ``pdly_timeouts`` in that cycle, and the exchange is
closed from cycle ``g + PDLY_TIMEOUT + 2`` (for a ``PDLY_TIMEOUT`` of 2 or more). A new request that leaves closes the
open exchange from cycle ``g' + 3``, with ``g'`` the grant cycle of its own first slot. A write that clears
``PORT_MODE.p2p`` in access cycle ``w`` closes it from cycle ``w + 1``, and one that clears ``PDLY_CFG.enable`` from
cycle ``w + 2``. A response that arrives once the exchange is closed is discarded. Only the first Pdelay_Resp of an
exchange counts.

A Pdelay_Req that the port has started to build when ``PDLY_CFG.enable`` is cleared may still leave, also after a new
enable, and it advances ``pdly_req_sent``. It opens an exchange only when the requester is enabled in cycles ``g + 1``
and ``g + 2``. Otherwise it opens none, and its answers are discarded.

A Pdelay_Resp belongs to the open exchange when it arrives on the port with a stamp, carries the request's sequenceId
and has the requestingPortIdentity ``CLOCK_ID``, ``p + 1``. With twoStepFlag 0 it completes the exchange. With
twoStepFlag 1 the exchange completes with the Pdelay_Resp_Follow_Up that carries the same sequenceId,
requestingPortIdentity and sourcePortIdentity as the Pdelay_Resp. Any other response message received on the port is
ignored and advances ``pdly_discarded``.

A completed exchange gives the sample (all values in 2^-16 ns, ``nRR`` in Q2.40)::

   X = (t4 - t1) * nRR - ((t3 - t2) + CF_resp + CF_follow_up) * 2^40
   D = floor( X / 2^41 )

where ``t2`` and ``t3`` are the received timestamps (0 for a one-step response), ``CF_resp`` and ``CF_follow_up`` the
correctionFields of the Pdelay_Resp and Pdelay_Resp_Follow_Up (0 for a one-step response without one), and ``nRR``
the port's neighborRateRatio in force. A sample with ``t4 - t1`` (mod 2^64) at or above 2^40, or with ``D`` outside
``[0, 2^32)``, is discarded and advances ``pdly_discarded``. Otherwise it updates meanLinkDelay ``M`` and advances
``pdly_exchanges``. ``MEAN_LINK_DELAY`` reads the new ``M`` from the third cycle before the one in which the counter
first reads its advance. The first sample after reset or after the requester is enabled sets ``M = D``, and each later one
sets ``M = M + floor((D - M) / 2^s)`` with ``s = PDLY_CFG.avg_shift``.

neighborRateRatio is measured over a window of ``N = PDLY_CFG.window`` exchanges (a window of 0 counts as 1). Every
completed two-step exchange whose ``t3`` is not zero takes part, with the responder's corrected time
``t3c = t3 + CF_follow_up``, which carries the fraction of ``t3``. The first becomes the anchor ``(t3a, t4a)``. The
``N``-th after the anchor gives::

   nRR = floor( (t3c - t3a) * 2^40 / (t4 - t4a) )

and becomes the next anchor. The size in force when the engine takes each exchange decides whether it ends the window.
Disabling and enabling the requester keeps the anchor and the count. A ratio outside ``[2^39, 3 * 2^39)`` is discarded
and advances ``pdly_discarded``. An exchange whose responder sourcePortIdentity differs from the anchor's restarts the
window with itself as the anchor. Until a ratio is measured, ``nRR`` is exactly 1.0 (2^40). The new ``nRR`` applies to
samples of later exchanges. The meanLinkDelay, its valid bit and ``nRR`` read in ``MEAN_LINK_DELAY`` and ``NRR``.

Timing
~~~~~~

The record of a received Pdelay message reaches the peer-delay logic ``E`` cycles after the last beat of its frame on
``mac_rx`` (cycle ``L``). ``E`` is 5, or 4 for a frame that started on lane 4 and whose last beat holds 4 bytes or
fewer, because the realignment then adds no beat. An exchange completes in cycle ``L + E`` of the message that
completes it.

Each port builds its generated frames one at a time. A frame that the port starts to build in cycle ``b`` is ready to
go in cycle ``b + 3``, and its first beat is taken in the cycle after that, which is the cycle ``a`` of the transmit
rules, when no other frame is in progress or waiting on the port's transmit path. Otherwise it is taken at the next
frame boundary. The builder is free again from the cycle after the frame has been taken whole and its egress stamp
reported. That cycle ``F`` lies at least 19 cycles before the frame's last beat appears on ``mac_tx``. When the MAC
grants every slot from cycle ``a + 1`` on and the wire is free, ``F = a + n``, where ``n`` is the number of beats of
the frame (9 over Layer 2 and 13 over UDP), and the last beat appears on ``mac_tx`` in cycle ``F + 19``.

A port starts a frame in the first cycle in which its builder is free and the frame is due, in this order:

* A Pdelay_Resp is due in cycle ``L + E + 2`` of its Pdelay_Req with the one-step responder, and in cycle
  ``L + E + 38`` with the two-step responder, which splits ``t2`` into seconds and nanoseconds first. A Pdelay_Resp
  whose request waited in the queue is due 1 cycle after ``F`` of the last frame of the previous response, or 37
  cycles after it with the two-step responder.
* A Pdelay_Resp_Follow_Up is due 36 cycles after the builder is free from its Pdelay_Resp, while ``t3`` is split.
  Nothing else starts in between.
* A Pdelay_Req is due in cycle ``w + 2 + k * PDLY_INTERVAL`` (``k = 1, 2, ...``) after the enable is written in access
  cycle ``w``. It does not start while the responder splits a stamp, so that a response and its follow-up are never
  held up by a request, but it takes precedence in the cycle between two responses. A due request merges only with one
  that the builder has not started. One already started is sent, and the next follows it.

When nothing else is in the way, a one-step Pdelay_Resp is therefore ready to go in cycle ``L + E + 5`` of its
request, a two-step one in ``L + E + 41``, a Pdelay_Resp_Follow_Up 39 cycles after ``F`` of its Pdelay_Resp, which is
at most 20 cycles after the Pdelay_Resp's last beat appears on ``mac_tx``, and a Pdelay_Req in cycle
``w + 5 + k * PDLY_INTERVAL``. None of these wait for another port or for the measurement arithmetic. The longest wait
for a response comes from an earlier request in the queue. For example, with the two-step responder, UDP frames, a
MAC that grants every slot and no fabric frames, a Pdelay_Req whose record arrives in cycle ``R = L + E``, one cycle
after that of an earlier request, has its Pdelay_Resp ready to go in cycle ``R + 147``, whether or not a Pdelay_Req
of the port's own goes between the two responses.

Completed exchanges go to one arithmetic engine that all ports share. A port holds one completed exchange for it, and
the engine takes one exchange at a time, the ports in round-robin order, from the cycle after the exchange completed.
A job takes 63 cycles from one take to the next. When the exchange ends a neighborRateRatio window, the job takes 143
cycles when the ratio is divided out, 101 when the quotient is 4 or more, and 99 when ``t3c - t3a`` is negative or
2^65 or more, or its seconds differ by an amount outside ``[-2^19, 2^19)``. Each length is 2 cycles less when the
sample is the first after reset or after the requester is enabled, or is discarded. ``MEAN_LINK_DELAY`` reads the new
meanLinkDelay from 62 cycles after the take (60 for a first sample). A job of length ``J`` that ends a window decides
the ratio in its last cycle: ``NRR`` reads a new ratio from cycle ``G + J``, with ``G`` the take, and a discarded
ratio (out of range, 4 or more, or not divided) leaves ``NRR`` as it was and advances ``pdly_discarded`` from cycle
``G + J + 3``. An exchange waits at most
for the job in progress and one job of every other port, so it is taken at most 8 * 143 = 1,144 cycles after it
completed. ``MEAN_LINK_DELAY`` reads its result at most 1,206 cycles and ``NRR`` at most 1,287 cycles after cycle
``L + E`` of its last message. For example, when all eight ports complete exchanges that end ratio windows in one
cycle ``C`` while the engine is idle, and none of them is a first sample, the engine takes them in cycles ``C + 1``,
``C + 144``, ..., ``C + 1,002``, and the last port's ``NRR`` reads its new ratio from cycle ``C + 1,145``.

An exchange that completes while the port's previous exchange still waits for the engine is lost and advances
``pdly_evt_overflow``. No exchange is lost while the exchanges of each port complete at least 1,144 cycles apart.
For example, with the requester enabled on all eight ports at a ``PDLY_INTERVAL`` of 200 cycles and neighbors that
answer every request at once with a one-step Pdelay_Resp, the engine needs 8 * 63 = 504 cycles for one job of each
port, and exchanges are lost on every port.

Servo
-----

The servo pairs each domain's Syncs with their Follow_Ups on the domain's upstream port, ``DOMAIN_CFG.upstream_port``.
From the pairs it measures the domain's rate ratio to the grandmaster and, for the slave domain ``SERVO_CFG.domain``,
steers the PHC.

A Sync or Follow_Up takes part when it is received on the upstream port of a valid domain entry, with class Ptp, that
domain's index and a stamp. A one-step Sync forms a pair by itself with ``t1 = originTimestamp + CF_sync``. A two-step
Sync is held until a Follow_Up with its sequenceId and sourcePortIdentity arrives, which forms the pair with
``t1 = preciseOriginTimestamp + CF_sync + CF_follow_up``. A domain holds one two-step Sync, and a newer two-step Sync replaces
it (a one-step Sync leaves it). A Follow_Up that matches no held Sync is ignored. Timestamps are read as under peer
delay, so ``t1`` is in 2^-16 ns. The pair's receive stamps are those of its Sync: the FRT stamp ``T_in`` without the
asymmetry for the rate ratio, and the PHC stamp, which includes the asymmetry, for the offset.

Rate ratio
~~~~~~~~~~

Each domain measures its rate ratio over a window of ``N = DOMAIN_CFG.rr_window`` pairs (0 counts as 1). The first
pair after reset, after a change of the entry's valid bit, domainNumber, upstream_port or rr_window, or from a new
sourcePortIdentity becomes the anchor ``(t1a, Ta)``. Such a change of the entry also drops its held two-step Sync. The
``N``-th pair after the anchor gives::

   rr = floor( (t1 - t1a) * 2^40 / (T_in - Ta) )

and becomes the next anchor. A ratio outside ``[2^39, 3 * 2^39)`` is discarded. A new ratio is in force from the
cycle after it is computed. When the grandmaster's sourcePortIdentity changes, the window restarts and the last
ratio stays in force until the new window gives one. The measured ratio reads in ``RR_MEAS(d)``. A step of the PHC
does not disturb the window, because ``T_in`` is an FRT stamp.

Offset and loop
~~~~~~~~~~~~~~~

While ``SERVO_CFG.enable`` is set, every pair of the slave domain gives the offset (slave minus master)::

   offset = t2 - t1 - pathDelay

where ``t2`` is the Sync's PHC stamp as ``(seconds * 10^9 + nanoseconds) * 2^16 + fraction`` and ``pathDelay`` is
``SERVO_PATH_DELAY`` when ``SERVO_CFG.path_delay_register`` is set and otherwise the link delay in force of the
upstream port. The offset is handled in this order:

#. A pair whose Sync stamp carries another step epoch than the current one, or that follows a step the servo
   commanded and still carries the epoch from before it, is discarded (``servo_pairs_discarded``).
#. When ``SERVO_STEP_THRESHOLD`` is not 0 and ``|offset|`` exceeds it (in ns), the servo commands a PHC step of
   ``S = floor(-offset / 2^16)`` ns, that is ``PHC_STEP`` seconds ``floor(S / 10^9)`` and nanoseconds
   ``S mod 10^9``, counts ``servo_steps`` and restarts the loop.
#. When ``SERVO_OUTLIER`` is not 0, the loop has accepted a sample since its start, ``|offset - offset_prev|``
   exceeds it (in ns), and fewer than ``SERVO_OUTLIER_RUN`` samples in a row were rejected, the sample is rejected
   (``servo_outliers``). ``offset_prev`` is the last accepted offset.
#. Otherwise the sample is accepted (``servo_samples``). With ``x[k] = -offset`` saturated to the signed 32-bit range::

      y[k] = clamp( y[k-1] + floor( (a * x[k] - b * x[k-1]) / 2^16 ), -FREQ_LIMIT, FREQ_LIMIT )

   where ``a = SERVO_KA`` and ``b = SERVO_KB`` are unsigned, and ``FREQ_LIMIT = SERVO_FREQ_LIMIT``. A clamped result
   advances ``servo_clamped``. The gains follow the discrete PI law ``y[k] = y[k-1] + KR((1 + T/Tn) x[k] - x[k-1])``,
   so ``a = KR (1 + T/Tn)`` and ``b = KR`` in units of 2^-16.

``y`` is the PHC frequency word (2^-32 ns per cycle) while the servo is enabled; ``PHC_FREQ`` is used otherwise. A
start of the loop (reset, enable, a step commanded by the servo, or any other change of the step epoch) sets
``x[k-1] = 0`` and forgets ``offset_prev``; ``y`` keeps its value, and it is 0 after reset and while the servo is
disabled. ``SERVO_OFFSET`` reads the offset of the last pair that passed the epoch rule, saturated to the signed
32-bit range in 2^-16 ns, and ``SERVO_FREQ`` reads ``y``.

Each domain queues up to two pairs for the arithmetic, which takes a few hundred cycles per pair at most. A pair is
formed in cycle ``L + E`` of its last message (see "Timing") and finds room when fewer than two pairs of its domain
wait in that cycle. A pair taken in that cycle no longer counts. No pair is lost while each domain's pairs are at
least 1,400 cycles apart. A pair that finds its domain's queue full is lost and advances ``servo_evt_overflow``.

Timing
~~~~~~

A pair is formed from the record of the message that completes it, the one-step Sync or the Follow_Up, which arrives
``E`` cycles after that message's last beat on ``mac_rx`` in cycle ``L``, with ``E`` as under peer delay. The engine
takes the pair in cycle ``L + E + 2`` when it is idle, and otherwise after the pairs ahead of it, one pair at a time
with the domains in round-robin order.

When the engine takes a pair of the slave domain in cycle ``g`` and the pair is accepted, the new frequency word is in
force (``PHC_FREQ(m)`` of the clock equation) from cycle::

   g + 62 + 36 * c + 134 * r

``c`` counts the threshold comparisons made for the pair: one when ``SERVO_STEP_THRESHOLD`` is not 0, and one more
when the outlier rule is checked, that is, when ``SERVO_OUTLIER`` is not 0, the loop has accepted a sample since its
start and fewer than ``SERVO_OUTLIER_RUN`` samples in a row were rejected. ``r`` is 1 when the pair ends a rate-ratio
window and 0 otherwise. A pair that ends a window with ``t1 - t1a`` not positive takes 28 cycles instead of 134. With
an idle engine the word is therefore in force from cycle ``L + E + 64 + 36 * c + 134 * r``. For example, a one-step
Sync whose last beat is in cycle 1,000 on a port that started it on lane 0, with both thresholds set, an accepted
sample before it and no rate window ending, sets the word in force from cycle 1,141, and the PHC's published time
shows it from cycle 1,142 + ``RL``.

The servo reads ``SERVO_CFG.enable`` and the slave domain index for a pair in cycle ``g + 22``, or in ``g + 156``
when the pair ends a rate-ratio window (``g + 50`` with ``t1 - t1a`` not positive), where it also checks the pair's
epoch and starts to form the offset. A pair that then finds the servo disabled, or another slave domain, gives no
offset and no sample.

A step that the servo commands for a pair taken in cycle ``g`` enters ``Lead(g + 162 + 36 * c + 134 * r)``, with ``c``
and ``r`` as above. A step follows the step comparison and no other, so ``c`` is 1 and the step enters
``Lead(g + 198 + 134 * r)``.

A pair taken earlier holds the engine until the cycle in which it can take the next one. A pair of another domain,
or a pair of the slave domain that is discarded for its epoch or finds the servo disabled, holds it for 23 cycles. A
rejected pair of the slave domain holds it for ``44 + 36 * c`` cycles, a pair that makes the servo step for 196
cycles, and an accepted pair until the cycle in which its frequency word comes into force. A pair that ends a
rate-ratio window holds the engine 134 cycles longer (28 with ``t1 - t1a`` not positive).

Registers
---------

Registers are 32 bits wide at byte addresses. Every APB access takes one wait state. The access phase lasts two
cycles: in its first cycle, the access cycle, ``pready`` is low, and in the second ``pready`` is high and ``prdata`` and
``pslverr`` come from flops. Read data is the value held in the access cycle, and a written value is in force from
the cycle after the access cycle, so reads and writes follow one rule. Every cycle number in this document that
refers to an access counts from its access cycle. ``PPROT`` is ignored.

An access to an unmapped address (including an address that is not a multiple of 4), a write to a read-only register
other than a counter, and a write with ``PSTRB`` other than ``0xF`` are answered with PSLVERR and change nothing. Reads
of unmapped addresses return 0.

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
   * - 0x008
     - ``STATUS``
     - RO
     - ``link_up``
     - [7:0] ``link_up`` of each port after its synchronizer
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
     - capture 0 stamp, laid out as the time snapshot, fraction in [15:0]; reading ``CAP0_SEC_LO`` takes the
       capture's snapshot
   * - 0x070 to 0x07C
     - ``CAP1_*``
     - RO
     - 0
     - capture 1 stamp, with a snapshot of its own
   * - 0x080
     - ``INT_STATUS``
     - W1C
     - 0
     - see the interrupt table
   * - 0x084
     - ``INT_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x090
     - ``CLOCK_ID_LO``
     - RW
     - 0
     - clockIdentity of the engine, bytes 4 to 7 (byte 7 in [7:0])
   * - 0x094
     - ``CLOCK_ID_HI``
     - RW
     - 0
     - clockIdentity bytes 0 to 3 (byte 0 in [31:24])
   * - 0x098
     - ``IPV4_ADDR``
     - RW
     - 0
     - IPv4 source address of generated frames
   * - 0x0A0
     - ``TRK_AGE_LIMIT``
     - RW
     - 0
     - [15:0] tracker age limit in ticks of 256 cycles, 0 for no aging
   * - 0x0A4
     - ``TRK_LIVE``
     - RO
     - 0
     - [8:0] live tracker entries
   * - 0x100 + 0x10 * d
     - ``DOMAIN_CFG(d)``
     - RW
     - 0
     - [7:0] domainNumber, [10:8] upstream_port, [12] rr_measured, [23:16] rr_window, [31] valid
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
   * - 0x140 + 0x8 * d
     - ``RR_MEAS_LO(d)``
     - RO
     - 0
     - measured rr [31:0]
   * - 0x144 + 0x8 * d
     - ``RR_MEAS_HI(d)``
     - RO
     - 0
     - [9:0] measured rr [41:32], [31] valid
   * - 0x180
     - ``SERVO_CFG``
     - RW
     - 0
     - bit 0 enable, [2:1] slave domain index, bit 3 path_delay_register
   * - 0x184
     - ``SERVO_KA``
     - RW
     - 0
     - gain ``a``, unsigned, 2^-16
   * - 0x188
     - ``SERVO_KB``
     - RW
     - 0
     - gain ``b``, unsigned, 2^-16
   * - 0x18C
     - ``SERVO_FREQ_LIMIT``
     - RW
     - 0
     - largest ``|y|``, unsigned, 2^-32 ns per cycle
   * - 0x190
     - ``SERVO_OUTLIER``
     - RW
     - 0
     - outlier threshold in ns, 0 for none
   * - 0x194
     - ``SERVO_OUTLIER_RUN``
     - RW
     - 0
     - [7:0] most outliers rejected in a row
   * - 0x198
     - ``SERVO_STEP_THRESHOLD``
     - RW
     - 0
     - step threshold in ns, 0 for no steps
   * - 0x19C
     - ``SERVO_PATH_DELAY``
     - RW
     - 0
     - unsigned, 2^-16 ns
   * - 0x1A0
     - ``SERVO_OFFSET``
     - RO
     - 0
     - last offset, signed, 2^-16 ns
   * - 0x1A4
     - ``SERVO_FREQ``
     - RO
     - 0
     - ``y``, signed, 2^-32 ns per cycle
   * - 0x200 + 0x20 * p
     - ``PORT_MODE(p)``
     - RW
     - 0
     - bit 0 p2p, bit 1 two_step_responder, bit 2 ld_measured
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
   * - 0x300 + 0x20 * p
     - ``PDLY_CFG(p)``
     - RW
     - 0
     - bit 0 enable, bit 1 udp, [7:4] avg_shift, [15:8] window
   * - 0x304 + 0x20 * p
     - ``PDLY_INTERVAL(p)``
     - RW
     - 0
     - cycles between requests
   * - 0x308 + 0x20 * p
     - ``PDLY_TIMEOUT(p)``
     - RW
     - 0
     - cycles a request waits for its response
   * - 0x30C + 0x20 * p
     - ``MAC_ADDR_LO(p)``
     - RW
     - 0
     - source MAC address bytes 2 to 5 (byte 5 in [7:0])
   * - 0x310 + 0x20 * p
     - ``MAC_ADDR_HI(p)``
     - RW
     - 0
     - [15:0] source MAC address bytes 0 and 1 (byte 0 in [15:8])
   * - 0x314 + 0x20 * p
     - ``MEAN_LINK_DELAY(p)``
     - RO
     - 0
     - meanLinkDelay, unsigned, 2^-16 ns
   * - 0x318 + 0x20 * p
     - ``NRR_LO(p)``
     - RO
     - 0
     - neighborRateRatio [31:0]
   * - 0x31C + 0x20 * p
     - ``NRR_HI(p)``
     - RO
     - 0x100
     - [9:0] neighborRateRatio [41:32], [30] meanLinkDelay valid, [31] ratio measured
   * - 0x400 + 0x80 * p + 4 * i
     - ``COUNTER(p, i)``
     - RO, write clears
     - 0
     - see the counter table
   * - 0x800 + 4 * i
     - ``GLOBAL_COUNTER(i)``
     - RO, write clears
     - 0
     - see the global counter table

Reading ``PHC_TIME_SEC_LO`` copies the published PHC time, its epoch and the FRT stamp of the access cycle into the
snapshot, and returns the snapshot seconds. The other snapshot registers return the snapshot, so a read of
``PHC_TIME_SEC_LO`` followed by the other words gives one consistent time. The snapshot FRT stamp of access cycle
``n`` is ``S(n)``.

Each capture has a snapshot of its own that works the same way. Reading ``CAPn_SEC_LO`` returns the seconds of the
stamp that ``CAPn`` holds in the access cycle and copies that whole stamp into the snapshot of capture ``n``.
``CAPn_SEC_HI``, ``CAPn_NS`` and ``CAPn_FRAC`` return that snapshot. A read of ``CAPn_SEC_LO`` followed by the other
three words therefore gives one stamp, even when a new capture lands between the reads. The snapshot is 0 after reset,
and it changes only when ``CAPn_SEC_LO`` is read.

``STATUS`` shows ``link_up`` through the same synchronizer as the egress path. A change of ``link_up[p]`` first
present in cycle ``k`` reads from access cycle ``k + 2``, or ``k + 3`` when the change meets the clock edge that ends
cycle ``k``. The synchronizer is cleared by the reset, so ``STATUS`` reads 0 in cycle 0, and a link that is up through
the reset reads 1 from cycle 1.

``irq`` is high while any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``. It follows the registers with one cycle
of delay, so ``irq`` is high in cycle ``n`` when ``INT_STATUS`` and ``INT_ENABLE`` held a common bit in cycle
``n - 1``.

``INT_STATUS.capture<n>`` reads 1 from the first cycle in which ``CAPn`` holds the new stamp, which is the first
access cycle in which a read of ``CAPn_SEC_LO`` takes the new stamp into the snapshot. The bits from 4 up are
set by the events that advance the named counters, saturated or not. Such a bit reads 1 from the cycle in which the
counter would first read its new value. A bit stays set until software writes 1 to it. Bits not in the table read 0
and ignore writes, in ``INT_STATUS`` and ``INT_ENABLE`` alike. For example, a write of 0xFFFFFFFF to ``INT_ENABLE``
reads back as 0xFFFF7FF7.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``pps``
     - a rise of ``pps_out``
   * - 1, 2
     - ``capture0``, ``capture1``
     - a new stamp in ``CAP0`` or ``CAP1``
   * - 4
     - ``servo_sample``
     - ``servo_samples``
   * - 5
     - ``servo_outlier``
     - ``servo_outliers``
   * - 6
     - ``servo_step``
     - ``servo_steps``
   * - 7
     - ``servo_clamped``
     - ``servo_clamped``
   * - 8
     - ``trk_refused``
     - ``trk_refused_full``, ``trk_refused_collision``
   * - 9
     - ``trk_ambiguous``
     - ``trk_ambiguous``
   * - 10
     - ``trk_aged``
     - ``trk_aged``
   * - 11
     - ``trk_stale``
     - ``trk_stale``
   * - 12
     - ``rx_error``
     - ``rx_truncated``, ``rx_malformed``, ``rx_mac_error``, ``rx_fcs_error``, ``rx_overflow`` and
       ``rx_stamp_missing`` of any port
   * - 13
     - ``tx_error``
     - ``tx_fabric_underrun``, ``tx_header_mismatch``, ``tx_metadata_missing``, ``tx_poisoned``, ``tx_saturated`` and
       ``tx_follow_up_dropped`` of any port
   * - 14
     - ``evt_overflow``
     - ``pdly_evt_overflow`` of any port, ``servo_evt_overflow``
   * - 16 + p
     - ``pdly_update(p)``
     - ``pdly_exchanges`` of port p
   * - 24 + p
     - ``pdly_timeout(p)``
     - ``pdly_timeouts`` of port p

Counters are 32 bits, saturate at 2^32 - 1, and clear on any write. Indices 24 to 31 of each port and 15 to 31 of
the global counters are unmapped. A counter may advance by more than one in a cycle where several events meet.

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
   * - 17
     - ``tx_follow_up_dropped``
     - each Follow_Up or Pdelay_Resp_Follow_Up copy dropped
   * - 18
     - ``pdly_req_sent``
     - each Pdelay_Req sent
   * - 19
     - ``pdly_resp_sent``
     - each Pdelay_Resp sent
   * - 20
     - ``pdly_exchanges``
     - each exchange that updated meanLinkDelay
   * - 21
     - ``pdly_timeouts``
     - each exchange closed by the timeout
   * - 22
     - ``pdly_discarded``
     - each response, request or sample the peer-delay rules discard
   * - 23
     - ``pdly_evt_overflow``
     - each completed exchange lost because the port's previous one still waited for the arithmetic

.. list-table::
   :header-rows: 1

   * - i
     - Global counter
     - Advances for
   * - 0
     - ``trk_alloc``
     - each tracker entry allocated
   * - 1
     - ``trk_refused_full``
     - each two-step Sync refused for a full table
   * - 2
     - ``trk_refused_collision``
     - each two-step Sync refused for a signature collision
   * - 3
     - ``trk_ambiguous``
     - each two-step Sync whose key was already live
   * - 4
     - ``trk_lookup_hit``
     - each Follow_Up lookup that found its entry
   * - 5
     - ``trk_lookup_miss``
     - each Follow_Up lookup that did not
   * - 6
     - ``trk_stale``
     - each egress operation with a handle that is no longer live
   * - 7
     - ``trk_retired``
     - each entry retired
   * - 8
     - ``trk_aged``
     - each entry aged out
   * - 9
     - ``servo_samples``
     - each accepted servo sample
   * - 10
     - ``servo_outliers``
     - each rejected servo sample
   * - 11
     - ``servo_steps``
     - each step the servo commanded
   * - 12
     - ``servo_pairs_discarded``
     - each pair discarded for its step epoch
   * - 13
     - ``servo_clamped``
     - each loop output clamped
   * - 14
     - ``servo_evt_overflow``
     - each Sync or Follow_Up record lost because the servo was busy

Counter timing
~~~~~~~~~~~~~~

A counter shows an event from the cycle below, and its ``INT_STATUS`` bit is set from the same cycle. Events that
meet on one counter are added in that cycle, except ``pdly_discarded``, which shows the discards of a port one per
cycle, in the order they came. ``L``, ``E``, ``a``, ``g`` and the take ``G`` of a peer-delay job are as defined under
the stream rules and under peer delay, and ``g`` of a servo pair is its take.

A frame that is discarded for a down link or dropped is decided in the cycle after the later of its handover ``a`` and
the cycle in which the frame ahead of it on the port has left (see "Transmit stream and egress stamp"). A Follow_Up
copy with a handle is decided in cycle ``s + 4`` after its slot read in cycle ``s``, or in ``s`` when it finds the
link down. A copy past its age limit sends no read and is decided in the cycle after the one in which it would have
sent it.

.. list-table::
   :header-rows: 1

   * - Counters
     - Show the event from
   * - ``rx_ptp_frames`` to ``rx_stamp_missing``
     - cycle ``L + E + 2`` of the frame
   * - ``tx_launched``, ``tx_two_step_unhandled``
     - 15 cycles before the frame's first beat on ``mac_tx``
   * - ``tx_metadata_missing``
     - cycle ``a + 3``
   * - ``tx_fabric_underrun``
     - 3 cycles after the first cycle inside a frame that is sent with ``fab_tx_tready`` high and no beat, but not
       before 15 cycles before the frame's first beat on ``mac_tx``
   * - ``tx_header_mismatch``
     - 4 cycles before the frame's beat that shows the disagreement is on ``mac_tx``, at the latest 4 cycles before
       its last beat
   * - ``tx_corrected``, ``tx_poisoned``, ``tx_saturated``
     - the cycle before the frame's last beat on ``mac_tx``
   * - ``tx_link_down_discard``, ``tx_follow_up_dropped``
     - 3 cycles after the frame is decided
   * - ``pdly_req_sent``, ``pdly_resp_sent``
     - 14 cycles before the frame's first beat on ``mac_tx``
   * - ``pdly_exchanges``
     - cycle ``G + 65`` (``G + 63`` for a first sample)
   * - ``pdly_timeouts``
     - cycle ``g + PDLY_TIMEOUT + 4``
   * - ``pdly_discarded``
     - cycle ``L + E + 3`` of a record the rules discard, ``G + 63`` for a discarded sample, and ``G + J + 3`` for
       a discarded ratio
   * - ``pdly_evt_overflow``
     - cycle ``L + E + 3`` of the exchange's last message
   * - ``trk_alloc`` to ``trk_lookup_miss``
     - the cycle of the frame's record on ``fab_rx`` at the latest
   * - ``trk_stale``, ``trk_retired``
     - ``M - 1`` for the residence write of a Sync copy with its last beat on ``mac_tx`` in cycle ``M`` (at the latest
       ``M + 3`` for a copy shorter than 64 bytes), and ``s + 5`` for a Follow_Up copy with its slot read in cycle
       ``s``
   * - ``trk_aged``
     - 3 cycles after the entry ages out
   * - ``servo_samples``, ``servo_clamped``
     - 2 cycles after the new frequency word comes into force
   * - ``servo_outliers``
     - cycle ``g + 46 + 36 * c + 134 * r``
   * - ``servo_steps``
     - cycle ``g + 198 + 134 * r``, the cycle in which the step enters ``Lead``
   * - ``servo_pairs_discarded``
     - cycle ``g + 25 + 134 * r``
   * - ``servo_evt_overflow``
     - cycle ``L + E + 3`` of the message that completes the pair

For a pair that ends a rate-ratio window with ``t1 - t1a`` not positive, ``134 * r`` is 28.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A counter write in access cycle ``w`` and events that the counter would first show in cycle ``w + 1``
     - the counter reads the number of those events from cycle ``w + 1``
   * - A W1C of an ``INT_STATUS`` bit in access cycle ``w`` and a hardware set that the bit would first show in cycle
       ``w + 1``
     - the bit stays set
   * - A capture and a read of its registers in one cycle
     - the read returns the previous capture, and a read of ``CAPn_SEC_LO`` copies the previous capture into the
       snapshot
   * - A capture between the read of ``CAPn_SEC_LO`` and the reads of the other three words
     - the other words return the snapshot, so all four words give the earlier capture, and the next read of
       ``CAPn_SEC_LO`` returns the new one
   * - A ``link_up`` change and a read of ``STATUS``
     - the read returns the synchronized value held in its access cycle
   * - A register write while the measured link delay, a measured rate ratio or the servo's frequency word is in force
     - the register takes the written value and reads it back, and the measured value stays in force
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
     - the frame is sent or discarded whole, by the rules under "Egress stream and metadata"
   * - A step written through ``PHC_CMD`` and a step commanded by the servo in one cycle
     - the written step is applied and the servo's is lost; the servo sees the epoch change and restarts its loop. A
       step command refused with PSLVERR is no step, and the servo's step is applied.
   * - A tracker request and an egress operation on one entry in one cycle
     - the egress operation takes effect first
   * - A Follow_Up copy and the residence write of its Sync's copy on one port
     - the Follow_Up copy waits for the write, so the order is fixed
   * - A generated frame and a fabric frame ready on one port
     - the generated frame goes first, at the next frame boundary
   * - A measurement and a read of its register in one cycle
     - the read returns the value before the measurement
   * - Exchanges of several ports completing in one cycle
     - the arithmetic engine takes them one at a time, starting with the first port after the one it took last, in
       rising port order and round again; the values do not depend on the order
   * - A Pdelay_Req falling due while its port prepares a response
     - the response and its Pdelay_Resp_Follow_Up go first, and the request goes in the cycle between two responses,
       as stated under "Timing" of peer delay
