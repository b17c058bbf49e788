Acquisition and synchronization
-------------------------------

Acquisition has two stages. In search mode fol_acq correlates the last 64
samples of a channel with the preamble reference that you load into
``ACQ_REF``, in four segments of 16 samples, and combines the segments
coherently over a bank of frequency hypotheses. The best hypothesis gives a
squared correlation coefficient, which is compared with a threshold. A
crossing becomes a candidate, a larger value replaces it, and a candidate
that has stayed the largest for 12 samples is committed. fol_acq then writes
the carrier frequency, phase and timing it found into the track view and
hands the channel to fol_sync in lead mode. The second stage runs in fol_mf,
which correlates the matched-filter outputs of the lead symbols at full
precision with the profile's lead pattern and either keeps the burst or
returns the channel to search (see the verification section of fade
compensation and matched filter).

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
Systems Using Iterative Decoding", section 2.1.2). Lead symbol l is burst
symbol 32 + l.

Acquisition range
~~~~~~~~~~~~~~~~~

fol_acq acquires a burst with a carrier frequency offset of up to ±0.02
cycle per symbol (±2% of the symbol rate), any carrier phase and any timing
offset. The carrier loop follows a Doppler rate up to ``doppler_rate_max``
from there. The symbol clock of a burst may differ from the nominal
50 ksym/s by up to ±100 ppm, terminal crystal and Doppler together, and the
timing loop follows it through the whole burst.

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
     - unsigned, 8 fraction bits
     - detection threshold on the squared correlation coefficient (bits 7:0
       are used, reset 49)
   * - ``noise_shift``
     - 0 to 15
     - averaging shift of the noise floor level (reset 8)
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
half away from zero. The statistic below is a correlation coefficient, so
its threshold does not depend on the scale of the reference or of the input.

fol_acq uses no profile field. The profile captured at detection is index
``ch_profile[ch]`` and copy ``prof_cur[ch_profile[ch]]``, read in the commit
slot. fol_ingress reads ``ch_profile[ch]`` when it issues the token and
passes it in ``prof_sel``, so fol_acq sees the select of the cycle before its
slot starts.

Record fields
~~~~~~~~~~~~~

fol_acq reads and writes ``mode``, ``hold``, ``prof_idx``, ``prof_copy``,
``level`` and ``noise`` of the common part, and the whole view while the
channel is in search mode. At detection it also clears ``sym_cnt``,
``err_carrier``, ``err_timing``, ``err_valid`` and ``vfy``, and writes the
whole view once, when it switches the channel to the track view. In search
mode ``noise`` holds the noise floor level F, unsigned with 4 fraction bits
(12 integer bits), and ``level`` the level estimate L. Both keep their
values from detection to the end of the burst. fol_sync reads and writes the
sync slice (the top 160 bits of the track view) and reads ``level``,
``err_carrier``, ``err_timing`` and ``err_valid``.

The search view is laid out as follows (view bits, 415 is the top bit of the
view). Metric fields are 16-bit unsigned.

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
   * - warm
     - 145
     - the floor level has settled and detection is allowed
   * - cand_valid
     - 144
     - a candidate is held
   * - cand_age
     - 143:140
     - samples since the candidate's peak
   * - cand_h
     - 139:137
     - hypothesis of the candidate plus 3 (0 to 6)
   * - prev_metric
     - 136:121
     - metric M of the previous sample
   * - cand_metric
     - 120:105
     - M at the peak
   * - cand_minus, cand_plus
     - 104:73
     - M one sample before the peak and one after, cand_minus on top
   * - cand_lo, cand_hi
     - 72:41
     - M_h of hypotheses h − 1 and h + 1 at the peak, cand_lo on top
   * - cand_v_re, cand_v_im
     - 40:13
     - combined correlation Vq of the peak, 14 bits signed each
   * - noise_frac
     - 12:6
     - extra fraction bits of the floor level
   * - cand_quiet
     - 5
     - the candidate was captured with no burst in sight
   * - reserved
     - 4:0
     - 0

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
were 0 except warm, which is 1, and it replaces ``level`` with
``noise >> 4`` before step 1. This is how the search view starts clean
after fol_mf returns the channel to search, after a burst or a failed
verification. The idle record (all zeros) is a clean search view with warm 0
and a floor level of 0.

Acquisition, sample by sample
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

fol_acq passes a token unchanged when it is empty, when ``is_reset`` is set
or when ``mode`` is not ``MODE_SEARCH``. Otherwise it runs the steps below
on the sample (x_I, x_Q), in this order, on the search view as read (or the
clean view above). Values written back are those after the last step.

**1. Quantization and level.** For each component,
``mag = min(|x|, 2047)``. The component's magnitude bit is 1 when
``mag >= level`` (the common field as read, or the restarted value of a
clean start) and its sign bit is 1 when x < 0. The level then follows the
mean magnitude. With ``m = (mag_I + mag_Q) >> 1`` and
``Lx = level·32 + level_frac``,

``Lx' = Lx + ((32·m − Lx) >> 5)``, ``level = Lx' >> 5``,
``level_frac = Lx' mod 32``.

While warm as read is 1 and ``fill + 1`` is less than 8, ``Lx' = Lx`` and
the level keeps its value. L below is the new ``level``.

**2. History.** hist[j] takes hist[j − 1] for j = 63 down to 1, and hist[0]
takes the new code. ``fill' = min(fill + 1, 128)``, and warm becomes 1 when
fill' = 128 (warm' below is its value after this step). Steps 3 to 6 run
only when fill' is 64 or more, so that the history is full. Otherwise
prev_metric is set to 0 and the sample goes on to step 7.

**3. Segment correlation.** With q(j) the value of hist[j] and
r(k) = acq_ref[k] (complex, real part ``[k][0]``), segment s = 0 to 3 gives

``C_s = sum over k = 16s .. 16s+15 of conj(r(k))·q(63 − k)``,

so reference sample 63 meets the newest sample. The parts of C_s fit in
11 bits. The history energy and the reference energy are

``E_q = sum over j of (q_re(j)² + q_im(j)²)`` (128 to 1,152) and
``R = sum over k of (r_re(k)² + r_im(k)²)``,

and ``X = R·E_q``.

**4. Hypothesis bank.** Hypothesis h stands for a carrier offset of
h·3/1024 cycle per sample (0.00586 cycle per symbol), so that segment s
turns by h·(2s − 3)·3/128 cycle against the preamble centre. The bank
removes that turn and sums the segments. With the sums and differences

``A = C_0 + C_3``, ``B = C_0 − C_3``, ``E = C_1 + C_2``, ``G = C_1 − C_2``

(complex, 12-bit parts) and the constants of the table below, hypothesis 0
gives ``V = 128·(A + E)``, and hypothesis h ≠ 0, with σ the sign of h,
(c1, s1) = ``W(|h|)`` and (c3, s3) = ``W(3·|h|)``, gives

``V_re = c3·A_re + c1·E_re − σ·(s3·B_im + s1·G_im)``

``V_im = c3·A_im + c1·E_im + σ·(s3·B_re + s1·G_re)``.

W(a) = (round(128·cos(2π·3a/128)), round(128·sin(2π·3a/128))), no value of
which is within 0.01 of a rounding tie:

.. list-table::
   :header-rows: 1

   * - a
     - 1
     - 2
     - 3
     - 4
     - 6
     - 9
     - 12
   * - cos part
     - 127
     - 122
     - 116
     - 106
     - 81
     - 31
     - −25
   * - sin part
     - 19
     - 37
     - 55
     - 71
     - 99
     - 124
     - 126

The parts of V fit in 21 bits. Each hypothesis h = −4 to 4 then gives

``Vq = V >> 7`` (each part, 14 bits signed),
``P_h = Vq_re² + Vq_im²`` and ``M_h = P_h >> 11`` (16 bits unsigned).

The metric of the sample is ``M = max of M_h over h = −3 .. 3`` and h* is
the lowest h in −3 to 3 with M_h = M. Hypotheses −4 and 4 only serve as the
neighbours of ±3 in the frequency estimate. The squared correlation
coefficient of the best hypothesis is about 2048·M/X, at most 1.

**5. Candidate aging and commit.** If a candidate was held as read, its age
becomes ``a = cand_age + 1``. If a = 1, ``cand_plus = M``. If a = 12 and
either cand_quiet is 0 or ``level`` as read (the restarted value after a
clean start) is at most 2·F, with F = ``(noise + 8) >> 4`` as read, the candidate
is committed (see Detection) and steps 6 and 7 are not run. If a = 12,
cand_quiet is 1 and ``level`` as read is above 2·F, the candidate is dropped
(cand_valid = 0) and step 6 runs as if no candidate were held. Step 7 still
counts the candidate as held as read.

**6. Threshold and capture.** With F = ``(noise + 8) >> 4`` as read, the sample
crosses the threshold when warm' is 1, fill' is 65 or more, and both

``M·2^19 >= acq_thr[7:0]·X`` and

``M·2^16·L² >= 13·X·max(L² − F², 0)``

hold. The first is the detection threshold, a squared correlation
coefficient of acq_thr/256. The second is the strong-signal floor, a
coefficient of (13/32)·(1 − F²/L²), which rises toward 0.41 as the level
rises above the noise floor (see the detection budget in the architecture
document). The first sample evaluated after a clean start (fill' = 64)
never crosses, so that every candidate has a real cand_minus.

A crossing sample becomes the candidate when no candidate is held or when M
is greater than cand_metric. Capture sets cand_valid = 1, cand_age = 0,
cand_metric = M, cand_minus = prev_metric as read, cand_plus = 0,
cand_h = h* + 3, cand_lo = M_(h*−1), cand_hi = M_(h*+1), cand_v = Vq of
h* and cand_quiet = 1 if ``L² <= 2·F²``, else 0. A held candidate that is
not replaced keeps its fields with
cand_age = a and the cand_plus of step 5. When no candidate is held after
this step, cand_valid is 0 and the other candidate fields keep the values
read.

**7. Floor level and previous metric.** When no candidate was held as read,
and either warm was 0 as read or fill' = 128, the floor level follows the
level estimate on the accumulator ``Nx = noise·128 + noise_frac``:

``Nx' = Nx + ((2048·L − Nx) >> k)``, ``noise = Nx' >> 7``,
``noise_frac = Nx' mod 128``.

With F = ``(noise + 8) >> 4`` as read, a burst is in sight when warm was 1 as read
and ``L² > 2·F²``. Then k = 15, so the floor level rises slowly. Otherwise
``k = noise_shift`` once warm' is 1 and
``k = min(noise_shift, floor(log2(fill')))`` while it is 0.

Then ``prev_metric = M`` (0 when step 3 did not run).

The level estimate and the floor level of the common part change only in
search mode. The floor level keeps its value through a burst and is where
the next search starts from. The level estimate restarts from the floor
level and holds it for the first seven samples, which cover the rest of the
guard tone of the burst that ended. The fraction bits, the history and the
fill count start again from 0 and warm starts at 1. After a clean start the
channel can therefore detect again from fill' = 65, on a full history. The
floor level is left alone until fill' = 128 after such a clean start, since
the history may already hold the next preamble, so bursts at the minimum
guard never move it. After a channel reset, warm is 0, the warm-up shift weights
the n-th level by about 2^−floor(log2 n), and detection waits for
fill' = 128.

A burst whose preamble started before a clean start is not seen whole by
the history. Its later correlation values are compared with the threshold
like any others, and a commit on them fails verification in most cases.

Detection
~~~~~~~~~

A committed candidate turns the slot's record as follows:

- ``mode = MODE_LEAD``, ``hold = 1``, ``prof_idx = ch_profile[ch]``,
  ``prof_copy = prof_cur[prof_idx]``;
- ``sym_cnt``, ``err_carrier``, ``err_timing``, ``err_valid`` and ``vfy``
  are cleared, ``level`` is written with its value after step 1 and
  ``noise`` keeps the value read;
- the view becomes the track view with the sync slice below and the fade and
  matched-filter slices all 0;
- ``o_hold_acq_valid`` (with the same index and copy) is asserted for one
  cycle in the cycle ``prof_cur`` is read, and ``o_evt_detect`` for one cycle
  later in the slot.

The peak sample of the candidate, n_p, is the one at which reference sample
63 met the newest sample, so with no delay it is t = 31.5. The commit slot
carries sample n_c = n_p + 12.

The frequency comes from a parabola through the metrics of the three
hypotheses around h*, and the timing from a parabola through the metrics of
the three samples around the peak. Both use the quotient rule below. With
(m−, m0, m+) three metrics, ``num = m+ − m−`` and
``den = 2·(2·m0 − m− − m+)``,

- q = 0 when num = 0,
- q = 16 when num ≠ 0 and den < 2,
- ``q = min(floor(32·|num| / den), 16)`` otherwise,

and the offset is q if num >= 0, else −q, in 1/32 of the step. A denominator
below 2 or a quotient above 16 means that a neighbour has the larger metric,
and the estimate is placed half a step toward it. This happens at the edge
hypotheses and when the peak arrives on the first sample evaluated after a
clean start.

- δ_f is the offset of (cand_lo, cand_metric, cand_hi), and
  ``freq = (32·(cand_h − 3) + δ_f)·393216`` (2^-32 cycle per sample, at most
  ±0.0205 cycle per symbol);
- ψ is the angle of (cand_v_re, cand_v_im) by the CORDIC below, in units of
  2^-16 cycle, the carrier phase at the preamble centre 43.5 samples before
  n_c, and ``phase = (ψ·256 + ((freq·87) >> 9)) mod 2^24``;
- δ is the offset of (cand_minus, cand_metric, cand_plus), and the peak lies
  at n_p + δ/32 samples.

The sync slice is then:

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
n_p + δ/32 + j for j = 10, 11, ..., and those with odd j are symbol
instants. The first strobed interpolant (j = 11) is at t = 37, the h0 peak
of lead symbol 3, and strobe u of the burst is the h0 peak of lead symbol
3 + u. Interpolants produced in the commit slot and the two slots after it
use a history that is partly 0. This always affects the first strobed
interpolant, and the second one when δ < 0, in which case its oldest window
sample is 0 (a weight of at most 0.07 in the cubic).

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

The angle is z mod 2^16 read as a 16-bit signed value. The vector of the
phase is (cand_v_re, cand_v_im) sign-extended to 16 bits.

The angle, both quotients and the phase carry are finished inside the commit
slot from the candidate fields read from the record, so fol_acq keeps
nothing per channel between slots.

False alarms and verification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A threshold crossing caused by noise never leaves the search view on its
own. It is held as a candidate for 12 samples, and a real preamble that
peaks within that time replaces it because its metric is larger. A
candidate that stays the largest is committed, and fol_mf then checks the
lead. A false alarm fails there at strobe 13 of verify mode, 2·(LEAD_LEN + 1)
samples after the commit, and the search restarts clean and can detect
again 65 samples later. The detection budget in the architecture document
gives the resulting rates and the time a false candidate blinds the channel.

Choose ``acq_thr`` for the false-alarm rate you can afford. The reset
values, a threshold of 49/256 and ``noise_shift`` = 8, are those the link
measurements were made with. Keep ``noise_shift`` at 6 or more, because the
floor level must not follow the rise of the level in a preamble.

Lead mode
~~~~~~~~~

From detection the burst is in ``MODE_LEAD`` (mode value 3) and then in
``MODE_VERIFY`` until its verification. In lead mode ``sym_cnt`` counts the strobes u from
0 at detection. fol_sync runs as in verify mode, fol_fade passes the token
unchanged, and fol_mf filters the lead and accumulates the verification sum.
After the strobe with u = LEAD_LEN − 14 fol_mf writes ``mode = MODE_VERIFY``
and ``sym_cnt = 0``, so that strobe s = 0 of verify mode is the h0 peak of
lead symbol LEAD_LEN − 10, as the fade and matched-filter section expects.

Synchronization, sample by sample
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

fol_sync runs when the token holds a sample (``valid`` set, ``is_reset``
clear) and ``mode`` is ``MODE_LEAD``, ``MODE_VERIFY`` or ``MODE_TRACK``. In every other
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
acquisition (about 0.002 cycle per symbol RMS at the operating point of the
detection budget) is pulled in on the known lead symbols and the pilots. fol_mf writes its first error
term at lead-mode strobe 8, and ``sym_cnt`` restarts from 0 in verify mode,
so n steps up 136 and 264 symbols after the start of verify mode. Each step narrows the proportional path by a factor of two
and the integral path by four, which keeps the damping, and moves the rate
path by eight, which keeps its margin against the other two. The loop is
third order and stays stable while kr + 8 > kp + ki, which the reset values
(4, 10, 14) meet by 8 at every step. The clamp R bounds how far the rate
integrator walks on noise, so keep it near the largest drift you expect.
The reset value of 64 allows 2·64·2^-32 cycle per symbol². A drift above R
is still followed by the second-order part of the loop, with a phase lag of
about drift/2^(1 − ki) cycle.

**2. Derotation and gain.** The burst's gain comes from L = ``level``. With
L' = max(L, 16), p the bit position of the leading one of L' (4 to 11) and
f = bits p − 1 to p − 3 of L', the gain is G = T(f)·2^e/128 with e = 8 − p and
T(f) = round(3712/(17 + 2f)):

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

With ``idx = phase[23:16]``, ``COS(i) = round(16383·cos(2πi/256))`` and
``SIN(i) = round(16383·sin(2πi/256))`` (no value of either is within 0.001
of a rounding tie), ``c = (COS(idx)·T(f) + 64) >> 7``,
``s = (SIN(idx)·T(f) + 64) >> 7`` and r = 16 − e,

``d_re = sat_10((x_I·c + x_Q·s + 2^(r−1)) >> r)``,
``d_im = sat_10((x_Q·c − x_I·s + 2^(r−1)) >> r)``.

G·L lies between 436 and 491 for every L from 16 to 2,047, so the derotated
sample has about the same level for every burst. A burst at 512 LSB and Es/N0 0.8 dB has L
near 464 and gets T = 128 and e = 0, which leaves the derotated sample at a
quarter of the input.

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
     - derotated, interpolated sample (``iq_t``), 4·G times the input scale
       at unit NCO gain, with G the burst's gain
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

fol_acq quantizes the sample in cycle 0 and correlates eight reference
samples per cycle in cycles 1 to 8. It forms the segment sums in cycle 9,
runs the hypothesis bank one pair of hypotheses (h and −h share their
products) per cycle in cycles 10 to 13, squares each pair a cycle later,
picks the best hypothesis in cycle 15 and tests the threshold and the floor
in cycles 16 and 17. One shared multiplier forms the level and floor squares,
X and the threshold and floor products in the cycles in between. At a
commit the angle (one CORDIC iteration per cycle), the two 5-bit divisions
and the phase carry run from the first cycle on the candidate fields read
from the record. The output token is final from cycle 19.
``o_hold_acq_valid`` is asserted in cycle 0, the cycle in which ``prof_cur``
is read, so that a commit can never find the copy free
after a channel has taken it. ``o_evt_detect`` is asserted in cycle 18.

fol_sync updates the loops and finds the gain in cycles 0 and 1, scales
the cosine and then the sine on one multiplier in cycles 2 and 3, forms the
derotation products on two multipliers in cycles 3 and 4, rounds in cycle 5
and runs the Horner steps of the two interpolants on one multiplier per
component in cycles 7 to 12. Its output token is final from cycle 14.

Neither unit keeps any per-channel state between slots.
