# Foligno-RX

Foligno-RX is a 128-channel coded-GMSK burst receiver for the gateway ASIC of a
direct-to-satellite IoT network. It takes 12-bit I/Q samples of every channel
on one AXI4-Stream port, demodulates all channels in real time on one
time-multiplexed front end, spills 6-bit soft symbols to per-channel rings in
system memory, fetches each finished burst back as a decode job and iterates a
max-log-MAP engine between the GMSK modulation memory and a rate-1/2
convolutional code. Payloads, status records and completion entries go back to
system memory over a 64-bit AXI4 manager. Registers sit on APB4, and there is
one interrupt. The RTL is SystemVerilog for one 320 MHz clock on ASAP7.

```
  AXI4-Stream                                                APB4
      |                                                        |
 +----v-----+  +-----+  +------+  +------+  +----+  +---------v+
 | ingress  |->| acq |->| sync |->| fade |->| mf |->|  spill   |
 | context  |<------------- record write-back ------|  rings   |
 +----------+  +-----+  +------+  +------+  +----+  +----+-----+
                                                         | jobs
 +---------+   +------+   +------+   +------+       +----v-----+
 |  regs   |   | out  |<--| ilv  |<->| siso |<------|   jobq   |
 +---------+   +--+---+   +------+   +------+       +----+-----+
                  |                                      |
                  +------------- AXI4 manager -----------+
```

## Features

- 128 channels at 50 ksym/s, two samples per symbol, on one front end with a
  20-cycle slot per sample and a 512-bit context record per channel.
- Preamble acquisition with a noise-scaled threshold, a held candidate that a
  stronger peak can replace, a lead check that tightens in strong signals, a
  noise estimate kept across bursts so that a channel detects again one
  minimum guard after a received burst or a dropped false alarm, and coarse
  timing, frequency and phase by CORDIC.
- NCO derotation, cubic Farrow interpolation, decision-directed carrier and
  timing loops with a Doppler-rate integrator, and a carrier loop that narrows
  as the burst goes on.
- Pilot-aided fade compensation smoothed over every pilot group (default
  build, `FADE_EN`).
- h0 matched filter from a software-loaded 16-tap table, lead verification
  that drops false alarms, SNR estimate and capped LLR scaling in quarter-LLR
  steps.
- Per-channel rings with self-contained 32-byte job headers, a 64-entry job
  queue with a pending slot per channel, exact aborts on channel reset, and
  the burst's sequence number on every result. The job queue and the two
  working banks are single-port RAMs.
- One sliding-window max-log-MAP engine (eight ACS units, window 32) for the
  four-state inner trellis and the 16-state outer code with software
  generators, optional max* table (`MAXSTAR_EN`), within 12 cycles per
  information bit per iteration for every accepted burst.
- Add-only QPP interleaver, CRC-16 early stop, a profile checker that proves
  each committed permutation is a bijection, and two profile copies so a
  commit never changes a burst in flight.
- Payload, status record and completion ring with phase bits and recovery
  from AXI write errors.

The lean build sets `FADE_EN = 0` and `MAXSTAR_EN = 0`.

## Documents

- `doc/interface.rst`: ports, registers, memory formats and behaviour. The
  reference model and the tests are written from it.
- `doc/architecture.rst`: the microarchitecture, the SRAM budget and the
  recorded deviations.
- `doc/design_review.rst`: the review findings, their fixes and the tests that
  cover them.
- `doc/synthesis.rst`: the RAM report, the macro mapping, the area review and
  the ASAP7 synthesis flow.
- `doc/layout.rst`: the unit layout flow, its port budget and its results.
- `doc/verification.rst`: the load test, coverage, the mutants, the formal
  proofs and the checks that each proof and assertion can fail.
- `sw/fol_regs.h`: the register header for software.

## Running the checks

You need Verilator 5.052 with `verilator_coverage`, slang, Yosys with
`read_slang`, SymbiYosys with yices and bitwuzla, GNU make and Python 3.11.
The CI entry point `.ci/run` creates a Python environment in `build/venv`
from `dv/requirements.txt` and then runs the test command:

```
make ci PYTHON=build/venv/bin/python
```

`make ci` runs these targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the lean build, waivers in `syn/lint_waivers.vlt` and inline, each with its reason |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make ram-report` | lists every RAM wrapper by unit with its macro mapping, and fails above 160,000 logical bits |
| `make formal` | the SymbiYosys proofs of the three correctness properties, by induction and bounded from reset |
| `make test` | every cocotb unit and top-level test, the reduced load test and the model's own tests, through pytest on all cores, with line, branch, toggle and user coverage counted |
| `make synth-lean` | a Yosys synthesis of the lean build, run beside `make test`, that fails on latches, loops and undriven nets and prints the cell count |
| `make mutants` | the 30 mutants of the CI sample against their unit tests, and the equivalence proofs of its survivors (see `dv/mutants/mutants.tsv`) |
| `make coverage` | merges the counts of `make test` with `verilator_coverage`, prints line, branch and toggle figures per unit for both builds and every cover point, and fails below 95 % of lines or branches in a unit, on a port bit that does not toggle both ways, on an unhit cover point or on an unused waiver (`dv/coverage/waivers.tsv`), except the misses listed in `dv/coverage/known_misses.tsv` and below |

@@CI_RUN@@

These targets run outside CI:

| Target | What it does | Time |
|---|---|---|
| `make load` | 128 channels of back-to-back 1,024-bit bursts at the real sample rate, six iterations each, bit-exact against the model | about 15 minutes |
| `make load-mixed` | the mixed-length case of review finding R14, in two cases | not timed |
| `make mutants-all` | the whole mutant campaign (the CI sample and 159 drawn rows), unit tests first and a stated set of top-level tests for the survivors, with the kill rate per unit | several hours on 3 cores |
| `make link-fixed` | fixed-point loss against a floating-point max-log-MAP receiver, ideal synchronization, K = 1,024 and 64 | 20 and 12 minutes on 3 workers |
| `make link-sync` | synchronization loss and missed bursts with the whole front end in the loop | see below |
| `make link-fade` | burst error rate in Clarke fading with and without fade compensation | 14 minutes on 2 workers |
| `make synth` | ORFS synthesis of both builds for ASAP7 with area and timing by unit | about 40 minutes on a busy machine |
| `make synth-unit UNIT=<unit>` | ORFS synthesis of one unit as its own top | minutes |
| `make pnr UNIT=<unit>` | the stock ORFS flow on one unit to a routed layout, checked at the slow and fast corners (`doc/layout.rst`) | one to several hours |
| `make pnr-gate UNIT=<unit>` | the routed netlist of a unit in Icarus from X through reset | minutes |

The link targets run the bit-exact model, print each figure with a PASS or
MISS line against its target and exit non-zero on a miss. `LINK_ARGS` passes
options such as burst counts (`dv/link/common.py`). `make link-sync` runs the
whole front-end model on every sample, about 1 s of one core for a K = 1,024
burst, so its 2,000-burst count and its sweep take hours on a few workers.

The tests are in `dv/tests/<unit>/` for each unit, `dv/tests/top/` for the
whole block (`test_top.py` end to end through the decoder, `test_frontend.py`
for detection, verification, tracking, spilled LLRs and headers,
`test_resets.py`,
`test_reset_edges.py`, `test_axi_errors.py` and `test_decode_stop.py` for
resets, quiesce, AXI errors and early stop, `test_link_top.py` for fading,
range edges and Doppler rate), `dv/tests/load/` for the reduced load test and
`dv/tests/model/` for the reference model itself. The reference model is in
`dv/model/`: the transmitter and channels, the bit-exact fixed-point front end
and decoder, their batch versions and floating-point twins. The proofs are in
`dv/formal/`, the assertions they share with simulation in `dv/sva/`, and the
cover points in `dv/sva/*_cov.sv`.

## Measured results

@@RESULTS@@

## Known issues

@@KNOWN@@
