Decoder engine
--------------

One soft-in soft-out engine (fol_siso) runs every half iteration of every
job. It is a sliding-window max-log-MAP decoder after the thesis, sections
2.2.3 and 2.2.4, and runs two trellises. The inner trellis is the GMSK
modulation memory of the main Laurent pulse (the thesis, section 3.1.2 and
chapter 4), with one step per spilled symbol. The outer trellis is the
16-state convolutional code, with one step per information, CRC or tail bit.
This section defines the arithmetic bit for bit. The outputs depend only on
the rules given here, never on how the engine schedules its work.

Numbers and units
~~~~~~~~~~~~~~~~~

Every value in this section is an integer. Branch, state and output metrics
are counted in *metric units* of half an LLR step, so a 6-bit LLR x
contributes x·(±1) to a metric where the thesis has (x/2)·(±1). All sums are
exact. The only places where a value is clipped or rounded are named below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Quantity
     - Width
     - Range and meaning
   * - Channel LLR L(n)
     - 6 bits
     - two's complement, -32 to 31, from the working bank
   * - A priori LLR La
     - 6 bits
     - two's complement, -32 to 31, from the extrinsic store
   * - ISI weight W
     - 8 bits
     - two's complement, -128 to 127, metric units (header ``isi_w``)
   * - State metric M
     - 10 bits
     - saturated to -512 to 511
   * - Pending correction C
     - 4 bits
     - 0 to 15, metric units
   * - Extrinsic output
     - 6 bits
     - saturated to -31 to 31
   * - Max* table entry
     - 4 bits
     - 0 to 15, metric units, eight entries

A positive LLR favours the bit value 0, that is alpha = +1 or p = +1. The ISI
weight W is the header's ``isi_w`` byte read as a two's-complement number. It
is the weight w of the thesis's one-pulse metric expressed in metric units,
so w = W/2 LLR steps. The front end chooses W for the burst's LLR scale.

Inner trellis
~~~~~~~~~~~~~

The inner half runs T = S steps, one per spilled symbol n = 0 to S-1, where S
is the job's spilled-symbol count. Step n is a data step or a pilot step by
the burst format. Data steps are numbered m = 0 to N-1 in order, and m is
the data position. At a pilot step, its index i in the pilot group gives the
known sign p(n) from bit i of the pilot pattern.

The state at time n is the pair (p(n), p(n-1)). Step n leads from state
(p(n-1), p(n-2)) at time n-1 to state (p(n), p(n-1)) at time n, with
alpha(n) = p(n)·p(n-1). Each state has two branches out, one for each
p(n) = ±1, and two branches in, one for each p(n-2) = ±1. The time before
step 0 is n = -1, and its state comes from the job's start state: bit 0 of
``start_state`` is 1 when p(-1), the last lead symbol, is -1, and bit 1 is 1
when p(-2), the one before it, is -1.

The branch metric of step n is

  g(n) = L(n)·p(n) + W·p(n)·p(n-2) + A(n)·alpha(n)

where A(n) is the a priori LLR of data position m read from the extrinsic
store. A(n) is 0 at pilot steps, and it is 0 at every step in the inner half
of iteration 0 (``i_iter`` = 0, the first iteration of a job). A spilled-symbol
count larger than the burst format gives for K, D and P (a corrupted header)
leaves data steps with m of N or more. Such a step has A(n) = 0, and its data
position is neither read nor written. At a pilot step
only the branches whose p(n) equals the known sign exist. The others are
removed from the forward recursion, the backward recursion and the outputs.

Outer trellis
~~~~~~~~~~~~~

The outer half runs T = K + 20 steps k = 0 to K+19, one per bit u(k) of the
information, CRC and tail bits. The state at time k is the register
(u(k), u(k-1), u(k-2), u(k-3)). Step k leads from state
(u(k-1), ..., u(k-4)) with input u(k) to state (u(k), ..., u(k-3)), and
produces coded bits c(2k) and c(2k+1) from generators 0 and 1 as in the burst
format. Each state has two branches out, one per input bit, and two in, one
per value of the oldest bit u(k-4). The tail inputs are not treated as known
inside the trellis. The start state and the end state are the all-zero
register.

With x0 = 1 - 2·c(2k) and x1 = 1 - 2·c(2k+1), the branch metric is

  g(k) = A0(k)·x0 + A1(k)·x1

where A0(k) and A1(k) are the a priori LLRs of coded bits j = 2k and
j = 2k+1, read from the extrinsic store at data positions pi(2k) and
pi(2k+1).

State metrics
~~~~~~~~~~~~~

Each recursion keeps, per state, a metric M and a pending correction C. Step
n of the forward recursion leads from the metrics at time n-1 to those at
time n, and step n of the backward recursion from time n to time n-1. For
every new state, the step forms a sum for each of its branches b (the
branches into the state going forward, the branches out of it going
backward):

  s(b) = M(b's other state) + C(b's other state) + g(b) - R

where R is the metric M of the recursion's reference state at the time the
step starts from. Then, per state:

- If the state has two branches, the new M is the larger s, saturated to
  -512 to 511. With ``MAXSTAR_EN`` = 1 the new C is entry
  min(floor(d/2), 7) of the max* table (register ``MAXSTAR``, entry i in
  bits 4i+3 to 4i), where d = |s(b1) - s(b2)| is computed before
  saturation. With ``MAXSTAR_EN`` = 0 the new C is 0.
- If the state has one branch left (backward recursion at a pilot step), the
  new M is that s, saturated, and the new C is 0.
- If the state has no branch left (forward recursion at a pilot step, state
  with the wrong p(n)), the new M is -512 and the new C is 0.

The correction of a step is therefore added one step later, in the sum s of
the next step of the same recursion. The normalization is not shown to keep
every outer metric inside the 10-bit range. With a priori values at ±31 some
generator pairs, such as 20 and 20 (octal), drive an outer metric into the
saturation above, which the model follows bit for bit. The normalization
never subtracts the metric of a state that the pilots made unreachable,
because the reference states are chosen as follows:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Recursion
     - Reference state at time n
   * - Inner forward
     - (r(n), r(n-1)), where r(n) is the known sign at a pilot step and +1
       at a data step, and r(-1), r(-2) are the start-state signs. This is
       the state of a path that the pilots allow.
   * - Inner backward
     - (+1, +1). Every state has a branch that the pilots allow out of it.
   * - Outer, both directions
     - the all-zero register

Forward metrics at time -1 (inner) or before step 0 (outer) are M = 0 for
the start state and M = -512 for every other state, with C = 0. The forward
recursion runs once over the whole half. Backward metrics are described
under windows.

Windows
~~~~~~~

Steps are grouped in windows of 32, aligned to step 0. Window w holds steps
32w to min(32w+31, T-1), and there are ceil(T/32) windows. The last window
may be shorter than 32 steps.

The backward metrics used for the outputs of window w are computed by a
recursion that starts at step e = min(32w+63, T-1) and runs down through step
32w. It starts with these metrics after step e, all with C = 0:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Start metrics after step e
   * - e < T-1 (warm-up of 32 steps)
     - M = 0 for every state
   * - e = T-1, inner half (unterminated end)
     - M = 0 for every state
   * - e = T-1, outer half (terminated end)
     - M = 0 for the all-zero register, -512 for every other state

Steps e down to 32w+32 are the warm-up, and they produce no output. The last
window has e = T-1 and no warm-up. When the next window is the last one,
the warm-up runs over that whole window, however long it is, from the end
metrics. The recursion of each window starts afresh, so the warm-up of window
w and the backward pass of window w+1 may give different metrics for the same
time.

Outputs
~~~~~~~

The outputs of step n use the forward metrics M before step n, the backward
metrics M after step n as produced for the step's window, and the branch
metric without the a priori term of the output's own bit. Pending
corrections C are not used here, and the maxima are plain maxima. For a
branch b from state s' to state s, let

  t(b) = Mf(s') + g'(b) + Mb(s)

Each output is a difference D = (max of t over the branches where the bit is
0) - (max of t over the branches where the bit is 1). A maximum over no
branch, which only generators with constant outputs can cause, counts as
-2048. An extrinsic LLR is then floor((D + 1)/2), saturated to -31 to 31.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Output
     - Branch metric g'(b)
     - Bit that splits the branches
   * - Inner extrinsic at data position m (data steps only)
     - L(n)·p(n) + W·p(n)·p(n-2)
     - coded bit 0 where alpha(n) = +1
   * - Outer extrinsic of coded bit 2k
     - A1(k)·x1
     - c(2k)
   * - Outer extrinsic of coded bit 2k+1
     - A0(k)·x0
     - c(2k+1)
   * - Hard decision u(k), k < K+16
     - A0(k)·x0 + A1(k)·x1
     - u(k); the decision is 1 when D < 0 and 0 otherwise

Pilot steps produce no output. The outer half produces extrinsics for all N
coded bits, tail bits included, and decisions for the information and CRC
bits only.

Engine interface
~~~~~~~~~~~~~~~~

fol_jobq starts a half with a one-cycle ``i_half_start`` while ``i_job``,
``i_half_outer`` and ``i_iter`` are valid. The engine takes the job fields and
the max* table in that cycle, so a write to ``MAXSTAR`` takes effect at the
next half. ``o_half_done`` pulses for one cycle, one cycle or more after the
last extrinsic or decision write of the half. A new ``i_half_start`` may come
in the cycle after ``o_half_done``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Use
   * - ``o_llr_rd_en``, ``o_llr_rd_addr``
     - read of spilled symbol n from the working bank, data in
       ``i_llr_rd_data`` one cycle later
   * - ``o_apri_rd_en``, ``o_apri_rd_idx``
     - a priori read, data in ``i_apri_rd_data`` one cycle later
   * - ``o_ext_wr_en``, ``o_ext_wr_idx``, ``o_ext_wr_data``
     - extrinsic write
   * - ``o_dec_wr_en``, ``o_dec_wr_idx``, ``o_dec_wr_bit``
     - outer decision u(k) for k = 0 to K+15
   * - ``o_stat_busy``
     - high in every cycle from ``i_half_start`` to ``o_half_done``
       inclusive
   * - ``o_stat_iter_done``, ``o_stat_k``
     - one-cycle pulse with ``o_half_done`` of every outer half, and K

In the inner half the a priori and extrinsic index is the data position m.
In the outer half it is the coded bit index j, and fol_ilv maps it to pi(j).
The order of these accesses is guaranteed as follows, within each half:

- A priori reads come in strictly increasing index order, each index exactly
  once. The inner half reads every data position, in iteration 0 too, where
  the data read is not used.
- Extrinsic writes come window by window in increasing window order, and in
  decreasing index order inside a window, each index exactly once. In the
  outer half, the writes of step k are j = 2k+1 and then j = 2k.
- In the outer half the last two windows count as one window in this order:
  their writes run in decreasing index order from the top of the last window
  down to the bottom of the window before it, after the writes of every
  other window.
- Every write of window w comes after every a priori read of windows w and
  w+1.
- Decisions are written once each, in the order of the extrinsic writes of
  their steps.

After an outer half, fol_jobq starts the next half only after fol_ilv's
``o_outer_done``, because fol_ilv writes the last decision windows to the
decision bank between ``o_half_done`` and that pulse.

Channel LLR reads follow no order and may repeat.

Resources and cycle cost
~~~~~~~~~~~~~~~~~~~~~~~~

The engine has eight add-compare-select units. An inner recursion step uses
four of them, and two inner recursions run side by side, so an inner half
costs about 1.5 cycles per spilled symbol. Because every a priori value and
channel LLR is read once, at one read per cycle, the inner half waits about
64 cycles for its first two windows. An outer recursion step uses all eight
units for two cycles, and the outer passes run one at a time in this order:

  F0, F1, W0, B0, F2, W1, B1, ..., F(L-1), W(L-2), B(L-2), F(L), B(L), B(L-1)

where F, W and B are the forward pass, the warm-up and the backward pass of a
window and L is the last window. The forward pass runs one window ahead, so
it streams behind the loader while the warm-up waits for its window. The
warm-up over the last window would repeat the last window's own backward
pass step for step, so the engine runs that pass first and goes straight on
into window L-1 with its metrics. Only windows 1 to L-1 are covered by a
warm-up, so an outer half costs about 6 cycles per step, less 2 cycles for
every step of the first and of the last window (400 cycles at K = 64). The
loader of window w+2 starts when B(w) has issued, which adds about 4 cycles
a window.

``o_stat_busy`` counts every cycle of a half, start-up and drain included.
With ``i_half_start`` in the cycle after ``o_half_done``, the engine testbench
measures these cycles per information bit per iteration (both builds give the
same counts):

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - K
     - D, P
     - Inner half
     - Outer half
     - Per bit
   * - 64
     - 8, 1
     - 327
     - 420
     - 11.67
   * - 64
     - 128, 16
     - 323
     - 420
     - 11.61
   * - 64
     - no pilots
     - 307
     - 420
     - 11.36
   * - 80
     - 8, 1
     - 395
     - 550
     - 11.81
   * - 256
     - 8, 1
     - 983
     - 1,584
     - 10.03
   * - 256
     - no pilots
     - 883
     - 1,584
     - 9.64
   * - 1,024
     - 8, 1
     - 3,575
     - 6,240
     - 9.58
   * - 1,024
     - no pilots
     - 3,187
     - 6,240
     - 9.21

The window memory holds the forward metrics of two outer windows or of
three inner windows in two RAMs of 64 × 80 bits. In the outer half each RAM
holds half of the 16 states. In the inner half the low RAM holds two windows
and the high RAM one, each step with its four metrics and its input entry,
because only the backward pass reads this memory and the warm-up reads the
input buffer. The input buffer holds two windows (64 × 13 bits). That is
11,072 bits in all.
