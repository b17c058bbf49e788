Verification
============

Every unit is tested on its own by a cocotb testbench in ``dv/tests/<unit>/``,
and the top level by ``dv/tests/top/``. Expected values come from the Python
model in ``dv/model/``. Verilator starts every register from a random value
(``--x-initial unique``, ``+verilator+rand+reset+2``), so a test sees the
design leave reset exactly as it would from an unknown power-up state.
``make test`` runs the whole suite on ``JOBS`` pytest workers, one for each
core by default. The longest tests, listed in ``dv/conftest.py``, start
first, and each worker takes one test at a time (``--maxschedchunk 1``), so
that a run does not end on a long test. Each testbench is built once per
run, and with ccache installed the builds share the compiled Verilator
runtime. Set ``FOL_BUILD_DIR`` to keep your own builds apart when you share a
tree.
``dv/tests/ram/`` runs the RAM wrappers in their ASAP7 macro mapping, which
the synthesis document describes.

In simulation every RAM wrapper shows pseudo-random data in each cycle other
than the one after a read, and so do the macro models in
``dv/tests/ram/fol_tb_macros.sv``. A unit that relies on a held read word
therefore fails its tests (architecture document, read timing). The tests
below also run the whole block in the macro mapping (``FOL_ASAP7_MACROS``) on
those models, in the default and the lean build. Together they use every
macro-mapped wrapper, the packed register files with their lane masks and
reciprocal line mapping and the flop tails included, and the pending slots
of the ring state. These runs count no coverage, because a coverage build
simulates them several times slower and the behavioral runs count the same
unit code.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - What runs on the macro mapping
   * - ``test_top_macros`` (``dv/tests/top/test_top.py``)
     - ``long_burst``, one burst of K = 1,024 decoded end to end, which
       reaches the last rows of the working bank and the extrinsic store
   * - ``test_resets_macros`` (``dv/tests/top/test_resets.py``)
     - ``channel_reset_in_decoder``, aborts of queued, fetched and decoded
       jobs
   * - ``test_load_ci_macros`` (``dv/tests/load``)
     - the ``ci`` load case, and ``ci_lean`` on the lean build

Top-level testbench
-------------------

The tests in ``dv/tests/top/`` share one environment (``top_env.py``): a
channelizer source, an AXI memory with stalls and injected error responses,
an APB driver, monitors of both buses and a scoreboard. The scoreboard takes
every job's spill from the front-end model, compares the ring content when
the decoder fetches the job's header, runs the decoder model on it and
compares the completion entry, the status record and the payload of every
completion in slot order. A job that never completes, a completion that no
job expects and a decoded job without a fetch all fail the test. The
front-end tests (``FrontEndCase`` in ``test_frontend.py``, also used by
``test_link_top.py``, ``test_clock_top.py`` and ``test_acquisition.py``)
add a monitor that compares every spill write beat with the model as it is
written.

Some errors come from the model's own outcome, not from the design: the
model spills a burst where the test requires none, refuses none where it
requires a refusal, or decodes with CRC_FAIL where the test requires OK.
Their messages begin with ``stimulus:``. A test whose only errors are of
this kind fails with ``ModelOutcomeMiss`` (``dv/common/runner.py``), and a
test with any other error fails with ``AssertionError``. Because the cocotb
runner ends a failed simulation with ``SystemExit`` under pytest, the runner
reads the exception type of each failed case from the results file and
raises ``ModelOutcomeMiss`` only when every failure has that type. Every
strict expected failure names ``ModelOutcomeMiss`` in its mark, so a case
that fails for another reason, such as a mismatch with the model, a missing
completion, a watchdog or a build error, is reported as a failure. When you
add an expected failure, give its mark ``raises=ModelOutcomeMiss`` and begin
the messages of its unmet requirements with ``stimulus:``.

Every test in ``dv/tests/top/`` and ``dv/tests/load/`` was read against
these questions: what it checks, against which expected value, and whether
it would still pass if the block completed nothing, wrote no spill, dropped
a burst, reported another channel's result or a wrong status or count. Each
suspected weakness was tried with a fault planted in a copy of ``dv/`` under
the build folder, never in the product or the committed testbench. The
table lists what was found and changed.

.. list-table::
   :header-rows: 1
   :widths: 20 30 25 25

   * - Test
     - Weakness
     - Change
     - Fault that now fails it
   * - The strict expected failures of ``test_acquisition.py``
       (``weak_behind_strong``, ``preamble_like_noise``,
       ``preamble_like_noise_second``, ``false_candidate`` and
       ``false_commit_ahead`` in the default build, the last three less
       ``false_candidate`` in the lean build)
     - The mark accepted any failure, so a block that completed nothing,
       or a build that failed, still counted as the expected failure.
     - The mark names ``ModelOutcomeMiss``, which the case raises only
       when the design matched the model in every check.
     - Completion entries hidden from the scoreboard: ``XFAIL`` before,
       ``FAILED`` after (``preamble_like_noise`` and
       ``weak_behind_strong``, default build).
   * - Every ``FrontEndCase`` test (``test_frontend.py``,
       ``test_link_top.py``, ``test_acquisition.py``)
     - The verdict read the plain error list only. The scoreboard's
       deferred comparison of the spilled header and LLRs at the fetch, and
       any check that failed by raising inside a memory listener (the
       memory model catches those so that they never turn into SLVERR),
       were dropped.
     - The verdict is ``Env.check(final=True)``, which includes both.
     - An exception raised in the completion listener: passes before,
       fails after (``one_channel_clean``, default build).
   * - Every top-level test (``regmap.py``)
     - Register offsets, counter indices and the ID value came from
       ``sw/fol_regs.h``, which ships with the design, and the parser of
       the specification's table, meant as a fallback, matched no row. A
       header that departed from the specification together with the RTL
       would have passed.
     - The parser reads the register map and the counter table, and
       ``test_regmap.py`` holds the header to them (65 values).
     - A header with the indices of ``CNT_DETECT`` and
       ``CNT_FALSE_ALARM`` swapped fails ``test_regmap.py``.

The four expected failures fail on the present design for the reasons
their marks give. In each the design matches the model bit for bit, and
only the model's outcome misses the requirement: ``preamble_like_noise_second``
verifies the noise behind one preamble and decodes it with CRC_FAIL, and
``false_commit_ahead`` makes no job on channel 82, in both builds.
``weak_behind_strong``, ``preamble_like_noise`` and ``false_candidate``
failed the same way before the burst gain of fol_sync and the floor rules
of fol_acq and pass with them.

The other tests take every expected value from the model, the stimulus or
the specification. The faults below were run on one test each in the
default build, and each test failed on the mismatch the fault makes. The
channel and status faults change the completion entry as the memory model
stores it, so the scoreboard and the memory see the same wrong entry.

.. list-table::
   :header-rows: 1
   :widths: 35 30 35

   * - Fault
     - Test
     - Failure
   * - Completion entries never reach the scoreboard
     - ``test_top`` ``one_channel``, ``test_resets``
       ``channel_reset_in_burst``, ``test_reprofile``
     - watchdog or drain time-out with the jobs outstanding
   * - Bit 0 of the channel of every completion entry inverted
     - ``test_top`` ``one_channel``, ``test_ports``
       ``axi_layouts_and_strobes``, ``test_frontend``
       ``interleaved_awgn``
     - a completion of a channel that expects no job
   * - Bit 0 of the status of every completion entry inverted
     - ``test_top`` ``one_channel``, ``test_axi_errors``
     - completion entries differ from the model
   * - Every AXI read returns zeros
     - ``test_top`` ``one_channel``, ``test_link_top`` ``clarke_faded``
     - fetch errors where the model decodes
   * - Every event counter reads one more
     - ``test_rings`` ``ring_full`` and ``reset_job_pending``,
       ``test_decode_stop``
     - counters differ from the model or the plan, and in
       ``reset_job_pending`` the channel reset that waits for the count
       comes early, so a job never completes
   * - Every APB access that expects PSLVERR expects none
     - ``test_ports`` ``apb_port_bits``
     - the APB master raises, and the simulation ends without a pass

``test_reset_edges``, ``apb_setup_in_reset`` and the checks after a block
reset compare APB wait states, read data and the cycles of TREADY low with
fixed values of the specification. No fault was run on them.

The load test (``dv/tests/load``) compares every completion slot, status
record and payload of the memory dump with the model's jobs, its counters
with the model's detections and jobs, and every header write with a fetch.
The ``ci`` case was run once (``run.run`` with two workers, 230 s), and it
passed with 256 of 256 jobs matched. Its checker ``check.py`` was then run
on copies of that run's results, and every copy failed: with the completion
area removed from the dump (257 failures, every slot unknown to the model),
with bit 0 of the channel of the first completion entry inverted (its
status record and payload differ from the model's job of that channel),
with bit 0 of its status inverted (its entry differs), and with
``CNT_JOB_DONE`` read one higher (it differs from ``CNT_JOB_CREATED`` and
``COMP_HEAD``).

With these changes every test in ``dv/tests/top/`` was run on the present
design in both builds, the macro-mapped runs included: 85 passed, and the
eight expected failures failed with ``ModelOutcomeMiss``. The faults were
run in the default build only, and no whole ``make test`` was run after the
changes.

Run time
--------

CI must finish within 120 minutes on a machine that may have only two
cores, and ``.ci/run`` is held to 60 minutes there. To measure it, run the
entry point on a clean clone with an empty ``HOME`` on two cores:

.. code-block:: text

   git clone <repository> /tmp/clone && cd /tmp/clone
   env -i PATH=$PATH HOME=$(mktemp -d) TERM=xterm taskset -c 0,1 bash .ci/run

``make`` then runs with ``JOBS`` at the two cores that ``nproc`` reports.
On the 8-core machine, with cores 0 and 1 kept free of other jobs and the
other six running a layout, ``make synth`` and a load test, ``.ci/run``
passed in 33 minutes 10 seconds on the revision with the spill write path
sized for a burst end in every slot.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Step of ``.ci/run`` on two cores
     - Wall time
     - Result
   * - ``make formal``, 38 tasks on 2 jobs
     - 206 s (412 s of task time)
     - 38 passed
   * - ``make test`` beside ``make synth-lean``
     - 1,222 s (``make synth-lean`` 188 s)
     - 289 passed, 5 strict expected failures, 186,335 cells
   * - ``make mutants`` on 2 workers
     - 513 s
     - 228 killed, 31 proved equivalent, 2 waived
   * - Whole ``.ci/run``, with the Python environment, lint, elab,
       ``make ram-report`` and ``make coverage``
     - 1,990 s
     - passed

An earlier run of the whole ``.ci/run`` on the same two cores, on the
revision before the shared front-end slot input was merged, passed in
43 minutes 49 seconds while the other six cores were at a load of about 20
to 27, and a process from outside the run shared one of the two cores for at
least 17 minutes of ``make test``.

On that earlier revision ``make test`` alone on the same two cores, from a
clean clone with an empty ``HOME``, took 1,019 s and 1,992 s of CPU time.
On the revision before the per-burst gain was merged, the middle of
``make ci`` was run again on the same two cores, from a clean clone with an empty ``HOME`` and no outside
process. ``make test`` beside ``make synth-lean`` took 1,375 s (2,731 s of
CPU time, 254 passed and 15 strict expected failures) and ``make mutants``
614 s (1,179 s, the same 262 rows closed). With formal and the short steps
of the full run, that gives about 37 minutes for the whole ``.ci/run``, an
estimate from measured parts. ``make coverage`` failed in that run on two
top-level port bits (README, known issues). In an earlier such run it
failed because ``fol_slot_input`` belonged to no unit, and it now counts
under ``top`` (Coverage). The
two steps that made the estimate of 80 to 90 minutes for an earlier
revision are gone: ``make mutants`` no longer builds a testbench for every
row (Shared copies under Mutants), which cut it from an estimated
34 minutes to 638 s, and ``make formal`` starts its longest tasks first
(``LONGEST`` in ``dv/formal/run_formal.py``). The tests themselves were not
shortened.

The figures below were measured earlier, on the shared 8-core machine at a
load of 11 to 34, as user and system time with builds, simulations and
solvers included.

Before the workers took one test at a time, pytest-xdist gave each worker a
first batch of a quarter of its share in collection order, so one worker got
all of the longest tests. Two runs of ``make test JOBS=3`` on 242 tests of an
earlier revision, both with toggle coverage on the harness ports only, from
empty build folders, compare the two ways of scheduling.

.. list-table::
   :header-rows: 1
   :widths: 34 22 14 14 16

   * - ``make test JOBS=3`` run
     - Load on 8 cores
     - Wall time
     - CPU time
     - Result
   * - Workers given batches of tests
     - 18 to 45
     - 9,883 s
     - 4,734 s
     - passed
   * - Tests sent one at a time
     - 7 to 43
     - 1,817 s
     - 3,809 s
     - passed

The wall times cannot be compared with each other, because the load
differed. In the second run the test times add up to 5,427 s, so the three
workers stood idle for 24 s of worker time in all. Replayed through the
scheduling rule of pytest-xdist, which gives the first run's makespan within
7 s, the same test times take 3,725 s on three workers and 3,983 s on two
with batches, against 1,812 s and 2,715 s one test at a time.

To compare with the revision that counted toggles on every signal and
sampled a waiting bus request in every cycle, the same 20 tests were run at
the same time on both revisions, two pytest workers each, from empty build
folders and with coverage counted as in ``make test``. They are ten
top-level cases of both builds, ``test_regs_top``, the unit tests of
fol_jobq, fol_out, fol_ilv, fol_fade, fol_sync and the FIFO, and three model
tests. Both sides passed 19 and had the strict expected failure of
``test_acquisition`` case ``preamble_like_noise``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Revision
     - Wall time
     - CPU time
   * - Toggles on every signal, batches, no ccache
     - 1,037 s
     - 1,187 s
   * - Present
     - 758 s
     - 576 s

The sample holds more top-level cases than the suite, where the saving is
largest, so the ratio of 2.06 is not applied to the whole suite.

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
model results are kept in ``build/load/model/`` until the case or the model
changes, and the runs of one case on other builds of the bench share them.
Every burst carries the complement of its CRC, so no job stops early and every
job runs to the iteration limit of 6. The block keeps its register reset
values, the profile and the detection settings included, except for the
memory layout (``RING_SIZE`` 2, and ``COMP_LOG2`` large enough for every
result) and the front-end tables (acquisition reference and matched-filter
taps), which are those of the model's configuration.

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
     - 128 channels, two bursts of K = 64 each, on the behavioral and the
       macro-mapped build
   * - ``ci_lean``
     - ``make test`` (``dv/tests/load``)
     - the ``ci`` traffic on the macro-mapped lean build
   * - ``mixed``
     - ``make load-mixed``
     - 127 channels end one burst of K = 1,024 in the same symbol while
       channel 0 sends 16 bursts of K = 64 back to back. Pending drops are
       reported, not failed.

``make load`` took 11 minutes with ``JOBS=2`` on a busy 8-core machine, 4 of
them in the front-end model and 6 in the 39.3 million simulated cycles, so it
runs outside CI. ``JOBS`` sets the number of model workers and of Verilator
build jobs, and the bench build took 34 s because ccache held its objects.
``make load-mixed`` runs the ``mixed`` case and ``mixed_guard``, the same
traffic with a 48-symbol guard on channel 0, which lets acquisition refill its
history between that channel's bursts. Channel 0 starts 100 samples earlier
there, so that a burst of it ends while its pending slot still waits for the
round-robin admission. You can run any case alone with
``python dv/load/run.py <case>``, and add ``--macros`` for the macro mapping.
A case that sets ``fade_en`` and ``maxstar_en`` to false runs on the lean
build of the bench.

The rows below come from runs of all three cases on the RTL with the two-stage
acquisition, at commit 292a46a, whose RTL later commits leave unchanged. Every
burst was detected, no false alarm was counted and every job that was created
decoded bit-exact. The one pending drop of each mixed case is a burst of
channel 0 (sequence number 11 in ``mixed`` and 10 in ``mixed_guard``), the
drop expected from review finding R14. The two mixed cases took 7 and 9
minutes with ``JOBS=2``.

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
     - 49.0 %
     - 126
     - 23.65 ms
   * - ``mixed``
     - 143
     - 142
     - 0
     - 1
     - not measured
     - 125
     - 23.47 ms
   * - ``mixed_guard``
     - 141
     - 140
     - 0
     - 1
     - not measured
     - 125
     - 23.47 ms

The ``ci`` case runs in every ``make test``, where its figures are printed.

The backlog counts jobs whose header was written and whose fetch had not yet
started, so it holds the 64 queue entries and the rest in pending slots. The
engine spent 9.62 cycles per information bit per iteration in ``full``, 9.63
in the mixed cases and 11.67 at K = 64. At 128 jobs of K = 1,024 per burst
period the engine would be busy about 49 % of the time, and the worst latency
stays below the burst period of 48.2 ms, so the decoder side keeps up with the
full load.

Coverage
--------

``make test`` builds every testbench with Verilator line, branch and user
coverage (``--coverage-line --coverage-user``) in ``build/cov/``, and the
top-level harness ``fol_tb_top`` also with toggle coverage of its ports.
Each simulation writes its counts to a file of its own in
``build/coverage/data/``. ``make coverage`` then merges them with
``verilator_coverage`` and reports the figures of the last ``make test``. It
does not run the tests itself, so run ``make test`` first. Test runs that
leave ``FOL_COVERAGE_DIR`` unset, such as a single pytest call or a mutant
run, build without coverage in ``build/``.

The data of each simulation counts for the build it ran. A testbench whose
top has the ``FADE_EN`` or ``MAXSTAR_EN`` parameter counts for the default
build when both are 1 and for the lean build when either is 0. Every other
unit testbench runs RTL that is the same in both builds and counts for both.
A point is hit when any instance of its module hits it in any test of the
build, so the figures are over the union of unit and top-level tests. The
load test of ``dv/load/`` runs its own binary and is not counted.

The counts come from Verilator, so the terms are Verilator's:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Figure
     - Points counted
   * - Lines
     - statement blocks, ``else if`` arms and case items (``v_line``)
   * - Branches
     - both arms of every ``if`` and of every ``?:`` operator (``v_branch``)
   * - Toggles
     - every bit of every port of ``fol_tb_top``, 0 to 1 and 1 to 0 counted
       apart (``v_toggle``)
   * - Cover points
     - every ``cover property`` of the bind files ``dv/sva/*_cov.sv``

Code in a generate branch that a build does not elaborate has no points in
that build, so a parameter the build does not use needs no waiver.

Only the ports of ``fol_tb_top`` carry toggle points, because the port bits
are the only toggle target. Verilator places the toggle points of a signal on
the line that declares it, so the runner (``dv/common/runner.py``) writes a
control file, ``toggle_ports.vlt`` in the build folder, that turns coverage
off on the declaration lines of the RTL and the bind files and leaves the
harness alone. The unit testbenches are built without toggle coverage. No
target reads the toggle points of the block's own signals, about 38,000 bits
in the default build, and counting them slowed every top-level simulation.

Verilator counts the step from a signal's random initial value and the step
back at reset as toggles. A port bit that the random state sets and reset
clears would therefore count as toggled both ways in every test of the same
seed, although no transfer drives it. The random value of a register also
depends on its place in the hierarchy, so moving a register into another
module changed which bits counted. The harness therefore calls a DPI-C
function (``dv/tb/fol_tb_reset.cpp``) on the second clock edge of its first
reset. It writes the counts so far to ``reset/`` beside the simulation's own
coverage file and restarts them. ``make coverage`` takes lines, branches and
cover points from both files, and port toggles only from the counts after
the first reset. A harness simulation that leaves no such file fails.

The table gives the CPU time of single tests, run at the same time on the
present revision and on the revision before it, which counted toggles on
every signal and sampled a waiting bus request in every cycle. Each side had
a build folder of its own on a machine shared with other jobs. The top-level
tests ran on builds already in place. The other three include their build,
which on the present revision took the Verilator runtime from ccache.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Test
     - Before
     - Present
     - Ratio
   * - ``test_top`` case ``one_channel``
     - 250.6 s
     - 105.7 s
     - 2.37
   * - ``test_top_lean`` case ``one_channel``
     - 243.7 s
     - 108.5 s
     - 2.25
   * - ``test_top`` case ``ring_wrap``
     - 394.0 s
     - 159.3 s
     - 2.47
   * - ``test_rings`` case ``reset_job_pending``
     - 432.1 s
     - 129.0 s
     - 3.35
   * - ``test_spill``
     - 157.8 s
     - 108.1 s
     - 1.46
   * - ``test_acq``
     - 67.8 s
     - 39.9 s
     - 1.70
   * - ``test_top_macros`` case ``long_burst-full``, no coverage
     - 153.7 s
     - 116.6 s
     - 1.32

The control file leaves the line, branch and cover points in place. Five
tests were run with toggle coverage on every signal and on the harness ports
only: ``test_frontend`` case ``one_channel_clean`` in both builds,
``test_regs_top``, and the unit tests of fol_fade and fol_sync. Both gave the
same points in every data file, with 824 port toggle points in each build,
and the same counts, except on 23 to 31 line and branch points of
fol_siso_acs, fol_siso_dp, its assertions and fol_spill in each top-level
test. Those points handle the pseudo-random data that the RAM wrappers show
between reads, which the two builds most likely draw from ``$urandom`` in a
different order. A repeated run of one build gave identical counts, and
zeroed initial values (``+verilator+rand+reset+0``) left the same
differences. No point changed between hit and missed. A whole ``make test``
with the control file gave the front-end unit, block, port bit and cover
point figures of the README's measured results, which came from a run with
toggle coverage on every signal.

``make coverage`` was also run on damaged copies of that data. It failed on a
port bit without a 0 to 1 toggle, on a data folder without files, on an empty
data file, on a missing lean data folder, and on data without toggle points,
without cover points or without the points of one RTL file.

Targets
~~~~~~~

``make coverage`` fails when any of these is not met in either build:

* at least 95 % of the line points and 95 % of the branch points of every
  unit, after waivers;
* every bit of every port of ``fol_tb_top`` toggles both ways;
* every cover point is hit in the default build (the lean count is printed
  beside it);
* every waiver matches a missed point.

A missing or empty data file, a line of a data file that does not parse, a
unit or a shipped RTL file without points and an RTL file that belongs to no
unit fail too. The units are those of the architecture. The shared modules
count for the unit that uses them (``fol_fifo`` for fol_ingress,
``fol_cordic`` for fol_acq, ``fol_div`` for fol_mf), ``fol_pkg``,
``fol_top`` and ``fol_axi_wr_arb`` form ``top`` with ``fol_slot_input``,
which four front-end units share, and the RAM wrappers form ``ram``.

The report lists every missed line and branch point in
``build/coverage/misses_<build>.txt``, and ``build/coverage/annotate_<build>/``
holds the sources annotated by ``verilator_coverage``.

Waivers
~~~~~~~

A missed point can be waived in ``dv/coverage/waivers.tsv`` only for one of
these reasons:

* ``unreachable``: the point cannot be reached by construction, such as the
  ``default`` item of a case that lists every state, or the body of a
  constant function that only elaboration runs;
* ``assertion``: the code exists only to check an assertion;
* ``parameter``: the code serves a parameter value the build does not use.

A line or branch waiver names the file, the point type and text of the
point's source line, so it follows the line when the file is edited. A port
toggle waiver names ``fol_tb_top.sv`` and a port or one bit of it (for
example ``m_axi_bid[1]``). The reason is written beside each waiver.

A target that is missed and not waived is either fixed or listed in
``dv/coverage/known_misses.tsv`` with its reason and in the README's known
issues. ``make coverage`` prints each listed miss, fails on every miss that
the file does not list, and notes a listed miss that no longer misses. A
line names a unit's line and branch figure, a port bit (or a whole port,
which stands for all of its bits) or a cover point, each for one build.

Cover points
~~~~~~~~~~~~

The cover points are bound into the units from ``dv/sva/`` and are not part
of the RTL. They sample unit ports where they can. The job locations at a
channel reset, the full queue, the pending slot and the symbol write errors
read internal state of fol_spill, fol_spill_wr and fol_jobq.

.. list-table::
   :header-rows: 1
   :widths: 32 18 50

   * - Cover point
     - Bound into
     - Hit when
   * - ``c_status_ok`` to ``c_status_fetch_error``
     - fol_out
     - a result of each status is taken
   * - ``c_early_stop``, ``c_iteration_limit``
     - fol_out
     - a decoded result stopped early, or ran to its iteration limit
   * - ``c_out_b_okay``, ``c_out_b_slverr``, ``c_out_b_decerr``
     - fol_out
     - a result write gets OKAY, SLVERR or DECERR
   * - ``c_spill_b_okay``, ``c_spill_b_slverr``, ``c_spill_b_decerr``
     - fol_spill
     - a spill write gets OKAY, SLVERR or DECERR
   * - ``c_fetch_r_okay``, ``c_fetch_r_slverr``, ``c_fetch_r_decerr``
     - fol_jobq
     - a fetch beat comes with OKAY, SLVERR or DECERR
   * - ``c_spill_error_mid_burst``
     - fol_spill_wr
     - a symbol write, sent while its burst is still arriving, gets an error
   * - ``c_llr_saturated_positive``, ``c_llr_saturated_negative``
     - fol_spill
     - a spilled LLR is +31, or -31 or below
   * - ``c_false_alarm``
     - fol_top
     - a detection on preamble-like noise is dropped by lead verification
   * - ``c_reset_at_burst_end``
     - fol_spill
     - a channel's reset, in a reset token or a sample token with
       ``reset_ahead``, follows the token of its burst's last symbol
   * - ``c_reprofile_at_burst_end``
     - fol_regs_prof
     - a burst gives its profile copy back in the cycle a commit flips that
       profile's current copy
   * - ``c_reset_job_awaiting_response``
     - fol_spill_wr
     - a channel is reset while its header write waits for the response
   * - ``c_header_buffers_three``
     - fol_spill_wr
     - three or more header buffers hold a header at once
   * - ``c_result_write_held``
     - fol_axi_wr_arb
     - a result write waits while the spill writes have priority
   * - ``c_reset_job_pending``
     - fol_spill
     - a channel is reset while its job waits in the pending slot
   * - ``c_reset_job_queued``, ``c_reset_job_fetching``,
       ``c_reset_job_decoding``
     - fol_jobq
     - a channel is reset while its job is in the queue, being fetched
       (ring address, read request or data beats) or being decoded
   * - ``c_queue_full``, ``c_pending_drop``, ``c_ring_full``
     - fol_jobq, fol_spill
     - the job queue holds 64 entries, a burst is dropped for an occupied
       pending slot, a burst is dropped for a full ring
   * - ``c_both_copies_in_use``
     - fol_regs_prof
     - both copies of a profile have holders at once
   * - ``c_k_min``, ``c_k_max``
     - fol_siso
     - a job with K = 64 or K = 1,024 starts decoding
   * - ``c_pilots_none``, ``c_pilots_max``, ``c_pilots_densest``,
       ``c_segment_max``
     - fol_siso
     - a job starts with P = 0, with P = 16, with D = 8P, or with D = 255
   * - ``c_short_last_window``
     - fol_siso
     - an inner half starts on a spilled stream whose length is not a
       multiple of 32, so its last window is shorter and the inner trellis is
       not terminated

EXOKAY has no cover point, because a subordinate may return it only to an
exclusive access and the block makes none.

Results
~~~~~~~

The figures below are those of ``make coverage`` after one whole ``make
test`` with ``JOBS=4`` on the present revision. A run with ``JOBS=3`` on the
same RTL, before ``test_cordic`` and ``test_regmap`` were added, gave the
same figures. Percentages are of line and branch points after waivers, and
every unit meets the target in both builds.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Unit
     - Lines, default
     - Branches, default
     - Lines, lean
     - Branches, lean
   * - ingress
     - 100.0 %
     - 100.0 %
     - 100.0 %
     - 100.0 %
   * - acq
     - 100.0 %
     - 100.0 %
     - 100.0 %
     - 100.0 %
   * - sync
     - 100.0 %
     - 100.0 %
     - 100.0 %
     - 100.0 %
   * - fade
     - 98.6 %
     - 98.4 %
     - 100.0 %
     - no points
   * - mf
     - 98.5 %
     - 99.1 %
     - 98.5 %
     - 99.1 %
   * - spill
     - 100.0 %
     - 98.5 %
     - 100.0 %
     - 98.5 %
   * - jobq
     - 100.0 %
     - 98.6 %
     - 100.0 %
     - 98.6 %
   * - siso
     - 98.6 %
     - 98.9 %
     - 98.6 %
     - 98.4 %
   * - ilv
     - 98.5 %
     - 100.0 %
     - 98.5 %
     - 100.0 %
   * - out
     - 100.0 %
     - 100.0 %
     - 100.0 %
     - 100.0 %
   * - regs
     - 98.5 %
     - 97.5 %
     - 97.0 %
     - 95.0 %
   * - top
     - 100.0 %
     - 100.0 %
     - 100.0 %
     - 100.0 %
   * - ram
     - 100.0 %
     - 100.0 %
     - 100.0 %
     - 100.0 %
   * - whole block
     - 99.2 %
     - 99.1 %
     - 99.1 %
     - 99.0 %

The 34 waivers of the waiver file are all in use. Of the 412 bits of the
harness ports, 376 toggle both ways in each build and 29 are waived as tied
off. The other 7 in each build are listed as known misses below. All 38
cover points are hit in the default build, and all but ``c_segment_max`` in
the lean build.

Tests for the listed misses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An earlier pass of the suite left 27 port bits without a toggle both ways
and missed ``c_reprofile_at_burst_end`` and ``c_ring_full``. Those that
needed stimulus have tests of their own in ``dv/tests/top/``. Each runs and
passes in both builds, except ``write_paths_meet``, which runs in the lean
build only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``test_ports.py``
       ``apb_port_bits``
     - Reads and writes at every byte address of a word, with every
       ``PPROT`` value, every ``PSTRB`` value on an RW register and seven
       unmapped words (the reserved 0x040 among them), which must answer
       ``PSLVERR``, read 0 and change nothing. ``ACQ_REF[0]`` reads back
       every data bit both ways.
   * - ``test_ports.py``
       ``axi_layouts_and_strobes``
     - A random layout of the four areas within their alignments (seed
       41), its bitwise complement and the first again, each used by fresh
       channels after a quiesce. The profiles have K = 72 to 120, which
       leave 1 to 7 bytes in the last payload beat. Every result is compared
       with the model, and the write strobes seen must be exactly 0xFF and
       the seven partial values.
   * - ``test_ports.py``
       ``longest_bursts``
     - A K = 1,024 burst, decoded bit-exact. Its payload write and its
       fetch reads must reach 16 beats.
   * - ``test_ports.py``
       ``full_scale_samples``
     - Samples at full scale (unit amplitude 2,047 LSB) with random values
       in the ignored TDATA bits, and ``LLR_SCALE_MAX`` at 128. The model's
       LLRs must reach -31 and +31, and the spilled LLRs must equal them.
       At the reset value of 96 no LLR passes 28.
   * - ``test_rings.py``
       ``ring_full``
     - A one-page ring filled by 18 bursts of 7 units while the read
       address channel is held, so the 19th is refused. It checks
       ``CNT_RING_FULL``, ``INT_STATUS.RING_FULL`` alone and ``o_irq``,
       their clearing, and that the 20th burst is stored after the 18th
       once the reads run again.
   * - ``test_rings.py``
       ``busy_channel_refused``
     - Second bursts of two channels that pass verification while a write
       of the first burst is held in the write engine or waits in the
       request queue, and a fourth burst that passes verification while
       the third burst's header response is held. All three are refused
       as ring full, and the bursts after them are stored in place.
   * - ``test_rings.py``
       ``reset_header_in_engine``
     - A channel reset while the header write of the channel's burst is
       held in the write engine. The job completes once as ABORTED, and the
       next burst is stored after the aborted reservation.
   * - ``test_rings.py``
       ``reset_job_pending``
     - 67 jobs with the read address channel held, so 65 fill the fetch
       stage and the queue and the last two wait in their pending slots.
       One of those channels is reset. Its five queued jobs and its pending
       job complete as ABORTED, ``CNT_ABORTED`` counts six, nothing is
       dropped, and the channel's next burst is stored after the last
       aborted reservation.
   * - ``test_burst_ends.py``
       ``late_responses``
     - One K = 64 burst at Es/N0 30 dB on each of eight channels, timed so
       that the last symbols reach fol_spill in eight consecutive slots.
       AWREADY and WREADY are high in every cycle, and every write response
       comes 100 cycles after the last data beat of its write, which the
       test checks at the ports. Every burst must decode with status OK,
       bit-exact against the model, and ``CNT_SPILL_ERR`` must read 0.
   * - ``test_burst_ends.py``
       ``slow_handshakes``
     - The same bursts with AWREADY and WREADY each high in 30 % of the
       cycles at random and every write response 20 cycles after the last
       data beat. Reads run without stalls.
   * - ``test_burst_ends.py``
       ``beside_results``
     - The same bursts while the result writer sends a run of ABORTED
       completions. Six more channels (120 to 125) each end one burst
       about 40 samples earlier, with the read address channel held so
       that their jobs stay queued. The six channels are reset with one
       ``CH_RESET`` write, and the reads run again two samples before the
       last symbols of the eight bursts. The memory takes every write at the
       edge of the write path's bound, the address in the fourth cycle of
       its offer and the last of n beats n + 3 cycles after the first offer,
       and answers 160 cycles after the last data beat. The test checks both
       at the ports, counts the result writes (AWID 1) taken between the
       first last half and the last header response of the eight bursts and
       needs at least one. The eight bursts must decode with status OK,
       bit-exact, the six jobs complete once as ABORTED, and
       ``CNT_SPILL_ERR`` must read 0.
   * - ``test_burst_ends.py``
       ``results_held``
     - The bursts and resets of ``beside_results``, with the write
       addresses held for 1,200 cycles from the release of the reads and
       every response 20 cycles after the last data beat. The first ABORTED
       completion waits on the port while the spill writes of all eight
       burst ends fill the write queue, and the later completions wait
       while the spill writes have priority (``c_result_write_held``). The
       same checks as ``beside_results`` apply, without the bound.
   * - ``test_reprofile.py``
       ``reprofile_at_burst_end``
     - Commits timed so that the flip of the current copy falls one cycle
       before, on and one cycle after the cycle in which a burst gives its
       copy back. The test reads ``hold_rel_valid`` of fol_top (public in
       ``dv/tb/fol_tb_top.vlt``) and times the ``COMMIT`` write from the
       measured commit latency and ``o_irq``. Every commit must be
       accepted, every burst must decode with the copy it captured, and the
       holder counts must fall to 0.
   * - ``test_top.py``
       ``write_paths_meet``
     - Three channels of the lean build start half a burst apart, and the
       memory holds AWREADY low for 4,000 cycles out of every 4,300, so that
       the result writes of one channel wait together with the spill writes
       of the next. It reaches the branch of ``fol_axi_wr_arb.sv`` where both
       ask for the write address channel in the same cycle, which only
       default-build tests reached before.

These tests were run with ``FOL_COVERAGE_DIR`` set, in both builds, and
the toggle and user points of their own data files were read with the
parser of ``dv/coverage/report.py``. ``make coverage`` needs the data of the
whole suite and was not run with them. In those files every bit of
``apb_paddr``, ``apb_pprot``, ``apb_prdata``, ``apb_pslverr``,
``m_axi_awaddr`` and ``s_axis_tdata`` toggles both ways in both builds,
and ``c_ring_full`` and ``c_reprofile_at_burst_end`` are hit in the default
build (the latter once, by the commit whose flip falls on the release).
``c_reset_job_pending``, which the spill unit tests hit before, is now hit at
the top level as well.

Since the port toggles are counted only after the first reset, fourteen bits
in each build do not toggle, because no transfer that the interface section
allows drives them. They stay in ``dv/coverage/known_misses.tsv`` with that
reason:

* ``m_axi_araddr[0]`` to ``[4]``, because every fetch burst starts on a
  32-byte ring unit;
* ``m_axi_arlen[4]`` to ``[7]``, ``m_axi_awlen[5]`` and ``m_axi_awlen[7]``,
  because no burst is longer than 16 beats;
* ``m_axi_awaddr[0]``, because the ring units and the result bases are
  aligned to at least 8 bytes;
* ``m_axi_wstrb[0]``, because every write beat enables byte lane 0;
* ``m_axi_bid[1]``, because the write IDs are 0 and 1.

The toggle check does not look at the valid signals. ``m_axi_awaddr[1]`` and
``[2]`` and ``m_axi_awlen[4]`` and ``[6]`` count as toggled after the first
reset, although no write burst sets them.

Mutants
-------

The strength of the tests is measured with deliberate one-line faults in the
RTL, called mutants. ``dv/mutants/mutants.tsv`` lists them, one row each, with
the unit, the operator kind, the old and new text of the line, the test and
cocotb case that kill it, and how a row that no test kills is closed. Every
mutant is applied to a copy of ``rtl/`` and never to the product.
``make mutants`` runs every row of the table in CI, and ``make mutants-all``
runs the staged campaign that finds the test of each row.
The first draw holds M01 to M31, the campaign over the units outside the
front end M32 to M191, and the front-end campaign M192 to M264.

Drawing the lines
~~~~~~~~~~~~~~~~~

``dv/mutants/mutants.py draw`` considers every line of the RTL outside the
assertion blocks, the ``FOL_ASAP7_MACROS`` branches of the RAM wrappers and
the enumeration lists. A file belongs to the unit whose name it starts with,
and a file of no unit (``fol_fifo``, ``fol_div``, the RAM wrappers,
``fol_axi_wr_arb`` and ``fol_top``) is a unit of its own. The rows are shared
out among the units in proportion to their lines of logic, with at least two
each. A line of logic is a statement or expression line, so declarations,
``begin`` and ``end`` lines and port connections without an operator are
not counted. Within a unit the lines are drawn with ``shuf`` from a random
source chained from the seed text, and no line is drawn twice.

Each drawn line gets one fault of the following kinds. The kind is the one
used least so far in the draw among those that match the line, and the place
on the line is picked by a hash of the row's id.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Kind
     - Fault
   * - ``relational``
     - ``==`` and ``!=`` swapped, ``<`` and ``<=`` swapped, ``>`` and
       ``>=`` swapped
   * - ``logical``
     - ``&&`` and ``||`` swapped, binary ``&`` and ``|`` swapped, ``^`` to
       ``|``, a ``!`` or ``~`` dropped
   * - ``arithmetic``
     - binary ``+`` and ``-`` swapped, outside cast widths and range selects
   * - ``constant``
     - a literal one higher, or one lower where the width has no room
   * - ``condition``
     - the condition of an ``if`` replaced by ``1'b1`` or ``1'b0``
   * - ``select``
     - the select of a ``?:`` replaced by ``1'b1`` or ``1'b0``, or an index
       on the right-hand side replaced by ``[0]``
   * - ``dropped``
     - a whole-line non-blocking assignment replaced by an empty statement

The campaign was drawn with ``draw --count 160 --seed campaign-1`` and
committed before any of its rows was run.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Lines of logic
     - Rows drawn
   * - fol_siso
     - 652
     - 40
   * - fol_spill
     - 499
     - 31
   * - fol_regs
     - 339
     - 21
   * - fol_jobq
     - 333
     - 20
   * - fol_ilv
     - 258
     - 16
   * - fol_out
     - 196
     - 12
   * - fol_ingress
     - 114
     - 7
   * - fol_top
     - 58
     - 3
   * - fol_axi_wr_arb
     - 43
     - 2
   * - fol_div
     - 30
     - 2
   * - fol_fifo
     - 25
     - 2
   * - fol_ram_sp, fol_ram_1r1w
     - 6 each
     - 2 each

The front-end units fol_acq, fol_sync, fol_fade and fol_mf, and fol_cordic,
which only fol_acq instantiates, were left out of this draw while their RTL
was reworked. They were drawn later with ``--units`` (see Front-end
campaign).

A row leaves the table only if it does not build or its line is gone, and it
is then moved to ``dv/mutants/removed.tsv`` with the reason. Later draws only
add rows and never reuse an id. After an edit moves lines,
``dv/mutants/mutants.py relocate`` follows each row to the line of its unit
that still holds its old text, and ``relocate --remove`` moves the rows whose
line is gone. A row whose line was rewritten comes back as an extra row with
its own id and the same fault when another line of its unit now does the same
job (see Rows added back).

The table has changed in these ways since the first draw:

* M15, a condition of the fade neighbour term in fol_fade, left when that
  term was rewritten for the smoothed fade estimate, and M31 was drawn in its
  place. No line of the present fol_fade does its job, and it is listed in
  ``removed.tsv``.
* M27 and M31 left with the fol_acq lines they changed when the two-stage
  acquisition replaced them. M27 came back on the divider of
  fol_acq_vertex (see Rows added back).
* M80 left when the fetch unit of fol_jobq lost its header line, and M122
  when the fol_siso loader took its free test from a register for the port
  budget. Both came back on the lines that now do those jobs.
* M77 sits on one of two identical lines of fol_jobq_fetch
  (``err_r <= 1'b0;``, in the reset branch and in the start branch). An
  edit that removed lines above them left the row's line number on the
  start branch, whose text matched, so the move went unnoticed, and
  ``relocate`` later kept the row there as the nearer of the two. The
  mutant is a different fault there, and its proof fails. The row was put
  back on the reset line it was drawn on, where the proof holds.

A row's old text is checked, not its place, so check a moved row by hand
when its old text appears more than once in its file.

Running them
~~~~~~~~~~~~

``make mutants`` closes every row of the table, and ``make ci`` runs it. A
row is closed in one of three ways, and its ``known`` column says which.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Closure
     - ``known`` column
     - What ``make mutants`` does
   * - Killed
     - empty, or ``killed by ...`` for a test added for the row
     - runs the row's own test on a copy of ``rtl/`` that holds the mutant
       (see Shared copies below)
   * - Proved equivalent
     - ``equivalent: proved by ...``
     - runs the row's proof (see Equivalence proofs below)
   * - Waived
     - ``waived: ...`` with the reason
     - runs nothing and counts the row as waived

The ``test`` column of a killed row holds the pytest node id of its test, and
the ``case`` column the cocotb test case within it (``module.case``). The
runner in ``dv/common`` passes the case to cocotb through ``FOL_TESTCASE``,
so only that case runs. A row with an empty case runs the whole node.

A row counts as killed only if its test fails after the build finished,
whether by a wrong value, an assertion or the cycle watchdog of the
testbench, and, when a case is named, only if that case ran. A build error,
a test that passes and a run past the wall-clock limit (``--timeout``,
900 s) leave the row not closed. So does any other text in ``known``, such
as a known issue. The run fails on a row that is not closed and on more than
two waived rows.

At the end the run prints, per unit and in total, how many rows are killed,
proved equivalent, waived and not closed, and then every row that is not
closed with its verdict. The verdicts also go to
``build/mutants/results.tsv``. The log of a row on a shared copy goes to
``build/mutants/bank_<bank>/<id>.log``, and that of a row on a copy of its
own to ``build/mutants/<id>/test.log``. Where ``ccache`` is installed, the
copies share compiled objects through ``build/mutants/ccache``: the
Verilator runtime and every generated file that a mutant leaves unchanged.
``.ci/run`` installs it. Without it the run gives the same verdicts, only
more slowly.

Shared copies
~~~~~~~~~~~~~

A testbench build takes far longer than a row's test (9 to 35 s for a
unit testbench against 1 to 6 s for the test of a killed row, on two busy
cores), so the rows closed by a test share their
copies of ``rtl/``. The rows of a unit whose test runs on a unit testbench
form one bank, and the rows killed by a top-level test form the ``top``
bank. Each bank has one copy, in which the line of every row holds both
texts behind a select of its own, for example M13:

.. code-block:: systemverilog

   if (((fol_mutant_id == 13) ? (cyc_r != '0) : (cyc_r == '0))) begin

Every module with a row in the copy declares ``fol_mutant_id`` on the line
that closes its port list, so that line numbers stay, and reads it from the
plusarg ``+fol_mutant=<n>``. The runner in ``dv/common`` passes that
plusarg when ``FOL_MUTANT`` is set. With 0 no row is selected, and every
line does what the product's line does. The select wraps the smallest whole
expression of the line that holds the change: an operand between brackets
or commas, a right-hand side, the condition or a branch of a conditional
operator, or a case label. A change inside a cast width or a part select
takes the whole cast or select, because a width must stay constant. A
dropped statement is put inside ``begin if (!select) ... end``, so that an
``else`` below it keeps its ``if``.

A row runs on a copy of its own, as every row did before, in three cases:

- its change sits in an expression that goes on over the next line, where
  no whole expression holds it (M43, M160, M206, M245, M253 and M261 in the
  present table);
- Verilator refuses its line behind the select when it lints both builds of
  one copy that holds every row (no row at present);
- its test reports a build error on the bank's copy.

Before any row runs, each bank runs every test and case of its rows once
with no row selected, which also builds the bank's testbenches. A bank that
fails any of them hands all its rows to copies of their own, so a fault in
the selects cannot pass as a kill. Each row then runs its test with its row
selected, on the bank's builds. Every mutant simulation runs with
``COCOTB_MAX_FAILURES=1``, so a row with no named case stops at its first
failing cocotb case, which is all that a kill needs.

The rows of the table change an operator, a constant, an index or a
condition, so old and new text have the same type, and the select gives
the row's new text when the row is selected and the old text otherwise. On
the present table the shared copies gave every row the verdict that copies
of their own gave in the last full CI run: 229 killed, 31 proved
equivalent, 2 waived. ``mutants.py run --no-banks`` gives every row a copy
of its own.

.. code-block:: text

   make mutants PYTHON=/path/to/venv/bin/python
   make mutants PYTHON=/path/to/venv/bin/python JOBS=3
   python3 dv/mutants/mutants.py run --only M40 M41
   python3 dv/mutants/mutants.py run --units fol_spill --jobs 3

Before the rows shared copies, the whole table was run with
``mutants.py run --jobs 3``, the command of
``make mutants`` with ``JOBS=3``, from an empty ``ccache`` folder on the
8-core machine while other jobs held it at a load of 30 to 40. It closed the
186 rows in 2,010 s (34 minutes). The rows took 5,940 s together, so 8
workers need about 12 minutes and 2 workers about 50 minutes if the rows
share the workers evenly. ``make mutants`` with ``JOBS=8`` and a run
without ``ccache`` were not timed. The build time below is that of the
row's testbench, and the slowest build of each is the first one, before
``ccache`` holds its unchanged files.

.. list-table::
   :header-rows: 1
   :widths: 28 10 26 16 20

   * - Rows
     - Count
     - Build, median (range)
     - Row, median
     - Rows together
   * - Killed by a top-level test
     - 11
     - 125 s (60 to 315 s)
     - 147 s
     - 2,117 s
   * - fol_siso
     - 37
     - 20 s (11 to 108 s)
     - 30 s
     - 1,306 s
   * - fol_spill
     - 28
     - 10 s (7 to 20 s)
     - 16 s
     - 490 s
   * - fol_regs
     - 18
     - 12 s (9 to 49 s)
     - 17 s
     - 462 s
   * - fol_jobq
     - 21
     - 9 s (7 to 17 s)
     - 13 s
     - 375 s
   * - fol_ilv
     - 12
     - 7 s (4 to 58 s)
     - 10 s
     - 172 s
   * - fol_out
     - 14
     - 6 s (5 to 10 s)
     - 10 s
     - 165 s
   * - fol_mf, fol_fade
     - 5
     - 8 s (7 to 47 s)
     - 35 s
     - 228 s
   * - fol_ingress, fol_div, fol_fifo and the RAM wrappers
     - 15
     - 6 s (4 to 14 s)
     - 8 s
     - 131 s
   * - Equivalence proofs
     - 17
     - none
     - 7 s
     - 494 s

The top-level rows and then the proofs are started first, because they take
longest. A row of the top level runs a single test case of ``fol_tb_top``,
and every unit row a single case of its unit's testbench, except M67, whose
case kills only after the earlier cases of ``test_jobq``.

That run gave the counts below. The 7 rows not closed then were M48, M53,
M128, M129, M140, M141 and M174. All but M129 have since been killed or
proved equivalent, and M129 is the second waived row after M25.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Unit
     - Rows
     - Killed
     - Proved equivalent
     - Waived
     - Not closed
   * - fol_siso
     - 45
     - 37
     - 4
     - 0
     - 4
   * - fol_spill
     - 37
     - 31
     - 4
     - 1
     - 1
   * - fol_jobq
     - 22
     - 21
     - 1
     - 0
     - 0
   * - fol_regs
     - 21
     - 21
     - 0
     - 0
     - 0
   * - fol_ilv
     - 19
     - 12
     - 5
     - 0
     - 2
   * - fol_out
     - 16
     - 14
     - 2
     - 0
     - 0
   * - fol_ingress
     - 7
     - 7
     - 0
     - 0
     - 0
   * - fol_fade
     - 3
     - 3
     - 0
     - 0
     - 0
   * - fol_top
     - 3
     - 3
     - 0
     - 0
     - 0
   * - fol_axi_wr_arb
     - 2
     - 2
     - 0
     - 0
     - 0
   * - fol_div
     - 2
     - 2
     - 0
     - 0
     - 0
   * - fol_fifo
     - 2
     - 2
     - 0
     - 0
     - 0
   * - fol_mf
     - 2
     - 2
     - 0
     - 0
     - 0
   * - fol_ram_1r1w
     - 2
     - 2
     - 0
     - 0
     - 0
   * - fol_ram_sp
     - 2
     - 2
     - 0
     - 0
     - 0
   * - fol_acq
     - 1
     - 0
     - 1
     - 0
     - 0
   * - All
     - 186
     - 161
     - 17
     - 1
     - 7

Finding the tests
~~~~~~~~~~~~~~~~~

``make mutants-all`` runs the staged campaign outside CI
(``mutants.py campaign --top --record``) and writes the test of every row
that it kills into the table. Each mutant is applied to its own copy of
``rtl/`` and run in two stages, each with ``pytest -x`` so that the first
failure ends it:

#. the unit's own tests, fast ones first, followed by the row's own test if
   that is another one;
#. if it survives and its row gives no reason, the top-level tests that touch
   the unit, in the full build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Top-level tests of the second stage
   * - fol_siso, fol_ilv, fol_ram_1r1w
     - ``interleaved_channels``, ``early_stop_and_limit``
   * - fol_jobq
     - ``interleaved_channels``, ``early_stop_and_limit``,
       ``channel_reset_in_decoder``
   * - fol_spill, fol_out
     - ``interleaved_channels``, ``spill_slverr``, ``axi_error_responses``
   * - fol_regs
     - ``test_regs_top``, ``profile_commit``, ``test_regs_top_commit``
   * - fol_ingress
     - ``interleaved_channels``, ``channel_reset_in_burst``
   * - fol_fifo, fol_ram_sp
     - ``interleaved_channels``
   * - fol_acq, fol_cordic
     - ``interleaved_channels``, ``interleaved_awgn``, ``false_alarm``,
       ``guard_range_edges``, ``false_candidate_near``, ``acquisition_edges``
   * - fol_sync
     - ``interleaved_channels``, ``interleaved_awgn``, ``acquisition_edges``,
       ``doppler_rate_max``
   * - fol_fade
     - ``interleaved_channels``, ``interleaved_awgn``, ``clarke_faded``
   * - fol_mf
     - ``interleaved_channels``, ``interleaved_awgn``, ``llr_saturation``

fol_axi_wr_arb and fol_top have no unit tests, so their first stage is the
fol_spill set, with ``channel_reset_in_decoder`` added for fol_top. fol_div is
used only by front-end units, so its mutants run against
``dv/tests/mf/test_div.py`` alone. The order of the first stage is set in
``UNIT_TESTS`` of ``mutants.py``, and each node runs in its own pytest call
so that the order holds. ``test_div.py`` runs before ``test_mf``, and the
ingress test with five front-end stages before the one with four. The whole
``test_siso`` runs first in its folder although it is the longest node,
because its first case (``k64_no_pilots``) is the shortest and CI runs only
the recorded case. The first stage of fol_cordic is ``dv/tests/acq``. The
top-level tests of the front-end units leave out the
cases that are strict expected failures, because a mutant that turns one of
them into a pass would count as a kill.


With ``--record`` the first failing pytest node and the first failing cocotb
case in its log are written into the row's ``test`` and ``case`` columns. The
case is then run again on its own and kept only if it kills alone, because
an earlier case of the same simulation can leave the state that the failure
needs. Otherwise the row keeps the whole node. Commit the table after the
campaign. A build error is never a kill, and ``--remove``, which
``make mutants-all`` passes, moves the row to ``removed.tsv``. A stage that
runs past its wall-clock limit (``--timeout``, 2,400 s) is reported as a
time-out.

.. code-block:: text

   make mutants-all PYTHON=/path/to/venv/bin/python JOBS=3
   make mutants-all PYTHON=/path/to/venv/bin/python JOBS=3 MUTANT_ARGS=--resume
   python3 dv/mutants/mutants.py campaign --top --record --only M40 M41
   python3 dv/mutants/mutants.py report

Every verdict is appended to ``build/mutants/campaign.tsv`` as it comes, so
``--resume`` goes on with the rows that have none and sends the unit-stage
survivors of an earlier run without ``--top`` on to the top stage. The report
prints the kill rate per unit, which is the killed rows over the killed and
surviving ones, and then every row that was not killed. It fails while a
survivor has no reason in its row or a row has not been run.

Every survivor must be closed in one of four ways, and its row's ``known``
column says which:

* a new or stronger test that fails with the mutant and passes without it,
  with expected values from the model or an independent computation;
* a proof that the mutant is equivalent to the original
  (``equivalent: proved by ...``);
* a waiver with its reason, for at most two rows in all (``waived: ...``);
* a known issue with its reason, which the README lists
  (``known issue: ...``).

Only the first three close a row in ``make mutants``. A known issue is
counted as not closed there, so CI fails until the row gets a test, a proof
or one of the two waivers.

First draw
~~~~~~~~~~

The first draw has 30 rows, half of them control lines, from all units
including the front end. After the changes listed under Drawing the lines,
29 of them are left (M01 to M30 without M15, with M27 back on its new line). Before the whole table
ran in CI, ``make mutants`` ran only these rows, against the unit tests and
then the proofs of their survivors.

The unit tests killed 19 of the first 30 rows. Two tests in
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
carry their reason in the table. These rows were run again after the
campaign, on the RTL with the RAM mapping change of fol_jobq, and gave the
same verdicts: 21 killed and the nine rows below explained. On the two-stage
acquisition the 28 rows left give 20 killed and eight explained. M27 (proved equivalent) and M31 (killed) are
gone with their lines, and the row of M29 below was proved again on its new
line. With M27 back on fol_acq_vertex, the two steps of ``make mutants``
(``mutants.py run`` and ``equiv.py``, two mutants at a time) give 20 killed
and nine explained on the 29 rows, and all eight proofs of the sample pass.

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
   * - M22
     - fol_ilv_chk ``ok_r``
     - Equivalent, proved. The mutated branch needs more than 2,352 spilled
       symbols after the range rules have passed, and at most 2,349 are
       possible.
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
     - fol_acq_vertex ``neg_r``
     - Equivalent, proved. The offset is 0 until the first start, because
       the quotient is, and every start reloads the sign.
   * - M29
     - fol_acq ``cross_r``
     - Equivalent, proved. The candidate view is stored only in
       ``CYC_CAPTURE``, one cycle after the threshold decision reloads
       ``cross_r``.

Recorded tests
~~~~~~~~~~~~~~

The ``test`` and ``case`` columns of the table come from
``mutants.py campaign --top --record --jobs 3`` over the 161 rows that are
closed by a test. The 17 proved rows, the waived M25 and the 7 known issues
were not run. All 161 rows were killed, 158 by the unit stage and 3 by the
top stage (M109, M110 and M111 of fol_regs, by ``test_regs_top``), and none
failed to build or ran into the wall-clock limit. The run took 62 minutes on
3 workers of the shared 8-core machine. The case of every row kills on its
own except that of M67, which keeps the whole ``test_jobq``.

Most rows are killed by the first case of their unit's testbench, such as
``k64_no_pilots`` for 36 of the 37 fol_siso rows.

Campaign results
~~~~~~~~~~~~~~~~

The figures below come from the first staged campaign, with two or three
mutants at a time on the shared 8-core machine. The script then ran the same
two stages with the unit folders in their plain order, and wrote no tests
into the table. All 160 rows were run, and none failed to build or ran
into the wall-clock limit. The unit tests killed 133 of them and the
top-level tests 3 more, and 24 survived both stages, a kill rate of 85.0 %.

The run was stopped and resumed twice with ``--resume``, once to share the
Verilator runtime through ``ccache`` and once to merge the RAM mapping change
of fol_jobq and fol_ram_1r1w. After the merge, ``relocate`` followed twelve
fol_jobq rows to their new lines and found no line gone, and the fol_jobq and
fol_ram_1r1w rows that had already run were run again on the merged RTL. They
gave the same verdicts, except M67, which the test added for it now kills.
The kill rate counts the first verdict of each row, before any test was added
for a survivor. fol_axi_wr_arb and fol_top have no unit tests, so their
first-stage kills are top-level tests counted in the unit-test column.

Of the 24 survivors, 12 are proved equivalent, 7 are killed by tests added for
them, 1 (M174) is killed by the unit tests since the RAM wrappers show noise
outside the cycle after a read, and 4 are known issues with their reasons. No
row of the campaign is waived. Counting these eight rows, the tests kill 144
of the 148 rows that are not proved equivalent. M71, M180, M186 and M188 were
run again on their own once their tests existed, and all four were killed.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Unit
     - Rows
     - Run
     - Killed by unit tests
     - Killed by top-level tests
     - Survived
     - Kill rate
   * - fol_siso
     - 40
     - 40
     - 33
     - 0
     - 7
     - 82 %
   * - fol_spill
     - 31
     - 31
     - 25
     - 0
     - 6
     - 81 %
   * - fol_regs
     - 21
     - 21
     - 18
     - 3
     - 0
     - 100 %
   * - fol_jobq
     - 20
     - 20
     - 17
     - 0
     - 3
     - 85 %
   * - fol_ilv
     - 16
     - 16
     - 10
     - 0
     - 6
     - 62 %
   * - fol_out
     - 12
     - 12
     - 11
     - 0
     - 1
     - 92 %
   * - fol_ingress
     - 7
     - 7
     - 7
     - 0
     - 0
     - 100 %
   * - fol_top
     - 3
     - 3
     - 2
     - 0
     - 1
     - 67 %
   * - fol_axi_wr_arb
     - 2
     - 2
     - 2
     - 0
     - 0
     - 100 %
   * - fol_div
     - 2
     - 2
     - 2
     - 0
     - 0
     - 100 %
   * - fol_fifo
     - 2
     - 2
     - 2
     - 0
     - 0
     - 100 %
   * - fol_ram_1r1w
     - 2
     - 2
     - 2
     - 0
     - 0
     - 100 %
   * - fol_ram_sp
     - 2
     - 2
     - 2
     - 0
     - 0
     - 100 %
   * - All campaign rows
     - 160
     - 160
     - 133
     - 3
     - 24
     - 85 %

Survivors of the campaign
~~~~~~~~~~~~~~~~~~~~~~~~~

Every campaign row that survived both stages is listed here with its outcome.
A test added for a row was run on the design, where it passes, and on the
mutant, where it fails.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Row
     - Unit and signal
     - Outcome
   * - M40
     - fol_ilv ``wr_idx_exp_r``
     - Equivalent, proved. The expected write index feeds only an
       assertion, and the first write of each half reloads it before it
       is compared.
   * - M47
     - fol_ilv ``fl_done_cnt_r``
     - Equivalent, proved. The flushed byte count is read only while a
       flush runs, and each flush starts by clearing it.
   * - M48
     - fol_ilv ``fl_chk_r``
     - Killed by the unit tests through the assertion
       ``a_flush_read_valid`` of fol_ilv, which came after the campaign run.
       In the first cycle after reset the mutant compares and writes a
       decision byte that was never read, which breaks the read timing of
       the decision bank, so the first test fails at once.
   * - M49
     - fol_ilv ``crc_r``
     - Equivalent, proved. Every half start reloads the CRC before an
       outer half folds a byte into it.
   * - M50
     - fol_ilv_chk ``spilled_r``
     - Equivalent, proved (``m50.sby``). The spilled count stays below
       2,352 once the sweep is done, so ``>`` and ``>=`` agree.
   * - M53
     - fol_ilv_chk ``chk_prev_r``
     - Killed by the new unit test ``refusal_follows_first_repeat``. The
       specification refuses a set as soon as a position is marked twice,
       so sets of one K, D and P whose first repeat falls on the same j
       must be refused in the same cycle, and a later j must be refused
       later. Without the bypass, a repeat at pi(j) = pi(j - 1) is only
       caught at a later j.
   * - M67
     - fol_jobq_decode ``ord_abort_r``
     - Killed by the new unit test ``abort_mark_survives_later_entry``,
       which aborts a job waiting in the second bank and then lets a
       spill-error job join the order list before it.
   * - M71
     - fol_jobq_decode ``outer_seen_r``
     - Killed by the new unit test ``outer_done_before_half_done``, whose
       engine stand-in raises ``i_outer_done`` one to three cycles before
       ``i_half_done``. The mutant forgets the early result, and no job
       completes before the watchdog.
   * - M77
     - fol_jobq_fetch ``err_r``
     - Equivalent, proved on fol_jobq. Every fetch start clears the flag,
       and fol_jobq_head reads it only when a fetch is done.
   * - M89
     - fol_out ``comp_err_r``
     - Equivalent, proved. The flag is cleared in ``OUT_ADDR`` and
       reloaded in ``OUT_COMP`` before ``OUT_DONE`` reads it.
   * - M125
     - fol_siso_ctrl ``lq_pilot_r``
     - Equivalent, proved. The flag is reloaded in the first cycle after
       reset and reaches the window buffer only with its write enable.
   * - M128
     - fol_siso_ctrl ``avail``
     - Equivalent, proved (``m128.sby``) for halves of 1 to 2,352 spilled
       symbols. Lane 1 starts a forward pass only behind the loader and
       never waits for the write pointer, so the gate of the mutant gives
       the same answer wherever it is read.
   * - M129
     - fol_siso_ctrl ``lane_buf_r``
     - Waived. Proved equivalent only at the ports of fol_siso_ctrl, see
       Waivers of mutants.
   * - M140
     - fol_siso_dp ``met_r``
     - Equivalent, proved (``dp_reset.sby``). A recursion starts from
       fixed metrics, from the forward start loaded after each half start,
       or from a set that a pass of the same half has written, so no step
       reads the reset value.
   * - M141
     - fol_siso_dp ``cor_r``
     - Equivalent, proved (``dp_reset.sby``), for the same reason as M140.
       The correction sets are loaded with the metric sets.
   * - M151
     - fol_siso_out ``ou3_a1_r``
     - Equivalent, proved. The register is reloaded in every cycle after
       reset, and A1 and the outer differences computed from it reach a
       write only with their stage's valid flag.
   * - M152
     - fol_siso_out ``ou4_last_r``
     - Equivalent, proved. The flag is reloaded in the first cycle after
       reset, and every later stage reads it only with its valid flag.
   * - M165
     - fol_spill ``hdr_req_r``
     - Killed by the new unit test ``one_edge_reset_at_final_commit``.
       Without its reset, the header request takes the final commit of
       the cycle that a one-edge reset falls on, and the assertion of
       fol_spill_wr that a header write has a header fails after the
       reset.
   * - M174
     - fol_spill_ring admission load
     - Killed by the unit tests. The mutant loads the admitted entry at op
       step 2, two cycles after its read of the ring-state RAM, and the RAM
       wrappers show noise outside the cycle after a read. The entries of
       ``pending_slots_and_drop`` and four other tests of
       ``dv/tests/spill`` then differ from the model. The row survived the
       campaign, which ran on wrappers that held their read data. There the
       mutant only offered each admitted entry one cycle later, because no
       other read of that RAM can start at op step 1.
   * - M176
     - fol_spill_ring ``op_ch_r``
     - Equivalent, proved. Every ring operation loads its channel when it
       starts and uses it only in its later steps.
   * - M180
     - fol_spill_wr ``o_busy``
     - Killed by the new top-level test ``busy_channel_refused``. The
       mutant reserves the second bursts that must be refused while their
       channels' writes wait, so ``CNT_RING_FULL`` stays 0 and an extra
       job completes. The row later left the table, because its line went
       when the busy lookup got a register stage.
   * - M186
     - fol_spill_wr ``cur_r.aborted``
     - Killed by the new top-level test ``reset_header_in_engine``. The
       mutant misses the abort of the header held in the write engine, and
       the job completes as OK instead of ABORTED.
   * - M188
     - fol_spill_wr ``trk_live_r``
     - Killed by the new top-level test ``busy_channel_refused``, in which
       the fourth burst passes verification while the third burst's
       header response is held.
   * - M190
     - fol_top ``o_apb_pready``
     - Killed by the new top-level test ``reset_in_apb_access``, which
       asserts ``i_rst_n`` in the access phase of an APB read.

The eight open rows were run again on their own through their unit tests on
the RTL with the width parameters of the engine datapath, two at a time, and
once more after the
per-unit configuration ports were merged. Each survived its unit tests both
times, and the top stage was skipped because every row carries its reason.
The times below are those of the second run. These runs came before the RAM
wrappers showed noise outside the cycle after a read. M174 was run again on
its own on the present RTL (``mutants.py run --all --only M174``) and was
killed by its unit tests in 114 s.

.. list-table::
   :header-rows: 1
   :widths: 12 30 18 40

   * - Row
     - Unit tests
     - Run time
     - Outcome
   * - M48
     - ``dv/tests/ilv``
     - 45 s
     - survived, known issue
   * - M53
     - ``dv/tests/ilv``
     - 44 s
     - survived, known issue
   * - M128
     - ``dv/tests/siso``
     - 256 s
     - survived, proved equivalent
   * - M129
     - ``dv/tests/siso``
     - 225 s
     - survived, known issue
   * - M140
     - ``dv/tests/siso``
     - 206 s
     - survived, proved equivalent
   * - M141
     - ``dv/tests/siso``
     - 221 s
     - survived, proved equivalent
   * - M151
     - ``dv/tests/siso``
     - 224 s
     - survived, proved equivalent
   * - M174
     - ``dv/tests/spill``
     - 90 s
     - survived, known issue

Both runs were made on RTL without the read-timing assertions. Run again on
the present RTL (``mutants.py run --all --only M48 M53``), M48 is killed by
``a_flush_read_valid`` and M53 by its new test, each within 30 s.

For M128 a test was looked for first. The
engine testbench counted the cycles of every half of the budget tests on the
mutant, and they equal those of the design, so the cycle table of the
decoder section does not catch it either. M128 was then proved equivalent.

Rows added back
~~~~~~~~~~~~~~~

M15, M27, M80 and M122 left the table when edits rewrote their lines, and
each was checked against the present RTL of its unit. Where a line now does
the same job and takes the same fault, the row was added back with its id,
unit, kind and operator, and its old and new text were taken from that line. The rows
added back were run with ``mutants.py run --all --only M27 M80 M122``, two at
a time. M80 and M122 were killed in the campaign before their lines changed,
so the campaign figures above count them once, with that verdict.

.. list-table::
   :header-rows: 1
   :widths: 8 30 30 32

   * - Row
     - Line that left
     - Line now
     - Outcome
   * - M15
     - ``rtl/fol_fade.sv`` 330, ``if (!edge_r[1]) begin``, which selected
       the own term alone when the neighbour term was 0
     - none
     - Stays in ``removed.tsv``. ``edge_r`` is now the signed difference of
       the neighbour signs, which ``edge_term`` decodes with a ``case``. No
       line tests it through a negation, so the fault has no counterpart.
   * - M27
     - ``rtl/fol_acq.sv`` 580, ``div_neg_r  <= 1'b0;``
     - ``rtl/fol_acq_vertex.sv`` 63, ``neg_r  <= 1'b0;``
     - Survives ``dv/tests/acq`` (92 s) and is proved equivalent by
       ``equiv.py M27`` (21 s).
   * - M80
     - ``rtl/fol_jobq_fetch.sv`` 190, ``assign o_hdr = {hdr_r[3], hdr_r[2],
       hdr_r[1], hdr_r[0]};``
     - ``rtl/fol_jobq_fetch.sv`` 187, the same assignment masked with
       ``HDR_READ_MASK``
     - Killed by ``dv/tests/jobq`` (80 s). ``fetch_split_and_iterations``
       reads a frequency estimate of 0 in a result.
   * - M122
     - ``rtl/fol_siso_ctrl.sv`` 195, ``assign ld_issue = ld_active_r &&
       ld_free;``
     - ``rtl/fol_siso_ctrl.sv`` 212, ``assign ld_issue = ld_active_r &&
       ld_free_r;``
     - Killed by ``dv/tests/siso`` (120 s). ``k64_no_pilots`` sees an LLR
       read beyond the burst.

Front-end campaign
~~~~~~~~~~~~~~~~~~

Once the RTL of fol_acq, fol_sync, fol_fade and fol_mf was settled, their
lines and those of fol_cordic were drawn at the density of the first campaign,
160 rows over 2,559 lines of logic. The five units hold 1,173 lines of logic,
which gives 73 rows, M192 to M264. The draw was committed before any of its
rows was run.

.. code-block:: text

   python3 dv/mutants/mutants.py draw --units fol_acq fol_sync fol_fade fol_mf fol_cordic \
       --count 73 --seed campaign-2

The rows were run with ``mutants.py run --all --top --only M192 ... M264
--jobs 3``, three at a time on the shared 8-core machine. The run took
43 minutes. All 73 rows built, and none ran into the wall-clock limit. The
unit tests killed 60 of them, the top-level tests killed none, and 13 survived
both stages, a kill rate of 82.2 %. The ``test`` column of every killed row
names the pytest node that failed first, which is the only test that the row
needs.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Unit
     - Lines of logic
     - Rows
     - Killed by unit tests
     - Killed by top-level tests
     - Survived
     - Kill rate
   * - fol_acq
     - 408
     - 26
     - 22
     - 0
     - 4
     - 85 %
   * - fol_mf
     - 302
     - 19
     - 16
     - 0
     - 3
     - 84 %
   * - fol_sync
     - 213
     - 13
     - 9
     - 0
     - 4
     - 69 %
   * - fol_fade
     - 198
     - 12
     - 11
     - 0
     - 1
     - 92 %
   * - fol_cordic
     - 52
     - 3
     - 2
     - 0
     - 1
     - 67 %
   * - All front-end rows
     - 1,173
     - 73
     - 60
     - 0
     - 13
     - 82 %

A killed row took 20 to 110 s (40 s in the median, 2,689 s for all 60),
which is mostly the build of its unit. A survivor took 186 to 493 s, because
its second stage builds the full top level and runs up to six top-level
tests.

The 60 killed rows were then run again against the single test in their own
``test`` column (``mutants.py run --all --only`` with the 60 ids, three at a
time). Every one was killed again, in 20 to 68 s each, 35 s in the median and
2,127 s together, which took 12 minutes of wall-clock time.

Every survivor is closed: 10 are proved equivalent and 3 are killed by unit
tests added for them. No row is waived or left as a known issue. Each new
test passes on the design and fails on its mutant, and the three rows were
run again with ``mutants.py run --all --only M257 M260 M263``, where all
three were killed, in 20 to 49 s each. The ten proofs, run one after another
with ``equiv.py M199 M203 M214 M217 M219 M224 M225 M227 M232 M254``, took 8
to 143 s each and 636 s together.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Row
     - Unit and signal
     - Outcome
   * - M199
     - fol_acq ``floor_warm_r``
     - Equivalent, proved. The reset value is dropped, but the flag is
       loaded in cycle 0 of every slot and read only in a later cycle of it,
       and a reset starts the cycle count at ``CYC_LAST``.
   * - M203
     - fol_acq ``noise_new_r``
     - Equivalent, proved, with ``o_tok`` compared in ``CYC_LAST``. Without
       its reset the estimate can show in ``o_tok`` in cycles 1 to 3 of the
       first slot, before ``CYC_STRONG_DIFF`` reloads it. fol_sync loads
       ``o_tok`` only with a slot, and fol_acq asserts that a slot starts
       only in ``CYC_LAST``.
   * - M214
     - fol_acq ``metric_level_r``
     - Equivalent, proved. The product is loaded in ``CYC_TEST`` and read
       only in ``CYC_CROSS``, so its reset value is never read.
   * - M217
     - fol_acq_vertex ``step_r``
     - Equivalent, proved on fol_acq. The step count is read only while
       ``busy_r`` is set, and every start clears it.
   * - M219
     - fol_sync ``pos_sum < 0``
     - Equivalent, proved. A sum of exactly 0 clears the position in both
       branches.
   * - M224
     - fol_sync ``drot_round``
     - Equivalent, proved. A shifted value of exactly 511 rounds to 511 in
       both branches.
   * - M225
     - fol_sync ``d_r``
     - Equivalent, proved (``m225.sby``). The mutant loads the derotated
       sample in every cycle instead of ``CYC_ROUND`` only. From
       ``CYC_COEF`` to cycle 0 of the next slot, which covers every cycle
       that reads the register, it already holds the rounded products. In
       cycles 1 to 5 the products and the gain's octave change for the new
       sample, so the mutant's token differs there, where no stage samples
       it. The proof fails when the window starts two cycles earlier.
   * - M227
     - fol_sync ``a3_re_r``
     - Equivalent, proved (``m227.sby``). The Horner steps take the cubic
       coefficient only after its first load since reset, so its reset value
       is never used.
   * - M232
     - fol_fade ``run_r``
     - Equivalent, proved. A reset value of 1 is replaced in cycle 0 of the
       first slot, before ``CYC_OUT`` stores the token that reads it.
   * - M254
     - fol_mf ``vfy_new_r``
     - Equivalent, proved by an induction of depth 2. The mutant loads the
       sum in every cycle, but its inputs hold still from ``MF_CYC_INV`` to
       ``MF_CYC_OUT``, the only cycle that reads it.
   * - M257
     - fol_mf ``verify_ok``
     - Killed by the new unit test ``mf_verify_zero_sum``. The record enters
       verification with ``vfy`` set to minus the model's sum over a clean
       lead, so the sum ends at exactly 0. The specification passes a
       detection only when vfy > 0 (section Verification and burst end),
       and the mutant passes it.
   * - M260
     - fol_mf ``false_alarm_r``
     - Killed by the new unit test ``mf_false_alarm_reset``. Reset is
       asserted in the cycle of a false-alarm pulse. Every register returns
       to its reset value, so the pulse ends and counts once. Without the
       reset of the flag the mutant holds the pulse through reset, and five
       pulses are counted.
   * - M263
     - fol_cordic ``i_x < 0``
     - Killed by the new unit test ``dv/tests/acq/test_cordic.py``, which
       compares the angle of fol_cordic with the model's ``cordic_angle``
       for points on both axes, the range ends and random vectors. With
       x = 0 the mutant folds the vector over and ends a few units off, for
       example −16,385 for (0, −32,768) where the model gives −16,383.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``dv/mutants/equiv/equiv.py`` runs the proofs. Without arguments it runs the
proof of every row that the table marks as proved, and ``--all`` adds the
proofs of rows that it does not mark so (M129, proved only at the ports of
fol_siso_ctrl). ``make mutants`` runs the same proofs row by row beside the
tests, and ``make mutants-all`` calls ``equiv.py --all``. A proof whose row
has left the table is named and not run. On the shared machine
``equiv.py`` passed the 31 proofs that the table marks in 462 s, one after
the other, and ``equiv.py M129`` passed in 2 s.

.. code-block:: text

   python3 dv/mutants/equiv/equiv.py
   python3 dv/mutants/equiv/equiv.py --all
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
reads it, the proof adds an observer to both copies. An observer is a kept
wire that shows the register only in the states that read it. It drives
nothing, so it only adds its own equality to the induction hypothesis.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Row
     - Unpaired
     - Observer
   * - M26
     - ``w_sent_r``
     - ``w_sent_live``, the flag in ``OUT_PAYLOAD``, ``OUT_STATUS`` and
       ``OUT_DATA_B``
   * - M27
     - ``neg_r`` of both vertex instances
     - ``neg_live``, the sign while a division runs or the quotient is not 0
   * - M29
     - ``cross_r``
     - ``cross_live``, the flag between the threshold and the last cycle
   * - M40
     - ``wr_idx_exp_r``
     - ``wr_idx_seen``, the expected index while ``wr_top_r`` is low
   * - M47
     - ``fl_done_cnt_r``
     - ``fl_done_live``, the count while a flush is busy or checking
   * - M49
     - ``crc_r``
     - ``crc_live``, the CRC in an outer half or while its result is pending
   * - M77
     - ``err_r`` and ``o_err`` of ``u_fetch``, ``fetch_err``
     - ``err_live``, the flag while the fetch is busy, proved on fol_jobq
   * - M125
     - ``lq_pilot_r``, ``o_buf_wr_data``
     - ``buf_wr_data_live``, the buffer write data while ``o_buf_wr_en`` is
       high
   * - M129
     - ``lane_buf_r``, ``o_tag``
     - ``tag_live``, each lane's tag while it is valid, and ``lane_buf_live``,
       the select while the lane is busy
   * - M151
     - ``ou3_a1_r`` to ``ou5_a1_r``, ``ou6_diff0_r``, ``ou6_diff_u_r`` and
       their next values
     - ``ou3_a1_live`` to ``ou5_a1_live``, ``ou6_diff0_live`` and
       ``ou6_diff_u_live``, each value while its stage is valid
   * - M152
     - ``ou4_last_r``, ``ou5_last_r``, ``ou6_last_r``
     - ``ou4_last_live`` to ``ou6_last_live``, each stage's flag while the
       stage is valid
   * - M176
     - ``op_ch_r``
     - ``op_ch_live``, the channel while a ring operation runs
   * - M199
     - ``floor_warm_r``, ``floor_in_sight``
     - ``floor_warm_live``, the flag outside cycle 0 and ``CYC_LAST``
   * - M203
     - ``noise_new_r``, ``tok_next``, ``o_tok``
     - ``noise_new_live``, the estimate after ``CYC_STRONG_DIFF`` of a
       running slot, and ``tok_live``, the output token in ``CYC_LAST``
   * - M214
     - ``metric_level_r``
     - ``metric_level_live``, the product after ``CYC_TEST`` and before
       ``CYC_LAST``
   * - M217
     - ``step_r`` of both vertex instances
     - ``step_live``, the count while a division runs
   * - M232
     - ``run_r``, ``tok_out``
     - ``run_live``, the flag outside cycle 0 and ``CYC_LAST``
   * - M254
     - ``vfy_new_r``, ``verify_ok``, ``verify_fail``, ``tok_out``
     - ``vfy_new_live``, the sum after ``MF_CYC_INV`` up to ``MF_CYC_OUT``

M07, M14, M17, M24 and M89 need no observer. M125 and M129 leave an output
unpaired, and the observer compares that output whenever its reader takes
it. For M125 that reader is the buffer RAM, which holds the proof for the
engine. For M129 it is only the rule that a tag counts while it is valid, and
fol_siso_dp loads its stage registers from the buffer that an idle lane
selects, so M129 is waived. The flag that M77 changes is read
outside its own module, so its proof runs on fol_jobq, which contains the
fetch unit.

Cells that are identical in both copies and have the same inputs are merged
first, and the multipliers that both copies then share are cut. A cut
multiplier output is one free value seen by both copies, which can only make
a proof fail and never hides a difference.

fol_spill (staging and ring RAMs), fol_jobq (queue and bank RAMs) and fol_ilv
(extrinsic, decision and interleaver map RAMs) contain RAM wrappers. Each
wrapper instance is elaborated with its own parameters and then cut out of
both copies, so its ports keep the widths of the instance:

* its read data becomes a primary input, shared by both copies, which takes
  any value in every cycle;
* its enables, addresses and write data become outputs, which are paired and
  must be equal in every cycle, whether or not the enable is set.

Nothing is assumed about the RAM contents or about the read timing, so a
proof holds for every RAM content. The argument runs over the cycles, with
both RAMs starting from the same content, whatever it is. If the two copies
agree and their RAM inputs have been equal in every earlier cycle, both RAMs
hold the same words and return the same read data, and that data is
one of the values that the shared input takes in the induction step. The step
then shows that the copies and their RAM inputs agree in the next cycle too.
An unequal address, enable or write word is a difference in the cycle where
it appears, even if the enable is low or the word is rewritten before it is
read. Such a mutant cannot be proved with this flow (M48, which is killed by
an assertion). The script fails if an array of a wrapper is left after the
cut, which would mean that one of its ports was not found.

Before this cut the wrappers were black boxes whose read data the induction
took as a constant, at the port widths of the wrapper's default parameters.
The proofs of M07, M14, M24, M40, M47, M49, M77 and M176 were run again with
the cut, with the same unpaired signals and observers, and all eight hold.

M22 is proved on the original design alone, because its equivalence rests on
an arithmetic bound and not on a relation between the copies. The sby job
``dv/mutants/equiv/m22.sby`` binds ``ilv_chk_spill_guard`` into fol_ilv_chk.
The checker keeps its own sums of the data and pilot symbols already swept,
which keeps every step linear, and proves by k-induction of depth 3 that the
spilled count never exceeds 2,352 once the sweep is done. The mutated line
sits in a branch that needs the opposite, so the two designs never differ.
M50 turns the same test into ``>=`` on another line, and
``dv/mutants/equiv/m50.sby`` reads the guard with ``GUARD_STRICT`` defined,
which proves that the count stays below 2,352.

M140 and M141 drop the reset of the metric and correction sets of
fol_siso_dp. Whether a set is read before it is loaded depends on the schedule
of fol_siso_ctrl, which paired registers cannot express, so these two rows
run the sby job ``dv/mutants/equiv/dp_reset.sby``. ``equiv.py`` writes the
mutated file with its module renamed to ``fol_siso_dp_gate`` and passes its
path in ``FOL_GATE``. The harness ``siso_dp_reset_fv`` drives the design and
the mutant from one fol_siso_ctrl, which counts the completions of the
design, and gives both copies the same buffer and forward-metric words as
free inputs. This stands for two whole engines because the check compares
every completion and every write enable at the ports of fol_siso_dp, and
the address and data of every write whose enable is set, so the window
memories of the two engines would get the same writes. The script cuts out
the ACS units of both copies. Their outputs are free but equal whenever their
inputs are, which holds for any combinational unit and keeps the adders away
from the solver.

The lemmas of the harness state where the sets of the two copies agree:

* the forward set, in all states, from the first half start after reset on,
  because every half start loads it;
* the warm-up set once a warm-up pass of the half has issued its last step,
  and the backward set once a backward pass has, counting a step still in
  the pipeline that writes the whole set;
* the set that every later step of a warm-up or backward pass reads, which
  the step before it wrote in the previous cycle on the same lane, with the
  beats of an outer step kept together down to the soft-output stages;
* the window counts of fol_siso_ctrl, which show that no warm-up or backward
  step is left when a half ends, so a half start never meets one.

The soft-output data of the two copies must agree wherever its stage is
valid, and every other register of fol_siso_dp and fol_siso_out must agree at
all times. The unreset stage registers power up apart and are compared from
the second cycle on. The job holds three assumptions: reset in the first
cycle, a half start outside reset only while fol_siso_ctrl is idle, as that
unit asserts, and a symbol count of at most 2,352, as the header check of
fol_jobq enforces. A header of no symbols passes that check and wraps the
last window index, so its half ends at once while a forward pass may go on,
and the lemmas allow for it. The proof is a k-induction of depth 1 at the full widths.
``equiv.py M140 M141`` took 215 s and 216 s on the shared 8-core machine.

M219 and M224 need no observer. M203 leaves ``o_tok`` unpaired, and its
observer compares the token only in ``CYC_LAST``, because fol_sync loads it
only with a slot and fol_acq asserts that a slot starts only there. The proof
therefore holds for fol_acq as fol_top connects it, where every front-end unit
takes the same slot, and not for a reader that samples ``o_tok`` in another
cycle. M254 runs ``equiv_induct`` with depth 2, because an extra load writes
the value held only if the inputs of the sum were also still one cycle
earlier.

M225 and M227 are proved on fol_sync alone, in the same way as M22.
``dv/mutants/equiv/m225.sby`` binds ``sync_round_hold`` into fol_sync. It
assumes that a slot starts only in ``CYC_LAST``, which fol_sync asserts, and
proves by k-induction of depth 3 that outside ``CYC_ROUND`` the register
``d_r`` equals the rounded products. The mutant loads ``d_r`` with those
products in every cycle, so each extra load writes the value already held and
the two designs never differ. ``dv/mutants/equiv/m227.sby`` binds
``sync_coef_load``, which marks the first load of the Farrow coefficients
after each reset and proves by k-induction of depth 8 that the Horner steps
select the cubic coefficient only after it. ``a3_re_r`` is read only by that
selection, so its reset value never reaches another register. M227 was first
set up for ``equiv_induct``, but the selection gives the Horner multipliers of
the two copies different inputs, so they cannot be cut as one, and the
induction over the two multipliers was stopped unfinished after 4,000 s.

The front-end proofs were checked in the same way. The M219 setup fails on
M218, the M232 setup on M233, the M199 setup on M201, the M203 setup on M204,
the M214 setup on M216 and the M254 setup on M255, six rows that the unit
tests kill. M254 fails with depth 1, and M199, M214, M217 and M232 fail
without their observers. M203 passes without its observers, because
``o_tok`` is then compared nowhere, so only ``tok_live`` makes its proof cover
the output. ``m225.sby`` fails without its slot assumption, and ``m227.sby``
fails with the coefficient load placed in cycle 6.

M128 is proved on the original design alone as well. The sby job
``dv/mutants/equiv/m128.sby`` binds ``siso_lane_guard`` into fol_siso and
asserts that lane 1 issues exactly when the gate of the mutant would let it.
It holds because lane 1 never waits for the write pointer. Lane 0 takes
every job it is free for, so lane 1 starts a forward pass only behind a
busy lane 0, at least one step behind the loader, and the loader never
stalls inside a window. The guard proves this by k-induction of depth 4,
with lemmas on the window counters, the order of the passes, the loader
and its write pointer, and the window completions still on their way
through the datapath. Each lemma is also an assertion of the job. The RAM
read data and the datapath registers that no control decision reads are
cut to free values. The job assumes that the engine leaves reset at its
start, that a half starts only while the engine is idle, as the engine
interface in the specification requires, and that an inner half holds 1 to
2,352 spilled symbols. Note that fol_jobq refuses only counts above 2,352,
so a corrupted header with a count of 0 reaches the engine. By reading of
the RTL, such a half ends one cycle after it starts while lane 0 and the
loader go on. No test runs such a header, and the proof does not cover it
or the half after it.

As a check of the method, the same flow fails on M04 and M30, two mutants that
the fol_out tests kill, on M07 with ``b_valid_r`` paired, and on M26 without
its observer. The M22 and M50 inductions fail when their bound is lowered to 2,300.
The M128 induction fails on a copy of the RTL in which the loader waits for
one more warm-up before it refills a buffer half.
Of the other campaign proofs, the M40 setup fails on M41, the M77 setup on
M78, the M89 setup on M85, the M125 setup on M124, the M151 and M152 setups
on M153 and the M176 setup on M175, six rows that the unit tests kill, and
M47, M49, M77, M125, M151, M152 and M176 fail without their observers.
The M27 setup fails without its observer, with ``neg_r`` paired, and on a
gate copy whose start loads the sign of a positive numerator (``num > 0``).
The ``dp_reset.sby`` job fails with M137, M142 and M143 as the gate, three
rows that the unit tests kill, and with a copy of M140 whose first warm-up
step reads its set instead of starting from 0. With the port check alone, a
bounded run of 20 cycles from reset finds the port difference of M142 in
cycle 9.

With the RAM cut these checks were repeated on the units with RAM wrappers.
M07 and M14 fail with ``b_valid_r`` paired, the M40 setup fails on M41, the
M77 setup on M78 and the M176 setup on M175, and M47, M49, M77 and M176 fail
without their observers. The table below gives the runs that check the cut
itself. M161, M167 and M179 are rows that the fol_spill tests kill, and their
difference reaches nothing but a RAM port. The last three gates are faults
planted on a copy of the RTL for the check. The last column gives the result
of the earlier flow, whose RAM read data was constant, and for the last gate
also that of a run with the cut but with the RAM inputs left as internal
wires.

.. list-table::
   :header-rows: 1
   :widths: 10 34 30 26

   * - Setup
     - Gate
     - With the cut
     - Earlier flow
   * - M07
     - M167, staging address from the wrong symbol bit
     - fails, only the staging RAM address differs
     - fails
   * - M24
     - M161, aborted flag not set in the ring word
     - fails, only the word written to the ring RAM differs
     - fails
   * - M176
     - M179, ring port given to a token outside the read phase
     - fails, only the ring RAM enable, write enable, address and write data
       differ
     - fails
   * - M07
     - ``stage_wdata = '0;``, the staging word read back is dropped
     - fails
     - proved
   * - M176
     - ``adm_r.seq <= '0;``, the sequence number read from the ring RAM is
       dropped
     - fails
     - proved
   * - M47
     - ``.i_wr_en (i_rst_n || fl_chk_r)``, the decision RAM is written in
       reset
     - fails, only the write enable of the decision RAM differs
     - proved, and proved with the RAM inputs left internal

Waivers of mutants
~~~~~~~~~~~~~~~~~~

Two rows are waived, the most that the table allows.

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

M129 drops the reset of ``lane_buf_r`` in fol_siso_ctrl, the buffer that each
lane of the engine reads. ``equiv.py --all M129`` proves the mutant
equivalent at the ports of fol_siso_ctrl under the rule that a tag counts
only while it is valid. fol_siso_dp, however, loads its stage registers from
the buffer that an idle lane selects, and no proof over the whole engine was
made, so the row is waived. Its unit tests, which run it with random
register values before reset, never see a difference.

Formal proofs
-------------

Three properties carry the correctness of the decoder side: every accepted
job completes exactly once, an extrinsic value never depends on its own a
priori input, and an accepted interleaver is a bijection. Each is proved
with SymbiYosys at the sizes given below. A fourth, the range of the state
metrics, is proved over whole recursions of the engine datapath at a reduced
width for both halves, and for the inner half also at full width. All four
are also checked by concurrent assertions in every Verilator test that
builds the unit.

You run the proofs with ``make formal``, which CI runs. It runs every task of
every ``.sby`` file under ``dv/formal/`` except the tasks tagged ``long``,
which ``make formal-full`` runs outside CI. Both targets fail on any result
other than a pass, so an undecided induction (UNKNOWN), a timeout (15 minutes
a task in ``make formal``, 60 in ``make formal-full``), an error or a missing
tool fails the run. They print one line per task with its engine and reach,
then a summary that counts k-induction proofs, bounded runs and cover tasks
apart. A split induction (see State metrics) is reported as proved only when
its base task and every step task passed. The proofs read the RTL through
``read_slang`` and state their properties as one-expression assertions in
harness modules of their own, because the formal flow takes no implications
or sequences. Where
the proof is an induction, the harness adds lemmas, which are assertions that
are proved along with the property.

Each proof also has a bounded task (``mode bmc``) that starts from reset and
reads the harness with ``FOL_BMC`` defined, which leaves the lemmas out. A
fault that the induction only reports as UNKNOWN, because its first output
comes after the induction depth, fails the bounded task with a trace from
reset. A failure of the bounded task is always a property that fails, never a
lemma that is too strong. The metric range is the exception, because its
induction is split into one task per lemma. Its bounded tasks check the
lemmas too, as the base case of that induction. Where a proof runs at a
reduced size, a cover task
(``mode cover``, harness read with ``FOL_COVER``) shows that the states the
reduction must keep are reached from reset. It fails if any cover statement
is not reached within its depth.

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
     - fol_jobq with a 4-entry queue
     - the n-th result is that of the n-th accepted entry, so every accepted
       job gives exactly one result, in order. A result is aborted exactly
       when its channel was aborted between the entry's arrival and its
       result.
     - smtbmc bitwuzla, k-induction of depth 3, unbounded. Bounded from
       reset to depth 24 with a 2-entry queue and without the abort status,
       and with the abort status to depth 16 (``jobq_abort_bmc``).
   * - ``jobs_once_jobq_cover``
     - fol_jobq with a 4-entry queue
     - reaches a full queue, an abort that hits an entry of a full queue, and
       that entry's aborted result
     - smtbmc bitwuzla, every cover within depth 30
   * - ``jobs_once_jobq_live``
     - fol_jobq with a 2-entry queue, fair environment
     - the decode stage leaves each state within 6 cycles
     - abc bmc3, bounded from reset to depth 24 only
   * - ``jobs_once_spill``
     - fol_spill_ring with 2 channels
     - a finished burst is sent to the queue at most once and unchanged, or
       dropped at most once, never both, and until then it is held in the
       placement stage or in its channel's pending slot. A ring's occupancy
       is the sum of the token updates less every return and every drop.
     - smtbmc yices, k-induction of depth 4, unbounded. Bounded from reset
       to depth 14.
   * - ``jobs_once_spill_pos``
     - fol_spill_ring with 2 channels and a ring of 256 units
     - as ``jobs_once_spill``, and the write position of a ring-state word is
       the sum of the token advances less every dropped burst, modulo the
       ring size
     - smtbmc yices, k-induction of depth 4, unbounded. The bounded task
       ``spill_bmc`` checks it from reset to depth 14 with a free ring size.
   * - ``jobs_once_spill_cover``
     - fol_spill_ring with 2 channels
     - reaches an admitted pending slot, a token that writes the ring state
       back while a burst waits in the slot, a drop and an applied return
     - smtbmc yices, every cover within depth 30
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
   * - ``jobs_once_dp_range_bmc``
     - fol_siso_dp, full size, ``MAXSTAR_EN`` = 1
     - no valid path of an issued step reaches the top of the metric range,
       and the reference state of every step stays off the floor
     - smtbmc yices, bounded from reset to depth 6 only, which covers one
       outer step
   * - ``metric_range_inner_*``
     - fol_siso_dp, 7-bit metrics, inner half, ``MAXSTAR_EN`` = 1
     - the same two limits over whole recursions
     - smtbmc bitwuzla, induction split into 19 step tasks (the range and 18
       lemmas) and a base task from reset to depth 5, unbounded
   * - ``metric_range_outer_*`` (``make formal-full``)
     - as above, outer half
     - the same two limits over whole recursions
     - smtbmc bitwuzla, 50 step tasks (the range and 49 lemmas) and a base
       task to depth 5, unbounded
   * - ``metric_range_wide_inner_*`` (``make formal-full``)
     - fol_siso_dp, full width, inner half
     - the same two limits over whole recursions
     - smtbmc bitwuzla, 19 step tasks and a base task to depth 5, unbounded

The two targets run these tasks:

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Target
     - Tasks
     - Last run (3 jobs, load average 25 to 40)
   * - ``make formal`` (CI)
     - 38: the 18 tasks of ``siso_ext``, ``ilv_bij`` and ``jobs_once``,
       and the 20 tasks of the inner metric range at 7 bits
     - 38 passed in 1,638 s, 4,825 s of task time (1,852 s for the metric
       range, 343 s the longest of its tasks)
   * - ``make formal-full``
     - 71: the 51 tasks of the outer metric range at 7 bits and the 20 of
       the inner metric range at full width
     - 71 passed in 5,785 s, 17,318 s of task time (11,958 s for the inner
       half at full width, 5,361 s for the outer half), 2,046 s the longest
       task (``wide_inner_warm_low``)

The longest task of ``make formal`` is the bounded task of ``siso_ext``
(812 s in that run), followed by ``jobq_bmc`` (503 s), the ``siso_ext``
proof (362 s) and the inner metric-range step ``inner_warm_pair1`` (343 s).
Replaying the measured task times in the runner's order on eight jobs gives
821 s for the 38 tasks and 815 s for the 18 tasks without the metric range,
because the metric tasks fit beside the bounded task of ``siso_ext``. On
three jobs the same replay gives 1,638 s against 1,132 s. The run on the eight jobs of CI was not measured.
There the tasks share the cores with each other and will take longer than in
the replay. In ``.ci/run`` on two free cores (Run time) the 38 tasks took
211 s on two jobs and 421 s of task time, ``siso_ext_bmc`` 62 s,
``siso_ext_prove`` 33 s, ``jobs_once_jobq_bmc`` 30 s and
``metric_range_inner_warm_pair1`` 29 s. The runner starts these four first
(``LONGEST`` in ``dv/formal/run_formal.py``), then the other bounded runs,
and the short induction steps last.

An earlier run of ``make formal-full`` with a limit of 30 minutes a task
failed, because ``wide_inner_warm_low`` and ``wide_inner_warm_top`` timed out
at a load average near 38. The 60-minute limit is set for that reason. On a
quieter machine the same inner tasks at full width took 423 s at most.

As a check of the harnesses, ``siso_ext`` fails
when the inner branch totals take the a priori value, ``ilv_bij`` fails when
the checker drops its compare with the address written in the previous
cycle, and ``jobs_once_jobq`` fails when a decoded result takes its number
from the head of the order queue. The faults that the newer tasks catch are
listed under proof and assertion checks below.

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
its channel. The harness also notes whether the picked entry's channel was
aborted from the entry's arrival up to the cycle its result is loaded, both
included, and ``a_abort`` asserts that the result is ``STATUS_ABORTED``
exactly then. Because an abort marks every queued entry of its channel in one
cycle, this covers all the entries of a full queue that one abort hits, and
that no other entry is marked. The lemmas number the jobs held in the result
register, the decode stage, the order queue, the fetch stage and the queue
RAM, and carry the picked entry's abort through each of them.

The proof runs at a queue depth of 4 (the unit's ``DEPTH`` parameter), the
depth of the order queue behind it. Task ``jobq_cover`` reaches a full queue
at step 6 and the aborted result of an entry that an abort hit in a full
queue at step 11. The depths from 8 to 64 change only the pointer widths and
the number of entries that one abort marks, and they are left out. The
bounded task ``jobq_bmc`` and the progress check run at a depth of 2 and
leave ``a_abort`` out, because at a depth of 4 the bounded task needed more
than 6 minutes to reach step 21, and ``a_abort`` alone tripled its time.
``jobq_abort_bmc`` checks all the properties with the 4-entry queue from
reset to depth 16, which reaches the full queue and its abort.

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

The spill proof runs fol_spill_ring with 2 channels (its ``CHANNELS``
parameter, 128 in the product), which keeps the ring-state RAM at two words
and the sweep after reset at two cycles. The harness numbers the finished
bursts, from header responses and from lost last halves, in the order the
unit takes them, and follows one picked burst. It asserts the following:

* ``a_sent_once``: a queue entry of the picked burst is sent once, with the
  burst's channel, header offset, size and error flag, and never after the
  burst was dropped.
* ``a_drop_once``: the picked burst is dropped at most once, and never after
  it was sent.
* ``a_held``: until it is sent or dropped, the burst is held in the placement
  stage or, with its channel's slot marked occupied, in the pending fields of
  its channel's ring-state word.
* ``a_ring_count``: for a picked channel, the occupancy in the ring-state
  word equals the sum of the token updates less every return taken and every
  burst dropped, whenever no return or rewind is on its way to the word.
* ``a_ring_pos``: for the same channel, the write position in the word
  equals the sum of the token advances less the size of every burst
  dropped, modulo the ring size, whenever no return or rewind is on its way
  to the word.

Tokens of either channel, resets, returns of any size and queue backpressure
stay free. The harness runs the slot phase as fol_spill does and stands in
for the rest of fol_spill, so these are assumptions of the proof. A new slot
starts only after the last phase of the previous one and after the ring state
is cleared. A token writes back the pending fields that it read at
``PH_READ``, where a reset may only set the aborted flag, and its position,
size and occupancy are free. Finished bursts and returns are held until they
are taken. Sequence numbers wrap after 65,536 bursts, and the harness keeps
them from wrapping onto a burst that is still held. For the write position
the ring size stays constant, every token writes a position inside the ring
and no finished burst is larger than the ring, as in fol_spill. Task
``spill`` proves the first three properties and ``a_ring_count`` for every
ring size, with the position left out (harness read with ``FOL_NO_POS``).
Task ``spill_pos`` proves all five at a ring of 256 units (two pages, the
ring size of the load test), because with a free ring size the induction step
ran for more than five minutes without an answer. The bounded task
``spill_bmc`` checks all five with a free ring size. Task ``spill_cover`` reaches an
admitted pending slot at step 10 and a token that writes the ring state back
while the picked burst waits in its slot at step 23.

In simulation, ``dv/sva/fol_spill_ring_sva.sv`` is bound into
fol_spill_ring. It follows every finished burst by channel and sequence
number (``a_sent_once``, ``a_drop_once``), keeps every channel's occupancy as
above and compares it at each token read of a channel with no return or
drop on its way (``a_ring_count``), and checks the token assumption
(``a_commit_keeps_slot``). ``a_one_outcome``, ``a_offer_once``,
``a_admit_once`` and ``a_admit_read`` in fol_spill_ring stay as before. The
last of them fires when an admission takes the ring-state word of a return
that won the port, the fault that the load test found and that
``admissions_among_returns`` in ``dv/tests/spill`` covers.
``dv/sva/fol_jobq_sva.sv`` checks the abort status of every result of
fol_jobq against the aborts it has seen. In simulation, fol_jobq checks that
jobs enter the result order queue in arrival order (``a_order_arrival``),
fol_jobq_decode checks that every job in it gives exactly one result, in
order (``a_res_once``), and fol_out checks with ``a_take_after_publish`` and
``a_publish_once``.

The fol_out proof offers results numbered in order and holds each until it is
taken, as fol_jobq does. It shows that a result is taken only after the
previous one is published and that each publish is of the latest result
taken.

State metrics
~~~~~~~~~~~~~

The metric proof covers one add-compare-select step for every input value,
which is the induction step of the claim that every metric stays inside
[−512, 511] after normalization. The harness computes the sums in full-width
integers as its own reference, and the bound module above checks every ACS of
the engine against the same reference in every test.

The tasks ``metric_range_*`` prove the range over whole recursions. Their
harness runs the whole fol_siso_dp, so every metric comes from its own ACS
array, max* correction, normalization, saturation, metric registers and
reference-state logic. Two properties are checked on every issued step
(``range_ok``): no valid sum passes ``METRIC_MAX``, and the reference metric
is above the floor. The steps, the input buffers and the window memory are
free inputs, under these assumptions:

* Every entry, whether read from an input buffer or from the window memory,
  holds channel and a priori values within ±L, the ISI weight stays within
  ±I, and every max* entry is at most C. The full-width values (L = 31,
  I = 4, C = 15) are the limits of fol_mf_scale, of the extrinsic store and of
  the ``MAXSTAR`` fields.
* The job fields and the max* table are held from reset on, so one run covers
  halves of one kind. fol_siso_ctrl starts every pass from fixed metrics,
  from the warm-up of its own half or from the backward pass that it
  continues, so metrics left by a half of the other kind are never used.
* Steps follow the issue rules of fol_siso_ctrl, stated at the ACS stage. A
  valid step names a recursion, the two lanes never run the same recursion at
  once, and the outer half runs on lane 0 in beat pairs whose second beat
  repeats the recursion and the start flags of the first. A half start drops
  an open pair.
* Reset is applied in the first cycle only.

Which recursion runs when, the start, chain and end flags, the pilots and
their signs, the start state, the generators and the half starts are free.
The engine is built with ``MAXSTAR_EN`` = 1 and a free table, which includes
a table of zeros and with it the corrections of the lean build. At full
width the outer half needs a smaller L, as described below.

The range follows from an invariant on the metric registers. It is written
as lemmas with bounds in metric units, where V = 2L + I is the largest inner
branch value and G = 2L the largest outer branch metric. A metric plus its
pending correction is called its corrected metric.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Recursion
     - Lemma
     - Bound
   * - every recursion
     - the stage 2 branch values are those of the entry they were formed from,
       and every pending correction is at most C
     -
   * - inner forward
     - lower bound of the metric of the reference state r
     - −V
   * -
     - the corrected metric of a state whose newest sign differs from r's,
       over the metric of the state with the same older sign and r's newest
       sign, which has the same predecessors
     - at most 2V + C
   * -
     - the largest corrected metric over the metric of r
     - at most 2(2V + C)
   * - inner warm-up and backward
     - lower bound of the metric of state 0
     - −(4I + 2L + C + V)
   * -
     - two states that differ only in the oldest sign, which have the same
       successors, differ by
     - at most 2I
   * -
     - every metric differs from that of state 0 by
     - at most 4I + 2L + C
   * -
     - the largest corrected metric over the metric of state 0
     - at most 4I + 2L + 2C
   * - outer, each recursion
     - lower bound of the metric of state 0
     - −G
   * -
     - level j (1 to 3): with the states grouped by their j newest register
       bits going forward, or their j oldest bits going backward, the largest
       corrected metric of a group over that of the group of zeros
     - at most j(2G + C)
   * -
     - the largest corrected metric over the metric of state 0
     - at most 4(2G + C)
   * - outer, open beat pair
     - each metric of the first beat lies within G either way of the best
       corrected metric of its two sources, less the metric of the sources'
       state 0, as saturated
     -

A sum adds one branch to a corrected metric and subtracts the reference, so
the largest sum is 5V + 2C in the inner forward pass, 4L + 5I + 2C in the
inner warm-up and backward passes, and 18L + 4C in the outer half. Each lemma
goes from one step to the next by the same argument at any width, as long as
no sum wraps and these sums stay below the top.

A k-induction over all the lemmas at once, tried with an earlier form of the
lemmas, did not finish within 5 minutes at full width, and at 7 bits it
needed 106 s for the lemmas of the inner forward pass alone, while one lemma
at a time takes seconds to two minutes. The induction step is therefore
split into one task per lemma (harness read with
``FOL_STEP`` and the lemma's number as ``GOAL``). Each step task starts from
free registers, assumes every lemma in the first cycle and checks its own
lemma one cycle later (``mode bmc`` of depth 2). Task ``*_range`` checks
``range_ok`` in the first cycle instead. The base tasks ``*_base`` check the
range and every lemma from reset to depth 5. Together they show that the
lemmas hold after reset and that a state that meets all of them meets all of
them one cycle later, so the lemmas and the range hold in every reachable
state. The runner reports a step task as one goal of an induction step, and
the half as proved only when its base task and all its step tasks passed.

The harness has no defaults for its widths and limits, so every task names
them with ``-G`` and a misspelled override stops elaboration, because
``read_slang`` ignores an override whose name matches no parameter. A step
task also stops if its ``GOAL`` is missing or out of range. Before the design
is prepared, each task asserts that ``u_dp.met_r`` and ``u_dp.s2_v_r`` have
the widths of its size (``select -assert-count``), which shows that the
widths reached the datapath. The overrides of the other tasks (``DEPTH`` of
``jobq_bmc`` and ``jobq_live``, ``RING_UNITS`` of ``spill_pos``) were checked
once against the parameters that slang elaborated.

``make formal`` runs the inner half at 7 bits (``METRIC_W`` and ``BRANCH_W``
of 7). ``make formal-full`` runs the outer half at 7 bits and the inner half
at full width. The outer half at full width is in neither target:

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - Size
     - Top
     - Inner L, I, C
     - Largest inner sum
     - Outer L, C
     - Largest outer sum
   * - 7 bits
     - 63
     - 4, 1, 2 (``make formal``)
     - 49
     - 3, 2 (``make formal-full``)
     - 62
   * - 10 bits
     - 511
     - 31, 4, 15 (``make formal-full``)
     - 360
     - 25, 15, not closed
     - 510

The 7-bit run keeps the whole datapath, and its ACS sums keep their 13 bits.
It is not easier than the full width where it matters: the largest inner sum
is 78 % of the top against 70 %, the ISI weight is a quarter of L against
4/31, and the outer sum is one unit below the top at both sizes. Because
every bound is a sum of a fixed number of branch values and corrections, the
7-bit proof carries over to any width at which the largest sum fits. The
full-width run checks that directly for the inner half. The same tasks for
the outer half at full width with L = 25 were run once by hand and stopped:
the base task, the range and 12 lemmas passed within 4 minutes each, while
``outer_fwd_level1``, ``outer_fwd_level2_1`` and ``outer_fwd_level2_3`` did
not finish within 15 minutes. The outer half is therefore proved at 7 bits
only, and its full width rests on the argument above.

At full width the outer bounds need 18L + 4C ≤ 511, that is L ≤ 25, while the
extrinsic store allows ±31. At ±31 the range does not hold for every
generator pair. With generators 20 and 20 (octal), a max* table of 15s and
every a priori value at −31, the forward metrics of the reference model
(``forward`` in ``dv/model/decoder.py``) reach the saturation at 511 after
five steps. A search over a priori values of ±31 with the same table, run by
hand on the same recursion and not kept, found sums up to 573 where the two
generators are equal or differ only in the oldest tap and exactly 511 for a
few other pairs (six steps), and at most 449 for the default generators 23
and 35 (nine steps). The saturation is part of the specified arithmetic, so
the RTL and the model still agree, but the range claim of the specification
does not hold for those generators. For the default generators at ±31 at
full width nothing checks the outer range, neither a proof nor a bounded
run. The induction covers the outer half at 7 bits only, and
``dp_range_bmc`` (below) ends after a single outer step.

Task ``dp_range_bmc`` is older and stays as a bounded check of the inner
half. It runs the same datapath at full width from reset to depth 6, with
both halves and ±31 as the limit of every channel and a priori value. An
outer step takes a beat pair, and cover points counting the outer beats and
pairs at the ACS stage, run by hand on a copy of the harness and not kept,
were first reached at these steps of a trace from reset: the first beat at
step 4, one pair at step 6, two at step 8 and three at step 10 (the pair
counts are registered, so they show one step late). At depth 6 the task
therefore sees one outer step, which starts from the reset metrics and
cannot reach the top, and it cannot fail on the outer range. The search
above needed nine steps for the largest sum of the default generators. The
same task run by hand to depth 24 was stopped after eight minutes in the
solver at step 6, so a bound of that depth is not part of ``make formal``.
It states its rules at the datapath's tag input,
two cycles ahead of the ACS stage, and assumes the following:

* Reset is applied in the first cycle only. The job fields (the half type
  included) and the max* table are held after it, the ISI weight stays
  within ±4 and every max* entry is at most 15.
* Every entry from an input buffer or the window memory holds channel and a
  priori values within ±31.
* A valid step never names the idle recursion, the two lanes never run the
  same recursion in one cycle, and no step is issued in the cycle of a half
  start.
* In an outer half lane 1 stays idle, the tag of lane 0 never names the idle
  recursion, and its beat alternates with every valid step, starting at 0
  after reset and at each half start. The second beat of a pair repeats the
  recursion and the first, chain and end flags of the first beat, as
  fol_siso_ctrl issues them, so the first step of a pass carries its first
  flag on both beats.

The steps, entries and flags are otherwise free, as in the induction.

In simulation ``a_ref_live`` in fol_siso_dp and ``a_metric_top`` in
``dv/sva/fol_siso_dp_sva.sv`` check the same two limits on every step of
every test.

Proof and assertion checks
--------------------------

A proof or an assertion is only useful if it can fail. To show that, one
small fault was planted in a copy of ``rtl/`` under the build folder and the
same check was run against the copy. These faults are deliberate test bugs
applied to copies, never to the product RTL. You can repeat a case by copying
``rtl/`` and ``dv/formal/`` side by side into a folder of your own, editing
the copy and running ``sby`` on the copied ``.sby`` file, or by running a
unit test with ``FOL_RTL_DIR`` and ``FOL_BUILD_DIR`` set to absolute paths.
An unmodified copy passes every task under ``dv/formal/``.

At the depths the proofs use (1 to 4), the base case ends before a planted
fault can show, so each fault below comes out as UNKNOWN, a failed induction
step, and never as a counterexample from reset. ``make formal`` fails on it,
because it accepts only PASS. The induction trace starts from an arbitrary
state, though, and in several cases only a lemma fails. The bounded task of
each proof starts from reset without the lemmas, so it shows whether the
property itself fails. The table gives both results. The ``jobs_once_jobq``
proof ran with the 4-entry queue and its bounded task with the 2-entry queue.
Its rows were run before fol_jobq was split into fol_jobq_head and
fol_jobq_decode, and they give the place of the faulty line in the present
files.
The times are wall-clock times on the shared 8-core machine, which ran at a
load average of about 30 during the later runs.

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
     - fol_ilv_chk.sv:232, a repeat no longer clears the verdict
       (``if (dup)`` becomes ``if (1'b0)``)
     - sby prove, depth 4
     - UNKNOWN in 5 s, ``a_bijection`` and ``l_verdict``. Task ``bmc``
       (depth 24) passes, because the first repeat comes after the
       168-cycle map sweep.
   * - ``ilv_bij``
     - fol_ilv_chk.sv:70, the ``f1 >= N`` refusal dropped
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
     - fol_jobq_decode.sv:277, an aborted entry leaves the order queue
       without a result (``res_load = (imm_pop && !ord_head_abort) || ...``)
     - sby prove, depth 3
     - UNKNOWN in 12 s, lemmas ``l_ord``, ``l_queue``, ``l_read`` and one
       more. Task ``jobq_bmc`` (depth 24): FAIL, ``a_in_order`` at step 14,
       17 s.
   * - ``jobs_once_jobq``
     - fol_jobq_decode.sv:277, a finished decode loads the result register
       while the previous result still waits on the port (``&& !res_valid_r``
       dropped)
     - sby prove, depth 3
     - UNKNOWN in 10 s, lemmas ``l_ord``, ``l_queue`` and two more. Task
       ``jobq_bmc`` (depth 24): FAIL, ``a_in_order`` and ``a_channel`` at
       step 21, 133 s.
   * - ``jobs_once_jobq``
     - fol_jobq_decode.sv:172, an abort in the inner half keeps the decode
       stage in DEC_INNER for good
     - sby prove, depth 3, and task ``jobq_live``
     - **PASS in 290 s** as a proof, which covers order, uniqueness and
       abort status, not completion. Task ``jobq_live`` (depth 24): FAIL,
       ``a_progress`` at step 21, 21 s.
   * - ``jobs_once_metrics``
     - fol_siso_acs.sv:40, ``sum_b`` without ``- i_ref``
     - sby prove, depth 1
     - UNKNOWN in 3 s, ``a_metric``. Task ``metrics_bmc`` (depth 3): FAIL,
       ``a_metric`` at step 1, 2 s.
   * - ``jobs_once_metrics``
     - fol_siso_acs.sv:62, the upper clamp at 512 in place of ``METRIC_MAX``
     - sby prove, depth 1
     - UNKNOWN in 3 s, ``a_metric``. Task ``metrics_bmc`` (depth 3): FAIL,
       ``a_metric`` at step 1, 1 s.
   * - ``jobs_once_jobq``
     - fol_jobq.sv:141, an abort marks only the queue slots in use and counts
       them on ``IDX_W`` bits, so an abort of a full queue marks none
     - sby prove, depth 3
     - UNKNOWN in 22 s, lemma ``l_queue_abort``. Task ``jobq_abort_bmc``
       (depth 16): FAIL, ``a_abort`` at step 12, 27 s.
   * - ``jobs_once_spill``
     - fol_spill_pkg.sv:23, ``PH_OP_LAST`` one phase later, so an access can
       write the ring state in the cycle that the token reads it, and the
       token port drops the write
     - sby prove, depth 4
     - UNKNOWN in 3 s, lemma ``l_pick_slot``. Task ``spill_bmc`` (depth 12)
       passes, because the first token read comes at step 18. A bounded run
       to depth 26 had reached step 13 after 2 minutes and was stopped.
   * - ``jobs_once_spill``
     - fol_spill_ring.sv:233, an admission leaves ADM_OP on any access, not
       only on its own, and takes a return's word
     - sby prove, depth 4
     - UNKNOWN in 15 s, lemma ``l_adm_wait``. Task ``spill_bmc`` (depth
       12): FAIL, ``a_sent_once`` at step 10, 13 s.
   * - ``jobs_once_spill``
     - fol_spill_ring.sv:368, a rewind restores the write position but not
       the occupancy
     - sby prove, depth 4
     - UNKNOWN in 5 s, lemma ``l_count``. Task ``spill_bmc`` (depth 12)
       passes, because the rewind is written at step 11 and compared at
       step 12. At its present depth of 14 it fails, ``a_ring_count`` at
       step 13, 25 s.
   * - ``jobs_once_spill_pos``
     - fol_spill_ring.sv:367, a rewind that passes the start of the ring
       does not add the ring size back
     - sby prove, depth 4
     - UNKNOWN in 23 s, lemmas ``l_pos_range`` and ``l_pos``. Task
       ``spill_bmc`` passes at depth 12 and fails with ``a_ring_pos`` at
       step 13, so its depth is now 14, where it fails in 27 s.
   * - ``jobs_once_dp_range_bmc``
     - fol_siso_dp.sv:205, the inner forward pass normalizes on state 0 in
       place of the reference state that follows the start state and the
       pilots
     - sby bmc, depth 6
     - FAIL, ``a_no_clip`` and ``a_ref_live`` at step 5, 39 s.
   * - ``metric_range_inner``
     - the same fault as for ``jobs_once_dp_range_bmc``
     - sby, base and step tasks
     - ``inner_base``: FAIL, ``a_range`` at step 3, 11 s. The step tasks
       ``inner_range`` and ``inner_fwd_floor`` fail, and the other forward
       lemmas pass.
   * - ``metric_range_outer``
     - fol_siso_dp.sv:330, the outer forward pass starts in state 1 in place
       of state 0
     - sby, base and step tasks
     - ``outer_base``: FAIL, ``a_lemmas`` at step 3, 12 s, and
       ``outer_fwd_floor`` fails. ``outer_range`` passes, because this start
       breaks a lemma before it breaks the range.
   * - ``metric_range_inner`` and ``metric_range_outer``
     - fol_siso_acs.sv:40, ``sum_b`` without ``- i_ref``, as for
       ``jobs_once_metrics``
     - sby, base and step tasks
     - ``inner_fwd_floor``, ``inner_warm_floor`` and ``outer_fwd_top`` fail,
       each as a failed induction step, in 10 to 17 s. Both base tasks pass at
       depth 5, and both range tasks pass, because the range check forms its
       sums on its own.

The bound assertions were checked in the unit test that builds them. A
result counts only if the assertion's own message is in the log, not just a
failing test. The four fol_jobq rows without a bound module were run again
after the split of fol_jobq, each on the whole ``test_jobq``.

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
   * - ``a_res_once`` (fol_jobq_decode)
     - an aborted entry leaves without a result
     - ``test_jobq``
     - fires in ``aborts_everywhere``, "result of job 2, expected job 1 of
       3"
   * - ``a_queue_count`` (fol_jobq)
     - fol_jobq.sv:103, ``o_job_ready`` tied to 1
     - ``test_jobq``
     - fires in ``queue_full_and_quiesce``
   * - ``a_res_stable``, ``a_res_once`` (fol_jobq_decode)
     - ``&& !res_valid_r`` dropped from ``res_load``, as above
     - ``test_jobq``
     - ``a_res_once`` fires at 155,665 ns in
       ``decode_ends_behind_held_result``, "result of job 1, expected job 2
       of 3". That case holds the result of a spill-error job on a stalled
       port while the next job decodes.
   * - none (fol_jobq_decode)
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
     - fol_spill_ring.sv:221, a finished burst is never put in its pending
       slot
     - ``test_spill``
     - ``a_one_outcome`` fires at 2,271,610 ns in
       ``pending_slots_and_drop``, "entry of channel 9 had 0 outcomes,
       created 1". It counts the outcomes of each offer from the handshake
       and the pending-slot flags one cycle later, not from the event
       outputs.
   * - ``a_abort_status`` (dv/sva/fol_jobq_sva.sv)
     - an abort of a full queue marks none, as for ``jobs_once_jobq`` above
     - ``test_jobq``
     - fires in ``abort_full_queue``, "result of job 11 has status 1,
       channel aborted 1". No other case of ``test_jobq`` aborts a full
       queue, and they all pass on this fault.
   * - ``a_ring_count`` (dv/sva/fol_spill_ring_sva.sv)
     - a rewind restores the write position but not the occupancy
     - ``test_spill``
     - fires at 2,301,340 ns in ``pending_slots_and_drop``, "ring 2 holds 3
       units, expected 0"
   * - ``a_admit_read`` (fol_spill_ring)
     - an admission leaves ADM_OP on any access
     - ``test_spill``
     - fires at 2,612,950 ns in ``admissions_among_returns``, "admission of
       channel 61 took another access's word"
   * - none (fol_spill_ring)
     - ``PH_OP_LAST`` one phase later
     - ``test_spill``
     - silent, and the test passes. ``a_op_window`` moves with the constant,
       and no test starts an access in the phase that now overlaps the token
       read. Only the proof ``jobs_once_spill`` catches this fault.

These checks did not fail when they should have, and each gap is now closed
as follows:

* ``jobs_once_jobq`` passed with a decode stage that never finishes an
  aborted job. The bounded check ``jobq_live`` now fails on it. It is a
  bounded check to depth 24 under a fair environment, not a proof of
  completion.
* No proof reported a counterexample from reset at its own depth. Every
  proof now has a bounded task from reset without lemmas, which fails on
  every planted fault above except the three ``ilv_bij`` faults and the
  later ``PH_OP_LAST``. The ``ilv_bij`` faults need more than the 168-cycle
  map sweep, which no bounded run reaches at full size, and ``test_ilv``
  catches the first two. The first token read of the spill harness comes at
  step 18, past the depth of ``spill_bmc``.
* ``a_one_outcome`` in fol_spill_ring could not fail. It now counts the
  outcomes of each offer independently of the event outputs and fires on a
  lost pending-slot placement.
* ``a_accepted_bijection`` could not fire in ``test_ilv``, and ``test_ilv``
  passed without the ``f1 >= N`` refusal. Both now fail the test.
* ``test_jobq`` passed when a finished decode overwrote a result that was
  still waiting on the port. ``decode_ends_behind_held_result`` now fails on
  it.
