Acquisition and synchronization
-------------------------------

In search mode fol_acq watches every sample of a channel for the preamble.
It keeps a 64-sample history of 2-bit I and Q in the channel's search view
and correlates it with the preamble reference that you load into
``ACQ_REF``. A correlation peak above the noise-scaled threshold becomes a
candidate. The candidate is held in the search view while the first lead
symbols arrive, a larger peak replaces it, and the lead symbols are checked
on the 2-bit history. Only a candidate that passes this check is turned into
a detection. fol_acq then writes the carrier frequency, phase and timing it
found into the track view and hands the channel to fol_sync in verify mode,
eight lead symbols before the end of the lead group.

fol_sync derotates each sample with a numerically controlled oscillator,
interpolates two samples per symbol with a cubic Farrow interpolator and
runs the carrier and timing loops on the error terms that fol_mf writes into
the record. It hands fol_mf (or fol_fade) the interpolants through the slot
token.

All arithmetic below is on integers. ``>>`` is an arithmetic right shift of
a two's-complement value (rounding toward minus infinity), ``sat_n(v)``
clamps v to the n-bit two's-complement range and ``clamp(v, lo, hi)`` clamps
v to [lo, hi]. A bit range such as ``phase[23:16]`` selects bits of the
unsigned or two's-complement value.

Time and symbol conventions
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Time t is counted in symbols from the start of the first preamble symbol at
the transmitter. Symbol n contributes the frequency pulse over [n, n + 3),
a symbol α(n) = +1 advances the carrier phase by +π/2, and the Laurent main
pulse of symbol n peaks at t = n + 2. Samples at t = k/2 with k even are
called symbol-aligned. fol_sync marks an interpolant as a symbol instant
(``interp_strobe``) when it lies, by its own estimate, at an integer t. The
interpolant at integer t is therefore the peak of h0 for symbol t − 2 (the
Laurent representation is given in the thesis "Reduced-Complexity Coded GMSK
Systems Using Iterative Decoding", section 2.1.2).

Acquisition range
~~~~~~~~~~~~~~~~~

fol_acq acquires a burst with a carrier frequency offset of up to ±0.02
cycle per symbol (±2% of the symbol rate), any carrier phase and any timing
offset. The carrier loop follows a Doppler rate up to ``doppler_rate_max``
from there.

Registers used
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Field of ``cfg_t``
     - Format
     - Use
   * - ``acq_ref[k][0]``, ``acq_ref[k][1]``
     - 4-bit signed
     - real and imaginary part of preamble reference sample k (0 to 63)
   * - ``acq_thr``
     - unsigned, 4 fraction bits
     - detection threshold in units of the noise estimate
   * - ``noise_shift``
     - 0 to 15
     - averaging shift of the noise estimate
   * - ``preamble[31]``
     - bit
     - sign of the last preamble symbol, for the lead check
   * - profile ``lead_len``, ``lead_pat``
     - 6 and 32 bits
     - commit point and lead check, from the profile a detection would capture
   * - ``carrier_kp``, ``carrier_ki``, ``carrier_kr``
     - 0 to 15
     - carrier loop shifts at the start of a burst
   * - ``timing_kp``, ``timing_ki``
     - 0 to 15
     - timing loop shifts
   * - ``doppler_rate_max``
     - unsigned
     - clamp of the Doppler-rate integrator (values above 2,047 act as 2,047)

``acq_ref[k]`` is the noiseless preamble baseband you expect at t = k/2,
with α(0) = p(0) because p(−1) = +1. Scale it to use the 4-bit range: the
recommended content is the unit-amplitude preamble waveform times 7, rounded
half away from zero. The detection metric below is sized for references of
that amplitude.

The profile used by fol_acq while it holds a candidate is the one that a
detection would capture: index ``ch_profile[ch]`` and copy
``prof_cur[ch_profile[ch]]``, read in every slot. fol_ingress reads
``ch_profile[ch]`` when it issues the token and passes it in ``prof_sel``,
so fol_acq sees the select of the cycle before its slot starts. The profile check must
refuse ``LEAD_LEN`` below 24, because the lead check needs the lead symbols
that come before the last eight.

Record fields
~~~~~~~~~~~~~

fol_acq reads and writes ``mode``, ``hold``, ``prof_idx``, ``prof_copy``,
``level`` and ``noise`` of the common part, and the whole view while the
channel is in search mode. It writes the whole view once, at detection, when
it switches the channel to the track view. fol_sync reads and writes the
sync slice (the top 160 bits of the track view) and reads ``err_carrier``,
``err_timing`` and ``err_valid``.

The search view is laid out as follows (view bits, 415 is the top bit of the
view).

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Content
   * - marker
     - 415
     - always 0 in the search view
   * - hist[63:0]
     - 414:159
     - 2-bit I and Q of the last 64 samples, hist[0] newest at bits 162:159
   * - fill
     - 158:151
     - samples taken since a clean start, saturating at 128
   * - level_frac
     - 150:146
     - fraction bits of the level estimate
   * - noise_frac
     - 145:138
     - fraction bits of the noise estimate
   * - prev_metric
     - 137:123
     - metric of the previous sample, 15 bits
   * - cand_valid
     - 122
     - a candidate is held
   * - cand_age
     - 121:116
     - samples since the candidate's peak
   * - cand_metric, cand_minus, cand_plus
     - 115:71
     - metrics at the peak, one sample before and one after, 15 bits each
   * - cand_d_re, cand_d_im
     - 70:43
     - differential sum D of the peak, 14 bits signed each
   * - warm
     - 42
     - the noise estimate is settled and detection is allowed
   * - reserved
     - 41
     - 0
   * - cand_s_re, cand_s_im
     - 40:19
     - segment-3 correlation of the peak, 11 bits signed each
   * - lead_corr
     - 18:9
     - lead check sum Λ, 10 bits signed
   * - lead_energy
     - 8:0
     - lead check energy E, 9 bits

Each hist entry holds bit 3 I sign, bit 2 I magnitude, bit 1 Q sign and
bit 0 Q magnitude. The 2-bit code (sign s, magnitude b) stands for the value
(1 − 2s)·(1 + 2b), one of −3, −1, +1 and +3.

The sync slice occupies track-view bits 415:256 and is laid out as follows
(slice bits).

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Content
   * - marker
     - 159
     - always 1 in the track view
   * - sym_next
     - 158
     - the next interpolant is a symbol instant
   * - reserved
     - 157:156
     - 0
   * - phase
     - 155:132
     - NCO phase, unsigned, 2^-24 cycle
   * - freq
     - 131:104
     - NCO frequency, signed, 2^-32 cycle per sample
   * - rate
     - 103:92
     - Doppler-rate integrator, signed, 2^-32 cycle per sample per update
   * - pos
     - 91:72
     - position of the next interpolant, unsigned, 2^-19 sample
   * - trate
     - 71:60
     - timing-rate integrator, signed, 2^-19 sample per sample
   * - h1, h2, h3
     - 59:0
     - the last three derotated samples, h1 newest (bits 59:40), each
       10-bit real over 10-bit imaginary

The view marker bit sits at the same position in both views. When fol_acq
sees a channel in search mode whose view bit 415 is 1, the view still holds
track state, and fol_acq processes the sample as if the whole search view
were 0 except warm, which is 1. This is how the search view starts clean
after fol_mf returns the channel to search, after a burst or a failed
verification, with the noise estimate of the earlier search. The idle record
(all zeros) is a clean search view with warm 0.

Acquisition, sample by sample
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

fol_acq passes a token unchanged when it is empty, when ``is_reset`` is set
or when ``mode`` is not ``MODE_SEARCH``. Otherwise it runs the steps below
on the sample (x_I, x_Q), in this order, on the search view as read (or 0
after a clean start). Values written back are those after the last step.

**1. Quantization and level.** For each component,
``mag = min(|x|, 2047)``. The component's magnitude bit is 1 when
``mag >= level`` (the 12-bit common field as read) and its sign bit is 1 when
x < 0. The level then follows the mean magnitude. With
``m = (mag_I + mag_Q) >> 1`` and ``Lx = level·32 + level_frac``,

``Lx' = Lx + ((32·m − Lx) >> 5)``, ``level = Lx' >> 5``,
``level_frac = Lx' mod 32``.

**2. History.** hist[j] takes hist[j − 1] for j = 63 down to 1, and hist[0]
takes the new code. ``fill' = min(fill + 1, 128)``, and warm becomes 1 when
fill' = 128 (warm' below is its value after this step). The history is full
when fill' is 64 or more. Steps 3 to 6 run when the history is full, and
also from fill' = 32 on when warm was 1 as read (after a clean start, see
below). Otherwise they are skipped, prev_metric is set to 0 and the noise
estimate is not updated. Before this step, the number of loud entries of the
history as read is counted for step 4: an entry is loud when its I or its Q
magnitude bit is 1.

**3. Correlation.** With q(j) the value of hist[j] and r(k) = acq_ref[k]
(complex, real part ``[k][0]``), segment s = 0 to 3 gives

``C_s = sum over k = 16s .. 16s+15 of conj(r(k))·q(63 − k)``,

so reference sample 63 meets the newest sample. Entries not yet filled
(q(j) with j >= fill') count as 0, which matters only for fill' below 64. The real and imaginary parts
of C_s fit in 11 bits. From them:

- ``D = sum over s = 0..2 of C_(s+1)·conj(C_s)``, kept in full precision;
- ``|D|~ = max(|D_re|, |D_im|) + (m >> 2) + (m >> 3)`` with
  ``m = min(|D_re|, |D_im|)``, an estimate of the magnitude of D;
- metric ``M = (sum over s of (C_s,re² + C_s,im²) + 2·|D|~) >> 9``,
  15 bits unsigned;
- ``S = C_3``.

The metric adds the magnitude of the differential sum to the non-coherent
energy. When the segments carry a preamble, D is a phase-rotated sum of
their products, so the term recovers part of the gain that the non-coherent
combination loses. The candidate stores ``D_re >> 9`` and ``D_im >> 9``
(14 bits signed each, no saturation needed).

**4. Candidate aging and commit.** If a candidate was held as read, its age
becomes ``a = cand_age + 1``. Then:

- if a = 1, ``cand_plus = M``;
- if a is odd and a >= 5, lead symbol i = (a − 5)/2 is checked. Its sign
  product is α = +1 when bit (i − 1) of ``lead_pat`` equals bit i (for i = 0
  the first bit is ``preamble[31]``) and −1 otherwise. With n = q(0) and
  o = q(2), ``lead_corr += α·(n_im·o_re − n_re·o_im)`` and
  ``lead_energy += n_re² + n_im²``;
- if a >= A, where ``A = 2·(clamp(lead_len, 8, 32) − 7)``, the candidate is
  decided. When 52 or more of the 64 history entries were loud, it passes
  when ``lead_corr >= 0``, and otherwise when
  ``6·lead_corr + lead_energy >= 0``. A passing candidate is committed (see Detection), and steps 5 and 6 are not
  run. A failing candidate is dropped (cand_valid = 0) and the sample goes on
  to step 5 as if no candidate had been held.

**5. Threshold and capture.** With ``Nx = noise·256 + noise_frac`` as read,
the sample crosses the threshold when warm' is 1, fill' is not 32 and
``M·4096 >= acq_thr·Nx``. The first sample evaluated after a clean start
(fill' = 32) never crosses, so that every candidate has a real cand_minus. A crossing sample becomes the candidate when no
candidate is held or when M is greater than cand_metric. Capture sets
cand_valid = 1, cand_age = 0, cand_metric = M, cand_minus = prev_metric as
read, cand_plus = 0, cand_d and cand_s from step 3, and lead_corr and
lead_energy to 0. A held candidate that is not replaced keeps its fields
with cand_age = a and the cand_plus, lead_corr and lead_energy of step 4.
When no candidate is held after this step, cand_valid is 0 and the other
candidate fields keep the values read.

**6. Noise estimate and previous metric.** When no candidate was held as read,
and either warm was 0 as read or fill' = 128, the noise estimate is updated
with the shift ``k = min(noise_shift, floor(log2(fill' − 63)))`` while
warm' is 0 and ``k = noise_shift`` once it is 1:

``Nx' = Nx + ((256·M − Nx) >> k)``, ``noise = Nx' >> 8``,
``noise_frac = Nx' mod 256``.

Then ``prev_metric = M``.

The level estimate and the noise estimate of the common part change only in
search mode. They keep their values through a burst and are where the next
search starts from, while the fraction bits, the history and the fill count
start again from 0 and warm starts at 1. The channel can therefore detect
again 32 samples after fol_mf returns it to search, on a history that is
partly 0. A burst that starts one minimum guard (8 symbols) after a received
burst or after a failed verification is detected. A burst whose preamble
began up to 31 samples before a failed verification returned the channel to
search peaks at fill' 33 or later and can be detected as well, with a metric
that has lost about 3.4 dB when 28 samples are missing. Such a partly seen
preamble also gives a frequency estimate up to about 10% low, because the
partly filled segment is centred closer to the next one. How often these
bursts are detected has not been measured. The noise estimate is left alone
until fill' = 128 after such a clean start, since the history may already
hold the next preamble before then. After a channel reset, warm is 0, the
warm-up shift weights the n-th metric by 2^−floor(log2 n), a power-of-two
approximation of the running mean, and detection waits for fill' = 128 on a
full history.

The lead check tightens in a strong signal because a constant envelope well
above the noise leaves almost no entry with both magnitude bits 0, while
noise leaves about one in three. A correlation sidelobe of a strong preamble,
a false alarm in the data of a missed burst, or a noise candidate whose hold
overlaps the start of a strong burst then needs a positive lead sum, which
a true lead gives with a wide margin. The lead sum of such candidates has
either sign, so the check rejects only about half of them. After a missed
burst the data keeps crossing the threshold and committing, so the next
burst one minimum guard later is then often lost as well. Near the noise
floor fewer than 52 entries are loud and the check stays loose, so that weak
bursts are not dropped.

Detection
~~~~~~~~~

A committed candidate turns the slot's record as follows:

- ``mode = MODE_VERIFY``, ``hold = 1``, ``prof_idx = ch_profile[ch]``,
  ``prof_copy = prof_cur[prof_idx]``;
- ``err_carrier``, ``err_timing`` and ``err_valid`` are cleared;
- the view becomes the track view with the sync slice below and the fade and
  matched-filter slices all 0;
- ``o_hold_acq_valid`` (with the same index and copy) is asserted for one
  cycle in the cycle ``prof_cur`` is read, and ``o_evt_detect`` for one cycle
  later in the slot.

The peak sample of the candidate, n_p, is the one at which reference sample
63 met the newest sample, so with no delay it is t = 31.5. The commit slot
carries sample n_c = n_p + A.

The frequency comes from the angle of D, the phase from the angle of S. Both
angles are computed by the CORDIC below, in units of 2^-16 cycle:

- ``freq = angle(D) · 4096`` (28 bits, 2^-32 cycle per sample, since D
  spans 16 samples);
- ``phase = (angle(16·S)·256 + ((freq·(15 + 2A)) >> 9)) mod 2^24``, the
  phase of segment 3 (centred 7.5 samples before n_p) carried forward to the
  commit sample.

The timing comes from a parabola through the three metrics. With
``num = cand_plus − cand_minus`` and
``den = 2·(2·cand_metric − cand_minus − cand_plus)``,

- q = 0 when num = 0,
- q = 16 when num ≠ 0 and den < 2,
- ``q = min(floor(32·|num| / den), 16)`` otherwise,

and ``δ = q`` if num >= 0, else −q. The peak lies at n_p + δ/32 samples.
A denominator below 2 or a quotient above 16 means that a neighbour of the
captured sample has the larger metric. This happens when the peak arrives
on the last sample before warm becomes 1, or on the first sample evaluated
after a clean start (fill' = 32), so that the next sample is captured with
the peak as cand_minus. The peak is then placed half a sample
toward the larger neighbour. The sync slice is then:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value at detection
   * - marker
     - 1
   * - sym_next
     - 1 if δ < 0, else 0
   * - phase, freq
     - as above
   * - rate, trate
     - 0
   * - pos
     - ``16384·δ`` if δ >= 0, else ``16384·(32 + δ)``
   * - h1, h2, h3
     - 0

The same sample is then processed by fol_sync in the same slot position as
any track-mode sample. Interpolants after detection lie at sample
n_p + δ/32 + j for j = A − 2, A − 1, ..., and those with odd j are symbol
instants. The first strobed interpolant is at t = 24 + LEAD_LEN, the start of
the last eight lead symbols. Interpolants produced in the commit slot and the
two slots after it use a history that is partly 0. This always affects the
first strobed interpolant, and the second one when δ < 0, in which case its
oldest window sample is 0 (a weight of at most 0.07 in the cubic).

**CORDIC.** The angle of a vector (X, Y), each a 16-bit signed integer, is
found by 14 iterations of vectoring. Start with ``x = 4X``, ``y = 4Y``,
``z = 0`` (21-bit x and y, 17-bit z). If X < 0, replace (x, y) by (−x, −y)
and set z = 32768 when Y >= 0, or −32768 when Y < 0. Then for i = 0 to 13:
if y >= 0, ``x, y, z = x + (y >> i), y − (x >> i), z + T(i)``, otherwise
``x, y, z = x − (y >> i), y + (x >> i), z − T(i)``, all updates from the
values before the iteration. T(i) = round(65536·atan(2^−i)/(2π)) gives

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
   * - T(i)
     - 8192
     - 4836
     - 2555
     - 1297
     - 651
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5
     - 3
     - 1

The angle is z mod 2^16 read as a 16-bit signed value. D is fed as
(D_re, D_im) from cand_d, and S as (16·S_re, 16·S_im).

Both angles and the timing division are finished inside the commit slot, so
fol_acq keeps nothing per channel between slots and detections in
consecutive slots never share a pipeline stage. The angles are taken from
the candidate fields in the record rather than from the sample of the commit
slot, which is what allows the whole computation to fit in one slot.

False alarms
~~~~~~~~~~~~

A threshold crossing caused by noise never leaves the search view on its
own. It is held as a candidate while the lead arrives, and the history, the
metrics and the noise estimate keep running. A real preamble that follows
within the hold time replaces the candidate because its metric is larger.
A candidate whose lead symbols contradict the lead pattern is dropped
without losing any history, which rejects preamble-like signals followed by
another lead (a burst of another profile, for example). Only a candidate
that passes the lead check switches the channel to the track view. If it
was still a false alarm, fol_mf rejects it after the lead group and its
four-symbol filter delay, about 24 samples later, and the search restarts
clean and detects again once it has 32 samples of history. The lead check needs the first
LEAD_LEN − 9 lead symbols, which is why LEAD_LEN must be at least 24.

Choose ``acq_thr`` for the false-alarm rate you can afford. The reset
values, a threshold of 4.5 (``acq_thr = 72``) and ``noise_shift = 8``, are
the settings the figures below were measured with. Keep ``noise_shift`` at 6
or more, because a shorter average lets the rising edge of a preamble lift
the estimate above the peak. The noise estimate is scaled to the reference,
so reset the channels after you load a new ``ACQ_REF``.

The figures below were measured on the reference model with the reset
settings, before the lead check tightened in a strong signal, the lax pass
rule moved from 4·lead_corr to 6·lead_corr, the warm-up became a running
mean and detection started on a partly filled history. They have not been
measured again with the present rules. Each burst used the K = 64 profile with ``LEAD_LEN`` = 24 and
``VERIFY_THR`` = 8,192, without fade compensation, and followed 300 to 600
samples of noise from a reset record. Carrier offsets were uniform within the
acquisition range, phase and timing uniform. There were 1,000 bursts at an
Es/N0 of 0 dB and 320,000 samples of noise alone.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Figure
     - Measured
   * - Bursts with no commit within 1.5 samples of the preamble peak
     - 5.1%
   * - Bursts with no job that starts on the first data symbol
     - 21% (12.3% failed verification)
   * - Threshold crossings per sample, noise alone
     - 8.2e-5
   * - Commits per sample, noise alone
     - 6.3e-5 (17 of 20 failed verification)

The misses at the commit are bursts that never crossed, candidates dropped
by the lead check, and noise detections committed shortly before the burst,
which then blocked it.

The lead check is differential on 2-bit samples, so at low SNR it is weak.
Near the noise floor its pass rule only rejects leads that correlate clearly
negatively with the pattern, so that it does not lose real bursts at an
Es/N0 near 0 dB. The loose rule is 6·lead_corr + lead_energy >= 0 rather
than 4·lead_corr + lead_energy >= 0, because the factor 4 passed a noise
candidate in the reduced load case that then verified on the following
preamble and lost the burst. The factor 6 drops somewhat more real bursts
near 0 dB (a lead check loss of about 1.3% instead of 0.5% at 1 dB, measured
on a simplified model only). On the reduced load case (K = 64, two bursts a
channel at the minimum guard, 256 noise samples ahead of the first) the
present rules missed none of 768 bursts at an Es/N0 of 14 dB, where the
earlier rules missed 13, and 293 of 1,280 bursts at 1 dB, where the earlier
rules missed 295. The difference at 1 dB is within the spread of the
measurement. Acquisition is far from the requirement of at most 1% missed
bursts at the Eb/N0 of 0.5 dB synchronization loss, about 4.5 dB at
K = 1,024 (Es/N0 near 0.8 dB). Most of
the protection against noise then comes from the threshold, and the
differential term of the metric is there to lower the false-alarm rate at a
given detection rate. The lead check sees α, not p, so a lead pattern and
its complement are checked alike, and the check does not depend on the
carrier phase or on a frequency offset within the acquisition range.

Synchronization, sample by sample
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

fol_sync runs when the token holds a sample (``valid`` set, ``is_reset``
clear) and ``mode`` is ``MODE_VERIFY`` or ``MODE_TRACK``. In every other
slot it sets ``interp_cnt``, ``interp_strobe``, ``interp``, ``freq_est`` and
``timing_est`` to 0 and leaves the record alone. When it runs, the steps
below are taken in this order.

**1. Loop update.** When ``err_valid`` is 1, with ec = ``err_carrier``,
et = ``err_timing``, R = min(``doppler_rate_max``, 2047) and the carrier
shifts of this sample

- ``kp = min(carrier_kp + n, 15)``, ``ki = min(carrier_ki + 2·n, 15)`` and
  ``kr = carrier_kr + 3·n``, where n is 0 while ``sym_cnt`` (as read) is
  below 136, 1 from 136 to 263 and 2 from 264 on,

the state is updated as follows:

- ``rate = clamp(rate + ((ec·2^14) >> kr), −R, R)``
- ``freq = sat_28(freq + ((ec·2^22) >> ki) + rate)``, with the new rate
- ``phase = (phase + ((ec·2^14) >> kp)) mod 2^24``
- ``trate = sat_12(trate + ((et·2^10) >> timing_ki))``
- ``pos = clamp(pos + ((et·2^10) >> timing_kp), 0, 2^20 − 1)``

and ``err_valid`` is cleared in the record. When ``err_valid`` is 0 the
state is unchanged by this step.

The registers set the loop for pull-in, while the frequency error left by
acquisition (up to about 0.006 cycle per symbol at Es/N0 = 3 dB) is removed.
fol_mf writes its first error term at strobe 8, so n steps up 128 and 256
symbols later. Each step narrows the proportional path by a factor of two
and the integral path by four, which keeps the damping, and moves the rate
path by eight, which keeps its margin against the other two. The loop is
third order and stays stable while kr + 8 > kp + ki, which the reset values
(4, 10, 14) meet by 8 at every step. The clamp R bounds how far the rate
integrator walks on noise, so keep it near the largest drift you expect.
The reset value of 64 allows 2·64·2^-32 cycle per symbol². A drift above R
is still followed by the second-order part of the loop, with a phase lag of
about drift/2^(1 − ki) cycle.

**2. Derotation.** With ``idx = phase[23:16]``, ``c = COS(idx)`` and
``s = SIN(idx)``, where ``COS(i) = round(16383·cos(2πi/256))`` and
``SIN(i) = round(16383·sin(2πi/256))`` (no value of either is within 0.001
of a rounding tie),

``d_re = sat_10((x_I·c + x_Q·s + 2^15) >> 16)``,
``d_im = sat_10((x_Q·c − x_I·s + 2^15) >> 16)``.

The derotated sample is about a quarter of the input. A component above
about 1,440 in magnitude saturates.

**3. Interpolation.** The window is s0 = h3, s1 = h2, s2 = h1 and s3 = d,
oldest first. With ONE = 2^19 and ``step = ONE + trate``, interpolants are
emitted while pos < ONE, at most two:

- emit one interpolant with ``μ = pos[18:9]`` (10 bits), then
  ``pos = pos + step``;
- if pos < ONE still, emit a second one the same way.

Then ``pos = pos − ONE`` if pos >= ONE. An interpolant at μ lies between s1
and s2, at fraction μ/1024 of a sample after s1. It is computed, for real
and imaginary parts alike, as

- ``a3 = −s0 + 3·s1 − 3·s2 + s3``
- ``a2 = 3·s0 − 6·s1 + 3·s2``
- ``a1 = −2·s0 − 3·s1 + 6·s2 − s3``
- ``v2 = ((a3·μ) >> 10) + a2``
- ``v1 = ((v2·μ) >> 10) + a1``
- ``y = sat_16(16·s1 + ((v1·μ·2731 + 2^19) >> 20))``

which is the cubic Lagrange interpolant through the four samples scaled by
16. Each emitted interpolant k (0 first) sets ``interp[k]``, sets bit k of
``interp_strobe`` to sym_next, and then inverts sym_next. ``interp_cnt`` is
the number emitted (0, 1 or 2), and entries not emitted are 0.

**4. Advance.** ``phase = (phase + (freq >> 8)) mod 2^24``, and h3, h2, h1
take h2, h1, d. The marker is written as 1 and the reserved bits as 0.

**5. Estimates.** ``freq_est = freq[27:12]`` (signed, 2^-20 cycle per
sample) and ``timing_est`` is trate sign-extended to 16 bits (2^-19 sample
per sample), both after step 1.

With trate limited to ±2,047, step lies within ±0.4% of one sample, so a
sample gives two interpolants only when pos is below 2,047 on entry and none
only when pos is ONE or more on entry. interp_cnt therefore differs from 1
only where pos wraps.

Interface to fol_mf
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Meaning
   * - ``interp[k]``
     - derotated, interpolated sample (``iq_t``), about 4 times the input
       scale (1 LSB = 1/4 of an input LSB at unit NCO gain)
   * - ``interp_strobe[k]``
     - interp[k] is at an integer t, the h0 peak of symbol t − 2
   * - ``err_carrier``
     - phase of the derotated signal minus its ideal phase, 2^-10 cycle
       (±512 is ±π); a positive value advances the NCO phase
   * - ``err_timing``
     - time of the true symbol instant minus the strobed interpolant's time,
       2^-10 symbol; a positive value delays later interpolants
   * - ``err_valid``
     - set by fol_mf when it writes new error terms, cleared by fol_sync when
       it uses them in the channel's next slot

fol_sync applies an error term in the channel's next slot, before that
slot's derotation, so a term written for sample n first affects sample n + 1.
fol_mf returns a channel to search by writing ``mode = MODE_SEARCH``. It
need not touch the view, because the sync slice's marker bit makes the next
search start clean.

Slot timing
~~~~~~~~~~~

Both units capture their input token on ``i_slot``. The output token is
formed from that input and the unit's result registers, and it is final
from the cycle given below until the next ``i_slot``.

fol_acq quantizes the sample in the first cycle, correlates eight reference
samples per cycle over the next eight cycles, squares and cross-multiplies
each segment as it completes, and compares the metric with the threshold in
cycle 11. At a commit the two angles (one CORDIC iteration per cycle, the
two vectors in parallel) and the 5-bit timing division run from the first
cycle on the candidate fields read from the record. The output token is
final from cycle 17. ``o_hold_acq_valid`` is asserted in cycle 0, the cycle
in which ``prof_cur`` is read, so that a commit can never find the copy free
after a channel has taken it. ``o_evt_detect`` is asserted in cycle 18.

fol_sync updates the loops in cycles 0 and 1, derotates with four
multipliers in cycles 2 and 3 and runs the Horner steps of the two
interpolants on one multiplier per component in cycles 5 to 10. Its output
token is final from cycle 12.

Neither unit keeps any per-channel state between slots.
