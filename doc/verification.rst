Verification
============

Every unit is tested on its own by a cocotb testbench in ``dv/tests/<unit>/``,
and the top level by ``dv/tests/top/``. Expected values come from the Python
model in ``dv/model/``. Verilator starts every register from a random value
(``--x-initial unique``, ``+verilator+rand+reset+2``), so a test sees the
design leave reset exactly as it would from an unknown power-up state.
``make test`` runs the whole suite. Set ``FOL_BUILD_DIR`` to keep your own
builds apart when you share a tree. ``dv/tests/ram/`` runs the RAM wrappers in
their ASAP7 macro mapping, which the synthesis document describes.

Load test
---------

The load test runs the whole block at the real sample rate against the
throughput target: 128 channels, one sample every 25 cycles, and every channel
sending its bursts back to back with the minimum guard of 8 symbols. It is a
Verilator binary with no Python in the cycle loop. The testbench in
``dv/load/`` has these parts:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Part
   * - ``fol_load_source.sv``
     - stream source that reads the samples from a file, one every 25 cycles,
       channels in round-robin order, and logs the cycle of each burst's last
       sample
   * - ``fol_load_mem.sv``
     - AXI4 memory that answers every burst with OKAY, read data 24 cycles and
       the write response 16 cycles after the burst, and logs each burst. It
       checks the size, INCR type, cache and protection bits and the 4 KB rule
       of the interface section.
   * - ``fol_load_apb.sv``
     - APB driver that runs a command file: register setup, stream start,
       the busy-counter window, a wait for the last completion and the final
       counter reads
   * - ``fol_load_tb.sv``
     - clock, reset, progress and the memory dump at the end

``dv/load/gen.py`` reads a case from ``dv/tests/cases/load.toml`` and writes
the samples, the command file and the expected results to
``build/load/<case>/``. It makes each channel's samples with the transmitter
and channel models and runs the front-end model on them in worker processes.
The batch decoder gives the expected results, and the first burst of each job
format is also decoded by the scalar decoder model, which must agree. The
model results are kept in the run folder until the case or the model changes.
Every burst carries the complement of its CRC, so no job stops early and every
job runs to the iteration limit of 6. The block keeps its register reset
values, the profile and the detection settings included, except for the
memory layout (``RING_SIZE`` 2, and ``COMP_LOG2`` large enough for every
result) and the front-end tables (preamble, acquisition reference and
matched-filter taps), which are those of the model's configuration.

``dv/load/check.py`` passes a run when all of these hold:

* no sample is dropped and TREADY never holds the stream;
* ``CNT_OVERFLOW``, ``CNT_RING_FULL``, ``CNT_PEND_DROP``, ``CNT_SPILL_ERR``,
  ``CNT_ABORTED``, ``CNT_FETCH_ERR`` and ``CNT_OUT_ERR`` are 0, and every
  ``CH_OVERFLOW`` bit is clear;
* ``CNT_DETECT`` and ``CNT_FALSE_ALARM`` equal the model's, and every burst
  sent passes verification;
* every job header written is fetched once, and every job completes once;
* every completion entry, status record and payload is bit-exact with the
  model, and every result reports the iteration limit.

It reports the engine's busy fraction (``CNT_BUSY`` over one burst period,
from the end of the first bursts), the deepest backlog of jobs created and not
yet fetched, and the worst time from a burst's last sample to its completion
entry.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Case
     - Run by
     - Traffic
   * - ``full``
     - ``make load``
     - 128 channels, two bursts of K = 1,024 each
   * - ``ci``
     - ``make test`` (``dv/tests/load``)
     - 128 channels, two bursts of K = 64 each
   * - ``mixed``
     - ``make load-mixed``
     - 127 channels end one burst of K = 1,024 in the same symbol while
       channel 0 sends 16 bursts of K = 64 back to back. Pending drops are
       reported, not failed.

``make load`` takes about 15 minutes on a busy 8-core machine, most of it the
front-end model and the 39.2 million simulated cycles, so it runs outside CI.
``make load-mixed`` runs the ``mixed`` case and ``mixed_guard``, the same
traffic with a 48-symbol guard on channel 0, which lets acquisition refill its
history between that channel's bursts. Channel 0 starts 100 samples earlier
there, so that a burst of it ends while its pending slot still waits for the
round-robin admission. You can run any case alone with
``python dv/load/run.py <case>``.

The last run of ``full``, at commit be38e91, decoded every burst bit-exact
with no loss anywhere. The ``mixed`` and ``mixed_guard`` rows come from the
acquisition rules of commit 57d834e, before the first sample after a clean
start was kept from becoming a candidate. Their pending drops are the ones
expected from the review finding R14.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 12 12 13 12 13

   * - Case
     - Bursts sent
     - Jobs, all bit-exact
     - Missed
     - Pending drops
     - Engine busy in one burst period
     - Deepest backlog
     - Worst burst end to completion
   * - ``full``
     - 256
     - 256
     - 0
     - 0
     - 48.8 %
     - 126
     - 23.6 ms
   * - ``mixed``
     - 143
     - 142
     - 0
     - 1
     - not measured
     - 124
     - 23.4 ms
   * - ``mixed_guard``
     - 141
     - 140
     - 0
     - 1
     - not measured
     - 124
     - 23.4 ms

The ``ci`` case runs in every ``make test``, where its figures are printed.

The backlog counts jobs whose header was written and whose fetch had not yet
started, so it holds the 64 queue entries and the rest in pending slots. The
engine spent 9.58 cycles per information bit per iteration at K = 1,024 and
11.67 at K = 64. At 128 jobs of K = 1,024 per burst period the engine would
be busy about 49 % of the time, and the worst latency stays below the
burst period of 48.2 ms, so the decoder side keeps up with the full load.

Mutants
-------

The strength of the tests is measured with 30 deliberate one-line faults in
the RTL. They are listed in ``dv/mutants/mutants.tsv`` with the old and new
text of the line and the test folder that must catch them.

Drawing the lines
~~~~~~~~~~~~~~~~~

``dv/mutants/mutants.py draw`` takes every line of unit RTL outside the
assertion blocks that one of its fault operators matches. A line is control
logic when it holds a condition or names a valid, ready, state, pointer or
similar signal, and data logic otherwise. Half of the draw comes from each
group. The lines are picked with ``shuf`` from a fixed random source, and each
line gets one operator from a fixed list (``==`` and ``!=`` swapped, ``&&``
and ``||`` swapped, ``<`` to ``<=``, ``+`` and ``-`` swapped, a constant bit
flipped, a negation dropped, a shift reversed and so on). The table was
committed before its first run. A row is removed only if it does not build or
its line is gone, and later draws only add rows. After an edit moves lines,
``dv/mutants/mutants.py relocate`` follows each row to the line that still
holds its old text and lists the rows whose line is gone. A gone row is
replaced by a draw of one line of the same kind (``draw --count 1 --kind
control``), which gets the next free number.

Running them
~~~~~~~~~~~~

Each mutant is applied to a copy of ``rtl/`` and its unit's test folder is run
against the copy with ``pytest -x``:

.. code-block:: text

   python3 dv/mutants/mutants.py run --all --jobs 4 --python /path/to/venv/bin/python
   python3 dv/mutants/mutants.py run --all --only M20 M23 --python /path/to/venv/bin/python

The log of each run is ``build/mutants/<id>/test.log``. A mutant is killed
when a test, an assertion or a watchdog fails after the build finished. A
build that fails counts as a build error, never as a kill. A survivor fails
the run unless its row carries a reason in the ``known`` column.

Every survivor must be closed in one of three ways:

* a new directed test that fails with the mutant and passes without it;
* a proof that the mutant is equivalent to the original at the unit's ports;
* a written waiver, for at most two rows, where neither can be made.

Status
~~~~~~

M15 (a condition of the fade neighbour term in fol_fade) left the table when
that term was rewritten for the smoothed fade estimate, and M31 (a control line
of fol_acq) was drawn in its place. The test folder of its unit kills M31.

All 30 rows have been run. The unit tests kill 19 of them. Two tests in
``dv/tests/fade/test_fade.py`` kill two more:

* ``fade_strong_signal`` drives a clean burst at eight times the nominal
  level, so every pattern product clips at 63 and the group accumulators reach
  the range that a narrower sum loses (M20);
* ``fade_accumulator_limits`` enters records with both accumulator parts at
  +2,047 or −2,048 and checks the saturation of the next interior strobe
  (M23). A record that fol_fade writes itself stays far inside the limits
  (14 interior symbols of at most 94 each), so only such a record reaches
  them.

Both compare every token with the model. The remaining nine rows survive and
carry their reason in the table.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Row
     - Unit and signal
     - Outcome
   * - M07
     - fol_spill ``b_valid_r``
     - Equivalent, proved. The register is read only in the commit phase,
       which always follows the phase that loads it.
   * - M14
     - fol_spill ``b_valid_r``
     - Equivalent, proved. The reset value is overwritten before the first
       commit phase, for the same reason as M07.
   * - M17
     - fol_siso_ctrl ``lq_sign_r``
     - Equivalent, proved. The sign reaches the buffer only with
       ``lq_pilot_r``, which is also cleared by reset, and both are loaded in
       the first cycle after it.
   * - M20
     - fol_fade accumulator sum width
     - Killed by ``fade_strong_signal``.
   * - M22
     - fol_ilv_chk ``ok_r``
     - Equivalent, proved. The mutated branch needs more than 2,352 spilled
       symbols after the range rules have passed, and at most 2,349 are
       possible.
   * - M23
     - fol_fade saturation value
     - Killed by ``fade_accumulator_limits``.
   * - M24
     - fol_spill ``wr_back_raw``
     - Equivalent, proved. ``cur_size`` is 7 bits wide, so a 15-bit and a
       17-bit cast give the same value.
   * - M25
     - fol_spill ``a_size_r``
     - Waived, see below.
   * - M26
     - fol_out ``w_sent_r``
     - Equivalent, proved. The flag set for the completion entry is cleared
       in ``OUT_ADDR`` before any state reads it.
   * - M27
     - fol_acq ``div_neg_r``
     - Equivalent, proved. Until the first division starts, the quotient is
       0, and its negation is 0 as well.
   * - M29
     - fol_acq ``cross_r``
     - Equivalent, proved. The candidate view is stored only in
       ``CYC_CAPTURE``, one cycle after the threshold decision reloads
       ``cross_r``.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``dv/mutants/equiv/equiv.py`` runs the proofs, one or all of them:

.. code-block:: text

   python3 dv/mutants/equiv/equiv.py
   python3 dv/mutants/equiv/equiv.py M24

For each row it copies ``rtl/`` twice and applies the mutant to one copy. Yosys
elaborates the unit from both copies, and ``equiv_make`` pairs every signal of
the same name. ``equiv_induct`` then shows that no paired signal can differ
one cycle after all of them agree, and ``equiv_status -assert`` fails the
proof if a pair is left. This is an unbounded induction of depth 1. It starts
from both copies agreeing, which holds at power-up because the two designs
differ only in the next-state logic of one line.

The mutated register is left unpaired, and so is any wire that carries its
difference to no reader (``burst_done`` for M26, ``capture`` and
``view_next`` for M29). Where a difference can persist in a state that never
reads it (M26, M27, M29), the proof adds an observer to both copies. An
observer is a kept wire, such as ``w_sent_live`` for M26, that shows the
register only in the states that read it. It drives nothing, so it only adds
its own equality to the induction hypothesis.

Cells that are identical in both copies and have the same inputs are merged
first. The RAM wrappers are then cut out as black boxes, and so are the
multipliers that both copies share. A cut output is one free value seen by
both copies, which can only make a proof fail and never hides a difference.
The RAM ports of fol_spill connect to named signals, so their inputs are still
compared.

M22 is proved on the original design alone, because its equivalence rests on
an arithmetic bound and not on a relation between the copies. The sby job
``dv/mutants/equiv/m22.sby`` binds ``ilv_chk_spill_guard`` into fol_ilv_chk.
The checker keeps its own sums of the data and pilot symbols already swept,
which keeps every step linear, and proves by k-induction of depth 3 that the
spilled count never exceeds 2,352 once the sweep is done. The mutated line
sits in a branch that needs the opposite, so the two designs never differ.

As a check of the method, the same flow fails on M04 and M30, two mutants that
the fol_out tests kill, on M07 with ``b_valid_r`` paired, and on M26 without
its observer. The M22 induction fails when its bound is lowered to 2,300.

Waiver
~~~~~~

M25 inverts the select of ``a_size_r``. At a reservation the mutant stores 0,
and while a burst is stored it stores the size computed from the profile
instead of the size that was reserved. A header and a lost-final job take
their size from the last symbol, never from the reservation, because the
first symbol of a burst is never its last. The two sizes are equal as long as
the profile copy of the burst stays unchanged until its end, and fol_regs
never rewrites a copy that a burst holds. That rule lives outside fol_spill,
so a unit-level proof would need it as an assumption over a whole burst of at
least 168 slots, and a test at the unit's ports can break it only with
stimulus that fol_regs never produces. The row is waived for that reason.

Formal proofs
-------------

Three properties carry the correctness of the decoder side, and each is
proved with SymbiYosys at the sizes given below and also checked by
concurrent assertions in every Verilator test that builds the unit. You run
the proofs with ``make formal``. It runs every task of every ``.sby`` file
under ``dv/formal/``, one folder per property, fails on any result other than
a pass, a timeout or a missing tool included, and prints one line per task
with its engine and reach. The proofs read the RTL through ``read_slang`` and
state their properties as one-expression assertions in harness modules of
their own, because the formal flow takes no implications or sequences. Where
the proof is an induction, the harness adds lemmas, which are assertions that
are proved along with the property.

Each proof also has a bounded task (``mode bmc``) that starts from reset and
reads the harness with ``FOL_BMC`` defined, which leaves the lemmas out. A
fault that the induction only reports as UNKNOWN, because its first output
comes after the induction depth, fails the bounded task with a trace from
reset. A failure of the bounded task is always a property that fails, never a
lemma that is too strong.

.. list-table::
   :header-rows: 1
   :widths: 17 23 30 30

   * - Proof
     - Unit and size
     - Property
     - Engine and depth
   * - ``siso_ext``
     - fol_siso_out, four copies, full size
     - an extrinsic write never depends on its own a priori input
     - smtbmc yices, k-induction of depth 4, unbounded. Bounded from reset
       to depth 12.
   * - ``ilv_bij``
     - fol_ilv_chk, full size, every profile
     - an accepted set visits every position below N exactly once, and no
       generated position reaches N
     - smtbmc yices, k-induction of depth 4, unbounded. Bounded from reset
       to depth 24.
   * - ``jobs_once_jobq``
     - fol_jobq with a 2-entry queue
     - the n-th result is that of the n-th accepted entry, so every accepted
       job gives exactly one result, in order
     - smtbmc bitwuzla, k-induction of depth 3, unbounded. Bounded from
       reset to depth 24.
   * - ``jobs_once_jobq_live``
     - fol_jobq with a 2-entry queue, fair environment
     - the decode stage leaves each state within 6 cycles
     - abc bmc3, bounded from reset to depth 24 only
   * - ``jobs_once_out``
     - fol_out, full size
     - every result taken is published exactly once, in order
     - smtbmc yices, k-induction of depth 4, unbounded. Bounded from reset
       to depth 16.
   * - ``jobs_once_metrics``
     - fol_siso_acs, both ``MAXSTAR_EN`` settings
     - a new state metric is the best valid sum minus the reference, clamped
       to the metric range, and the 13-bit sums never wrap
     - smtbmc yices, k-induction of depth 1, unbounded. Bounded from reset
       to depth 3.

On the shared 8-core machine under load, ``make formal`` took 155 seconds
with three jobs, most of it in the bounded tasks of ``siso_ext`` (144 s) and
``jobs_once_jobq`` (120 s), which it starts first. As a check of
the harnesses, ``siso_ext`` fails when the inner branch totals take the a
priori value, ``ilv_bij`` fails when the checker drops its compare with the
address written in the previous cycle, and ``jobs_once_jobq`` fails when a
decoded result takes its number from the head of the order queue.

Extrinsic independence
~~~~~~~~~~~~~~~~~~~~~~

The harness runs four copies of the soft-output stage on the same free
inputs. The first copy gets the true entry. The second gets a free a priori
value on every inner step, the third a free A0 and the fourth a free A1 on
every outer step. The proof shows that the second copy writes exactly what
the first writes, that every even coded bit of the third copy and every odd
coded bit of the fourth copy match the first, and that this holds from every
reachable state. The forward and backward metrics reach the stage as free
inputs, so the proof does not cover that fol_siso_dp hands the stage metrics
that exclude the step's own branch. That part rests on the recursion order
and on the engine tests against the model.

In simulation, ``dv/sva/fol_siso_dp_sva.sv`` is bound into fol_siso_dp. It
runs three shadow copies of the stage with the a priori input inverted and
asserts the same equalities on every extrinsic write. It fires on the fault
above in the first test of ``dv/tests/siso``.

Interleaver bijection
~~~~~~~~~~~~~~~~~~~~~

fol_ilv_chk has no size parameter, and its smallest N is 168 at K = 64, so
the proof covers the checker at full size for every profile. The harness
picks two free indexes j1 < j2 and records the positions that the generator
emits for them. It asserts that an accepted check has visited both and that
the two positions differ, and that every emitted position is below N. Since
j1 and j2 are free, this holds for every pair, which makes the accepted
permutation a bijection. The lemmas tie the visited flags to the generator
index, keep the map bit of the first position set once it is written, and
hold the verdict at 0 once a repeat has been read.

The proof leaves out fol_ilv's own generator, which runs the same recurrence
forward for reads and backward from window snapshots for writes. Its window
snapshots are an unpacked array that the formal front end cannot name in a
lemma. Its range is checked in simulation by the unit's assertions
``a_pi_range`` and ``a_pi_w_range``, and ``dv/sva/fol_ilv_chk_sva.sv`` checks
every accepted set in simulation against a visited map of the testbench's
own.

Jobs completed once
~~~~~~~~~~~~~~~~~~~

The job queue proof numbers the entries in arrival order through the
sequence number of the job entry and picks one free entry whose channel it
records. Every input is free, aborts, spill errors, read errors and bad
headers included. The proof shows that the n-th result carries number n, that
it belongs to an accepted entry and that the picked entry's result carries
its channel. The lemmas number the jobs held in the result register, the
decode stage, the order queue, the fetch stage and the queue RAM. The proof
runs at a queue depth of 2 (the unit's ``DEPTH`` parameter). It leaves out
the depths from 3 to 64, which change only the pointer widths.

Progress is a bounded check of its own (task ``jobq_live``, harness read with
``FOL_LIVE``). It adds a fair environment: every read burst is answered in
full, one burst at a time, the engine ends each half within three cycles of
its start and reports CRC pass and no change, so a decode stops after its
second iteration, results are taken, ring space is freed and banks are
released at once, quiesce stays low and a job holds at most two ring units.
Aborts stay free. Under these answers no decode state needs more than a few
cycles, so the harness counts the cycles that the decode stage stays in one
state with a job and asserts ``a_progress``, that the count stays below 6.
Together with the two-iteration limit this bounds the time from the start of
a decode to its result. The check runs from reset to depth 24 and is not an
unbounded proof. It does not cover a job that waits in the queue or the
fetch stage, which the unit and top-level tests cover with their watchdogs.

The fol_out proof offers results numbered in order and holds each until it is
taken, as fol_jobq does. It shows that a result is taken only after the
previous one is published and that each publish is of the latest result
taken. The spill's part, one placement or drop for every finished burst and
one admission for every pending entry, is checked in simulation only, by
``a_one_outcome``, ``a_offer_once``, ``a_admit_once`` and ``a_admit_read`` in
fol_spill_ring. The last of them fires when an admission takes the ring-state
word of a return that won the port, the fault that the load test found and
that ``admissions_among_returns`` in ``dv/tests/spill`` now covers.
fol_jobq checks the same order in simulation with ``a_res_once`` and fol_out
with ``a_take_after_publish`` and ``a_publish_once``.

State metrics
~~~~~~~~~~~~~

The metric proof covers one add-compare-select step for every input value,
which is the induction step of the claim that every metric stays inside
[−512, 511] after normalization. The harness computes the sums in full-width
integers as its own reference. The claim over a whole recursion, that the
reference state never falls to the floor, is checked in simulation by
``a_ref_live`` in fol_siso_dp, and the bound module above checks every ACS of
the engine against the same reference in every test.

Proof and assertion checks
--------------------------

A proof or an assertion is only useful if it can fail. To show that, one
small fault was planted in a copy of ``rtl/`` under the build folder and the
same check was run against the copy. These faults are deliberate test bugs
applied to copies, never to the product RTL. You can repeat a case by copying
``rtl/`` and ``dv/formal/`` side by side into a folder of your own, editing
the copy and running ``sby`` on the copied ``.sby`` file, or by running a
unit test with ``FOL_RTL_DIR`` and ``FOL_BUILD_DIR`` set to absolute paths.
An unmodified copy passes every task of the five proofs.

At the depths the proofs use (1 to 4), the base case ends before a planted
fault can show, so each fault below comes out as UNKNOWN, a failed induction
step, and never as a counterexample from reset. ``make formal`` fails on it,
because it accepts only PASS. The induction trace starts from an arbitrary
state, though, and in several cases only a lemma fails. The bounded task of
each proof starts from reset without the lemmas, so it shows whether the
property itself fails. The table gives both results. The times are
wall-clock times on the shared 8-core machine.

.. list-table::
   :header-rows: 1
   :widths: 14 36 10 40

   * - Proof
     - Planted fault (copy only)
     - Tool
     - Result
   * - ``siso_ext``
     - fol_siso_out.sv:295, the even bit's difference ``ou6_diff0_nxt``
       takes ``a0`` in place of ``a1``, so the extrinsic of bit 2k reads its
       own A0
     - sby prove, depth 4
     - UNKNOWN in 12 s, lemma ``l_a0_ou6_diff0_r``. Task ``bmc`` (depth
       12): FAIL, ``a_outer_a0`` at step 8, 11 s.
   * - ``ilv_bij``
     - fol_ilv_chk.sv:249, a repeat no longer clears the verdict
       (``if (dup)`` becomes ``if (1'b0)``)
     - sby prove, depth 4
     - UNKNOWN in 5 s, ``a_bijection`` and ``l_verdict``. Task ``bmc``
       (depth 24) passes, because the first repeat comes after the
       168-cycle map sweep.
   * - ``ilv_bij``
     - fol_ilv_chk.sv:89, the ``f1 >= N`` refusal dropped
     - sby prove, depth 4
     - UNKNOWN in 3 s, lemma ``l_ranges`` only. Task ``bmc`` (depth 24)
       passes, as above.
   * - ``ilv_bij``
     - fol_ilv_pkg.sv:35, ``mod_add`` returns the sum without the wrap
     - sby prove, depth 4
     - UNKNOWN in 3 s, lemma ``l_ranges`` only. Task ``bmc`` (depth 24)
       passes, as above.
   * - ``jobs_once_out``
     - fol_out.sv:317, OUT_DONE returns to OUT_COMP, so a job is published
       again after a further write response
     - sby prove, depth 4
     - UNKNOWN in 4 s, lemmas ``l_busy`` and ``l_held``. Task ``out_bmc``
       (depth 16): FAIL, ``a_publish_once`` at step 13, 2 s.
   * - ``jobs_once_jobq``
     - fol_jobq.sv:628, an aborted entry leaves the order queue without a
       result (``res_load = (imm_pop && !ord_head_abort) || ...``)
     - sby prove, depth 3
     - UNKNOWN in 10 s, lemmas ``l_total``, ``l_ord`` and ``l_queue``. Task
       ``jobq_bmc`` (depth 24): FAIL, ``a_in_order`` at step 14, 17 s.
   * - ``jobs_once_jobq``
     - fol_jobq.sv:628, a finished decode loads the result register while
       the previous result still waits on the port (``&& !res_valid_r``
       dropped)
     - sby prove, depth 3
     - UNKNOWN in 4 s, lemmas ``l_ord`` and ``l_queue``. Task ``jobq_bmc``
       (depth 24): FAIL, ``a_in_order`` and ``a_channel`` at step 21, 133 s.
   * - ``jobs_once_jobq``
     - fol_jobq.sv:528, an abort in the inner half keeps the decode stage in
       DEC_INNER for good
     - sby prove, depth 3, and task ``jobq_live``
     - **PASS in 25 s** as a proof, which covers order and uniqueness, not
       completion. Task ``jobq_live`` (depth 24): FAIL, ``a_progress`` at
       step 21, 21 s.
   * - ``jobs_once_metrics``
     - fol_siso_acs.sv:33, ``sum_b`` without ``- i_ref``
     - sby prove, depth 1
     - UNKNOWN in 3 s, ``a_metric``. Task ``metrics_bmc`` (depth 3): FAIL,
       ``a_metric`` at step 1, 2 s.
   * - ``jobs_once_metrics``
     - fol_siso_acs.sv:55, the upper clamp at 512 in place of ``MET_MAX``
     - sby prove, depth 1
     - UNKNOWN in 3 s, ``a_metric``. Task ``metrics_bmc`` (depth 3): FAIL,
       ``a_metric`` at step 1, 1 s.

The bound assertions were checked in the unit test that builds them. A
result counts only if the assertion's own message is in the log, not just a
failing test.

.. list-table::
   :header-rows: 1
   :widths: 22 34 14 30

   * - Assertion
     - Planted fault (copy only)
     - Test
     - Result
   * - ``a_outer_a0`` (dv/sva/fol_siso_dp_sva.sv)
     - as for ``siso_ext`` above
     - ``test_siso``
     - fires at 5,180 ns, "extrinsic of coded bit 62 depends on its own A0"
   * - ``a_metric_range`` (dv/sva/fol_siso_dp_sva.sv)
     - ``sum_b`` without ``- i_ref``
     - ``test_siso``
     - fires at 110 ns, "ACS 4 gave -11, expected 11"
   * - ``a_accepted_bijection`` (dv/sva/fol_ilv_chk_sva.sv)
     - a repeat no longer clears the verdict
     - ``test_ilv``
     - fires at 685,655 ns, "accepted a set with 85 positions over N = 168,
       repeat 1". ``run_check`` now waits one more cycle before the compare.
   * - ``a_position_range`` (dv/sva/fol_ilv_chk_sva.sv)
     - the ``f1 >= N`` refusal dropped
     - ``test_ilv``
     - silent, because the generator stays in range. The test fails on its
       case "f1 above N, a permutation mod N" (f1 + N for a legal pair with
       f1 + f2 < N), "check returned 1, expected 0".
   * - ``a_res_once`` (fol_jobq)
     - an aborted entry leaves without a result
     - ``test_jobq``
     - fires in ``aborts_everywhere``, "result of job 2, expected job 1 of
       10"
   * - ``a_queue_count`` (fol_jobq)
     - fol_jobq.sv:180, ``o_job_ready`` tied to 1
     - ``test_jobq``
     - fires in ``queue_full_and_quiesce``
   * - ``a_res_stable``, ``a_res_once`` (fol_jobq)
     - ``&& !res_valid_r`` dropped from ``res_load``, as above
     - ``test_jobq``
     - ``a_res_once`` fires at 137,390 ns in
       ``decode_ends_behind_held_result``, "result of job 1, expected job 2
       of 3". That case holds the result of a spill-error job on a stalled
       port while the next job decodes.
   * - none (fol_jobq)
     - abort in the inner half hangs the decode stage
     - ``test_jobq``
     - no assertion fires. The test's watchdog stops ``aborts_everywhere``
       with 8 of 10 results. The bounded check ``jobq_live`` fails on it.
   * - ``a_publish_once`` (fol_out)
     - fol_out.sv:317, OUT_DONE stays in OUT_DONE
     - ``test_out``
     - fires at 560 ns, "publish 1 without a result in progress"
   * - ``a_publish_once`` (fol_out)
     - OUT_DONE returns to OUT_COMP
     - ``test_out``
     - silent, because the testbench sends no unrequested write response and
       the unit hangs. The test's watchdog fails it.
   * - ``a_aw_stable`` (fol_out)
     - fol_out.sv:191, AW valid dropped after one cycle whether or not it
       was taken
     - ``test_out``
     - fires at 360 ns, "AW dropped or changed while stalled"
   * - ``a_one_outcome``, ``a_offer_once``, ``a_admit_once`` (fol_spill_ring)
     - fol_spill_ring.sv:218, a finished burst is never put in its pending
       slot
     - ``test_spill``
     - ``a_one_outcome`` fires at 2,271,610 ns in
       ``pending_slots_and_drop``, "entry of channel 9 had 0 outcomes,
       created 1". It counts the outcomes of each offer from the handshake
       and the pending-slot flags one cycle later, not from the event
       outputs.

These checks did not fail when they should have, and each gap is now closed
as follows:

* ``jobs_once_jobq`` passed with a decode stage that never finishes an
  aborted job. The bounded check ``jobq_live`` now fails on it. It is a
  bounded check to depth 24 under a fair environment, not a proof of
  completion.
* No proof reported a counterexample from reset at its own depth. Every
  proof now has a bounded task from reset without lemmas, which fails on
  every planted fault above except the three ``ilv_bij`` faults. Those need
  more than the 168-cycle map sweep, which no bounded run reaches at full
  size, and ``test_ilv`` catches the first two.
* ``a_one_outcome`` in fol_spill_ring could not fail. It now counts the
  outcomes of each offer independently of the event outputs and fires on a
  lost pending-slot placement.
* ``a_accepted_bijection`` could not fire in ``test_ilv``, and ``test_ilv``
  passed without the ``f1 >= N`` refusal. Both now fail the test.
* ``test_jobq`` passed when a finished decode overwrote a result that was
  still waiting on the port. ``decode_ends_behind_held_result`` now fails on
  it.
