Test plan
=========

The engine is tested at its top level against a Python reference model written from the interface specification, and
the correction pipeline also has a testbench of its own. Expected values come from the model, never from the design.
Every test runs on fixed seeds under the simulator and under Verilator, with the assertions of the RTL on, and stops
itself with a cycle watchdog.

The models around the engine are written in Python: a MAC receive model that tags each start of frame, a MAC transmit
model that grants slots with the ready latency and checks every start of frame against the wire rule, a fabric model
with random queueing and backpressure that echoes each ingress record as egress metadata, and an APB driver.

Correction pipeline
-------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - random cases
     - 100,000 requests from all 8 ports with residences up to 10 ms, rate offsets to 200 ppm either way, random
       correctionFields and link delays; every result and flag equal to the model, latency exactly 8 cycles, no request
       waiting more than 7 cycles
   * - directed limits
     - ties of the rounding in both parities, correctionField near both saturation limits, every poison case on both
       sides of its limit, stamps that wrap, rr at the edges of its range, the residence and turnaround kinds
   * - line of 64 hops
     - per-hop results chained through 64 hops for many chains; mean accumulated error below 1 ns
   * - reset
     - reset in mid-traffic, no result from before the reset appears after it

Top level
---------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - one-step forwarding
     - Sync and Delay_Req over Layer 2 and UDP/IPv4, 0, 1 and 2 VLAN tags, IPv4 options, lane-0 and lane-4 starts, one
       port pair and then all 8 ports; every correctionField equal to the model and every frame passing the FCS check;
       calibration, asymmetry, link delay and rr away from 1 applied; correctionField negative and near saturation
   * - short pair (``test_short_pair``)
     - from an unknown start, every control output known (neither X nor Z) in each cycle from the first rising edge
       that samples ``rst_n`` high through cycle 63, and ``engine_ready`` rising in cycle 0; then the register setup
       of ports 0 and 1, four one-step shapes each way and a two-step Sync with its Follow_Up each way, with the
       counters and the tracker read back. It is short enough for the gate-level run of ``make gates``
   * - time base
     - a seconds rollover of the PHC, a PHC step and a frequency change inside a residence leave the correction as the
       free-running time gives it; snapshot, captures and PPS against the model
   * - error frames
     - truncated, malformed, FCS-errored and MAC-errored frames forwarded untouched with their class and counted; a tag
       too old gives a poisoned frame
   * - link down (``test_link``)
     - a link going down with frames in flight; frames sent or discarded whole and counted; ``link_up`` edges placed
       against observed handovers and grants so that the frames on both sides of every edge of the rule are reached,
       each judged exactly; every start of frame in the slot the start rule gives; generated Pdelay_Req frames over
       flaps, and a request discarded while its predecessor's exchange is still open; the judging function fed
       shifted outcomes, each of which must raise
   * - overflow
     - fabric backpressure fills the ingress FIFO; cut frames end with class Overflow, later frames are intact
   * - line rate
     - untagged one-step Syncs launched on all 8 ports in one cycle; short frames back to back with every start of
       frame meeting the wire rule
   * - reset (``test_reset``)
     - reset in mid-traffic on all ports, then a frame and an APB access in the first cycle after release (DR8); eight
       rounds with every unit busy (one-step and two-step traffic, Follow_Ups pending, the servo running, peer-delay
       exchanges open, a slew, ``pps_out`` high), reset at a random cycle, at a receive first beat, at a fabric
       handover and in an APB access cycle, of 1 cycle to random lengths, some followed by a second reset; every port
       closed at once, ``engine_ready`` timing, every register and counter at its reset value, the fabric's tail
       ignored, and a frame on every port and an APB access in cycle 0
   * - registers (``test_regs``, ``test_header``)
     - every register's reset value and access type, every RW field written and read back, every unmapped address
       answered with PSLVERR, the wait state of every access, counter clear against increment; the C header compiled
       and compared with the specification's tables and, through APB, with the design, and its fields shown to reach
       frames, the clock and ``irq``
   * - interrupts (``test_irq``, ``underrun/test_underrun_irq``)
     - every source of the interrupt table provoked at the ports, its bit set in the cycle its counter shows the event,
       ``irq`` one cycle after status and enable meet, write-one-to-clear of single bits, a hardware set meeting a W1C
   * - meetings (``test_regs``, ``test_irq``, ``test_meet``)
     - every row of "Where requests meet" that concerns registers at its exact cycle: a counter write against an
       increment, a W1C against a set, a capture against a read and landing before or after each of the four word
       reads (the read of ``CAPn_SEC_LO`` takes the snapshot), a snapshot against a
       step or frequency write, a slew written during a slew, a written step against the servo's, a measurement
       against a read of ``MEAN_LINK_DELAY``, ``RR_MEAS`` and ``SERVO_OFFSET``, register writes while a measured value
       is in force, a generated frame against fabric frames
   * - use case 5 (``test_wire``)
     - all 8 ports receiving 64-byte and shortest-size event frames 20 wire bytes apart and sending back to back, no
       stamp dropped, every frame against the model; every egress frame of this run and of a mixed two-step and
       peer-delay run written to a capture file, its FCS checked with ``zlib.crc32`` and 57 fields per frame decoded
       by tshark's PTP dissector compared with the model
   * - soak (``test_stress``, ``test_stress_peers``)
     - all 8 ports with every frame shape and class, jumbo frames, zero-idle bursts, register writes, link flaps and
       resets at random points, every frame and counter against the model; in ``test_stress_peers`` two p2p ports
       also run peer delay against neighbours throughout, so that the engine's Pdelay_Req, its Pdelay_Resp in both
       forms and its Pdelay_Resp_Follow_Up meet fabric frames under queueing and backpressure, each judged bit for
       bit, with ``MEAN_LINK_DELAY`` and ``NRR`` checked at every quiet point
   * - corners
     - the correctionField at every reachable beat and lane, last beats of 1 to 8 bytes, tag ages 15 and 16,
       sub-cycle offsets at both ends, stamps that wrap, duplicate and unknown domains, Pdelay frames on p2p and
       e2e ports, frames of 1 to 3 beats back to back, frames edited by the fabric so that the egress walk disagrees

Cover points
------------

* every frame class at ingress, on every port
* each one-step message type, on Layer 2 and UDP, with 0, 1 and 2 VLAN tags, lane-0 and lane-4 start
* a correctionField beat at every possible position (beat 2 upward), across both word splits
* rounding ties of both parities, saturation at both limits, every poison case
* all 8 ports requesting correction in one cycle
* a start of frame held back by the wire rule
* a frame discarded by link down, a frame cut by overflow

Tracker
-------

The tracker has a testbench of its own (``dv/tests/trk``) that drives all 8 request and egress ports against the
tracker model (``dv/model/tracker.py``) and checks every answer, its order and latency, the counters and the live
count. ``make formal`` proves the no-loss and no-duplication properties at 4 entries, 2 ports and a 2-bit hash by
k-induction, and reaches the corner cases of the update stage in cover mode.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - directed
     - 256 live entries, then refusals for a full table, a hash collision and an ambiguous key; duplicate keys in both
       orders; sequenceId wrap; requests and egress operations on one entry in the same and neighbouring cycles
   * - aging
     - entries age out inside their window of ticks and never before it
   * - random mixes
     - four seeds of about 40,000 cycles each: plain traffic, aging with collisions and duplicates, a table held full,
       and misuse of slots (reads of unstamped and already read slots, stale handles)
   * - reset
     - resets in mid-traffic, one with the table full, and requests in the first cycle after release

Two-step forwarding, peer delay and servo at the top level
----------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - two-step forwarding (``test_two_step``)
     - use case 2: 256 pending Syncs over 4 domains and 8 ports, Follow_Ups delayed behind other traffic, lost
       Follow_Ups aging out, duplicate keys in both orders, a hash collision, sequenceId wrap, equal sequenceIds in two
       domains, the domain table rewritten between a Sync and its Follow_Up (DR10); every Follow_Up copy bit for bit,
       the tracker counters and ``TRK_LIVE``
   * - two-step corners (``test_two_step_corners``)
     - a Follow_Up ahead of its Sync's last copy, a link down throughout, going down or coming up between Sync and
       Follow_Up, Sync and Follow_Up back to back on every port under full correction load (DR1)
   * - peer delay (``test_pdelay``, ``test_pdelay_faults``)
     - use case 4: neighbours at up to 100 ppm on links of 20 to 500 ns, one-step and two-step, L2 and UDP, every
       generated frame bit for bit, ``MEAN_LINK_DELAY`` and ``NRR`` against the model; a missing response, a full
       responder queue, a PHC step during open exchanges (DR9)
   * - two engines (``pdelay_pair``)
     - two engines linked back to back in two-step responder mode (DR4)
   * - servo (``test_servo_lock``, ``test_servo_lock_slow``, ``test_servo_lock_two_step``,
       ``test_servo_lock_two_step_fast``, ``test_servo_response``, ``test_servo``)
     - use case 3 with one-step and two-step grandmasters at +100 and -100 ppm, each held to the lock and hold
       figures; the cycle in which each new frequency word comes into force derived by the rule of the
       specification from the last beat of the message that completes the pair, and the PHC snapshot held to the
       model with it; the step responses against the loop analysis (``dv/analysis/servo_loop.py``); outlier runs,
       the clamp, steps, a pair that straddles a step
   * - peer-delay timing (``test_pdelay_timing``)
     - all 8 ports at once: Pdelay_Req due in one cycle, each starting in the slot that its take cycle gives;
       Pdelay_Req reaching every port in one cycle, alone or two back to back, answered in both forms over Layer 2
       and UDP with every Pdelay_Resp and Pdelay_Resp_Follow_Up in the slot the rules give; exchanges completing on
       every port in one cycle, each measurement read in the cycle before and the first cycle of its new value and
       held to the bounds on publishing; exchanges every 200 cycles on every port, with the lost ones counted in
       ``pdly_evt_overflow`` and its interrupt; the UDP ports of every frame of a two-step responder over UDP; a
       neighbour's Pdelay_Req recorded around the cycle in which the port's own request, held back by a fabric frame
       of 1,200 or 1,500 bytes, is taken, in both responder forms over Layer 2 and UDP
   * - rate ratio (``test_rate_ratio``)
     - the measured rr of a domain against the model, a new grandmaster, Syncs forwarded with the measured rr (DR3),
       a PHC step between Sync and Follow_Up (DR9)
   * - egress pause (``test_egress_pause``)
     - the MAC withholding slots while the fabric sends back to back, no beat lost or duplicated when
       ``fab_tx_tready`` falls

Formal proofs
-------------

``make formal`` proves properties of six units with SymbiYosys, each at a size small enough to finish in CI. Every
property sits in a checker module of the unit (``formal/*_props.sv``) in two forms: the clocked assertion of one
expression that the proof takes, and concurrent SVA. The bind files (``formal/*_bind.sv``) put the concurrent form
into every instance of the unit in the rtc and top-level suites, so both simulators check the same properties on
the tests' traffic. The harnesses (``formal/*_formal.sv``) drive the unit's ports with free inputs under the
protocol of its neighbours, and add the lemmas that an induction needs. Each proof also has cover points that show
its environment reaches the cases the property is about.

.. list-table::
   :header-rows: 1

   * - Unit
     - Properties
     - Size and environment
     - Engine and depth
   * - tracker (``gi_trk``)
     - no entry lost, none used twice
     - 4 entries, 2 ports, 2-bit hash
     - k-induction, depth 3
   * - correction pipeline (``gi_rtc``)
     - every request granted within 7 cycles; every result exactly 8 cycles after its grant, at the port and with
       the kind that was granted, so results return in grant order
     - all 8 ports at full width; requests held until granted
     - abc pdr, unbounded
   * - ingress queue (``gi_parse_queue``)
     - a frame's record leaves with its own last beat and carries its own tracker answer; the beats of a tracked
       frame leave in order, none lost or repeated, ending on its own last beat; a frame that lost a beat raises
       ``in_lost`` on its last beat, which advances ``rx_overflow``, and a cut frame leaves with an Overflow record;
       no beat of a later frame leaves before the tracked frame
     - 2 beats, 2 records, 2 answers; any frame can be the tracked one, and every frame carries a marker of its
       own in its beats and record
     - abc pdr, unbounded
   * - hardware clock (``gi_phc``)
     - published nanoseconds below 10^9; the published time of each cycle is that of the cycle before plus
       ``IncNom``, the frequency word, the slew and the step in force ``RL + 1`` cycles earlier, with the seconds
       carry of every rollover applied once; the step epoch; the slew count
     - full size; any frequency word, slew and step, including a step and a slew in one cycle
     - k-induction, depth 22
   * - egress port (``gi_egress``)
     - beats reach the rewriter only for granted slots; a started frame fills every granted slot up to its last
       beat; beats leave in the order they came, none lost or repeated
     - one port with fabric frames that ask for no correction, on a link that stays up, without generated frames
     - abc bmc3, bounded at 26 cycles
   * - rewriter (``gi_patch``)
     - every beat leaves exactly 6 cycles after it came, with its last flag and byte enables; the beats of a frame
       that asks for no change leave unchanged
     - any control words and correction results
     - k-induction, depth 8, for the latency and framing; bounded at 12 cycles for unchanged frames

In the ingress queue proof the harness picks the tracked frame, numbers its beats and marks the frames behind it. The
beats of the egress proof carry their own sequence number, last flag and byte enables in their data, so the order is
checked on the whole stream. The rewriter's latency and framing are proved for every control word, and with the egress
proof they carry the slot and order properties on to the MAC. The hardware clock's depth of 22 lies past the lead
distance ``RL`` (19) and the lags of the counter's pieces, and two lemmas tie the slew state of the clock to that of
the checker.

Two proofs stay bounded. The egress proof runs ``abc bmc3`` to 26 cycles, because abc pdr had not finished after 25
minutes and each cycle past 26 doubles the time of the bounded check. At 26 cycles the first beats have passed the
13 cycles from grant to rewriter, so the bound covers the start of a frame, short frames back to back and grant gaps
inside a frame, but not a full look-ahead queue of 16 beats, which would need about 45 cycles. The top-level tests
check the same slot rules on every port (``a_tx_in_slot`` and ``a_tx_frame_whole`` in ``gi_top``, and the bound
checker at the rewriter's input). The rewriter's unchanged frames are checked to 12 cycles, frames of up to 6 beats,
because an induction would need lemmas on the CRC state of a frame already inside the pipeline.

In simulation the ingress queue's checker keeps a scoreboard of the beats and records that must leave, in place of
the marked frames of the proof, and the rewriter's checker compares the data of unchanged frames only.

Coverage
--------

Coverage is measured in the same runs as the tests, so nothing is simulated twice. The Verilator model of every suite
is built with line and branch coverage, and each Verilator run writes its own counts next to its results.
``make coverage`` merges the counts of every suite (top, rtc, trk, underrun and pdelay_pair) with
``verilator_coverage`` and reports lines and branches per unit and for the whole block. A branch is one arm of an
``if`` or of a conditional operator, and the arms of a ``case`` count as lines. A line or branch of a module counts
as reached when any of its instances reaches it, also where parameters give each port a copy of its own. The annotated
sources of the merged counts are left in ``build/coverage/annotated``, and the points never reached in
``build/coverage/missed.txt``.

The target is 90% of the lines and 90% of the branches in every unit. A unit belongs to its files by name
(``rtl/gi_parse*.sv`` is parse, ``rtl/common`` and ``gi_pkg.sv`` are common, ``gi_top.sv`` is top), and the
testbench wrappers are not counted. ``dv/coverage/waivers.tsv`` holds the only exceptions, each with its reason:

* an excluded source line, such as assertion code, a default arm that cannot be reached or a branch taken in reset
  only (a line that opens an ```ifdef`` or a function takes the whole block)
* a unit that is short of the target, with the figure it was last measured at, so that a drop below that figure
  still fails
* a cover bin that no test can reach yet

A unit short of the target is fixed by tests that reach its lines, and not by exclusions. The step fails on a unit
below its target or its listed figure, on a run without coverage data or cover counts, on a line of the merged
report that it cannot read, and on a bin that was never hit and is not listed. The listed shortfalls and bins are
printed with their reasons in every report, so they stay in view while CI passes.

Cover points
~~~~~~~~~~~~

The cover points are counted by the testbenches themselves (``dv/cover.py``), on both simulators, from what the
scoreboards see at the ports and from the decisions of the reference model. Each run writes ``cover.json`` beside
its results, and ``make coverage`` adds them up. A bin is hit when the frame or event it names was checked.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins
     - Counted where
   * - ``frame``
     - message type (Sync, Delay_Req, Pdelay_Req, Pdelay_Resp, Follow_Up, Pdelay_Resp_Follow_Up) x Layer 2, UDP/IPv4
       or UDP/IPv4 with options x 0, 1 or 2 VLAN tags x one-step or two-step x e2e or p2p ingress port, 144 bins
     - a whole PTP frame reaching the fabric with its record checked
   * - ``ingress``
     - every frame class on every port, a frame cut by overflow, a frame dropped by overflow
     - the ingress scoreboard
   * - ``rtc``
     - rounding ties that go down and up, saturation at both limits, all 8 ports requesting in one cycle
     - the correction pipeline's own testbench
   * - ``poison``
     - stamp missing, negative residence, residence of 2^40 or more, rate below and at or above its range
     - poisoned corrections at the correction pipeline and at the MAC
   * - ``egress``
     - corrected, poisoned, saturated at either limit, Follow_Up corrected and dropped, a Follow_Up handed over
       before its Sync's residence is stored, a link-down discard, link down in mid-frame, a fabric underrun
     - the egress scoreboard and the counters as read
   * - ``tracker``
     - allocation, refusal for a full table and for a collision, ambiguous key, lookup hit and miss, stale handle on
       a stamp, a read and a release, a Sync copy and a Follow_Up copy held in the fabric while their entry retires or
       ages out and is allocated 80 more times, retirement, aging, sequenceId wrap from 0xFFFF to 0
     - the tracker model, in the tracker and top-level suites
   * - ``pdelay``
     - one-step and two-step exchanges, both responder modes, a timeout with no response, with a late response,
       with no Follow_Up and with a late Follow_Up
     - the peer-delay model
   * - ``servo``
     - sample, outlier, step, clamp, anti-windup (a sample that leaves the clamp at once), a pair discarded by the
       epoch rule
     - the servo model
   * - ``irq``
     - every bit of ``INT_STATUS``, the peer-delay bits per port
     - reads of ``INT_STATUS``
