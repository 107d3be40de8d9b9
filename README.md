# Giessen-PTP

Giessen-PTP is an IEEE 1588-2008 time engine for an 8-port 25 Gb/s time-sensitive bridge, written in SystemVerilog for
one 425 MHz clock on ASAP7. It sits between each port's MAC and the switch fabric, stamps every PTP event frame on
arrival, and rewrites the correctionField of one-step event frames on departure with the frame's residence, scaled by
the domain's rate ratio and rounded half to even at 2^-16 ns. A hardware clock keeps the time of day, and a
free-running time base measures the residences, so that steering the clock never disturbs the time the bridge forwards.

```
                 +-----------+     ingress FIFO      record in band
 MAC rx x8 ----->| gi_parse  |----------------------------------------> fabric ingress x8
 (SOF tag)       |  classify |
                 |  stamp    |<------------+
                 +-----------+             | time history
                                     +-----------+      +-----------+
 APB4 ------------------------------>|  gi_regs  |----->|  gi_phc   |---> pps_out, cycle_count
 irq <-------------------------------|           |<-----| PHC, FRT  |<--- capture_in x2
                                     +-----------+      +-----------+
                                                              | FRT of the granted slot
                 +-----------+   delay line   +----------+    |
 fabric egress ->| gi_egress |--------------->| gi_patch |----+----------> MAC tx x8
 x8 (metadata)   |  slots    |                | CF, FCS  |         (ready latency RL = 19)
                 |  stamp    |                +----------+
                 +-----------+                     ^
                       |  request   +----------+   | result
                       +----------->|  gi_rtc  |---+
                                    | 8-way RR |
                                    +----------+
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
- Transmit slots with a ready latency derived from the pipeline depths, with an assertion that every result arrives in
  time, and the engine's own account of wire time so that no start of frame is placed before the wire is free.
- correctionField rewrite across word boundaries, UDP checksum zeroed, FCS updated so that a bad input FCS stays bad.
- Link-down discard of whole frames, resynchronization after reset on the first beat with metadata, `engine_ready`.
- Hardware clock with frequency word, slew, step with epoch, staged seconds carry, PPS, two captures and a snapshot
  read; a free-running time base for all residences.
- APB4 registers for the port modes and calibration, domain table and rate ratios, the clock commands, captures,
  PPS and capture interrupts, and 17 saturating counters per port.

Not built yet: the two-step tracker and Follow_Up forwarding, peer delay, the servo, and the remaining registers and
interrupts. Two-step frames pass through untouched and are counted.

## Running

| Command | What it does |
|---|---|
| `make ci` | the test command: lint, test, elab and mutants, every step even when one fails |
| `make lint` | Verilator `-Wall`, slang and the Verible format check on `rtl/gi.f` |
| `make test` | every cocotb test module of `dv/tests/*` on the simulator and under Verilator, in parallel |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the rows of `dv/mutants/mutants.tsv` of the units listed in `MUTANT_UNITS` |

`.ci/run` installs the Debian and Python packages and runs `make ci`. The tools, their versions and which one runs
each step are listed in [tools/README.rst](tools/README.rst).

## Measured results

| Result | Figure | Target |
|---|---|---|
| correction pipeline, random cases (`make test`, `rtc/test_random_*`) | 100,000 cases, 0 mismatches, latency 8 cycles, longest wait 7 | every result equal to the model |
| 64 hops of real per-hop results (`make test`, `rtc/test_bias`) | mean accumulated error +0.87 fs over 1,024 chains, worst chain -113 fs | under 1 ns of bias |
| top-level tests (`make test`, `top/*`, `underrun/*`) | 61 tests, all passing on both simulators | every corrected field bit for bit, every frame's FCS |
| start of frame after back-to-back short frames (`make test`, `top/test_linerate`) | every start meets the wire rule, mean 0.70 cycles after the earliest allowed | no start before the wire is free |
| mutants of the units built (`make mutants`) | 18 rows: 17 killed, 1 waived as equivalent | every row killed or proved equivalent, at most two waived |

The whole of `.ci/run` (install, lint, 144 test runs, elab and the mutants) took 4 min 20 s on 8 cores.

## Known issues

- R of 2^40 or more cannot be reached at the top level in simulated time. The limit is tested at the correction
  pipeline's own testbench only.
- Around a link-down change the scoreboard accepts either outcome for frames near the window's edges, so an early
  discard there would pass. The discard counter is still checked exactly.
- Register bits that the specification does not name are not checked to read 0.
- A fabric gap of more than about six cycles between a frame's PTP header beat and the fifth beat after it leaves
  the egress walk without the frame's length when it must decide, so the frame is treated as a header mismatch and is
  also poisoned for the underrun. No test provokes this.
- The frame decode by a protocol dissector is not run yet.
- The design has not been synthesized against the 425 MHz target with a make target yet (no `make synth`), and the
  RAM wrapper is not mapped to the ASAP7 macros. Ports with a combinational path to another port (`paddr` to
  `prdata`, `mac_tx_tready` to `fab_tx_tready`) need their input and output delays budgeted together.
- Line and branch coverage, formal proofs and layout are not run yet.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, `gi.f` file list, `common/` shared modules, `lint/` waivers |
| `dv/model/` | Python reference model |
| `dv/tests/` | cocotb test suites, `dv/tb/` the top-level wrapper, `dv/mutants/` mutant table and scripts |
| `doc/` | specification, design review, test plan |
| `include/` | C register header |
| `tools/` | tool commands and versions |
