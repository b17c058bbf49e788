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
The slow path needs the 7 extra fraction bits of ``noise_frac``, because a
shift of 15 on the 4 fraction bits of ``noise`` would round every step to
0. The normal path keeps its 4 fraction bits and rounds down, so in noise
F settles up to 2^(noise_shift − 4) LSB under L. At small input levels this
leaves a floor in noise too, and the early-commit check at 20 to 30 dB
relies on it. The same offset costs weak inputs detections. At Es/N0 0.8 dB
the floor at the commit is 0.28 for a burst of 24 LSB against 0.19 at the
nominal 512 LSB, and 8 of 64 such bursts are not committed against 1
(``make link-level``). Several strong bursts in a row that are not received raise F further,
as a rise of the background would.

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
     - no preamble 1, other lead 1, against 111 and 106 before the floor
       rule
     - ``make link-acq-behind``
   * - Same, K = 1,024, 80 pairs
     - none
     - 6, against 76 before the floor rule, missed
     - ``make link-acq-behind``
   * - Weak burst (Es/N0 0.8 dB) lost behind a 20 dB or 30 dB received
       burst, 8-symbol guard, offsets 0 and ±0.02, K = 64, 300 pairs each
     - as alone
     - 19 and 12, against 37 and 50 before the level restart
     - ``make link-acq-behind``
   * - Same weak burst with nothing ahead of it, 300 bursts
     -
     - 13, against 13 before
     - ``make link-acq-behind``

The rows of ``make link-acq-paired`` were measured before the floor and
level rules of review rows F1 and F2. ``make link-acq-early`` passed again
with those rules (no early commit in 2,000 bursts). The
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
     - 157,888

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
