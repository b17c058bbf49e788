Foligno-RX microarchitecture
============================

Foligno-RX runs on one 320 MHz clock with one synchronous active-low reset.
It has two halves joined through system memory. The front end demodulates
every channel in real time on one time-multiplexed datapath and spills 6-bit
channel LLRs into per-channel rings. The decoder fetches each finished burst
back as a job and iterates one soft-in soft-out engine between the inner GMSK
trellis and the outer convolutional code. This document is for designers who
change the RTL. The port-level behaviour is in the interface specification.

.. code-block:: text

      AXI4-Stream                                             APB4
          |                                                    |
     +----v-----+  +-----+  +------+  +------+  +----+  +-------v--+
     | ingress  |->| acq |->| sync |->| fade |->| mf |->|  spill   |
     | context  |  +-----+  +------+  +------+  +----+  |  rings   |
     |   RAM    |<---------- record write-back ---------|          |
     +----------+                                       +----+-----+
                                                             | job entries
     +---------+   +------+   +------+   +-----+        +----v-----+
     |  regs   |   | out  |<--| ilv  |<->| siso|<-------|   jobq   |
     +---------+   +--+---+   +------+   +-----+        +----+-----+
                      |                                      |
                      +------------ AXI4 manager ------------+

Front end
---------

Slot pipeline
~~~~~~~~~~~~~

Every accepted sample gets a slot of 20 cycles (``SLOT_CYCLES``), which gives
16 MS/s of capacity against the 12.8 MS/s that 128 channels at two samples
per symbol and 50 ksym/s offer. fol_ingress pulses ``slot`` at the start of
each slot. On that edge every stage captures the token of the stage before it
and then has the whole slot to update it. The token (``fe_tok_t``) carries the
channel number, the raw sample, the channel's 512-bit context record and the
fields that stages hand to later stages: up to two interpolants from
fol_sync, the symbol LLR and its index from fol_mf, and burst-level estimates
for the job header. No stage waits on another, on AXI or on software.

Stage order is fol_ingress, fol_acq, fol_sync, fol_fade (``FADE_EN`` only),
fol_mf and fol_spill. fol_spill hands the token back to fol_ingress, which
writes the record into the context RAM at the slot edge where it takes the
token back, ahead of the next pick. fol_ingress holds back a sample whose
channel already has a sample token in flight, so a stage never sees a stale
record. A sample may follow its channel's reset token while that token is in
flight, because it starts from the idle record and no stage keeps
per-channel state between slots. The channelizer's round-robin order never
triggers the hold-off, because a channel's next sample arrives 128 samples
later.

Channel context
~~~~~~~~~~~~~~~

The context RAM holds one 512-bit record per channel (128 x 512, single
port), read once and written once per slot. The record (``ctx_rec_t``) has a
96-bit common part and a 416-bit view. The common part holds the mode,
the captured profile index and copy, the burst sequence number, the symbol
counter, the level estimate and noise floor level, the lead verification
sum, and the error terms that fol_mf passes back to fol_sync. The view is a
union. In search mode it is the acquisition history of fol_acq. In lead,
verify and track mode it is split between fol_sync (160 bits), fol_fade
(64 bits) and fol_mf (192 bits). A channel is
never in both modes, and this overlay is what keeps the front end inside the
SRAM budget. Each unit casts its slice to a struct of its own package.

A channel reset sets a bit in a 128-bit pending vector in fol_ingress. If a
sample of the channel reaches the head of the intake FIFO first, its token
carries the reset with the idle record. Otherwise the channel gets a reset
token of its own in a slot that no sample can use, and its next sample may
follow that token before it comes back. A reset therefore never holds up a
sample, however many channels are reset at once. Either token takes effect in
fol_spill, which broadcasts an abort for the channel to fol_jobq.

Profile copies
~~~~~~~~~~~~~~

Each of the eight profiles has shadow registers and two physical copies. A
channel captures the current copy at detection and holds it to the end of the
burst. fol_regs counts the holders of every copy, incremented by fol_acq at
capture and decremented by fol_ingress when a record that held a copy is
written back without it. A commit writes the shadow into the copy that is not
current, after fol_ilv's checker accepts it, and only if that copy has no
holders. Because fol_acq reports the capture in the cycle it reads the current
copy, a commit can never overwrite a copy that a channel has just captured.

Spill writes
~~~~~~~~~~~~

The spill write path is sized for a burst end in every slot on all 128
channels. A token leaves at most one half (one write of 2 beats) or, at a
burst's last symbol, the last half and the header (4 beats) in the write
queue. The queue holds 16 requests. The header bodies wait in eight header
buffers, a one-read-one-write RAM of 8 × 231 bits (body and reservation
size), so the queue and the buffers both hold eight burst ends. The write
engine takes one request at a time. It spends a cycle taking the request, a
cycle reading the staging word or the header buffer, and a cycle forming the
address, and then offers the address and the data together. The header
buffer is freed in the cycle after its read, because the engine then holds
the body in a register of its own.

The write arbiter grants in the cycle after the offer. If the memory holds
the address back for up to 3 cycles and the data for up to 3 cycles in all,
a write of n beats keeps the engine for at most n + 7 cycles, and a burst end
for at most (2 + 7) + (4 + 7) = 20 cycles, one slot. The interface
specification states these 3 cycles as a bound on the system. The unit test
``burst_end_budget`` of ``dv/tests/spill`` ends bursts on 32 channels in
consecutive slots with every write at both bounds and measures 19 engine
cycles for each burst end, with at most 17 writes and 9 headers tracked.

Responses are tracked in two FIFOs of flip-flops. One holds the channel and
kind of every write awaiting its response (24 entries), the other the job
fields of every header write awaiting its response (10 entries). The engine
starts no write while either would overflow. With the response valid at most
160 cycles after the last data beat, the bound the interface specification
states, a header is tracked for at most 4 + 3 + 160 = 167 cycles from its
address handshake. At one header a slot that is at most 10 headers and 20
writes. Responses of ID 0 return in order, so the head of the first FIFO
names the write answered, and for a header the head of the second names its
job. A channel reset marks the header of the channel in the queue, in the
engine and in the header FIFO. Only one header of a channel can be in the
path at a time, because a channel stays busy until its job entry is placed.

fol_out shares the write port through the arbiter, which alternates between
the two sources by burst. Result writes would then take turns with the spill
writes and stretch a burst end past its slot, for example a flood of ABORTED
completions after channel resets, whose status and completion writes come
quickly. fol_spill therefore raises ``o_wr_priority`` while four or more of
its requests are queued or in the engine, and the arbiter starts no fol_out
burst while it is high. A result write already granted completes. The
priority is off under quiesce, because the spill queue is frozen then and
fol_out must be able to finish its job. It is also off while a response
tracker is full, because no spill write can start then, so responses held
beyond the bound do not keep the result writes off an idle port.

Acquisition
~~~~~~~~~~~

Acquisition runs in two stages. fol_acq correlates the 2-bit history of the
last 64 samples with the preamble reference in four segments of 16 samples
and combines the segments coherently over seven frequency hypotheses 0.0059
cycle per symbol apart, which cover the acquisition range of ±0.02 cycle
per symbol. The statistic is the squared correlation coefficient of the
best hypothesis, normalized by the energies of the history and of the
reference, so its distribution in noise does not depend on the input level.
A crossing of ``ACQ_THR`` becomes a candidate, a larger value replaces it,
and a candidate that stays the largest for 12 samples is committed with the
hypothesis, a parabolic frequency and timing refinement and the phase of
the combined correlation. The channel then enters lead mode, and fol_mf
correlates the matched-filter outputs of lead symbols 5 to LEAD_LEN − 1 at
full precision with the profile's lead pattern. The carrier and timing loops
pull in on the known lead symbols and go on tracking with the pilots and
the data decisions. The bit-level rules are in the acquisition and
verification sections of the interface specification.

Detection budget
~~~~~~~~~~~~~~~~

The budget below is the yardstick for every change to acquisition. It is
taken at the K = 1,024 operating point of the synchronization-loss target,
the ideal-synchronization Eb/N0 at BER 1e-4 plus 0.5 dB (Es/N0 near 0.8 dB,
γ = 0.6 per sample), with the reset settings, the default preamble and the
link profile (LEAD_LEN = 24, D = 32, P = 4). A burst counts as missed when
no job starts on its first data symbol. The target of at most 1% missed
bursts is split between the stages as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Item
     - Budget
     - Basis
   * - Preamble energy, coherent over 64 samples
     - 15.9 dB
     - 32·Es/N0
   * - Loss to the 2-bit history
     - about 0.5 dB
     - four levels, threshold at the mean magnitude
   * - Loss to timing
     - up to 0.3 dB
     - correlation half a sample off the peak
   * - Loss to scalloping
     - up to 0.12 dB
     - half a hypothesis step, four segments
   * - Loss inside a segment
     - up to 0.36 dB
     - 0.16 cycle of turn over 16 samples at the range edge
   * - Threshold ``ACQ_THR``
     - 49/256
     - 12.3 times the noise mean of 1/64
   * - Crossings per sample in noise
     - 7e-6
     - seven hypotheses, 2-bit history
   * - Missed at the threshold
     - 0.4%
     - uniform frequency and timing
   * - Blind time of a false commit
     - 127 samples
     - hold 12, lead and verification 2·(LEAD_LEN + 1), refill 65
   * - Lost to false commits
     - 0.1%
     - blind time times the crossing rate
   * - Lost to early commits
     - 0.1%
     - sidelobe plus noise ahead of the peak, default preamble
   * - Verification misses, n = 19, τ = 64/256
     - 0.3%
     - noise-free sum of 11.2 symbol amplitudes with the neighbour term in
       Q, and the phase drift of the frequency error over the lead
   * - Noise commits that verify
     - 5%
     - each such false job blinds the channel for one burst, 4,800 samples
   * - Lost to false jobs
     - 0.15%
     -
   * - Total missed bursts
     - about 1%
     - target at most 1%
   * - Slips of detected bursts
     - at most 1e-4
     - far below the 1e-3 that would show against decoding errors at BER
       1e-4

The crossing rate and the share missed at the threshold come from a study
of the statistic in floating point on 1.7 million noise samples and 1,200
bursts, which is not a make target. The measured totals are given under
Measured results below.

A slip is a burst that was detected and verified and fails to decode with
synchronization in the loop, while the same samples, synchronized ideally,
decode. The frequency error at the handover is the largest threat to
verification. The preamble alone gives an RMS error of about 0.002 cycle
per symbol at the operating point, which is near its Cramér-Rao bound, and
the carrier loop, whose error terms come four symbols late out of the
matched filter, cannot pull much of it in over the lead. Verification
therefore uses the wide phase window of τ = 64/256.

Early commits
~~~~~~~~~~~~~

A value ahead of the main correlation peak of a burst becomes a commit only
when it crosses the threshold more than 12 samples before the peak and
nothing larger follows within 12 samples. A crossing closer to the peak is
always replaced, because the main peak is larger. The table gives the
largest coefficient ahead of the peak of a strong burst (every timing and
phase, both edges of the frequency range, every hypothesis, 300 bursts at
30 dB per history), against a smallest main peak of 0.75.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - History ahead of the preamble
     - Lags evaluated
     - Largest value at lags over 12
   * - Clean start behind a received burst at the minimum guard
     - up to 7
     - none evaluated
   * - Guard tone and data of a burst that was not received
     - all
     - 0.31 (lags 36 to 41 and 55)

The default preamble (the symbols 0x86ABBC11 of the model, bit i for symbol
i, whose waveform you load into ``ACQ_REF``) was chosen among 900
random words for the lowest ratio of the largest value at lags over 12 to
the main peak, with silence ahead of the preamble, at timings of 0 and half a
sample and at offsets of 0 and ±0.02 cycle per symbol. Its ratio is 0.067,
against 0.129 for the earlier default of 0x2E3A91CB, and it halves the
early commits at the operating point.

Behind a received burst the clean start comes four symbols after its last
data symbol, so the history holds at most six samples of guard ahead of the
next preamble. Detection needs a full history (fill' of 65 or more), so no
value more than 7 samples ahead of the next peak is ever compared, and the
12-sample hold covers every burst level. This holds for any guard down to
the minimum of 8 symbols.

When the history holds noise or the tail of a burst that was not received,
values up to 0.31 lie ahead of the peak, which is above the threshold of
0.19. The strong-signal floor removes them. A crossing must also reach a
coefficient of (13/32)·(1 − F²/L²), where L is the level estimate and F the
floor level, the level of the background before the burst. For a burst at
a per-sample SNR γ the ratio F²/L² is about 1/(1 + 1.27·γ), so the floor
is 0.41·1.27γ/(1 + 1.27γ). The main peak is about 0.85·γ/(1 + γ) and never
under 0.75 of that, and the values ahead of it are at most 0.41 of the main
peak. The floor therefore stays 1.16 to 1.38 times above the largest value
ahead of the peak at every γ. It stays under the typical main peak by
2.4 dB or more and under the smallest by 1.2 dB or more. At the operating
point the floor is 0.176, under ``ACQ_THR``, against a typical peak of
0.319 (2.6 dB) and a smallest of 0.239 (1.3 dB).

The argument needs F to stay near the background while a burst is in
sight, including a burst that is not received (another profile's lead, a
burst missed or passed over during the blind time of a false commit), since
search then runs over its data. F therefore follows L at the shift
``noise_shift`` only while L² ≤ 2·F². A burst that keeps L that low has
γ ≤ 0.79, where the main peak is at most 0.38 and the values ahead of it at
most 0.15, under ``ACQ_THR`` without any floor. While L² > 2·F², F rises
with a fixed shift of 15. Over the longest burst (K = 1,024, about 4,750
samples) it covers at most 13.5% of the way from the background to the
burst level, and with F there the floor still stays 1.10 times or more
above the largest value ahead of the next peak at every γ. A real rise of
the background by more than 3 dB is followed with a time constant of 32,768
samples (0.33 s) until it is within 3 dB, and at ``noise_shift`` from there.
Both paths average on the 23-bit accumulator of ``noise`` and its 7 extra
fraction bits ``noise_frac``, because the 4 fraction bits of ``noise`` alone
would round every step of the slow path to 0 and leave F up to
2^(noise_shift − 4) LSB under L in noise. On the wide accumulator the floor
level settles at most 2^(noise_shift − 11) LSB low (1/8 LSB at the reset
shift). The tests of steps 5 to 7 take F rounded to whole LSB, ``(noise +
8) >> 4``, because rounding down would still leave F up to 1 LSB low, a few
per cent of the noise level at 32 LSB. What remains is the rounding of L to
whole LSB, so the ratio F/L, and with it the strong-signal floor, is nearly
the same at every input level. The earlier rule averaged on ``noise`` alone. Its offset of up to
16 LSB was a large share of the noise at small input levels, so the floor
at the commit rose from 0.19 at 512 LSB to 0.28 at 24 LSB at Es/N0 0.8 dB
and 8 of 64 such bursts were not committed against 1. Several strong bursts
in a row that are not received raise F further, as a rise of the background
would.

Without that offset, the strong-signal floor in noise is close to 0 at every
level, so a noise crossing of ``ACQ_THR`` just ahead of a strong burst is
held for 12 samples and committed before the burst's own peak, which comes
about 63 samples after the burst starts. The old offset hid this case at
512 LSB and Es/N0 of 20 to 30 dB, where the noise is only 10 to 20 LSB and
F sat far under L. A candidate therefore records whether it was captured
in quiet, with L² ≤ 2·F² (``cand_quiet``), and at the end of its hold a
quiet candidate is dropped instead of committed when the level as read is
above 2·F. Search then goes on and captures the burst's own peak. A
candidate at the real peak of a burst is never dropped. L has followed the
preamble for 63 samples by then, so it rises by at most 5 % over the hold,
and a candidate captured with L ≤ 1.41·F still has L ≤ 1.49·F at its end.
A noise candidate ahead of a burst 20 dB or more above the noise is dropped
once the burst has been in the history for about 5 samples, which covers
candidates captured up to 7 samples ahead of the burst.

A noise crossing earlier than that commits before the burst arrives, as a
false commit of the detection budget, and the rule cannot tell it from a
burst. With the offset gone such commits come back at small input levels at
the crossing rate of the budget. In a side check on the model, which is
not a make target, pure noise of 16 LSB per component was committed 2 times
in 240,000 samples with the wide accumulator and never with the earlier
rule. The early-commit check of ``make
link-acq-early`` counts a commit in the 64 samples ahead of a burst as
early, so over its 1,000 clean starts about 0.5 such commits are expected
per run. It found none on seed 1 or on seed 2.

Behind a received burst the level estimate restarts from F at the clean
start and is held for the first seven samples, which cover the rest of the
guard tone. It then settles on the next preamble with its own time constant
of 32 samples. Without the restart, the level of the burst that ended
would still be several times that of a weak burst at its peak, which both
raises the floor above the peak and turns the 2-bit history into signs
only.

Lead verification
~~~~~~~~~~~~~~~~~

Verification in fol_mf sums, over the n = LEAD_LEN − 5 verified lead
symbols, the coherent correlation with the lead pattern less τ times the
summed magnitudes of the complex outputs. It refuses a burst whose lead
differs from the template in H_min or more of the verified symbols, and the
rule for H_min (8 at LEAD_LEN = 24) is in the verification section of the
interface specification. Profiles that share a channel must keep their lead
patterns that far apart. Because the sum is coherent with the phase that
fol_acq found on the preamble, the complement of a lead pattern is refused
as well, except in the default build at LEAD_LEN = 24, where fol_fade's
lead estimate takes the sign from the last lead symbols.

Burst gain
~~~~~~~~~~

The stages behind fol_acq work in absolute units. fol_mf enters each
interpolant into its history in steps of 256 (64 input LSB at unit gain),
fol_fade premultiplies by a gain estimate that grows with the input, and
fol_fade's and fol_mf's saturations sit at fixed values. fol_sync therefore
scales every burst in its derotator by a gain G taken from the level
estimate L that fol_acq writes at detection. L stays in the record's common
part until the burst ends, so fol_sync computes G again in every slot and no
record bit is added.

With L' = max(L, 16), p the position of the leading one of L' (4 to 10) and
f the three bits under it, the gain is G = T(f)·2^e/128 with e = 8 − p and
T(f) = round(3712/(17 + 2f)), which gives

.. list-table::
   :header-rows: 1

   * - f
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - T(f)
     - 218
     - 195
     - 177
     - 161
     - 148
     - 137
     - 128
     - 120

T(f) is 464 divided by the centre of the eighth of an octave that f selects,
so G·L stays between 436 and 491 for every L from 16 to 2,047, within
−0.54 and +0.49 dB of 464. A level of 464 is what L reads for a burst of
512 LSB at Es/N0 0.8 dB (465 on average in the model), the operating point
of the detection budget. Bursts at the nominal level there get T = 128 and
e = 0, the arithmetic of a design without the gain. L measures signal and
noise together, as it must for the saturations and the window. At higher SNR
the same G·L leaves more of it to the signal, and a noise-free burst
reaches 1.5 to 1.7 times the nominal interpolant level, up to about 3,500
(L is 268 to 314 for 512 LSB at 30 dB, depending on the carrier phase). The
history of the default build then clips, as it did at 1,024 LSB without the
gain, where every burst at 10 dB decoded. Below L = 16 the gain stays at its
largest value, 27.25. Over the input range of the interface specification
e runs from 4 (32 LSB at high SNR, L 16 to 18) to −2 (1,024 LSB at 0.8 dB,
where L reaches 1,024 and more on some bursts).

The gain multiplies the sine and cosine of the NCO before the derotation
products, ``c' = (COS·T + 64) >> 7``, and the sum of products is rounded and
shifted by 16 − e instead of 16. c' reaches 27,902 and needs 16 bits signed,
so the products are 12 × 16 bits. Their sum needs 28 bits signed for a
full-scale sample on both components (at most 8.08e7) and is held in 29.
The gain is applied ahead of the 10-bit rounding of the derotated sample,
so a weak burst gains resolution from the 16-bit products and not just a
shifted copy of its coarse samples. fol_sync finds
the leading one and looks up T in cycle 0 from the slot input. One 15 × 8
multiplier scales the cosine in cycle 2 and the sine in cycle 3. Two
12 × 16 multipliers form the cosine products in cycle 3 and the sine
products in cycle 4, in place of the four multipliers of one cycle before
the gain, and cycle 5 rounds, shifts by one of seven amounts and saturates.
The Farrow stages move two cycles later, so the output token is final from
cycle 14 of 20. No divider is involved, because T is a constant table over
the mantissa of L. Sharing the multipliers keeps the front end inside its
cell budget (section Area).

The resolution comes from the loops and the window. fol_mf divides its
carrier and timing error terms by amp, its running mean of the symbol
amplitude, so to first order their slope does not depend on the level. The
level still enters in two ways. The 5-bit history rounds in a fixed step of
256, not a fixed share of the signal. In a noise-free check on the model
(16 bursts, lean build, ideal interpolants turned by 0.02 cycle) the mean
carrier term took values from 17 to 27 against 20.5 between 0.25 and 2
times the nominal level, with no trend but with that spread. Where the
history clips, amp comes from clipped outputs while the small quadrature
term Q' does not clip, so the error slope rises by the share that clipping
takes off amp.

The level that fol_fade and fol_mf see spreads for four reasons, and the
table is only one of them:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Part
     - Spread of the signal level
   * - Table steps (eight per octave)
     - 1.12 (436 to 491)
   * - Noise of L at the commit, 512 LSB at Es/N0 0.8 dB
     - about ±7 % RMS
   * - Share of noise in L, Es/N0 0.8 dB to 30 dB
     - 1.0 to 1.6
   * - Carrier phase against the I/Q magnitude of L
     - about ±7 %

Taken together the signal level spans about 0.85 to 1.7 times the nominal
interpolant level, a factor of 2 (4 behind fol_fade). A power-of-two table
would multiply that by another factor of up to 2 (4 behind fol_fade), while
eight steps per octave add 1.12. The loop design tolerates the rest. At the
low end and up to about 1.7 times nominal in the lean build the history
does not clip, and the slope stays that of the nominal level. At the top of
the default build, behind fol_fade, the premultiplied sample reaches about
6,400 against the 3,712 at which the history clips, and the error slope
rises by about 1.7 by estimate. The phase gain per update of the first carrier stage
(2^-4 at ``carrier_kp`` = 4) then reaches about 0.11, a factor of 2.4 under
the stability limit of about 0.255 that the loop delay sets (section Loops
and slips). That happens only at high SNR, where the loop noise is small.
Natural frequency and damping follow the square root of the loop gain, so
they move by at most 30 % there, against the factor of two of one narrowing
step. A finer table would gain little, because L itself spreads by about
7 % from burst to burst at low SNR.

fol_acq, the 2-bit history and the strong-signal floor already work on
ratios, so the gain is applied only behind them. The float twin has no
derotator and no level, so it is unchanged. The ideal-synchronization path
of the link scripts feeds fol_mf with four times the input times G, for the
L that acquisition settles on, which it takes as the mean of
(|I| + |Q|)/2 over the 64 preamble samples. fol_acq's L is a running
average that starts from the floor level at the start of the preamble, so
it reads a few per cent lower (about 297 against 318 at 512 LSB and 30 dB,
about 2 % at Es/N0 0.8 dB) and the two can fall into neighbouring table
entries. The reference then runs up to one table step (12 %) off the real
receiver's level. Near BER 1e-4, where the reference is used, the level
sits near the nominal level. With this reference, the fixed-point
receivers of ``make link-fixed`` reach BER 1e-4 at 3.97 and 4.01 dB for
K = 1,024 and at 7.27 and 7.32 dB for K = 64 in the default and the lean
build, against 3.98, 4.04, 7.30 and 7.31 dB without the gain.

Loops and slips
~~~~~~~~~~~~~~~

fol_sync keeps its loops, and fol_mf gives them data-aided error terms over
the lead from lead-mode strobe 8 on. Pilots and data decisions then drive
the loops, which keeps the decision-directed terms of the earlier design in
the data segments. The error terms arrive about five symbols after the
symbol they measure. Widening the loop in lead mode (two narrowing steps
back) was tried on the model and made the frequency error worse, so the loop
gains are those of the earlier design. At the reset shifts the carrier loop
starts with a natural frequency of 0.044 rad per symbol, a damping of 0.71
and a noise bandwidth of about 0.023 of the symbol rate. The timing loop
(``timing_kp`` = 6, ``timing_ki`` = 10) has the same natural frequency but a
damping of only about 0.2.

A side check on the model, which is not a make target, followed the NCO
phase, frequency and strobe time of 480 bursts of the ``make
link-acq-paired`` stream (default build, seed 1) against the channel truth.
14 of the 469 detected bursts slipped. In 10 of them the decoder lost about
half the bits, and in 4 it lost 1 to 4 bits. The timing error was 0.11
symbol RMS at detection and grew to 0.19 symbol in the data, because the
timing integrator has nothing to follow and only adds a random walk. In 9
of the 10 whole-burst slips the strobe moved by more than half a symbol, 100
to 400 symbols into the data, ahead of a carrier phase excursion in 7 of
them, and in 6 the strobe ended a whole symbol or more off. The frequency
error went from 0.0022 cycle per symbol RMS at detection to 0.0012 at strobe
80 and 0.0004 at strobe 300.

The same side check compared loop variants on the same bursts (the first
120 bursts of that stream, 118 or 119 of them detected, and 192 of bursts 121 to
320 for the last two rows). A slip is counted as in the budget, so a burst
that loses a few bits counts as one.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Loops
     - Slips
     - Whole-burst slips
     - Timing RMS (symbol)
   * - Present loops
     - 4
     - 4
     - 0.168
   * - Timing shifts 8 and 15 (integrator nearly off)
     - 2
     - 0
     - 0.087
   * - Carrier shifts 5, 12, 17 and timing shifts 8 and 15
     - 4
     - 4
     - 0.236
   * - Timing loop first order, shift 7 narrowing with the carrier loop
     - 2
     - 1
     - 0.067
   * - Same, timing terms from lead and pilots only (times 8)
     - 1
     - 0
     - 0.108
   * - Same, both loops on lead and pilots only (times 8)
     - 20
     - 15
     - 0.109
   * - First-order timing loop, pilot carrier terms times 4
     - 1
     - 0
     - 0.067
   * - Same, bursts 121 to 320
     - 6 of 187
     - 1
     -
   * - First-order timing loop without the pilot weight, bursts 121 to 320
     - 4 of 188
     - 2
     -

The first-order timing loop removes the timing slips (no strobe moved by
half a symbol in 306 bursts), and whole-burst slips fell from 10 in 469 to
1 in 306 with the pilot weight. In that whole-burst slip, and in three of
the five other failures (12 to 18 bits lost), a carrier phase excursion of
more than a quarter cycle starts 150 to 215 strobes into verify mode,
shortly after the first narrowing step at strobe 136. The last two lose 3
and 4 bits without such an excursion. The ideally synchronized twins of all
six decode, so they count as slips.
Over all 306 bursts the slip share stays near 2%, so neither variant is
taken into the model yet. Pilots alone cannot carry the carrier loop at the
operating point, because four known symbols in 36 do not pull in the 0.001
to 0.002 cycle per symbol left after the lead, so the decision-directed
carrier terms must stay in the data. Leaving the data out of the timing
loop made the timing error worse. A narrower carrier loop from the start
verified fewer bursts and slipped as often. The next steps are a carrier
frequency path that does not take the noise of the early wide stage into
the narrowed stages, and a later first narrowing step.

``make link-sync-paired`` passes the same bursts through the present model
and the loops of an earlier revision (``--old-loops``, by default revision
75ab758, the loops described here) and counts slips, decoding failures and
missed bursts of each. With the first-order timing loop and the pilot
weight in the model it was run on 240 bursts of the default build and gave
6 slips against 7 for the present loops (missed bursts 3 against 4). It was
stopped there, and the lean build was not run.

A second schedule was then tried on the model and is not in the model or
the RTL. The carrier loop narrowed its frequency path first (ki + 2 and
kr + 3 at strobes 40 and 136) and its phase path later (kp + 1 at 256 and
520), the timing loop was first order with a gain that narrowed with the
phase path, and pilot carrier terms were weighted by four. On 800 paired
bursts a build (``make link-sync-paired`` with that model) the slips fell
from 21 of 776 detected bursts to 7 of 782 in the default build (8.9e-3)
and from 19 of 780 to 4 of 786 in the lean build (5.1e-3), and missed
bursts fell from 24 to 18 and from 20 to 14. That is still far above the
slip bound. A review of the schedule before its RTL found three faults
that keep it out of the design:

* The weight of four on a pilot term gives a single pilot update a phase
  gain of 0.25 while kp is 4, next to the stability limit of about 0.255
  that the matched-filter delay of about 5.7 updates sets. A phase step
  that meets a pilot group overshoots by 44 % at P = 4, and at P = 16 a
  saturated group moves the phase by half a cycle.
* Any non-zero timing integral gain was unstable once the delay is
  counted, so the integrator could not follow a clock offset.
* The stability rule kr + 8 > kp + ki ignores the delay (kp = 2, ki = 10,
  kr = 14 meets it and is unstable), and bursts of K below about 100 never
  reach the narrowed stages, while the paired runs were made at
  K = 1,024 only.

The review also found that the rate update rounds down, so the rate
integrator drifts towards its negative limit, and that the status record's
timing field would stay 0 with the integrator off. A next schedule must
apply the pilot weight only where kp leaves room for it, narrow the timing
integrator with its gain, count the loop delay in the stability rule and
the damping table, round the rate update and be measured at K = 64 too.

Tracking loop budget
~~~~~~~~~~~~~~~~~~~~

This budget is the yardstick for the carrier and timing loops that replace
the loops and the narrowing schedule described above. It is taken at the
nominal level of 512 LSB, to which the per-burst gain of fol_sync brings every
burst, and at the two operating points of the synchronization-loss target.
``make link-budget`` prints every figure in this section. It measures the
error detectors on the bit-exact matched filter of the model, with ideally
synchronized bursts and static offsets, averaging 3 bursts per offset at
K = 1,024 and 24 at K = 64 (seed 1), so the last digit of a figure can move
with the seed.

The structure is as follows:

* The carrier loop is second order and has two stages. A wide stage runs
  from detection to the end of pilot group 4 and pulls in the frequency
  error that acquisition hands over. The narrow stage then holds its gains
  to the end of the burst. There is no Doppler-rate integrator.
* Each error term moves the NCO phase by Kp·w·ec and the NCO frequency by
  Ki·w·ec. The weight w is 2 (wide stage) or 4 (narrow stage) for a term
  whose symbol is a pilot, and 1 for a lead symbol and a data decision.
* At the switch the NCO frequency is loaded with the mean of its values
  over the 32 data updates of the last segment, rounded to nearest, so the
  narrow stage does not inherit the frequency noise of the wide one. The
  phase path only changes its gain, which causes no transient.
* The timing loop is first order. Each term moves the strobe by Kt·et, with
  weight 1 for every term. The interior pilots of the default pilot pattern
  have neighbours of opposite sign, so their quadrature early-late term is 0
  and a pilot weight would add only noise.
* Every pilot group gives the group vector V = (Σ d·y, Σ d·(Q − R1·(d⁺ − d⁻)))
  over its P pilots, with the neighbour decisions d⁺ and d⁻ taken from the
  pattern or, at a data neighbour, from the sign of y. V enters a leaky sum
  S = S/2 + V. In the narrow stage, from group 5 on, when the angle of S is
  3/16 cycle or more away from 0, the NCO phase is stepped by the nearest
  multiple of a quarter cycle, S is turned by the same step, and the
  correction is counted.
* The real parts of V over the first four groups verify the burst a second
  time. A track whose sum stays below a quarter of its expected value is
  dropped.

.. list-table:: Operating points
   :header-rows: 1
   :widths: 40 30 30

   * - Item
     - K = 1,024
     - K = 64
   * - Eb/N0 (ideal synchronization plus 0.5 dB)
     - 4.50 dB
     - 7.80 dB
   * - Es/N0
     - 0.79 dB
     - 1.99 dB
   * - Symbols from the preamble to the last data symbol
     - 2,404
     - 244
   * - Pilot groups (D = 32, P = 4)
     - 65
     - 5

Error detectors
^^^^^^^^^^^^^^^

The table gives the slope of the mean error term at zero error (the gain)
and the standard deviation of one term, per class of the symbol that the
term measures. Known symbols have known neighbours (lead symbols and the
interior pilots), edge symbols are pilots next to a data symbol, and data
symbols are decided from the sign of y. The carrier term is in cycles per
cycle of phase error, the timing term in symbols per symbol of timing error.

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 18 18 18

   * - Class
     - Share
     - Carrier gain, K = 1,024 and 64
     - Carrier noise
     - Timing gain
     - Timing noise
   * - Known
     - 0.056
     - 0.95, 1.17
     - 0.106, 0.097
     - 0.01, 0.18
     - 0.082, 0.160
   * - Edge
     - 0.056
     - 0.83, 0.99
     - 0.098, 0.086
     - 0.39, 0.34
     - 0.244, 0.225
   * - Data
     - 0.889
     - 0.56, 0.66
     - 0.094, 0.086
     - 0.28, 0.37
     - 0.232, 0.223

With weight 1 on every term the mean carrier term, as a function of the
phase error, has stable zeros at 0 and at half a cycle, because decisions
on y cannot tell a half turn, and the data decisions have no restoring force
beyond about 0.27 cycle. A pilot weight of 8 removes the zero at half a
cycle at K = 1,024, but it doubles the measurement noise. The narrow stage
therefore keeps a weight of 4, and the slip correction removes a lock at
half a cycle with a step of two quarters.

Loop delay and gains
^^^^^^^^^^^^^^^^^^^^

An error term reaches the NCO 6 updates after the symbol that it measures:
the output of fol_mf for a strobe belongs to the symbol four back, the term
for a symbol is written with the next output, and fol_sync applies it at the
channel's next sample. Every figure below counts that delay. The gains give
exact integer updates in the units of the sync slice, so no update is
rounded and no integrator drifts.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Gain
     - Value
     - Update in record units
   * - Kp, wide stage
     - 1/16
     - phase += 1024·w·ec (2^-24 cycle, ec in 2^-10 cycle)
   * - Ki, wide stage
     - 1/1024
     - freq += 2048·w·ec (2^-32 cycle per sample)
   * - Kp, narrow stage
     - 3/256
     - phase += 192·w·ec
   * - Ki, narrow stage
     - 3/65536
     - freq += 96·w·ec
   * - Kt
     - 1/64
     - pos += 16·et (2^-19 sample, et in 2^-10 symbol)
   * - w
     - 1, 2 or 4
     - a left shift by 0, 1 or 2

Carrier loop
^^^^^^^^^^^^

The loop gains Gp and Gi are Kp and Ki times the mean weighted detector gain
per symbol. The damping is that of the two slowest closed-loop poles of the
averaged loop with the delay counted. The pole radius over a pilot period is
the 36th root of the spectral radius of the update matrices of one period,
with the weight of every update. The residual phase error comes from the
same time-varying loop driven by the measured term noise, and its SNR loss
is that of the mean of cos φ. Quarter-cycle excursions come from the mean
first-passage time of a first-order loop with the measured weighted S-curve
to a quarter cycle. For a sine S-curve and a barrier of half a cycle it is
half of the standard formula T = π²·ρ·I0(ρ)²/(2·BL·T), the mean time to a
slip of a whole cycle, which is given for the narrow stage. Pull-in is simulated on the mean S-curve of each class of term,
noise-free, from a frequency error at the end of the lead, and the share of
bursts takes a Gaussian error with the RMS of acquisition (0.0022 cycle per
symbol).

.. list-table:: Wide stage
   :header-rows: 1
   :widths: 46 27 27

   * - Item
     - K = 1,024
     - K = 64
   * - Gp, Gi per symbol
     - 0.0436, 6.8e-4
     - 0.0516, 8.1e-4
   * - Damping with the delay
     - 0.90
     - 1.04
   * - Pole radius, averaged loop / pilot period
     - 0.9718 / 0.9701
     - 0.9720 / 0.9744
   * - Noise bandwidth BL·T
     - 0.021
     - 0.025
   * - Residual phase error RMS, SNR loss
     - 0.033 cycle (12.0°), 0.19 dB
     - 0.028 cycle (10.2°), 0.14 dB
   * - Quarter-cycle excursions in the stage (168 symbols)
     - 9.5e-7
     - 3.2e-9
   * - Pull-in peak from 1 and 3 times the acquisition RMS
     - 0.044 and 0.177 cycle
     - 0.041 and 0.160 cycle
   * - Start that reaches a quarter cycle, noise-free
     - 0.0079 cycle per symbol, 3.1e-4 of bursts
     - 0.0085 cycle per symbol, 1.2e-4 of bursts
   * - Start that reaches a quarter less two noise deviations
     - 0.0067 cycle per symbol, 2.2e-3 of bursts
     - 0.0073 cycle per symbol, 8.4e-4 of bursts
   * - Frequency noise RMS per update, and its mean over 32 updates
     - 4.6e-4, 3.6e-4 cycle per symbol
     - 4.0e-4, 3.0e-4 cycle per symbol
   * - Narrow-stage peak phase error from 3 times that mean
     - 0.077 cycle
     - 0.058 cycle

.. list-table:: Narrow stage
   :header-rows: 1
   :widths: 46 27 27

   * - Item
     - K = 1,024
     - K = 64
   * - Gp, Gi per symbol
     - 0.0105, 4.1e-5
     - 0.0125, 4.9e-5
   * - Natural frequency
     - 0.0064 rad per symbol
     - 0.0070 rad per symbol
   * - Damping with the delay
     - 0.83
     - 0.91
   * - Pole radius, averaged loop / pilot period
     - 0.9945 / 0.9944
     - 0.9934 / 0.9932
   * - Noise bandwidth BL·T
     - 0.0039
     - 0.0045
   * - Residual phase error RMS, SNR loss
     - 0.015 cycle (5.5°), 0.04 dB
     - 0.014 cycle (4.8°), 0.03 dB
   * - Loop SNR ρ
     - 109
     - 140
   * - Quarter-cycle excursions per burst
     - 2e-39
     - 1e-51
   * - Standard formula, full cycle, per burst
     - 5e-94
     - 4e-122
   * - Phase lag at the Doppler-rate limit (9.5e-7 cycle per symbol²)
     - 0.023 cycle
     - 0.020 cycle
   * - Phase lag at the reset clamp of 64 (3.0e-8 cycle per symbol²)
     - 7.3e-4 cycle
     - 6.1e-4 cycle
   * - Phase lag of a frequency step anywhere in the range
     - 0 (type 2 loop)
     - 0
   * - Narrow gains from the lead on: start that reaches a quarter cycle
     - 0.0025 cycle per symbol, 0.26 of bursts
     - 0.0028 cycle per symbol, 0.19 of bursts

The pole radius over a pilot period stays at 0.9965 or less in both
stages for every profile with P from 1 to 31 and D from 8 to 128, at a
delay of 6 and of 7 updates. The last row shows why a schedule stays. The narrow stage alone does not
pull in the frequency error of acquisition, and the lead does not reduce
it (0.0022 cycle per symbol RMS before and after the lead at any lead
weight tried), because 18 known symbols carry less frequency information
than the preamble. One bandwidth wide enough for the pull-in, such as the
wide stage, costs 0.19 dB over the whole burst. The Doppler-rate limit is
the largest clamp the register can hold (2,047), 2.4 kHz/s at 50 ksym/s. The
loop follows it with a lag of 8° and needs no rate integrator, so
``doppler_rate_max`` loses its use.

Timing loop
^^^^^^^^^^^

The specification states a symbol-clock offset of up to ±100 ppm
(interface specification, section Acquisition range), which covers a
terminal crystal of ±50 ppm and the Doppler of the symbol rate together.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Item
     - K = 1,024
     - K = 64
   * - Gt per symbol, time constant
     - 0.0043, 234 symbols
     - 0.0056, 180 symbols
   * - Pole radius, averaged loop and pilot period
     - 0.9956
     - 0.9942
   * - Noise bandwidth BL·T
     - 0.0011
     - 0.0014
   * - Residual timing error RMS, SNR loss
     - 0.039 symbol, 0.009 dB
     - 0.032 symbol, 0.006 dB
   * - Half-symbol excursions per burst
     - 4e-30
     - 5e-44
   * - Lag at a clock offset of 100 ppm
     - 0.023 symbol
     - 0.018 symbol
   * - Drift of 100 ppm over the burst, without the loop
     - 0.24 symbol
     - 0.024 symbol

Slip correction and pilot verification
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A single group of four pilots is too weak to decide a slip at the
operating point. Its vector has a mean of 3.3 standard deviations per part
at K = 1,024, and a single group found 3/16 cycle or more on 5.1e-3 of the
groups measured, a third of the K = 1,024 bursts. The leaky sum with decay
1/2 carries the evidence of about three groups. The weighted pilot terms
themselves pull a quarter-cycle step of the carrier back within about one
group, so such a step usually ends before the sum reaches the threshold,
and it is then neither corrected nor counted. The correction catches what
the loop does not pull back: a lock at half a cycle, and an error that the
pull-in holds near a quarter cycle, which moves the angle of the sum to 45°
at the first group and to 72° at the second, where it fires. The false
corrections are given at zero loop error and with the residual phase error
of each stage held over the memory of the sum. The correction runs in the
narrow stage only. In the wide stage the residual phase error of 12° makes
it fire on noise more than four times as often as the whole narrow stage, and on
the model it fired mostly during the pull-in, where it left the frequency
error in place and cost more slips than it saved (model results below).

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Item
     - K = 1,024
     - K = 64
   * - Group vector mean over its spread per part
     - 3.27
     - 3.96
   * - False corrections per group at zero loop error
     - 1.6e-7
     - 2.3e-10
   * - Same with the loop's phase error, wide / narrow stage
     - 2.7e-5 / 3.9e-7
     - 5.7e-7 / 9.7e-10
   * - False corrections per burst, narrow stage only
     - 2.4e-5
     - 1e-9
   * - Same if the correction also ran in the wide stage
     - 1.3e-4
     - 2.3e-6
   * - Groups from a quarter-cycle slip to its correction
     - 2
     - 2
   * - Real bursts dropped by pilot verification, ideal synchronization
     - 4.5e-7
     - 1.4e-9
   * - Same with the pull-in and the noise of the wide stage
     - 2.9e-4
     - 6.1e-5
   * - Noise tracks kept by pilot verification
     - 0.14
     - 0.11
   * - Symbols from the first data symbol to the decision
     - 176
     - 176

A noise track is brought to the same level as a burst by the per-burst
gain, so its group vectors have the spread of the whole input power. With
pilot verification a noise commit that passes the lead blinds its channel
for about 470 samples instead of a whole burst in 86 % of the cases, which
lets the lead threshold move toward fewer misses. The detection budget
above has not yet been redone with it.

Verdict
^^^^^^^

The noise meets the slip bound of 1e-4 per detected burst at both points.
At K = 1,024 the false corrections of the narrow stage (2.4e-5) dominate,
ahead of the excursions of the wide stage (9.5e-7). The loops cost about 0.05 dB in the narrow stage and 0.2 dB in the wide one,
which covers 7 % of a K = 1,024 burst and most of a K = 64 burst. The
pull-in does not meet the bound: 3.1e-4 to 2.2e-3 of the K = 1,024 bursts
and 1.2e-4 to 8.4e-4 at K = 64 reach a quarter cycle in the wide stage.
The pilot terms pull most of these back, and the correction takes the rest
from group 5 on, but each counts as a slip. The bound needs a handover
error of about 0.0017 cycle per symbol RMS. The preamble alone is near its
Cramér-Rao bound at 0.002, while the bound over the preamble and the lead
together, which share one phase reference, is about 0.0009. A data-aided
frequency estimate over both at the end of the lead is therefore the next
step.

Model results, not yet in RTL
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The loops of this budget exist only in a copy of the front end in
``dv/link/track.py``. It runs fol_acq, fol_fade and fol_mf of the bit-exact
model, replaces the loop update of fol_sync and adds the group statistic,
the slip correction and pilot verification after fol_mf. The bit-exact model
in ``dv/model`` keeps the present loops, because it must match the RTL, and
the copy's present-loop path reproduced its spill exactly on the 6 bursts
checked. ``make link-track-paired`` passes the same bursts and noise through
the present loops and the new ones, in floating point (NCO phase advanced
without truncation, group tests with the angle) and in fixed point (the
record's integer widths and the comparisons the RTL would make). Because
the gains give exact integer updates, the two versions differ only there.

A slip is a detected burst in which, at the last pilot of a group or at the
last strobe, the NCO phase (with the phase of fol_fade's estimate in the
default build) is a quarter cycle or more from the channel's carrier, or the
strobe is half a symbol or more from the symbol it stands for. A
synchronization failure is a detected burst that fails to decode with the
loops and decodes with ideal synchronization on the same noise. The second
figure includes ordinary noise failures near the operating point, so only
the first is held to the bound of 1e-4. The twin is built from the burst
without offsets plus the received noise turned back by the channel's
carrier. A job whose first symbol is not the first data symbol counts as
missed.

.. list-table::
   :header-rows: 1
   :widths: 20 12 10 10 10 10 10 10 8

   * - Point and loops
     - Slips
     - Sync failures
     - Missed
     - Jobs off the first data symbol
     - Lost (missed or not decoded)
     - Corrections
     - Pilot drops
     - Bursts
   * - K = 1,024, default, present
     - 12 of 699
     - 13
     - 21
     - 11
     - 34
     -
     -
     - 720
   * - Same, new, fixed point
     - 1 of 706
     - 7
     - 14
     - 0
     - 21
     - 0
     - 7
     - 720
   * - Same, new, correction from group 1
     - 3 of 467
     - 6
     - 13
     - 0
     - 19
     - 39
     - 9
     - 480
   * - K = 1,024, lean, present
     - 7 of 690
     - 8
     - 30
     - 16
     - 39
     -
     -
     - 720
   * - Same, new, fixed point
     - 3 of 705
     - 15
     - 15
     - 0
     - 31
     - 3
     - 3
     - 720
   * - Same, new, correction from group 1
     - 3 of 469
     - 7
     - 11
     - 0
     - 19
     - 13
     - 1
     - 480
   * - K = 64, default, present
     - 0 of 396
     - 7
     - 4
     - 0
     - 11
     -
     -
     - 400
   * - Same, new, floating and fixed point
     - 1 of 395
     - 6
     - 5
     - 0
     - 11
     - 0
     - 1
     - 400
   * - Same, new, correction from group 1
     - 3 of 394
     - 8
     - 6
     - 0
     - 14
     - 9
     - 2
     - 400
   * - K = 64, lean, present
     - 1 of 397
     - 7
     - 3
     - 0
     - 10
     -
     -
     - 400
   * - Same, new, floating and fixed point
     - 0 of 397
     - 6
     - 3
     - 0
     - 9
     - 0
     - 0
     - 400
   * - Same, new, correction from group 1
     - 0 of 396
     - 5
     - 4
     - 0
     - 9
     - 4
     - 1
     - 400

The K = 1,024 points ran at 4.50 dB (default) and 4.46 dB (lean) in three
runs of 240 bursts (``TRACK_ARGS="--k 1024 --loops present,fixed --seed 1"``,
``--seed 2`` and ``--seed 3``), and the K = 64 points at 7.80 and 7.81 dB, ideal
synchronization plus 0.5 dB. The rows with the correction from group 1 ran
with ``--correct-from 1``, the design before the correction moved to the
narrow stage, on the bursts of the first two runs. The new loops without that option ran
with ``--loops fixed`` (K = 1,024) and ``--loops float`` and ``fixed``
(K = 64) on the same bursts as the present loops. The
floating-point version ran on all 800 K = 64 bursts with counts equal to the
fixed-point version, and at K = 1,024 on the 48 bursts of the table below.
A pilot drop counts every track that pilot verification ended, noise
commits included.

The edges ran with the new loops in fixed point, default build unless
stated, at the operating points, with every burst at the edge and its sign
drawn at random (``TRACK_ARGS="--edge clock"``, ``freq``, ``rate`` or
``step``).
The step is a quarter-cycle jump of the carrier at a random time in the
narrow stage. Its slips count the step itself whenever a group end falls
before the loop has pulled the error under a quarter cycle.

.. list-table::
   :header-rows: 1
   :widths: 36 16 12 12 12 12

   * - Edge and loops
     - Slips
     - Sync failures
     - Missed
     - Corrections
     - Pilot drops
   * - K = 1,024, symbol clock ±100 ppm
     - 0 of 46
     - 0
     - 2 of 48
     - 0
     - 0
   * - Same, present loops
     - 2 of 45
     - 1
     - 3 of 48
     -
     -
   * - Same, lean build, new / present loops
     - 0 of 47 / 2 of 45
     - 0 / 1
     - 1 / 3 of 48
     - 0 /
     - 0 /
   * - K = 1,024, carrier ±0.02 cycle per symbol
     - 0 of 46
     - 1
     - 2 of 48
     - 0
     - 2
   * - K = 1,024, Doppler rate ±9.5e-7 cycle per symbol²
     - 2 of 46
     - 0
     - 2 of 48
     - 0
     - 0
   * - K = 1,024, quarter-cycle step, present loops
     - 27 of 48
     - 13
     - 0 of 48
     -
     -
   * - Same, new loops
     - 22 of 48
     - 2
     - 0 of 48
     - 17
     - 0
   * - K = 1,024, no edge, floating point / fixed point
     - 0 / 0 of 46
     - 0 / 1
     - 2 / 2 of 48
     - 0 / 0
     - 0 / 0
   * - K = 64, symbol clock ±100 ppm
     - 0 of 96
     - 1
     - 0 of 96
     - 0
     - 0
   * - Same, present loops
     - 0 of 96
     - 2
     - 0 of 96
     -
     -
   * - K = 64, carrier ±0.02 cycle per symbol
     - 0 of 95
     - 0
     - 1 of 96
     - 0
     - 0
   * - K = 64, Doppler rate ±9.5e-7 cycle per symbol²
     - 1 of 96
     - 1
     - 0 of 96
     - 0
     - 0

What the model shows, on these counts:

* Slips against the channel truth fall at K = 1,024 from 12 to 1
  (default) and from 7 to 3 (lean) of about 700 detected bursts, and the
  bursts lost fall from 34 to 21 and from 39 to 31. These counts cannot
  show the bound of 1e-4, and the budget expects the pull-in to miss it.
  Synchronization failures fall from 13 to 7 in the default build but rise
  from 8 to 15 in the lean build, 9 of them in the third run. Of the 9
  failures of the new loops in that run, 6 tracked with RMS phase and
  timing errors as small as those of the present loops, which decoded the
  same bursts, so they look like noise failures near the threshold. One
  slipped by a quarter cycle where the present loops failed too, one held
  its strobe 0.46 symbol off for the whole burst, which the timing S-curve
  does not explain, and one had a timing error of 0.12 symbol on average
  (a side check on the model, not a make target). At K = 64 the two versions are level within the counts.
* No job started off the first data symbol with the new loops, against 11
  and 16 with the present ones. Those jobs are what makes the lean build
  miss more bursts with the present loops (30 against 21 on the same 720
  bursts, 4.05 % against 2.45 % in ``make link-sync``). All 6 of the first
  run's lean build began on the first data symbol (the first 40 symbols
  agree at no shift) and slipped later, by a symbol of the strobe in 4 and
  by half a cycle of the carrier in 2. The alignment test of the link
  scripts scores the whole burst, so it counts such a burst as missed
  instead of slipped. The fix is the loops, which left none of these jobs
  in either build (the lean build missed 15 of 720), and the alignment test
  should score only the start of the burst, which is not changed here.
  Acquisition and lead verification alone missed 20 and 18 of another 1,000
  bursts in the default and the lean build (a side check on the model at
  4.48 dB, not a make target).
* The loops recover a quarter-cycle carrier step in the narrow stage: 2
  synchronization failures in 48 against 13 with the present loops.
* Pilot verification removed every noise job that the present loops
  stored, and the missed bursts did not rise at K = 1,024 (14 against 21
  and 15 against 30). It still drops some real bursts: 5 against 4 missed at
  K = 64 in the default build and 2 drops in 48 bursts at the frequency
  edge, more than the budget's 2.9e-4 and 6.1e-5 (review row P1).
* With the correction allowed from group 1 it fired in 39 of 467 detected
  K = 1,024 bursts of the default build, mostly in the pull-in, and the
  slips rose from 0 to 3 and the missed bursts from 9 to 13 on the same 480
  bursts. Confined to the narrow stage it fired 3 times in about 1,400
  bursts and recovered the quarter-cycle steps below.
* The symbol-clock edges of ±100 ppm and the carrier edges of ±0.02 cycle
  per symbol cost nothing measurable. The present loops slipped on 2 of 45
  bursts at the clock edge in each build, about their rate without it. At the Doppler-rate limit the steady
  lag was 0.02 to 0.03 cycle as budgeted, and 2 of 46 K = 1,024 bursts and
  1 of 96 K = 64 bursts slipped (one examined slip happened in the pull-in,
  before the rate mattered).

The RTL stage needs the following, with cell counts estimated, not
synthesized:

* fol_sync: two fixed gain sets (the narrow ones are 3 times a shift) with
  the weight shift by the class of the term, the stage from the group count,
  the frequency load at the switch from a 24-bit sum of frequency
  differences over the 32 data updates, and the quarter-cycle phase step.
  The rate integrator, its clamp and the programmable shifts go. About
  +100 cells.
* fol_mf: the class bits of each error term, the group vector into the
  leaky sum (two 14-bit add-and-halve paths), the 77/32 angle test and the
  quarter decision, the verification sum (reusing ``vfy`` after the lead),
  and the group count. About +800 cells.
* fol_spill and fol_regs: the drop of a stored burst, which rewinds the
  write position as a channel reset does, a drop counter of its own, and a
  correction count in a reserved byte of the header and status record.
  About +250 cells.
* The context record: the new state (sum 26 bits, group count 3, frequency
  sum 24, class 2, correction count 4) needs about 59 bits, against 26 freed
  (``rate``, ``trate`` and the reserved bits of the sync slice) and the 12
  of ``vfy`` after the lead. The remaining 21 bits must come from another
  field, for example the fade slope, which is off at reset, so the record
  stays at 512 bits.

The four front-end units would grow by about 1,150 cells, inside the
allowance of 118,000 (110,135 today). Before the RTL the model still needs
a timing-slip statistic (review row P4), a pilot verification that does not
drop real bursts in the pull-in (P1), and the joint frequency estimate over
preamble and lead (P6).

Area
~~~~

fol_acq, fol_sync, fol_fade and fol_mf together must stay within 111,993
cells in ``make synth``, their total before this design, so fol_acq grows
only by what the removed rules give back. fol_acq loses the four segment
energies (eight 11-bit squarers), the differential sum (twelve 11×11
products), its magnitude estimate, the lead check with its loud count over
64 entries and one of its two CORDICs. fol_mf loses the amp²/pow compare of
the old verification. In exchange fol_acq needs the history energy (an
adder over the 64 magnitude bits), the hypothesis bank, two squarers for
Vq, the maximum over seven metrics, the threshold products and a second
5-bit divider. The bank is folded over the slot: h and −h share their eight
products, so four 12×9 multipliers fed from the W table finish the four
pairs in eight cycles, and hypothesis 0 needs only a shift. The threshold
products (8×24, 16×22 and 24×22 bits) can share one multiplier, because
X and L² − F² are known early in the slot. fol_mf adds one 8×11 product for
the verification term. fol_sync and fol_fade change only in their mode
decode. The cell counts have not been measured, because the RTL is not
written yet.

The burst gain adds to fol_sync a leading-one detector, the table of T, one
15 × 8 multiplier shared by the cosine and the sine, a seven-way rounding
shift and one more bit on the derotation products. It pays for them by
forming the four derotation products on two multipliers over two cycles.
``make synth-unit`` gives 20,687 cells for fol_sync against 20,662 before,
and 33,981 cells for fol_acq against 33,358 (synthesis document, section
Front-end budget).

Measured results
~~~~~~~~~~~~~~~~

The checks below ran on the bit-exact model with the reset settings, the
default preamble and the link profile. The paired runs pass the same bursts
and noise through the present rules and through the earlier rules (the
non-coherent statistic with the differential lead check, as of revision
8723ab8), both with the reference of the present default preamble. Each
build ran two runs (``ACQ_ARGS="--seed 1"`` and ``"--seed 2"``), 1,600
bursts in the default build and 800 in the lean build, fewer than the 2,000
of ``make link-sync``, for time.

.. list-table::
   :header-rows: 1
   :widths: 42 12 30 16

   * - Check
     - Target
     - Result
     - Make target
   * - Early commits, 1,000 strong bursts (20 to 30 dB, K = 64) at ±0.02
       cycle per symbol, each behind another burst at the minimum guard
     - 0
     - 0, every commit within 1.5 samples of the peak
     - ``make link-acq-early``
   * - Same, 1,000 bursts after a channel reset and 192 to 256 samples of
       noise
     - 0
     - 0, every commit within 1.5 samples of the peak
     - ``make link-acq-early``
   * - Missed bursts, default build, K = 1,024, 4.48 dB
     - at most 1%
     - 3.00% (48 of 1,600), against 25.75% (412) with the earlier rules,
       missed
     - ``make link-acq-paired``
   * - Missed bursts, lean build, K = 1,024, 4.54 dB
     - at most 1%
     - 1.75% (14 of 800), against 35.38% (283) with the earlier rules,
       missed
     - ``make link-acq-paired``
   * - Slips of detected bursts, default build
     - at most 1e-4
     - 2.4e-2 (38 of 1,552), missed
     - ``make link-acq-paired``
   * - Slips of detected bursts, lean build
     - at most 1e-4
     - 2.7e-2 (21 of 786), missed
     - ``make link-acq-paired``
   * - Lead H_min apart and the complement of the lead, 30 dB
     - refused
     - refused in both builds
     - ``make test`` (``dv/tests/model``)
   * - Second burst lost behind a 20 dB burst that is not received, both
       at 20 dB, 8-symbol guard, ±0.02 cycle per symbol, K = 64, 200
       pairs per kind
     - none
     - no preamble 2, other lead 2, against 111 and 106 before the floor
       rule (1 and 1 before the burst gain), missed
     - ``make link-acq-behind``
   * - Same, K = 1,024, 80 pairs
     - none
     - 7, against 76 before the floor rule (6 before the burst gain),
       missed
     - ``make link-acq-behind``
   * - Weak burst (Es/N0 0.8 dB) lost behind a 20 dB or 30 dB received
       burst, 8-symbol guard, offsets 0 and ±0.02, K = 64, 300 pairs each
     - as alone
     - 7 and 5, against 37 and 50 before the level restart (19 and 12
       before the burst gain)
     - ``make link-acq-behind``
   * - Same weak burst with nothing ahead of it, 300 bursts
     -
     - 9, against 13 before the level restart (13 before the burst gain).
       At −0.02 cycle per symbol 6 of 100 are lost against 5, so the
       check fails on that case
     - ``make link-acq-behind``

The rows of ``make link-acq-paired`` were measured before the floor and
level rules of review rows F1 and F2. ``make link-acq-early`` passed again
with those rules (no early commit in 2,000 bursts), and with the burst gain
and the floor rules of section Early commits on seeds 1 and 2. The
``make link-acq-behind`` rows were measured with the burst gain, and the
figures before it come from the same pairs on the model without it. The
rows of ``make link-acq-behind`` compare the same burst pairs with and
without those rules. At K = 1,024 most of the bursts still lost follow a
commit in the data of the burst that is not received. That commit passed
verification, and its false job blinded the channel over the next burst.

The missed bursts of the present rules are mostly peaks under the threshold,
then verification failures after a large frequency error, and a few commits
on noise or sidelobes ahead of the burst. Nearly every decoding
failure of a detected burst at the operating point is a slip, so the carrier
loop, not acquisition, now limits the synchronization loss. Its pull-in
needs a frequency estimate better than the preamble can give, for example
from the pilot groups, and that change is not made here. ``make link-sync``
reports the slip share at every Eb/N0 point but was not run again for this
design.

Decoder
-------

fol_jobq keeps a 64-entry queue of job entries in arrival order, with the
channel of every entry in flops so that an abort marks them all in one cycle.
Two working banks of 2,352 six-bit LLRs form a ping-pong: while fol_siso
decodes from one bank, fol_jobq reads the next job's header and symbols into
the other with up to four outstanding reads of up to 16 beats. An iteration is
an inner half over every spilled symbol and then an outer half over K+20
steps. Decoding stops at the header's iteration limit, or from the second
iteration on when the outer decisions pass the CRC and equal those of the
previous iteration.

fol_jobq itself holds the queue, the working banks and their ownership. Its
two submodules run the jobs. fol_jobq_head takes the entry at the head of the
queue through bank claim, fetch (fol_jobq_fetch issues the reads), ring-space
return and header check, and hands it on to fol_jobq_decode. fol_jobq_decode
keeps a 4-entry result order queue, starts the decoder's halves, counts the
iterations and loads each result. A job that fails or is aborted before its
decoding goes through the order queue too, so results leave in arrival order.

fol_siso is one sliding-window max-log-MAP engine with eight add-compare-select
units, window 32 and a dummy backward warm-up of 32 steps. The inner half runs
the four-state trellis of the Laurent main pulse at 1.5 cycles per step, two
of its three recursions in every cycle. The outer half runs up to 16 states at
two cycles per recursion step, one recursion at a time. Its forward pass runs
one window ahead of the warm-up, so the window memory holds the forward
metrics of two outer windows, and the forward pass streams behind the a
priori loader while the warm-up waits for its window to be complete. The
terminated last window needs no warm-up. Its backward pass runs first and
goes straight on into the window before it, which gives the same metrics as
a warm-up over the last window would. The ACS loop is add, compare and
select. Normalization and the max* correction of the previous step are
folded into the next step's carry-save branch add. The budget is 12 cycles
per information bit per iteration, and K = 80 at D = 8, P = 1 is the worst
accepted case at 11.84.

fol_ilv holds the extrinsic store in inner data order, generates the
interleaver addresses with add-only recurrences, keeps the decision bank and
checks the CRC. The write-side generator starts each window from a snapshot
of the read-side generator taken at the window's top, kept in one of four
slots by window number, because the outer half writes its last window before
the one below it. For the same reason, a decision window that is followed by
a lower one waits in a hold register, so the CRC still sees the bits in
order. It also holds the profile checker, which runs the same
generator over a visited map to prove that a profile's permutation is a
bijection. fol_out writes the payload, the status record and the completion
entry, in that order, and advances ``COMP_HEAD`` only after the last write
response.

A small arbiter merges the write bursts of fol_spill (ID 0) and fol_out (ID
1), one whole burst at a time. Reads belong to fol_jobq alone.

Configuration
-------------

fol_regs holds the register set (``cfg_t``). fol_top picks each unit's fields
out of it into a packed struct of the unit's package (``ingress_cfg_t``,
``acq_cfg_t``, ``sync_cfg_t``, ``fade_cfg_t``, ``mf_cfg_t``,
``spill_cfg_t``, ``jobq_cfg_t``, ``siso_cfg_t`` and ``out_cfg_t``), which the
unit takes on ``i_cfg``. A unit's port list therefore shows what it reads,
and its pins stay few enough that its layout is sized by its cells. The
front-end stages that index the profile copies get a table of only the
profile fields they use (``acq_prof_t``, ``fade_prof_t``, ``mf_prof_t`` and
``spill_prof_t``). fol_ilv takes no configuration, only the profile under
check from fol_regs.

The 128-entry channel profile select reaches fol_ingress only. fol_ingress
looks the channel's select up when it issues a token and carries it in the
token's ``prof_sel`` field, and fol_acq takes the candidate profile from
there.

SRAM budget
-----------

Every array of 512 bits or more sits behind a RAM wrapper, either single
port (``fol_ram_sp``) or one read and one write port (``fol_ram_1r1w``).
The budget is 160,000 bits counted at logical size, and ``make ram-report``
fails above it. The same report gives the bits of the ASAP7 macros that the
wrappers map to, which are described in the synthesis document. The
ring-state word grew from the planned 48 bits to 80 to hold the pending slot,
with its burst sequence number, beside the ring pointers. A job queue entry
is 40 bits, the burst sequence number included, so that every result carries
it. Each working bank is single-port, because the fetch fills a bank only
while the engine does not read it. The job queue is single-port too, and a
push holds the read of the next head entry off for one cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 13 14 27 18

   * - RAM
     - Unit
     - Ports
     - Words × bits
     - Bits
   * - Channel context
     - fol_ingress
     - single
     - 128 × 512
     - 65,536
   * - Soft-symbol staging
     - fol_spill
     - single
     - 256 × 96
     - 24,576
   * - Ring state and pending slots
     - fol_spill
     - single
     - 128 × 80
     - 10,240
   * - Header buffers
     - fol_spill
     - 1R1W
     - 8 × 231
     - 1,848
   * - Job queue
     - fol_jobq
     - single
     - 64 × 40
     - 2,560
   * - Working banks
     - fol_jobq
     - single
     - 2 × 294 × 48
     - 28,224
   * - Extrinsic store
     - fol_ilv
     - 1R1W
     - 2,088 × 6
     - 12,528
   * - Decision bank
     - fol_ilv
     - 1R1W
     - 130 × 8
     - 1,040
   * - Interleaver check map
     - fol_ilv
     - 1R1W
     - 2,112 × 1
     - 2,112
   * - Forward metrics
     - fol_siso
     - 1R1W
     - 2 × 64 × 80
     - 10,240
   * - Engine input buffers
     - fol_siso
     - 1R1W
     - 2 × 32 × 13
     - 832
   * - Total
     -
     -
     -
     - 159,736

Read timing
~~~~~~~~~~~

The read data of every RAM wrapper is valid only in the cycle after the read.
In any other cycle, including idle cycles and the cycles after a write, the
output is undefined, because the ASAP7 macros define nothing more. A unit
that needs a word later must capture it in that cycle. Every user takes its
read data in the cycle after the read:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - RAM
     - Where the read data is taken
   * - Channel context
     - The record is read in the cycle before the slot edge, and fol_acq
       takes the token, record included, at that edge.
   * - Soft-symbol staging
     - The merge of a new symbol writes the word back in the cycle after its
       read, and the AXI write engine of fol_spill captures a half in the
       cycle after its read.
   * - Header buffers
     - The write engine of fol_spill reads a header buffer when it takes
       the header request and copies the word into its own register in the
       next cycle, which frees the buffer.
   * - Ring state and pending slots
     - fol_spill loads the word at the phase after ``PH_READ``, and the
       returns, rewinds, pending-slot writes and admissions capture it in
       the second step of their access.
   * - Job queue
     - The head entry is captured in ``HEAD_READ``, the cycle after its read.
       A push in that cycle is written at the next edge and cannot disturb it.
   * - Working banks, extrinsic store
     - fol_siso writes each LLR and a priori value into its input buffer in
       the cycle after the read, and keeps the first a priori value of an
       outer step in a register.
   * - Decision bank
     - The flush compares each byte in the cycle after its read, and fol_out
       takes payload bytes only while ``o_dec_rd_valid`` is high.
   * - Check map, forward metrics, input buffers
     - The checker and the engine datapath use the word in the stage after
       the read.

In simulation the wrappers show pseudo-random data in every cycle other than
the one after a read, in both the behavioral and the macro-mapped build, so
a unit that relied on a held output would fail its tests. An assertion at
the end of each user checks that the data it takes was read in the cycle
before.

Deviations
----------

Fade estimates are never interpolated toward the next pilot group.
Interpolation would need every channel's samples delayed by one pilot
spacing, at least 40 kbit at usable widths, which the SRAM budget cannot
hold. fol_fade instead smooths the group estimates with a first-order
filter (an eighth of each new residual at reset) and holds the result
between groups. Extrapolation along a slope is still available through
``FADE_SLOPE_MAX``, but at P = 4 and Es/N0 near 0 dB the line through two
noisy group estimates cost more than it gained, so it is off at reset.

Spill staging holds 32 symbols per channel instead of the 64 that the
requirements name. With a 512-bit context record, 64 symbols bring the total
to about 164.5 kbit, above the 160 kbit limit. A 16-symbol half leaves 320 us
to drain one 2-beat burst.
