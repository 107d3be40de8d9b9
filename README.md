# Giessen-PTP

Giessen-PTP is an IEEE 1588-2008 time engine for an 8-port 25 Gb/s time-sensitive bridge, written in SystemVerilog for
one 425 MHz clock on ASAP7. It sits between each port's MAC and the switch fabric, stamps every PTP event frame on
arrival, and rewrites the correctionField of one-step event frames on departure with the frame's residence, scaled by
the domain's rate ratio and rounded half to even at 2^-16 ns. A hardware clock keeps the time of day, and a
free-running time base measures the residences, so that steering the clock never disturbs the time the bridge forwards.

```
 MAC rx x8 ---> gi_parse ------ frames, record in band -------------------> fabric ingress x8
 (SOF tag)      classify, stamp
                  |     ^  alloc / lookup, handle
                  |     +----------------------------> gi_trk: 256 entries,
                  |                                    residence slots per port
                  | event records                           ^
                  v                                         | stamp / read / release
             gi_pdly    gi_servo                            |
                |          | frequency word, step, rr       |
                |          v                                |
                |       gi_regs <--- APB4, ---> irq         |
                |          | configuration, commands        |
                |          v                                |
                |       gi_phc: PHC, FRT ---> pps_out, capture_in, cycle_count
                |          | time of the granted slot       |
                v          v                                |
 fabric egress ---> gi_egress -------- delay line --------> gi_patch ---> MAC tx x8
 x8 (metadata)      slots, stamp, Follow_Up hold  \              ^         (RL = 19)
                    generated frames first         +-> gi_rtc ---+
                                                       8-way round robin
```

The specification of everything seen at the ports and registers is [doc/interface.rst](doc/interface.rst). The
design review table is [doc/design_review.rst](doc/design_review.rst), the test plan
[doc/test_plan.rst](doc/test_plan.rst), and the C register header [include/gi_regs.h](include/gi_regs.h).

## Features

These work and are tested at the top level on both simulators:

- Ingress classification at line rate on every port: lane-4 realignment, up to two VLAN tags, IPv4 with options, UDP
  ports 319 and 320, PTP header checks, FCS check, truncated, malformed and errored frames forwarded untouched with
  their class, a 4-entry domain table, and ingress FIFO overflow that cuts or drops frames and counts them.
- Ingress stamps from the MAC's start-of-frame tag with sub-nanosecond offset, receive latency and asymmetry, and the
  ingress record carried in band with the last beat.
- One-step transparent clocking of Sync, Delay_Req, Pdelay_Req and Pdelay_Resp over Layer 2 and UDP/IPv4:
  `CF_out = sat64(RHE(CF_in + R * rr + LD))`, exact to 2^-16 ns, with the poison cases (residence negative or over
  16.7 ms, missing stamp, rate ratio out of range) emitted with a wrong FCS.
- Two-step transparent clocking: a 256-entry tracker keyed by kind, domainNumber, port, sourcePortIdentity and
  sequenceId, with a flop signature compared across all entries and confirmed by one key RAM read, residence slots
  per egress port, the Follow_Up held before launch and updated by a local adder, refusal of duplicate and colliding
  keys, aging, handles that name one allocation of their entry, an age limit on the tracker operation of every copy,
  and Pdelay_Resp/Pdelay_Resp_Follow_Up forwarding on end-to-end ports. The tracker's no-loss and
  no-duplication properties are proved at reduced size.
- Peer delay on every port in Layer 2 or UDP/IPv4: Pdelay_Req timers, one-step and two-step responders with generated
  frames, meanLinkDelay with a programmable averager, neighborRateRatio over a programmable window, timeouts.
- A servo per domain: Sync/Follow_Up pairing on the upstream port, the rate ratio to the grandmaster (usable as the
  domain's rr for residences), and for the slave domain the fixed-point PI
  `y[k] = y[k-1] + a x[k] - b x[k-1]` with `x = -offset`, clamp, outlier rejection and step threshold, driving the
  PHC frequency word.
- Transmit slots with a ready latency derived from the pipeline depths, with an assertion that every result arrives in
  time, and the engine's own account of wire time so that no start of frame is placed before the wire is free.
- correctionField rewrite across word boundaries, UDP checksum zeroed, FCS updated so that a bad input FCS stays bad.
- Link-down discard of whole frames with an exact outcome for every frame (one free cycle only where a `link_up`
  change meets a clock edge), resynchronization after reset on the first beat with metadata, `engine_ready`.
- Hardware clock with frequency word, slew, step with epoch, staged seconds carry, PPS, two captures and a snapshot
  read of the time and of each capture; a free-running time base for all residences, peer-delay intervals and rate
  ratios.
- APB4 registers with one wait state, registered outputs and no input-to-output path at any port: port modes and
  calibration, domain table and rate ratios, peer delay, servo and tracker settings and measurements, the clock
  commands, captures, link status, 24 saturating counters per port and 15 global counters.
- Interrupts with write-one-to-clear status and an enable mask: PPS, captures, servo, tracker, receive and transmit
  errors, lost event records, and peer-delay updates and timeouts per port.
- Peer-delay timing stated in cycles at the ports: when a response, a follow-up and a due request are ready to go,
  when a measurement is published (at most 1,206 cycles for meanLinkDelay and 1,287 for neighborRateRatio with all 8
  ports completing at once), and when an exchange is lost. The cycle in which the servo's new frequency word comes
  into force is stated the same way.
- The C register header is checked against the specification's tables and, through APB, against the design.
- Proofs at reduced size of the tracker, the correction pipeline, the ingress queue, the hardware clock, the egress
  launch and the rewriter, each property also checked as concurrent SVA in both simulators.
- Line and branch coverage of every unit and the test plan's cover points, counted in the test runs themselves.

## Running

| Command | What it does |
|---|---|
| `make ci` | the test command: lint, test, coverage, elab, formal, mutants and probes, all sharing one pool of `JOBS` job slots (the core count), every step even when one fails, with the wall-clock and CPU time of each |
| `make lint` | Verilator `-Wall`, slang and the Verible format check on `rtl/gi.f` |
| `make test` | every cocotb test module of `dv/tests/*` on the simulator and under Verilator (built first, with coverage), in parallel, the long modules in parts (`SUITE_SPLIT` in `suite.mk`) |
| `make coverage` | merges the Verilator coverage and cover points of the last `make test` and checks them per unit against `dv/coverage/waivers.tsv` |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | proofs at reduced size of the tracker, correction pipeline, ingress queue, hardware clock, egress launch and rewriter with their cover traces, and the equivalence proofs of surviving mutant rows (`formal/mutants`) |
| `make mutants` | the rows of `dv/mutants/mutants.tsv` of the units listed in `MUTANT_UNITS`, each against the case of its `filter` column (a row proved equivalent is left to its proof in `make formal` and not simulated) |
| `make probes` | the planted link-down faults of `dv/mutants/probes.tsv`, each against the case of the link test in its `filter` column, which must catch it |
| `make soak` | the soak with peer delay (`top/test_stress_peers`) on the seeds of `SOAK_SEEDS` (2 to 5), each on both simulators with the test's own seed set to the same number, where no failure counts as known (not part of `make ci`) |
| `make synth` | synthesis of the whole design for ASAP7 at 425 MHz with its timing and per-unit area report (not part of `make ci`); `SYNTH_SEED=1` gives the second run |
| `make gates` | the short pair test (`top/test_short_pair`) on the netlist of the last `make synth` from unknown values, with the ASAP7 cell models and the RAM macro models of `dv/gate`, after the same test on the RTL with the macros in place (not part of `make ci`) |
| `make pnr` | layout of each unit for ASAP7 at 425 MHz from one config and one SDC, with the equivalence check of each routed netlist (not part of `make ci`); `PNR_UNITS=gi_phc` lays out one unit; see `syn/pnr/README.rst` |

`.ci/run` installs the Debian and Python packages and runs `make ci`. The tools, their versions and which one runs
each step are listed in [tools/README.rst](tools/README.rst).

## Measured results

| Result | Figure | Target |
|---|---|---|
| correction pipeline, random cases (`make test`, `rtc/test_random_*`) | 100,000 cases, 0 mismatches, latency 8 cycles, longest wait 7 | every result equal to the model |
| 64 hops of real per-hop results (`make test`, `rtc/test_bias`) | mean accumulated error +0.87 fs over 1,024 chains, worst chain -113 fs | under 1 ns of bias |
| two-step Syncs in flight (`make test`, `top/test_two_step.pending_256`) | 256 pending over 4 domains and 8 ports, every Follow_Up copy bit for bit, lost Follow_Ups aged out to 0 live | use case 2, no entry lost or used twice |
| tracker unit, random mixes (`make test`, `trk/test_random_*`) | 4 seeds of 40,000 to 56,000 cycles, 0 mismatches, answers 3 cycles after the handshake | every answer equal to the model |
| tracker proof (`make formal`) | no loss and no duplication proved by k-induction at depth 3 (4 entries, 2 ports, 2-bit hash), 10 cover traces reached | unbounded proof at small size |
| unit proofs (`make formal`) | correction pipeline (grant within 7 cycles, each result 8 cycles after its grant at its own port) and ingress queue (record with its own last beat, no beat lost without the counter, 2 beats) by abc pdr, unbounded; hardware clock by k-induction at depth 22; rewriter latency and framing by k-induction at depth 8, unchanged frames bounded at 12; egress launch bounded at 26 cycles; every cover trace reached | unbounded proof at small size |
| peer-delay timing, all 8 ports at once (`make test`, `top/test_pdelay_timing`) | every request, answer and follow-up ready in the cycle the specification gives; measurements of 8 ports closing ratio windows together taken 143 cycles apart, the last `NRR` readable 1,145 cycles after completion; lost exchanges counted exactly | the specification's cycle for each |
| locked slave clock, four grandmasters (`make test`, `top/test_servo_lock`, `_slow`, `_two_step`, `_two_step_fast`) | locked at interval 1 (after one step) in every case; peak true offset over 64 intervals 2.107 ns (one-step, +100 ppm), 2.661 ns (one-step, -100 ppm), 2.464 ns (two-step, -100 ppm), 2.212 ns (two-step, +100 ppm); every frequency word in force in the cycle the specification gives | lock within 32 intervals, peak within 6 ns |
| servo step response (`make test`, `top/test_servo_response`) | largest offset error against the loop analysis 0.0010 ns (offset step) and 0.0001 ns (frequency step) | the response of the analysis |
| peer delay on every port (`make test`, `top/test_pdelay`) | after 16 exchanges meanLinkDelay within 0.067 ns and neighborRateRatio within 0.024 ppm, links of 20 to 500 ns, neighbours within 100 ppm | 0.5 ns and 0.2 ppm |
| two engines back to back (`make test`, `pdelay_pair/test_pdelay_pair`) | meanLinkDelay within 0.010 ns, neighborRateRatio within 0.026 ppm | 0.2 ppm after 16 exchanges |
| start of frame after back-to-back short frames (`make test`, `top/test_linerate`) | every start meets the wire rule, mean 0.70 cycles after the earliest allowed | no start before the wire is free |
| synthesis at 425 MHz, slow corner, two seeds (`make synth`, `make synth SYNTH_SEED=1`) | worst setup slack by netlist timing +69.7 ps in seed 0 (a global counter of the registers) and +70.5 ps in seed 1 (the ingress stamp); layout estimate +13.7 and +29.0 ps; 838,669 and 834,345 cells, 201,133 registers, 135,554 um2, 12 RAM macros; 0 input-to-output paths; per unit in `syn/README.rst` | no negative slack in either seed, no input-to-output path |
| gate-level simulation of the seed-0 netlist (`make gates`) | `top/test_short_pair` passed: 22 control outputs known in every cycle from cycle -2 through 63 after a start from X, 12 PTP frames of one port pair (one-step and two-step) equal to the model; 621 s for about 815 cycles on the netlist of this design; macro models 11 of 11 directed checks | the netlist passes one top-level test and, started from X, leaves reset with every control output known |
| layout per unit, ASAP7 at 425 MHz (`make pnr`) | 8 units (port 0 of `gi_parse` and of `gi_egress` with `gi_patch`, the others whole, `gi_trk` with its 12 RAM macros; `gi_parse`, `gi_egress_port`, `gi_rtc` and `gi_pdly` on this design, the others on the last design that changed them): all routed with 0 DRC violations and 0 unrouted nets; worst setup slack at the slow corner +43.7 ps (`gi_trk`), worst hold slack at the fast corner +0.6 ps (`gi_pdly`); every routed netlist proved equal to its RTL; per unit in `syn/pnr/README.rst` | every net routed, no DRC violation, no negative setup slack at the slow corner or hold slack at the fast corner, every routed netlist equivalent |
| use case 5, all 8 ports at line rate (`make test`, `top/test_wire.line_rate_all_ports`) | 19,200 event frames received 20 wire bytes apart, 0 stamps dropped, every record and egress frame equal to the model; every transmit start with frames waiting in the first slot the wire rule allows | no stamp dropped |
| dissector check (`make test`, `top/test_wire`) | 20,604 egress frames (57 generated by the engine), 0 FCS errors by `zlib.crc32`, 57 fields per frame decoded by tshark equal to the model, 0 expert notes | every frame decodes with the expected fields |
| soak with peer delay (`make test` for the test's own seed, `make soak` for seeds 2 to 5, `top/test_stress_peers`) | 5 seeds pass on both simulators (seeds 2 to 5 run on the design before the timing fixes and the link-down flag of the Follow_Up copies, the test's own seed also after them in `.ci/run`): 4,493 to 5,820 frames, 18 to 23 link flaps over all ports (2 to 8 on the two peer-delay ports), 15 to 47 frames discarded for a down link, 0 or 1 engine Pdelay_Req among them, 4 resets each; per seed 513 to 988 s on the simulator and 371 to 484 s under Verilator in `make soak` on the earlier design | every frame, counter, tracker count and peer-delay measurement equal to the model |
| link flaps around a frame's first slot (`make test`, `top/test_link_flap`) | one-step Sync, two-step Sync, Follow_Up copy, one-step and two-step Pdelay_Resp, each granted 1 to 4 cycles before (the Follow_Up copy up to 20) and 1 and 2 cycles after a flap of 1 and of 2 cycles: every frame granted up to cycle k + 1 of the fall sent whole in the held slot, every frame granted in k + 2 discarded and counted, a two-step Pdelay_Resp discarded with no follow-up, on both simulators | the link-down rule of the specification |
| peer-delay timeouts (`make test`, `top/test_pdelay_timeouts`) | a two-step neighbour withholding 3 of 7 follow-ups, and one sending them about 1,500 cycles late, with a timeout of 1,000 cycles: `pdly_timeouts`, its status bit and `irq` first set 1,004 cycles after the request's grant, no measurement and no `pdly_exchanges` from a broken exchange, each late follow-up discarded, on both simulators | a timeout for each broken exchange and no measurement from it |
| link-down probes (`make probes`) | 8 planted faults moving the discard one cycle or one frame early or late, 8 caught by one case of `top/test_link` each (`link_window_edges` 7, `link_down_in_flight` 1) | every probe caught |
| mutants (`make mutants`, `make formal`) | 36 rows: 27 killed (each by the one case of its filter), 8 proved equivalent in `make formal` (not simulated), 1 waived | every row killed or proved equivalent, at most two waived |
| line and branch coverage under Verilator (`make coverage`) | lines / branches: parse 99.3% / 100%, egress 98.4% / 98.8%, patch 94.9% / 97.6%, rtc 100% / 100%, trk 100% / 98.9%, pdly 96.9% / 98.2%, servo 96.7% / 95.5%, phc 97.3% / 100%, regs 97.8% / 98.4%, common 96.9% / 97.9%; whole block 97.9% / 98.1% | 90% of lines and branches in every unit |
| cover points (`make coverage`) | 284 of 286 bins hit on both simulators, the 2 others (low saturation) unreachable and listed with their reason | every bin hit |

`make ci` prints the wall-clock and the CPU time of every step, and `make test` those of every run and Verilator
build. The last `.ci/run`, on a clean clone with an empty HOME on 8 cores, passed in 26 min 20 s (of which `make ci`
took 1,577 s): 314 test cases passed, 0 failed and none known, coverage at target, every proof passed, the 36 mutant
rows and the 8 probes judged. All steps start together and share one pool of 8 job slots:

| Step | Wall-clock time | CPU time |
|---|---|---|
| lint | 26 s | 27 s |
| test (5 Verilator models, then 142 runs on the two simulators) | 1,573 s | 10,339 s |
| coverage | 4 s | 4 s |
| elab | 4 s | 3 s |
| formal (6 unit proofs and 8 mutant proofs) | 499 s | 829 s |
| mutants (28 rows simulated, 8 left to their proofs) | 491 s | 867 s |
| probes (8 rows, each one case of `top/test_link`) | 131 s | 169 s |

The Verilator models at -O1 took 1,149 CPU seconds (two engines 463 s, top level 291 s, underrun 264 s, rtc 76 s,
tracker 55 s). The test runs took 6,871 CPU seconds on the simulator and 2,312 under Verilator; the longest were
`top/test_pdelay` (357 s on the simulator), `top/test_rate_ratio` (331 s) and `top/test_stress_peers` (321 s). An
earlier run of 314 cases on an idle machine took 11 min 49 s with 4,296 CPU seconds for the test step, so the load of
the machine moves the time of a run by more than a factor of two. Only the top level of each Verilator model is
public, because the testbenches touch no signal below it: with every signal public, a run of `top/test_meet` took 96
CPU seconds against 32. The top-level model built at -Os, Verilator's default, took 908 CPU seconds and ran
`top/test_pair` no faster than the one at -O1, while one at -O0 built in 259 s and ran it three times slower (both
measured with every signal public). Test and mutant runs stop at 1,800 CPU seconds, and at two hours of wall-clock
time only against a hang.

## Release

Release 1.0. Every feature listed above is built and tested, timing is met in both synthesis seeds, every unit passes
`make pnr`, the netlist passes `make gates`, and the known issues below hold no data corruption or hang.

## Known issues

- The gate-level run (`make gates`) covers one short test of about 800 cycles, because the netlist simulates at
  one to two cycles a second. Of the twelve macro models only `fakeram_256x64` and `fakeregfile_128x64` are placed in
  the netlist, and the register file's X for a read of the word written at the same edge is checked only by the
  directed check of the models.
- Synthesis turns 2,011 register bits that only ever hold one value into constants and takes those without a reset
  to start at that value, so the X check of `make gates` cannot see the start values of those bits.
- From a four-state start (no random two-state start), the RTL fails the tracker assertions `a_state_merged` and
  `a_entry_select` (`rtl/gi_trk_egress.sv`) on every port that has had no egress operation, because they compare
  the state at the index of the port's request register, which has no reset and holds X until the port's first
  operation. The test runs use a two-state start, and the netlist run has no assertions, so neither sees it.
- The tracker's layout routed clean on this design at the settings of `syn/pnr/config.mk`, while the same settings
  left 424 router DRC violations at the register file macro pins on the design before the wider generation. Why is
  not known, so the next change of the tracker may bring them back.
- The ASAP7 RAM macros have typical-corner timing models only, so the tracker's layout times its macros with the
  typical model at both corners, which is optimistic at the slow corner and pessimistic at the fast one.
- The layout (`make pnr`) takes one unit at a time and gives the neighbouring unit a quarter of the period at every
  port, as `syn/gi_top.sdc` does for the chip's neighbours. The budgets of two neighbours can therefore add up to more
  than one period, and paths between units are timed in full only by `make synth`.
- Of the per-port units, only port 0 of `gi_parse` and of `gi_egress` with `gi_patch` is laid out. The other seven
  copies differ only in their port number and were not laid out.
- Each unit was laid out once, with one placement seed. The smallest margins (setup at the slow corner in `gi_trk`,
  +43.7 ps, and hold at the fast corner in `gi_pdly`, +0.6 ps) have not been checked over other seeds. `gi_trk`,
  `gi_phc`, `gi_servo` and `gi_regs` were not laid out again, because their logic did not change.
- `.ci/run` took 12,238 CPU seconds over its steps in the last run and 26 minutes on 8 cores, against 12 minutes for
  an earlier run on idle cores, and a machine with fewer free cores takes longer in proportion, so a run can pass the
  half hour the requirement aims at. The largest part is the runs on the simulator (6,871 CPU seconds in the last
  run), whose Python testbench steps every cycle in coroutines, the fabric sources and sinks among them.
- The underrun suite keeps a Verilator model of its own, built with `GI_ALLOW_UNDERRUN`, which costs 5.5 CPU-minutes.
  A plusarg with `$assertoff` on the underrun assertions cannot replace the define, because Verilator 5.052 ignores
  the scope of `$assertoff` and switches off every assertion.
- `top/test_corners` runs in four parts, so the cover table that its last case logs shows only the cases of its own
  part. Every part still writes its cover points for `make coverage`.
- Synthesis keeps every module apart for the per-unit figures, while it still optimises across module borders. This
  moved the totals by under 1% against a flat run, and single worst paths by as much as a change of seed does.
- The scoreboard does not judge the start slot of a Follow_Up copy with a handle against the earliest slot that the
  start rule of the specification gives it, and it lets a fall discard such a copy up to the start of the frame
  behind it.
- The tracker model places a Follow_Up copy's slot operation, and the age test made for it, anywhere from the copy's
  handover on, not in the cycle of its slot read that the start rule gives, so an operation on the same entry in that
  window may count `trk_stale` in the model or not. `top/test_stale_handle` takes the read to come within 200 cycles of the handover and checks
  `trk_stale` exactly.
- The peer-delay model infers a generated frame discarded for a down link from the frame that does not come, when the
  link was down between the request's record (or the request's due cycle) and the next generated frame of the port.
  The outcome by the cycle in which the engine takes the frame is checked only in `top/test_link_flap.pdelay_resp`,
  from the peer-delay timing of the specification.
- The peer-delay model takes a response when its first beat arrives, and takes the completion back when a clear of
  `PDLY_CFG.enable` or `PORT_MODE.p2p`, or a new request, closes the exchange before cycle L + E. It closes the exchange from
  the cycle after the access cycle for a clear of `PDLY_CFG.enable` as well, where the specification gives the second
  cycle after it, and no test places a completion in that cycle.
- A write of `MAC_ADDR(p)`, `CLOCK_ID` or `IPV4_ADDR` while a frame that port `p` generates is being handed to the
  egress changes the beats of that frame that are not yet selected and not the others, because the frame builder
  selects up to two beats ahead of the one on offer. The specification does not say from which generated frame such
  a write applies.
- The soak with peer delay keeps latency writes off its two peer-delay ports, because its neighbours time the
  engine's answers with the calibration in force. Its flaps on those ports discarded one engine Pdelay_Req in three
  of five seeds and no Pdelay_Resp or Pdelay_Resp_Follow_Up, so discarded answers are reached only in
  `top/test_link_flap`.
- Mutant row M021 is waived: it changes which free tracker entry is reserved, which the ports show only as a
  different handle value, and the specification leaves handle values free. Eight other survivors are proved
  equivalent in `make formal`. Four of those proofs show on the module alone that the changed value is never read
  before it is overwritten, because a direct miter of the two designs did not finish, and two of them rest on facts
  of the surrounding design: M029 on the servo enable being low in reset and the cycle after, M033 on every egress
  beat but the last being full. The proof of M026 takes 9 to 11 minutes on one core and gave no answer once on a
  machine loaded far beyond its cores, which `FORMAL_TIMEOUT` (an hour) now turns into a failure.
- When a frame that `link_window_edges` of `top/test_link` expects is discarded, the case waits for it until its
  watchdog of 200,000 cycles, so its failing run on probe P007 took about 520 CPU seconds instead of ending at the
  first error. P007 runs `link_down_in_flight` for that reason. The other seven probes end it within 15 CPU seconds.
- The mutant runner counts a simulator that ends with an error exit while every test passed as a kill, because an
  assertion in the design ends it that way. A crash of the simulator for its own reasons would count the same, and
  only an exit by SIGKILL (such as out of memory) is taken as an error.
- The tracker's per-entry checks and the counters' wrap check are each one property over all entries or counters,
  because the simulator spends its assertion time per property and cycle. A failure names the cycle but not the
  entry or counter, which the waveform shows (`live`, `freed`, `port_wrapped`, `global_wrapped`).
- The mutant table holds 36 rows where the requirement names 30, because rows leave only when their line is gone and
  parse keeps 8 rows against a share of 4.
- The egress proof is bounded at 26 cycles: abc pdr had not finished after 25 minutes, and 26 cycles cover short
  frames back to back and grant gaps inside a frame but not a full 16-beat look-ahead queue. Its beat-order property
  has no simulator form. The rewriter's unchanged-frame property is bounded at 12 cycles (frames of up to 6 beats),
  and the ingress queue is proved at 2 beats.
- The correction pipeline's wait check, in a first form that counted the wait in the checker, fired only on the
  commercial simulator in `rtc/test_reset`, on port 7 after each reset. The proof shows the bound holds, and the
  committed form with `$past` passes on both simulators. The cause was not found.
- Two cover bins cannot be hit, because only a non-negative residence and link delay are added to a correctionField
  (`rtc/saturated_low`, `egress/saturated_low`). Both are listed with their reasons in `dv/coverage/waivers.tsv`.
- The testbench wrappers hold assertions off until the first clock edge in reset. Under a random start state the
  engine's synchronized reset starts low and never falls, so the flops behind it keep random values until that edge,
  where an assertion would sample them.
- A Follow_Up copy that waited for its Sync's residence across a rise of `link_up` may be discarded without an error,
  because the scoreboard does not place the residence write at the cycle that the specification gives. Generated frames are judged by their grant cycle,
  because the cycle the engine takes them is not visible. No test makes a `link_up` change meet a clock edge, so the
  free cycle of that case is never exercised.
- The meeting of a tracker request and an egress operation on one entry is placed at its exact cycle only in the
  tracker's own testbench, because the top-level ports do not show those cycles.
- tshark reports no FCS status behind a VLAN tag, so those frames are checked by `zlib.crc32` alone, and its PRP
  trailer heuristic and PTP sequence analysis are turned off, because the heuristic misread random message bytes as a
  trailer on 2 of 19,200 frames.
- With the registered MAC grant, the frame after a one-beat frame is taken one cycle later than before, and with a
  fabric gap inside a frame the empty slot is the one of the beat before the missing beat. The launch uses the grant
  before its register once, to free the hold register for the next frame's first beat.
- neighborRateRatio uses `t3 + CF_follow_up`, which is the responder's time only if the responder carries exactly
  the fraction of t3 in that field.
- The cycle in which `RR_MEAS` takes a new ratio is found by reading, so that check shows repeatability only.
- R of 2^40 or more cannot be reached at the top level in simulated time. The limit is tested at the correction
  pipeline's own testbench only.
- No test reaches the age limit of a copy's tracker operation (2^40 in 2^-16 ns, about 7.1 million cycles), so a Sync
  copy that stores nothing and a Follow_Up copy dropped for their age are seen only by the assertions of the egress
  path in every run, which check the test against the whole 64-bit rule.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, `gi.f` file list, `common/` shared modules, `lint/` waivers |
| `dv/model/` | Python reference model, `dv/analysis/` the servo loop analysis |
| `dv/tests/` | cocotb test suites, `dv/tb/` the top-level wrapper, `dv/gate/` the RAM macro models, `dv/mutants/` mutant table and scripts |
| `doc/` | specification, design review, test plan |
| `formal/` | the tracker's proof harness |
| `syn/` | synthesis constraints and settings, `syn/pnr/` the layout settings, constraints and harness |
| `include/` | C register header |
| `tools/` | tool commands and versions |
