Fade compensation and matched filter
------------------------------------

fol_fade and fol_mf turn the interpolants of fol_sync into one 6-bit channel
LLR per spilled symbol. fol_fade estimates the complex channel gain from the
lead group and the pilot groups and multiplies every interpolant by the
conjugate of its current estimate, the premultiply form of the adaptive
matched filter in the thesis "Reduced-Complexity Coded GMSK Systems Using
Iterative Decoding", section 5.2.4. fol_mf runs a 16-tap filter with the
coefficients you load into ``MF_COEF``, rotates each symbol onto the real
axis, checks the detection at the end of the lead group, estimates the SNR
and scales the soft values to LLRs. It also writes the carrier and timing
error terms that fol_sync uses.

fol_fade exists only in the default build (``FADE_EN = 1``). Without it,
fol_mf takes fol_sync's token directly, and nothing in fol_mf reads the fade
slice.

Neither unit keeps any per-channel state between slots. Everything a channel
carries from one slot to the next is in its record, so a sample token that
follows its channel's reset token in flight and starts from the idle record
is handled exactly as the first sample after that reset.

The notation is that of the acquisition and synchronization section:
integers throughout, ``>>`` an arithmetic right shift (rounding toward minus
infinity), ``sat_n(v)`` a clamp to the n-bit two's-complement range and
``clamp(v, lo, hi)`` a clamp to [lo, hi]. Pattern bits follow the burst
format, so lead(i) and pilot(i) below are +1 when bit i of the profile's
lead or pilot pattern is 0 and −1 when it is 1.

Symbol numbering
~~~~~~~~~~~~~~~~

Both units count the strobed interpolants of a burst in the ``sym_cnt``
field of the record's common part, as it arrives at the unit. fol_mf adds 1
for every strobed interpolant. fol_sync emits at most one strobed
interpolant per slot, so the count is the same for every interpolant of a
slot.

A burst starts in lead mode (``MODE_LEAD``), where the count u is 0 at
detection and strobe u is the h0 peak of lead symbol 3 + u. fol_fade does not
run in lead mode. After the strobe with u = LEAD_LEN − 14, fol_mf switches
the channel to ``MODE_VERIFY`` and restarts the count, which is called s
from then on. Strobe s is the h0 peak of burst symbol b = 22 + LEAD_LEN + s
(burst symbols count from the first preamble symbol), so the last lead
symbol is strobe 9, and the first data symbol strobe 10. fol_mf's output for
a strobe belongs to the symbol four symbols back, lead symbol u − 1 in lead
mode and symbol b − 4 afterwards, so its first data symbol comes out at
strobe 14.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Strobe s
     - Symbol
     - Use
   * - u = 0 to 5
     - lead 3 to 8
     - mf fills
   * - u = 6 to LEAD_LEN − 14 (mf output)
     - lead 5 to LEAD_LEN − 15
     - mf SNR statistics and verification sum from u = 6, error terms from
       u = 8
   * - s = 0
     - lead LEAD_LEN − 10
     - fade ignores it
   * - s = 1 to 8
     - lead LEAD_LEN − 9 to LEAD_LEN − 2
     - fade's lead estimate
   * - s = 9
     - lead LEAD_LEN − 1
     - fade starts extrapolating
   * - s = 0 to 13 (mf output)
     - lead LEAD_LEN − 14 to LEAD_LEN − 1
     - mf statistics, error terms and verification sum, verification at
       s = 13
   * - 14 + j (mf output)
     - spilled symbol j
     - LLR output, j = 0 to S − 1

The quarter-turn rotation of the Laurent symbol of burst symbol b is
j^(b+1). Both units remove it with the rotation index
``r = (s + LEAD_LEN + 3) mod 4``, or ``r = u mod 4`` in lead mode, and the map
below (the four-symbol delay of the filter does not change r).

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - r
     - real part u_re
     - imaginary part u_im
   * - 0
     - v_re
     - v_im
   * - 1
     - v_im
     - −v_re
   * - 2
     - −v_re
     - −v_im
   * - 3
     - −v_im
     - v_re

For spilled index j (from 0), the segment and position are found by one
division, ``seg = floor(j/(D + P))`` and ``pos = j − seg·(D + P)``. The
symbol is a pilot when pos >= D and its pilot index is pos − D. Otherwise it
is a data symbol with data position ``m = seg·D + pos``. With
``N = 2·(K + 20)``, a burst spills S = N + P·floor((N − 1)/D) symbols and
the last one is the data symbol with m = N − 1. Both units compute the
division in every slot with a shift-and-subtract divider, so no position
counter is kept in the record.

Interface to fol_sync
~~~~~~~~~~~~~~~~~~~~~

The units rely on these properties of fol_sync's output, which its section
defines:

- interpolants alternate between symbol instants and half-symbol instants;
- ``interp[0]`` is earlier than ``interp[1]``;
- the first strobe after detection is the peak of lead symbol 3;
- fol_sync's gain brings every burst to about the same level. The
  noise-free magnitude of an interpolant is about 2,048 for a burst at
  Es/N0 0.8 dB and rises to about 3,300 at high SNR, where less of the
  level estimate is noise. The scaling below is chosen for 2,048. At about
  twice that level the matched-filter history starts to saturate.

fol_mf writes the error terms that fol_sync reads, in the units of the
fol_sync section (2^-10 cycle and 2^-10 symbol).

Fade compensation
~~~~~~~~~~~~~~~~~

fol_fade runs when the token is valid, ``is_reset`` is clear, ``mode`` is
``MODE_VERIFY`` or ``MODE_TRACK`` and ``interp_cnt`` is not 0. Otherwise it
passes the token unchanged. It changes only ``interp[0]`` and ``interp[1]``
of the token and its own slice of the record.

**State.** The fade slice holds the gain estimate g (13-bit signed real and
imaginary parts), the slope (7-bit signed parts, in units of one LSB of g
per symbol) and the group accumulator a (12-bit signed parts). The idle
slice (all 0) is the state at detection.

**Per interpolant.** For k = 0, then k = 1 if ``interp_cnt`` is 2, with
x = ``interp[k]`` as received:

1. Premultiply with the current g:

   ``interp[k].re = sat_16((g_re·x_re + g_im·x_im + 512) >> 10)``

   ``interp[k].im = sat_16((g_re·x_im − g_im·x_re + 512) >> 10)``

2. If bit k of ``interp_strobe`` is set, run the strobe update below on the
   received x. An interpolant after the strobe in the same slot is
   premultiplied with the updated g.

**Strobe update.** Let v = x rotated by index r (table above) and
``q = clamp((v + 64) >> 7, −63, 63)`` for each part. The strobe is a known
symbol that the estimate uses in two cases:

- strobes 1 to 8 are lead symbols. The lead index is
  l = LEAD_LEN − 10 + s, the signs are c = lead(l) and
  e = lead(l + 1) − lead(l − 1), and the count is n = s;
- from strobe 10 on, j = s − 10 is split as above. The strobe is a group
  pilot when pos >= D and (seg + 1)·D < N, that is a pilot of a group that
  data symbols follow. With the pilot index i = pos − D, c = pilot(i),
  e = nb(i + 1) − nb(i − 1) and n = i + 1, where nb(x) is pilot(x) for
  0 <= x <= P − 1 and 0 otherwise. A data neighbour is unknown, so it
  counts as 0. When ``fade_gain`` is 0, only the interior pilots
  (1 <= i <= P − 2) are group pilots, with n = i, and the last of them
  (i = P − 2) ends the group.

Every other strobe leaves the accumulator alone. At a known symbol the
correlation with the pilot waveform, whose neighbour terms are approximated
by a quarter of the main term, is added:

``a_re = sat_12(a_re + c·q_re + t(e, q_im))``

``a_im = sat_12(a_im + c·q_im − t(e, q_re))``

where e is −2 to 2, ``t(e, v) = (e/2)·(v >> 1)`` for even e and
``t(e, v) = e·(v >> 2)`` for odd e. The group estimate of the n known symbols so far is
``G = sat_13((a·RECIP(n) + 32) >> 6)`` per part, with RECIP(n) =
round(4096/n):

.. list-table::
   :header-rows: 1

   * - n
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
     - 14
     - 15
     - 16
   * - RECIP(n)
     - 4096
     - 2048
     - 1365
     - 1024
     - 819
     - 683
     - 585
     - 512
     - 455
     - 410
     - 372
     - 341
     - 315
     - 293
     - 273
     - 256

The estimate then moves as follows, after the accumulation, with
``rnd(v, k) = (v + (2^k >> 1)) >> k`` (rounding to nearest):

- strobe 0: nothing changes;
- strobes 1 to 8: g = G and slope = 0, so the lead samples are compensated
  with the running lead estimate. At strobe 8 the accumulator is cleared
  after use, and G seeds the estimate;
- from strobe 9 on, the prediction is ``h = sat_13(g + slope)`` per part.
  At the group pilot that ends a group, with the residual r = G − h,
  ``slope = clamp(slope + rnd(r, fade_shift), −Smax, Smax)``,
  ``g = sat_13(h + rnd(r, fade_gain))`` and the accumulator is cleared. At
  every other strobe g = h.

``fade_gain`` is bits 11:8 and ``Smax = min(fade_slope_max[7:0], 63)`` is
taken from bits 7:0 of ``fade_slope_max``. The reset value (``fade_gain`` = 3,
Smax = 0) holds g constant between pilot groups and moves it an eighth of the
way to each new group estimate. This averages the group estimates of about
eight groups, which keeps the cost of the stage in AWGN small while g still
follows a fade whose coherence time is long against the group spacing.

With Smax above 0 the stage extrapolates along a slope. The pair
(``fade_gain``, ``fade_shift``) then forms a second-order loop over the
groups, and you must keep it stable and damped: use ``fade_gain`` 0 to 3 and
``fade_shift`` at least ceil(log2(D + P)) + 1 + 2·``fade_gain``. G is the
mean over the group, centred about (P − 1)/2 symbols before the strobe that
updates g, so a ramp leaves h that far behind. Profiles with P of 1 or 2 see
data neighbours on both sides of most pilots, which turns their group
estimates by up to 27° at any SNR. Use ``fade_gain`` of 2 or more with them.
With ``fade_gain`` = 0 these profiles have no group pilots. P = 0 never
updates g after the lead.

A gain estimate of exactly 0 + 0j, which is what the idle slice holds until
strobe 1, is replaced by 1024 + 0j in step 1, so those interpolants pass
through unchanged. fol_acq's phase estimate has already turned the signal
near the real axis, and 1024 is close to the nominal g.

At a nominal interpolant level of 2,048, g is about 1,100 and the
premultiplied interpolant about 2,200, so fol_mf sees about the same level
with and without the stage. The output level follows ``|g|²``, which is the
weighting of the premultiply form. The fixed LLR scale of a burst then stays
right while the amplitude fades.

**Settings by Doppler spread.** The reset setting is too slow once the fade
changes noticeably between two pilot groups. A smaller ``fade_gain`` then
follows the channel better, although g carries more noise. The table gives
the setting to load for a Doppler spread fd·T (the largest Doppler shift
times the symbol period) with the default profile of the register section
(D = 32, P = 4). Each setting gave the lowest burst error rate on the model
among the settings tried with the slope off, at K = 64 and a mean Eb/N0 of
15 dB in Clarke fading. Every setting tried met the stability rules above.
The register values are listed with the front-end settings in the register
section.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - fd·T
     - ``fade_gain``
     - ``fade_shift``
     - Smax
   * - 0.001
     - 1
     - 10
     - 0
   * - 0.003
     - 0
     - 10
     - 0
   * - 0.01
     - 0
     - 10
     - 0

With Smax = 0, ``fade_shift`` is not used. The slope hardly helps at these
spreads, because the stability rule keeps its gain so low that it does not
settle within the five pilot groups of a K = 64 burst. In the search, no
setting with the slope on failed more than one burst fewer than the table's
setting on the same bursts, so the table leaves the slope off. The search ran before
the two-stage acquisition was in place, and 128 of its bursts per spread are
among those of ``make link-fade``. On 128 other bursts with the two-stage
acquisition, the table's settings again came within three failed bursts of
the best setting tried. With ``fade_gain`` = 0 only the two interior pilots
of each group are used (see the strobe update above).

The burst error rates below were measured by ``make link-fade`` on the
two-stage acquisition (hypothesis bank and lead verification), with 400
bursts per point and the same bursts and noise in every run of a spread. The
lean build does not read the fade registers, so it has one figure per
spread. The default build counts as clearly better when the lean build's
rate exceeds it by more than twice the standard deviation of the difference
of two binomial counts of 400 bursts at their pooled rate. That deviation
ignores the pairing of the bursts, so the test leans toward a miss.

.. list-table::
   :header-rows: 1
   :widths: 12 17 17 17 37

   * - fd·T
     - Reset setting
     - Table setting
     - Lean build
     - Default build with the table setting
   * - 0.001
     - 0.188
     - 0.185
     - 0.190
     - not clearly better (0.005 against 0.055)
   * - 0.003
     - 0.318
     - 0.152
     - 0.340
     - clearly better (0.188 against 0.061)
   * - 0.01
     - 0.877
     - 0.625
     - 0.922
     - clearly better (0.297 against 0.059)

At fd·T = 0.001 the fade changes little within a burst, so the carrier loop
of the lean build follows it about as well as fol_fade does, and both builds
lose about the same number of bursts. At fd·T = 0.01 the fade decorrelates
within about 38 symbols, close to the group spacing of 36 symbols, and an
estimate held from the last group is often far off by the end of the next. Interpolation between groups would track it better, but it
needs the samples of every channel delayed by one group spacing, which the
SRAM budget does not hold.

Matched filter
~~~~~~~~~~~~~~

fol_mf runs when the token is valid, ``is_reset`` is clear, ``mode`` is
``MODE_LEAD``, ``MODE_VERIFY`` or ``MODE_TRACK`` and ``interp_cnt`` is not 0.
Otherwise it passes the token and record unchanged and sets its token
outputs to 0.

**History.** Each interpolant x enters a 16-entry window as
``w = clamp((x + 128) >> 8, −15, 15)`` per part. w(0) is the newest entry
and w(k) the k-th before it. The record keeps the 15 newest entries between
slots, and the idle slice (all 0) is an empty history. The entries have
5-bit parts because the matched-filter slice of the record holds 15 of them
in 150 bits. A signal at an interpolant level of 2,048 gives entries of about 8. Interpolants are
entered in order, and the filter output is formed right after the strobed
interpolant is entered, before a later interpolant of the same slot.

**Filter and rotation.** With c(k) = ``mf_coef[k]`` as a 12-bit signed
value,

``z = sum over k = 0..15 of c(k)·w(k)`` (complex, both parts alike),

so c(8) meets the peak of the output symbol. z is rotated by index r into
(u_re, u_im), and

``y = sat_10((u_re + 256) >> 9)``, ``Q = sat_10((u_im + 256) >> 9)``.

The default table is c(k) = round(2047·h0(k/2 − 4)/h0(0)) for k = 0 to 15,
with h0 the Laurent main pulse for BT 0.3 and L = 3 centred on its peak
(section 3.1.1 of the thesis). h0 is built from the phase pulse of the
untruncated Gaussian pulse, held at 0 up to and including t = 0 and at 1/2
from t = 3T, which reproduces the ISI term of 0.057 Eb. The table is 0, 0, 0,
0, 0, 70, 575, 1559, 2047, 1559, 575, 70, 0, 0, 0, 0. A symbol without noise
then gives d·y of about 70 at an interpolant level of 2,048, varying by about
10% with the neighbouring symbols.

**Output schedule.** Lead-mode strobes u = 0 to 5 only fill the window.
Every later strobe produces y and Q for its output symbol, and k below
counts these outputs from 1: ``k = u − 5`` in lead mode and
``k = s + LEAD_LEN − 18`` afterwards. The decision d of an output is the
known sign (lead(u − 1) in lead mode, lead(LEAD_LEN − 14 + s) for s = 0 to
13, pilot(i) at a pilot) or, at a data symbol, +1 when y >= 0 and −1
otherwise.

**Scale.** The SNR statistics are amp (12-bit signed, 1/4 of a y unit) and
pow (18-bit unsigned, y² units). For the strobe's LLR they are used as read
from the record, before this symbol's own update:

- ``I = min(floor(2^20/amp), 65535)`` when amp > 0, else 0;
- ``V = max(16·pow − amp², 1)``;
- ``M1 = min(floor(amp·2^17/V), 65535)`` when amp > 0, else 0;
- ``M2 = (C·I) >> 8``, where C = ``llr_scale_max``, or 255 when the register
  is 0;
- ``M = min(M1, M2)``.

The output LLRs count steps of 1/4 LLR. M is the number of steps per unit of
y with 12 fraction bits. M1 alone would give 4·L with L = 2·amp_y·y/var_y,
and M2 caps the nominal symbol amplitude at C/4 steps. For spilled symbols
the token then carries:

- ``llr = clamp((y·M + 2048) >> 12, −31, 31)``, in steps;
- ``llr_scale = min((M·amp + 2048) >> 12, 255)``, the nominal symbol
  amplitude in quarter steps;
- ``snr_est = min((M1·amp) >> 9, 65535)``, amp_y²/var_y of y with 8
  fraction bits;
- ``isi_w = (llr_scale·29 + 1024) >> 11``.

The quarter-LLR step keeps the channel LLRs fine enough for the fixed-point
decoder near BER 1e-4, where the nominal amplitude is only 3 to 4 LLR. The
decoder is indifferent to a common scale of its metrics, except for its max*
table, which must be loaded for metrics in half steps of 1/4 LLR. snr_est
saturates at about 21 dB.

``isi_w`` is the ISI weight W of the decoder's branch metric
L(n)·p(n) + W·p(n)·p(n−2) + A(n)·α(n), in its metric units (half a step).
It is 0.057·llr_scale/4 rounded, the ISI term of section 3.3.1 of the
thesis (R2/R0 = 0.057) taken at the nominal amplitude in steps. It is never
negative and reaches 4 at most.

The cap is there because the metric weighs W against the clipped L. At
Es/N0 = 20 dB the uncapped nominal amplitude is near 1,600 steps, and a W
built from it outweighs the clipped L = 31 in every symbol whose neighbours
p(n−2) and p(n+2) are both opposite to p(n), so the inner trellis would
prefer the wrong sign. With the cap, the nominal amplitude stays inside the
6-bit range and W follows the capped scale. The reset value of
``llr_scale_max`` is 96 (24 steps, reached from Es/N0 of about 1.8 dB on).
Symbols above the cap then clip only when noise pushes them there, and W is 1.

**Statistics update.** At every output, after the LLR, with
``sh = min(snr_shift, floor(log2(k)))`` and the rounding term
``h = 2^(sh−1)`` (0 when sh is 0):

``amp = sat_12(amp + ((4·d·y − amp + h) >> sh))``

``pow = clamp(pow + ((y² − pow + h) >> sh), 0, 2^18 − 1)``

The first output strobe therefore loads the statistics, and the shift grows
to ``snr_shift`` as symbols accumulate. A ``snr_shift`` of 6, which averages
over about 100 symbols, keeps the scale steady through a burst. The rounding term matters: without
it amp settles about 2^(sh−1) units low, and because the variance is the
small difference 16·pow − amp², the SNR estimate at high SNR would come out
several times too low.

**Error terms.** From the third output on (k >= 3), every output writes
error terms for the previous output symbol, with Q' and d' its stored Q and
decision and d'' the decision before that. Over the lead these terms are
data-aided, because every d is a known sign:

- ``R1 = (amp·131 + 512) >> 10`` from amp as read, the neighbour term of Q
  (R1/R0 = 0.512);
- ``err_carrier = sat_10((d'·(Q' − R1·(d − d''))·I·652 + 2^19) >> 20)``;
- ``err_timing = sat_10(−((Q'·(d + d'')·I·1459 + 2^19) >> 20))``;
- ``err_valid = 1``.

652 converts Q/amp to 2^-10 cycle, and 1459 converts the quadrature
early-late term to 2^-10 symbol with the slope of the h0 autocorrelation at
one symbol (0.70 R0). A strobe that writes no error terms leaves the three
fields as they are. The burst end and a failed verification clear them
instead, as described below. With fol_fade present the gain estimate
removes most of the phase error before the filter, so the carrier loop sees
only what the estimate leaves.

Then Q' = Q, d'' = d' and d' = d are stored.

Verification and burst end
~~~~~~~~~~~~~~~~~~~~~~~~~~

Verification correlates the matched-filter outputs of lead symbols 5 to
LEAD_LEN − 1, n = LEAD_LEN − 5 symbols, with their known signs. Every output
of a lead symbol (lead mode from u = 6, and s = 0 to 13) adds a term to the
12-bit signed common field ``vfy``, which fol_acq clears at detection. With
τ = ``verify_thr[15:8]`` of the profile, and y, Q and d of the output,

``vfy = sat_12(vfy + ((256·d·y − τ·(|y| + |Q|) + 1024) >> 11))``.

A term lies between −191 and 64, so a sum of at most 27 terms that has
saturated low can never climb back above 0. At strobe 13, after the
statistics update and the last term, the detection passes when vfy > 0.

- On a pass, the token carries ``verify_pass`` and the record
  ``mode = MODE_TRACK``.
- On a failure, the token carries ``verify_fail``, ``o_evt_false_alarm``
  pulses for one cycle in the slot (fol_regs counts it), and the record
  gets
  ``mode = MODE_SEARCH``, ``hold = 0``, ``sym_cnt = 0``, ``err_carrier = 0``,
  ``err_timing = 0`` and ``err_valid = 0``. No symbol of the burst has been
  output, so no job exists.

The sum compares the coherent correlation with the lead pattern against τ/256
of the summed magnitudes ``|y| + |Q|``, so it checks the sign pattern and the
phase together. Q also carries the neighbour term R1·(p(n + 1) − p(n − 1)),
about ±1.02 times the symbol amplitude wherever the two neighbours differ
(11 of the 19 verified symbols of the default lead), and the term enters
the sum through ``|Q|``. Noise-free, the default lead at the reset value of
τ = 64 therefore sums to about 11.2 times the symbol amplitude instead of
14.25. It stays above 0 for a phase error within ±66° when the first data
symbol continues the lead one way, and from −63° to +69° when it goes the
other. Without the neighbour term the limit would be ``|φ| < 71°``.

Lead distance. A burst of another profile, with the same preamble, reaches
verification with a lead that differs from the template in H of the n
verified symbols. Noise-free, its sum is about (n − 2H − n·τ/256) times the
symbol amplitude, so verification refuses it when

H >= H_min = floor(n·(256 − τ)/512) + 1,

which is 8 of 19 symbols at LEAD_LEN = 24 and the reset τ, and 11 of 27 at
LEAD_LEN = 32. In the default build fol_fade's lead estimate takes its sign
from lead symbols LEAD_LEN − 9 to LEAD_LEN − 2, and its premultiply reaches
the outputs of lead symbols LEAD_LEN − 12 and later. For the default build,
H is therefore the smaller of the plain distance and the distance to the
other pattern with its lead symbols LEAD_LEN − 12 to LEAD_LEN − 1 inverted.
Keep the lead patterns of every two profiles that can reach one channel at
least H_min apart. The complement of a pattern is always refused in the lean
build, and in the default build when 29 − LEAD_LEN <= n·τ/256, which holds
at the reset τ for every LEAD_LEN from 25 to 32 but not at 24.


From strobe 14 on, each output strobe gives a spilled symbol with
``sym_valid = 1`` and ``sym_idx = s − 14``. The last one (data position
N − 1) also carries ``sym_last``, and in the same slot the record gets
``mode = MODE_SEARCH``, ``hold = 0``, ``seq = seq + 1`` (mod 2^16),
``sym_cnt = 0`` and cleared error terms. The record's seq on the
``sym_last`` token is therefore the count of bursts the channel has
finished, this one included, which fol_spill writes into the header. The
channel searches again from the next slot.

fol_mf changes only its own slice of the view at these transitions. The
sync slice's marker bit makes the next search start from a clean search
view, and fol_acq clears the fade and matched-filter slices at the next
detection.

Token and record fields
~~~~~~~~~~~~~~~~~~~~~~~

fol_mf writes ``sym_valid``, ``llr``, ``sym_idx``, ``sym_last``,
``verify_pass``, ``verify_fail``, ``snr_est``, ``isi_w`` and ``llr_scale``
in every token. They are 0 except in the slot that produces a spilled symbol
(or the verification flags at strobe 13). It writes ``mode``, ``hold``,
``seq``, ``sym_cnt``, ``err_carrier``, ``err_timing``, ``err_valid``,
``vfy`` and its slice of the record. fol_fade writes only the interpolants of the token and
its own slice, and reads ``sym_cnt``.

The matched-filter slice is track-view bits 191:0:

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Bits
     - Content
   * - hist[14:0]
     - 191:42
     - the 15 newest window entries after the slot, hist[0] newest at bits
       51:42, each 5-bit real part over 5-bit imaginary part
   * - amp
     - 41:30
     - signed, 1/4 y unit
   * - pow
     - 29:12
     - unsigned, y² units
   * - q_prev
     - 11:2
     - Q of the last output symbol, signed
   * - d_prev
     - 1
     - decision of the last output symbol, 1 for −1
   * - d_prev2
     - 0
     - decision of the one before it, 1 for −1

The fade slice is track-view bits 255:192:

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Bits
     - Content
   * - g_re, g_im
     - 63:38
     - gain estimate, 13-bit signed each, real part on top
   * - slope_re, slope_im
     - 37:24
     - slope, 7-bit signed each
   * - acc_re, acc_im
     - 23:0
     - group accumulator, 12-bit signed each

Registers used
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Field of ``cfg_t``
     - Format
     - Use
   * - ``mf_coef[k]``
     - 12-bit signed
     - filter coefficient k, 0 to 15
   * - ``snr_shift``
     - 0 to 15
     - final averaging shift of the SNR statistics
   * - ``llr_scale_max``
     - unsigned, quarter steps
     - cap C of the nominal symbol amplitude, 0 means 255
   * - ``fade_shift``
     - 0 to 15
     - slope gain shift at a group end
   * - ``fade_slope_max[7:0]``
     - unsigned
     - slope clamp Smax (values above 63 act as 63)
   * - ``fade_slope_max[11:8]``
     - 0 to 15
     - ``fade_gain``, smoothing shift of g at a group end
   * - profile ``k``, ``d``, ``p``, ``lead_len``, ``lead_pat``, ``pilot_pat``
     -
     - burst layout of the captured profile
   * - profile ``verify_thr[15:8]``
     - unsigned, 8 fraction bits
     - τ, weight of the summed magnitudes in the verification sum (bits 7:0
       are not used)

The profile is ``prof[prof_idx][prof_copy]`` of the record. D must be at
least 1. The units assume ``LEAD_LEN`` of 20 or more, which the profile
check's lower limit of 24 ensures. The other fields above are read in
several cycles of a slot, so change them only while no channel is in lead,
verify or track mode.

Slot timing
~~~~~~~~~~~

Both units capture their token on ``i_slot`` and have their output final
14 cycles later, inside the 20-cycle slot. fol_mf computes the four
complex products of one tap group per cycle, forms the verification term
after the filter, and runs the two scale dividers and the position divider at two
quotient bits per cycle in parallel with the filter. fol_fade uses one
complex multiplier for the premultiply, shared by the two interpolants, and
its own position divider. The results are those of the step order above.
