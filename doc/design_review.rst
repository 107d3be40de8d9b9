Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and it was read
again later for the cases in the second table. Each row gives the failing case, its severity, the fix, and the test or
run that covers it. The test names are those of ``dv/tests``, and the formal proof is ``make formal``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A two-step Sync and its Follow_Up leave one port back to back. The Follow_Up's second pass through the
       correction pipeline ends after its correctionField has passed the rewriter.
     - high
     - The Follow_Up waits for the residence write and reads its slot before launch, and a local adder in the egress
       path forms its correction. No pipeline pass follows launch.
     - ``top/test_two_step_corners.back_to_back_on_every_port``: 192 pairs back to back on all 8 ports with the
       correction pipeline fully loaded, every Follow_Up bit for bit
   * - DR2
     - The ready latency left out the stamp cycle, the return cycle and the rewriter stages before the write, so
       one-step results missed beat 2.
     - high
     - RL is derived from the pipeline depths in the package, and an assertion in the rewriter checks that every
       result arrives before its correctionField beat.
     - ``top/test_linerate.launch_all_ports_one_cycle``: untagged one-step Syncs launched on all 8 ports in one cycle, assertions on
   * - DR3
     - Past the first hop the neighbour rate ratio is not the grandmaster ratio, so residences scaled by it are wrong by
       the bridge's own offset.
     - high
     - rr is the grandmaster-to-local ratio of each domain, from a register or measured by the servo.
     - register rr: ``top/test_pair.pair_calibrated`` and ``top/test_correction.rounding_ties`` with rr away from 1;
       measured rr: ``top/test_rate_ratio.grandmaster_ratio`` (grandmaster and bridge 200 ppm apart, ``RR_MEAS``
       against the model, Syncs forwarded with the measured rr)
   * - DR4
     - Two bridges of this die on one link never measure neighborRateRatio, because the responder is one-step only.
     - high
     - A per-port two-step responder mode with Pdelay_Resp_Follow_Up.
     - ``pdelay_pair/test_pdelay_pair``: two engines linked back to back in two-step responder mode,
       neighborRateRatio within 0.2 ppm after 16 exchanges
   * - DR5
     - The servo used ``x = offset``, so a slave ahead of its master was sped up and the loop diverged.
     - high
     - ``x = -offset`` is stated in the specification, and the output is added to the increment.
     - ``top/test_servo_lock`` (use case 3) and ``top/test_servo_response`` against the loop analysis in
       ``dv/analysis``
   * - DR6
     - A duplicate Sync key superseded the live entry, and the first Sync's Follow_Up carried the second Sync's
       residence.
     - high
     - A Sync whose key is live gets no entry and marks the live entry so later lookups miss.
     - ``trk/test_directed``, ``top/test_two_step.duplicates_wrap_and_domains`` (both orders), and the formal
       no-duplication properties
   * - DR7
     - A hashed signature collision evicted a live entry.
     - medium
     - The signature holds kind, domain, port and sequenceId exactly plus an 8-bit hash, and a colliding Sync is
       refused, never evicting.
     - ``trk/test_directed`` and ``trk/test_random_1`` with forced hash collisions, and the formal no-loss proof
       at 4 entries with a 2-bit hash
   * - DR8
     - After a reset of the engine alone, a separate metadata channel lost its order against the data, and stale
       handles aliased new entries.
     - high
     - The ingress record travels in band with the last beat, ``engine_ready`` tells the fabric and MACs, and the
       egress path resynchronizes on the first beat with metadata.
     - ``top/test_reset.reset_mid_traffic``: reset in mid-traffic, then a frame and an APB access in the first cycle
       after release; ``top/test_reset.reset_every_unit``: the same with every unit busy, at eight reset positions
       and lengths, some with a second reset
   * - DR9
     - A PHC step during open peer-delay exchanges and servo pairs gave wrong link delays and a second step.
     - high
     - Exchanges, pairs and windows that straddle a step are discarded. Residences no longer see steps at all, because
       they are measured on the free-running time.
     - residence part: ``top/test_residence_clock.step_inside``; peer delay:
       ``top/test_pdelay_faults.phc_step_during_exchanges``; servo: ``top/test_rate_ratio.step_during_pairs``.
       Peer delay measures on the free-running time, so a step cannot disturb an exchange, and the test shows it.
   * - DR10
     - A domain table rewrite between a Sync and its Follow_Up let a Follow_Up match another domain's Sync.
     - medium
     - The tracker key holds domainNumber, and Follow_Up lookups ignore the domain table.
     - ``top/test_two_step.domain_table_rewritten``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - Residences were timed on the servo-steered clock but scaled by a ratio measured before the steering, so every
       frequency change of the servo disturbed the time forwarded for a whole window.
     - high
     - Residences, peer-delay intervals and both rate ratios are measured on a free-running time base at the nominal
       increment. The steered PHC keeps the time of day and the servo offset.
     - ``top/test_residence_clock``: a frequency change, a step and a seconds rollover of the PHC inside a residence leave the correction as the free-running time gives it
   * - SR2
     - Slots were granted before the MAC knew where the previous frame's gap and preamble would fall, so a short frame
       could be placed in a slot whose promised crossing time the wire could not meet.
     - high
     - The egress path keeps its own account of the wire (bytes, gap and preamble at 25 Gb/s, rounded toward a later
       start) and places a start of frame only where the promised crossing time is free.
     - ``top/test_linerate.back_to_back_short_frames``: back-to-back short frames with the MAC model checking every start against the wire rule
   * - SR3
     - A pause of the fabric in mid-frame would reach the MAC as an underrun after the stamp was promised.
     - high
     - The fabric must present a beat in every cycle with ``fab_tx_tready`` high within a frame. An assertion checks
       it at the port, and a violation is counted and poisons the frame.
     - the assertion runs in every top-level test; ``underrun/test_underrun`` provokes gaps in every kind of frame with
       the assertion compiled out and checks the count and the poisoned frame
   * - SR4
     - The two-step peer-delay equation left out the correctionFields, so a responder that sends zero timestamps gave
       a wrong link delay, and sub-nanosecond parts of t2 and t3 were lost.
     - high
     - Both correctionFields enter the delay equation, the engine's responder carries the fractions in them, and zero
       timestamps skip the neighborRateRatio update.
     - ``top/test_pdelay`` with one-step and two-step neighbours whose turnarounds are not whole nanoseconds, and
       ``pdelay_pair/test_pdelay_pair``
   * - SR5
     - A change of grandmaster inside a rate window, or two masters at once, corrupted the measured rate ratio and the
       servo's pairs.
     - high
     - Pairs match on sequenceId and sourcePortIdentity, and the rate window restarts when the master changes while
       the last valid ratio stays in use.
     - ``top/test_rate_ratio.grandmaster_ratio`` (a new grandmaster restarts the window) and pairing by
       sourcePortIdentity in the servo model
   * - SR6
     - Asymmetry calibration shifted the peer-delay stamps too, so half of it was cancelled.
     - medium
     - The asymmetry enters the stamps for residences and the servo offset only. The event record carries a
       free-running stamp without it for peer delay.
     - residence part: ``top/test_pair.pair_calibrated`` with asymmetry set; peer-delay part: ``top/test_pdelay``
       with random asymmetry on every port

Handle review
-------------

The widening of the tracker handle and the age limit of a copy's tracker operations were reviewed in the same way,
by a reviewer who had only the requirements and the changed sections of the specification. The first row is the
fault that led to the change.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HR1
     - A Sync copy held in the fabric while its entry retired, with its Follow_Up sent to other ports, met the same
       handle again after 16 more allocations of the entry and stamped an unrelated Sync's slot. A Follow_Up copy held
       past its entry's aging read such a slot in the same way.
     - high
     - The generation is 23 bits, and at most one entry is allocated per cycle, so a handle repeats no sooner than
       2^23 cycles after its allocation. A copy acts on the tracker only within 2^40 (2^24 ns) of its ingress stamp.
     - ``top/test_stale_handle.held_sync_after_reallocation`` and ``held_follow_up_after_aging``: the failing run
       and its aging variant, the held copy stale and the later Follow_Up copy bit for bit
   * - HR2
     - The age was first tested at a Follow_Up copy's handover. A MAC that withholds its grants, also inside a frame,
       can then hold the copy, or a Sync copy's residence write, for seconds before it reaches the tracker.
     - high
     - The age is tested in the cycle before the operation is sent, for the Follow_Up copy's read or release and for
       the residence write alike.
     - the assertions ``a_age_ready`` and ``a_residence_age_ready`` of the egress path in every run, which compare the
       test with the whole 64-bit rule. No test reaches the limit (see the known issues of the README).
   * - HR3
     - A copy queued in the fabric across a reset of the engine meets the first allocation of its entry after the
       reset.
     - medium
     - None needed: the fabric discards the metadata of every frame it queued before the reset, so such a copy has no
       handle. The specification now says so beside the handle rule.
     - ``top/test_reset.reset_mid_traffic`` and ``reset_every_unit``, whose fabric model drops every frame it queued
       before the reset, metadata and all
   * - HR4
     - With aging off, an entry whose Follow_Up copy is past the age limit never retires, because the copy sends no
       release.
     - low
     - None: such an entry is kept as one whose Follow_Up never comes, and aging is what frees both. The
       specification states it.
     - the specification's rule, with no test, because no test reaches the age limit

