Verification
============

Every unit is tested on its own by a cocotb testbench in ``dv/tests/<unit>/``,
and the top level by ``dv/tests/top/``. Expected values come from the Python
model in ``dv/model/``. Verilator starts every register from a random value
(``--x-initial unique``, ``+verilator+rand+reset+2``), so a test sees the
design leave reset exactly as it would from an unknown power-up state.
``make test`` runs the whole suite. Set ``FOL_BUILD_DIR`` to keep your own
builds apart when you share a tree.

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
its line is gone, and later draws only add rows.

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
