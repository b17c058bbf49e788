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
  the burst's sequence number on every result.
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
- `doc/synthesis.rst`: the RAM report and the ASAP7 synthesis flow.
- `doc/verification.rst`: the load test, the mutants, the formal proofs and
  the checks that each proof and assertion can fail.
- `sw/fol_regs.h`: the register header for software.

## Running the checks

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices and bitwuzla, GNU make and Python 3.11. The CI entry point `.ci/run`
creates a Python environment in `build/venv` from `dv/requirements.txt` and
then runs the test command:

```
make ci PYTHON=build/venv/bin/python
```

`make ci` runs these targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the lean build, waivers in `syn/lint_waivers.vlt` and inline, each with its reason |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make ram-report` | lists every RAM wrapper by unit and fails above 160,000 bits |
| `make formal` | the SymbiYosys proofs of the three correctness properties, each by induction and bounded from reset |
| `make test` | every cocotb unit and top-level test, the reduced load test and the model's own tests, through pytest on all cores |
| `make synth-lean` | a Yosys synthesis of the lean build, run beside `make test`, that fails on latches, loops and undriven nets and prints the cell count |
| `make mutants` | the 30 mutants against their unit tests, and the equivalence proofs of the survivors (see `dv/mutants/mutants.tsv`) |

On the last full run of `.ci/run` on a clean clone (about 28 minutes on 8
cores, which were also running the link measurements), `make formal` passed
11 of 11 tasks, `make test` passed all 184 tests in 755 s, `make synth-lean`
passed with 180,131 cells, and `make mutants` killed 21 of the 30 mutants,
with 8 proved equivalent and 1 waived (`doc/verification.rst`).

These targets run outside CI:

| Target | What it does | Time |
|---|---|---|
| `make load` | 128 channels of back-to-back 1,024-bit bursts at the real sample rate, six iterations each, bit-exact against the model | about 15 minutes |
| `make load-mixed` | the mixed-length case of review finding R14, in two cases | not timed |
| `make link-fixed` | fixed-point loss against a floating-point max-log-MAP receiver, ideal synchronization, K = 1,024 and 64 | see below |
| `make link-sync` | synchronization loss and missed bursts with the whole front end in the loop | see below |
| `make link-fade` | burst error rate in Clarke fading with and without fade compensation | see below |
| `make synth` | ORFS synthesis of both builds for ASAP7 with area and timing by unit | about 40 minutes on a busy machine |

The link targets run the bit-exact model, print each figure with a PASS or
MISS line against its target and exit non-zero on a miss. `LINK_ARGS` passes
options such as burst counts (`dv/link/common.py`). For the results below,
`make link-fixed` took 20 minutes at K = 1,024 and 12 minutes at K = 64 on 3
workers each, and `make link-fade` 14 minutes on 2 workers. `make link-sync`
runs the whole front-end model on every sample, about 1 s of one core for a
K = 1,024 burst, so its 2,000-burst count and its sweep take more than an
hour on 3 workers for each build.

The tests are in `dv/tests/<unit>/` for each unit, `dv/tests/top/` for the
whole block (`test_top.py` end to end through the decoder, `test_frontend.py`
for detection, verification, tracking, spilled LLRs and headers,
`test_resets.py`, `test_axi_errors.py` and `test_decode_stop.py` for resets,
quiesce, AXI errors and early stop, `test_link_top.py` for fading, range
edges and Doppler rate), `dv/tests/load/` for the reduced load test and
`dv/tests/model/` for the reference model itself. The reference model is in
`dv/model/`: the transmitter and channels, the bit-exact fixed-point front end
and decoder, their batch versions and floating-point twins. The proofs are in
`dv/formal/` and the assertions they share with simulation in `dv/sva/`.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Engine cycles per information bit per iteration, worst accepted burst (K = 80, D = 8, P = 1) | at most 12 | 11.81 | `make test` (`dv/tests/siso`) |
| Same, K = 64 at D = 8, P = 1 and at D = 128, P = 16 | at most 12 | 11.67 and 11.61 | `make test` (`dv/tests/siso`) |
| Same, K = 256 and K = 1,024 at D = 8, P = 1 | at most 12 | 10.03 and 9.58 | `make test` (`dv/tests/siso`) |
| 128 channels of back-to-back 1,024-bit bursts at six iterations | no burst dropped | all 256 bursts decoded bit-exact at six iterations, no drop in the stream, rings, pending slots or queue and no missed detection. Engine busy 48.8 %, 9.58 cycles per bit and iteration, deepest backlog 126 jobs (64 in the queue, the rest in pending slots), worst burst end to completion 23.6 ms | `make load` |
| Mixed burst lengths of review finding R14 | drops counted | 1 pending drop in each of the two cases | `make load-mixed` |
| SRAM, logical bits | at most 160,000 | 157,888 (180,112 after rounding to macro shapes) | `make ram-report` |
| Setup slack at 320 MHz, slow corner, after synthesis | not negative | +769 ps worst (fol_mf), both builds, fol_acq +1,287 ps | `make synth` |
| Standard-cell area | reported | 34,264 µm² default, 31,123 µm² lean, plus 12,083 µm² of RAM macros | `make synth` |
| Lean build in a generic Yosys synthesis | no latch, loop or undriven net | 180,131 generic cells, passes | `make synth-lean` |
| Fixed-point loss against a floating-point max-log-MAP receiver at BER 1e-4, K = 1,024 | at most 0.3 dB | default build −0.23 dB (3.98 dB against 4.21 dB), lean build −0.17 dB (4.04 dB) | `make link-fixed` |
| Same, K = 64 | at most 0.3 dB | default build +0.01 dB (7.30 dB against 7.29 dB), lean build +0.02 dB (7.31 dB) | `make link-fixed` |
| Synchronization loss at BER 1e-4, K = 1,024 | at most 0.5 dB | more than 1.7 dB in the default build (BER 1.9e-3 at 5.70 dB) and more than 1.6 dB in the lean build (BER 1.7e-3 at 5.65 dB), the sweep stopped there, missed | `make link-sync` |
| Missed bursts at ideal synchronization plus 0.5 dB, K = 1,024, 2,000 bursts | at most 1% | default build 28.4% (567 at 4.48 dB), lean build 35.3% (706 at 4.54 dB), missed | `make link-sync` |
| Burst error rate in Clarke fading at fd·T 0.001, 0.003 and 0.01, K = 64, mean Eb/N0 15 dB, 400 bursts a point | default build below lean build | 0.22, 0.34, 0.87 against 0.24, 0.40, 0.95 | `make link-fade` |
| Correctness properties | proved | 11 of 11 tasks pass: five proofs by k-induction (unbounded) and six bounded runs from reset | `make formal` |
| ISI term of h0 at BT 0.3 | 0.057 Eb | 0.0569 Eb | `make test` (`dv/tests/model`) |

The link figures come from the bit-exact model. Eb/N0 counts the energy of
the whole burst from the first preamble symbol per information bit. At
K = 1,024 both builds come out ahead of the floating-point reference. The
default build's max* table brings it toward log-MAP, and the floating-point
max-log-MAP decoder fails some whole bursts that the fixed-point decoders,
with their extrinsic values limited to 6 bits, decode. Near BER 1e-4 the bit
errors of a K = 1,024 point come from a few dozen failed bursts, so the
crossing is only as sure as those counts.

Timing is after synthesis only, with ideal clocks and no wires, so layout will
lose margin. `make pnr` is not built yet.

## Known issues

- Acquisition misses far more bursts than the 1% target: 28.4% in the
  default build and 35.3% in the lean build, over 2,000 K = 1,024 bursts at
  ideal synchronization plus 0.5 dB (`make link-sync`). Most misses are
  correct detections that then fail verification at the end of the lead,
  because eight lead symbols and the phase carried from the preamble are too
  little at an Es/N0 near 0.8 dB. A coherent lead check with its own phase
  and frequency refinement and a lower verification threshold was reviewed
  (rows AC1 to AC9 of the review table) and measured on a patched copy of
  the model, where it cut the misses about sixfold but still missed several
  percent. It was not built. An earlier coherent frequency-step metric
  (rows A1 to A9) was not built either. Reaching 1% needs verification on
  more symbols, more detection margin and a carrier loop that does not slip
  in the first symbols.
- The looser lead-check factor of 6, kept to reject a noise candidate of the
  reduced load case, drops more real bursts near Es/N0 = 0 dB than the
  factor of 4 did (review row AL4). After a missed burst, false alarms in its
  data can also cost the next burst (AL3). The 0 dB acquisition figures in
  the specification were measured before the present rules and say so.
- The synchronization loss misses its target by far. Its sweep was stopped
  for time with the bit error rate still well above 1e-4, at 1.9e-3 at
  5.70 dB in the default build and 1.7e-3 at 5.65 dB in the lean build,
  against 3.98 and 4.04 dB with ideal synchronization. Over the last points
  the bit errors fell only slowly with Eb/N0 while the missed bursts stayed
  between 11% and 26%, which points at whole bursts lost to carrier slips on
  top of the acquisition misses. The tracking loops were not redesigned
  again.
- In Clarke fading at fd·T 0.001 the margin of the default build is small
  (87 against 97 failed bursts of 400), and an earlier run of 352 bursts gave
  both builds the same burst error rate there.
- `make test` took about 13 minutes on 8 cores (755 s for 184 tests, on a
  machine that also ran the link measurements), against the ten minutes
  aimed at. The top-level tests run in a build that makes only the harness
  ports public and pace the samples faster than the real rate where the test
  is not about the rate. `one_channel` runs at the real rate in both builds
  and takes about two minutes of it.
- Completion of every job is proved only in parts. The job queue proof runs
  with a 2-entry queue, progress is a bounded check of the decode stage to
  depth 24 under a fair environment, the spill part of "exactly once" is
  checked in simulation only, `siso_ext` takes the state metrics as free
  inputs, and the bounded interleaver task cannot reach a fault after the
  168-cycle map sweep (`doc/verification.rst`).
- A channel reset with its job in the pending slot is tested at unit level
  (`dv/tests/spill`) but not at the top level, where it needs 64 queued
  jobs. The ring's units in use are not visible in a register, so the
  top-level tests check the ring write positions only.
- A profile commit that falls on the detection cycle cannot be placed from
  the ports, so the test places it clearly before and after.
- The two profile copies (2,112 bits), the acquisition reference (512 bits)
  and the channel profile selects (384 bits) are registers in fol_regs, not
  RAM behind the wrappers, because four front-end units read a profile in
  every slot.
- With mixed burst lengths at worst-case alignment, a channel that sends
  short bursts can lose bursts while its pending slot waits. They are counted
  in `CNT_PEND_DROP` (1 in `make load-mixed`).
- The mutant survivor M25 is waived: it differs only if a held profile copy
  changes in mid-burst, which fol_regs never allows, and no proof was made.
- Not built yet: the coverage target and `make pnr`.
