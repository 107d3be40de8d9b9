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
   * - link down
     - a link going down with frames in flight; frames sent or discarded whole and counted
   * - overflow
     - fabric backpressure fills the ingress FIFO; cut frames end with class Overflow, later frames are intact
   * - line rate
     - untagged one-step Syncs launched on all 8 ports in one cycle; short frames back to back with every start of
       frame meeting the wire rule
   * - reset
     - reset in mid-traffic on all ports, then a frame and an APB access in the first cycle after release
   * - registers
     - every register's reset value and access type, PSLVERR cases, counter clear against increment
   * - soak
     - all 8 ports with every frame shape and class, jumbo frames, zero-idle bursts, register writes, link flaps and
       resets at random points, every frame and counter against the model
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

Cases waiting for units not built yet
-------------------------------------

These tests come with the tracker, peer delay and the servo. They are listed here so that the rules of the
specification carry their tests along.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Sync and Follow_Up back to back on every port (DR1)
     - every Follow_Up carries its own Sync's residence, bit for bit
   * - duplicate Sync keys in both orders (DR6), hash collision (DR7), domain table rewrite (DR10)
     - no Follow_Up takes another Sync's residence; refusals counted
   * - two engines linked in two-step responder mode (DR4)
     - neighborRateRatio within 0.2 ppm after 16 exchanges
   * - responder with zero timestamps and the turnaround in the correctionFields (SR4)
     - meanLinkDelay within 0.5 ns; neighborRateRatio not updated
   * - sub-nanosecond t2 and t3 from a two-step responder (SR4)
     - meanLinkDelay within 0.5 ns with turnarounds that are not whole nanoseconds
   * - change of grandmaster inside a rate window, and two masters at once (SR5)
     - rr stays at the last valid value until the new window is full; no pair joins two masters
   * - link asymmetry of 10 ns with the asymmetry register set (SR6)
     - meanLinkDelay gives the mean, and the servo offset is right
   * - PHC step during open exchanges and pairs (DR9)
     - link delay and rr unchanged afterwards
   * - servo sign (DR5) and grandmaster ratio (DR3)
     - lock of use case 3; measured rr matches the model with the grandmaster at +100 ppm and the bridge at -100 ppm
