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
- Preamble acquisition with a noise-scaled threshold and a held candidate that
  a stronger peak can replace, coarse timing, frequency and phase by CORDIC.
- NCO derotation, cubic Farrow interpolation, decision-directed carrier and
  timing loops with a Doppler-rate integrator.
- Pilot-aided fade compensation (default build, `FADE_EN`).
- h0 matched filter from a software-loaded 16-tap table, lead verification
  that drops false alarms, SNR estimate and capped 6-bit LLR scaling.
- Per-channel rings with self-contained 32-byte job headers, a 64-entry job
  queue with a pending slot per channel, and exact aborts on channel reset.
- One sliding-window max-log-MAP engine (eight ACS units, window 32) for the
  four-state inner trellis and the 16-state outer code with software
  generators, optional max* table (`MAXSTAR_EN`).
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
- `doc/verification.rst`: the mutants, their proofs and their waiver.
- `sw/fol_regs.h`: the register header for software.

## Running the checks

You need Verilator 5.052, slang, Yosys with `read_slang`, GNU make and Python
3.11. The CI entry point `.ci/run` creates a Python environment in
`build/venv` from `dv/requirements.txt` and then runs the test command:

```
make ci PYTHON=build/venv/bin/python
```

`make ci` runs, in order:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the lean build, waivers in `syn/lint_waivers.vlt` and inline, each with its reason |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make ram-report` | lists every RAM wrapper by unit and fails above 160,000 bits |
| `make test` | every cocotb unit and top-level test and the model's own tests, through pytest on all cores |
| `make mutants` | the mutants of the units whose tests pass (see `dv/mutants/mutants.tsv`) |

On the last full run of `.ci/run` (about 17 minutes on 8 cores), `make test`
gave 98 passed and 3 expected failures, which are the known issues below, and
`make mutants` killed 21 of the 30 mutants, with 8 proved equivalent and 1
waived (`doc/verification.rst`).

`make synth` (outside CI, about 17 minutes a build) synthesizes both builds
with OpenROAD-flow-scripts for ASAP7 and reports area and timing by unit.

The tests are in `dv/tests/<unit>/` for each unit, `dv/tests/top/` for the
whole block (`test_top.py` end to end through the decoder, `test_frontend.py`
for detection, verification, tracking, spilled LLRs and headers) and
`dv/tests/model/` for the reference model itself. The reference model is in
`dv/model/`: the transmitter and channels, the bit-exact fixed-point front end
and decoder, and floating-point twins of both.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Engine cycles per information bit per iteration, K = 1,024 | at most 12 | 9.65 | `make test` (`dv/tests/siso`) |
| Same, K = 64 at the maximum pilot overhead | at most 12 | 13.25 (D = 8, P = 1), 13.19 (D = 128, P = 16), missed | `make test` (`dv/tests/siso`) |
| SRAM, logical bits | at most 160,000 | 149,696 (170,384 after rounding to macro shapes) | `make ram-report` |
| Setup slack at 320 MHz, slow corner, after synthesis | not negative | +846 ps worst (fol_mf), both builds | `make synth` |
| Standard-cell area | reported | 36,747 um² default, 33,715 um² lean | `make synth` |
| ISI term of h0 at BT 0.3 | 0.057 Eb | 0.0569 Eb | `make test` (`dv/tests/model`) |
| Fixed-point loss against a floating-point receiver at BER 1e-4 | at most 0.3 dB | not measured yet | |
| Synchronization loss, missed-burst rate | 0.5 dB, 1% | not measured yet | |
| 128 channels of back-to-back 1,024-bit bursts at six iterations | no burst dropped | not measured yet | |

Timing is after synthesis only, with ideal clocks and no wires, so layout will
lose margin. `make pnr` is not built yet.

## Known issues

- The engine misses the 12-cycle budget at K = 64 (13.25 and 13.19 cycles per
  bit per iteration). Reading each a priori value once, in order, sets a floor
  near 12.4 for this architecture. The budget tests `test_siso_budget_k64` and
  `test_siso_lean_budget_k64` stay in the suite as expected failures.
- After a burst or a false alarm, acquisition needs 128 samples of history
  before it can detect again, so a burst that follows with the minimum guard
  of 8 symbols is missed. The model test `test_back_to_back_minimum_guard` is
  an expected failure.
- Acquisition on the model misses about 9% of bursts at Es/N0 = 0 dB, far
  from the 1% target, and noise before a burst can commit a candidate that
  blocks the real burst. The top-level tests set `ACQ_THR` to 72 and
  `NOISE_SHIFT` to 8 for their noise lead-ins.
- The timing parabola of acquisition can meet a denominator below 2 or a
  fraction above 16 when the peak arrives on the last sample before the
  history is full. The specification does not define that case, and the
  model stops with an error there.
- On the model at Es/N0 = 3 dB the fixed-point front end gives 19% raw sign
  errors with fade compensation and 5% without, against 2.5% for the
  floating-point twin. The fade estimate at P = 4 is the main cause.
- The two profile copies (2,112 bits), the acquisition reference (512 bits)
  and the channel profile selects (384 bits) are registers in fol_regs, not
  RAM behind the wrappers, because four front-end units read a profile in
  every slot.
- With mixed burst lengths at worst-case alignment, a channel that sends
  short bursts can lose bursts while its pending slot waits. They are counted
  in `CNT_PEND_DROP`.
- Results of jobs that complete without decoding (ABORTED, SPILL_ERROR,
  FETCH_ERROR) carry the channel and status only, with the sequence number 0.
- `make test` takes about 11 minutes on 8 cores, longer than the ten minutes
  aimed at, because the top-level tests simulate whole bursts.
- The quiesce and block-only reset sequence has no top-level test yet. The
  top-level reset test covers `i_rst_n` in mid-traffic.
- The mutant survivor M25 is waived: it differs only if a held profile copy
  changes in mid-burst, which fol_regs never allows, and no proof was made.
- Not built yet: the coverage and formal targets, `make pnr`, the fixed-point
  and synchronization loss measurements, the 128-channel load test, and
  top-level tests in fading channels.
