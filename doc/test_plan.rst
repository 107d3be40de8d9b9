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
   * - soak
     - all 8 ports with every frame shape and class, jumbo frames, zero-idle bursts, register writes, link flaps and
       resets at random points, every frame and counter against the model; two p2p ports run peer delay against
       neighbours throughout, so that the engine's Pdelay_Req, its Pdelay_Resp in both forms and its
       Pdelay_Resp_Follow_Up meet fabric frames under queueing and backpressure, each judged bit for bit, with
       ``MEAN_LINK_DELAY`` and ``NRR`` checked at every quiet point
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
       ``pdly_evt_overflow`` and its interrupt
   * - rate ratio (``test_rate_ratio``)
     - the measured rr of a domain against the model, a new grandmaster, Syncs forwarded with the measured rr (DR3),
       a PHC step between Sync and Follow_Up (DR9)
   * - egress pause (``test_egress_pause``)
     - the MAC withholding slots while the fabric sends back to back, no beat lost or duplicated when
       ``fab_tx_tready`` falls
