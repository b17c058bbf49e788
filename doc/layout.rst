Layout
======

The whole block, at about 270,000 cells, is more than the stock flow can
place and route in the 24 GB of a build machine, so it is laid out one unit
at a time. ``make pnr UNIT=<unit>`` synthesizes the named unit as its own top,
with its RAM wrappers mapped to macros exactly as in ``make synth``, and takes
it through the stock ORFS flow: floorplan with macro placement, power grid,
placement, clock tree, global and detailed routing, and the final report. A
check then reads the routed design and fails the target on negative setup or
hold slack at either corner, on router DRC violations, on unrouted nets, or on
any report it cannot find or read.

Running the layout
------------------

You need the same tools as for ``make synth``, with KLayout for the final
GDS merge.

.. code-block:: text

   make pnr UNIT=fol_siso                  # layout and check, 4 threads
   make pnr UNIT=fol_ilv PNR_CORES=8       # more threads for the flow
   make pnr-gate UNIT=fol_siso             # reset of the routed netlist from X

Each run starts from an empty ``build/pnr/<unit>/`` and writes the files
below. The final database is ``results/asap7/pnr_<unit>/base/6_final.odb``
in that folder. Run one layout at a time on a 24 GB machine, or two units of
fewer than about 26,000 cells, because the memory of the flow grows with the
cell count to about 18 GB at 60,000 cells.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``flow.log``
     - output of every flow step
   * - ``check.log``
     - the sign-off figures, one line each, and the verdict on the last line
   * - ``logs/``, ``reports/``, ``results/``
     - the ORFS work area, with the report of every step

The settings are in ``syn/pnr_config.mk``. They follow ``syn/config.mk``
(slang front end, ``SYNTH_ARGS = -noabc``, WC and BC corners, empty GDS for
the ``fake`` macros, the macro libraries added to both corners) with these
differences:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HIERARCHICAL``
     - 0
     - the unit is flattened, because its area is not split further
   * - ``CORE_UTILIZATION``
     - 40 %
     - the same for every unit, because each configuration port carries
       only the unit's own fields and no unit needs a die larger than its
       cells for its pins
   * - ``PLACE_DENSITY``
     - 0.60
     - the platform default
   * - ``MACRO_PLACE_HALO``
     - 2 µm by 2 µm
     - room for the macro power straps and pin access
   * - ``PDN_TCL``
     - ``syn/pnr_pdn.tcl``
     - the platform grid with a second set of M5 straps, so the straps
       are 2.7 µm apart. At the platform pitch of 5.4 µm a
       ``fakeram_64x20`` (5.32 µm wide) in ``fol_jobq`` fell between two
       straps and had no VDD, which the final report rejects.

Port budget
-----------

``syn/pnr_constraint.sdc`` is the same for every unit. It has one clock of
3,125 ps on ``i_clk`` and gives every port the same share of the period. A
unit may spend at most 30 % of the period (937.5 ps) between a register and
an output, or between an input and a register. Two units joined at the top
therefore leave 40 % of the period for the wires and buffers between them,
so units that each meet their own budget also meet timing together, provided
the top-level clock tree reaches their ``i_clk`` pins with less skew than
that margin.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Constraint
     - Ports
     - Value
   * - Clock ``core_clock``
     - ``i_clk``
     - 3,125 ps
   * - Input delay, maximum
     - every input but ``i_clk``
     - 2,187.5 ps (70 %)
   * - Input delay, minimum
     - every input but ``i_clk``
     - 62.5 ps (2 %)
   * - Output delay, maximum
     - every output
     - 2,187.5 ps (70 %)
   * - Output delay, minimum
     - every output
     - −62.5 ps
   * - Maximum delay, input to output
     - every input to every output
     - 5,156.25 ps
   * - Driving cell
     - every input but ``i_clk``
     - ``BUFx2_ASAP7_75t_R``
   * - Load
     - every output
     - 1 fF

The minimum delays make hold compose in the same way. Every output must hold
its value for 62.5 ps after the clock edge, and every input is checked
against a change 62.5 ps after the edge.

The port delays are counted from the clock edge at ``i_clk``, and the routed
design is timed with its propagated clock tree. A unit's own tree, about 250
to 350 ps in these units, is therefore spent out of the 937.5 ps of every
register-to-output path, while an input-to-register path gains it. An output
behind more than about 500 ps of logic after its register can pass with
ideal clocks after floorplanning and then fail once the clock tree is built.
The same tree turns short input-to-register paths into hold violations. In
``fol_ilv`` and ``fol_siso`` about 1,300 endpoints each were below the
62.5 ps minimum input delay after clock tree synthesis, and the flow inserted
about 1,400 hold buffers in each to fix them.

The input-to-output maximum delay is the one timing exception. Some outputs
depend on an input through logic alone (``o_res_ready`` of ``fol_out`` on
``i_quiesce`` and the ring size in ``i_cfg``). Such a path sits between the
output budget of one unit and the input budget of the next, and the two port
delays alone would leave it no time. The exception includes both port delays
and leaves 25 % of the period (781.25 ps) inside the unit, so a chain of three
units still leaves 15 % for the wires.

RTL changes for the port budget
-------------------------------

Three units had paths that fit the period in ``make synth`` but not the port
budget, and they were pipelined in the RTL. The first ``fol_siso`` slack and
the ``fol_ilv`` slack are from the timing report after floorplanning, with
ideal clocks and no wires. The second ``fol_siso`` slack is from clock tree
synthesis, with placement parasitics and the propagated clock, and the slack
of ``fol_jobq`` is from global routing, with the clock tree.

.. list-table::
   :header-rows: 1
   :widths: 12 30 12 46

   * - Unit
     - Path
     - Slack before (ps)
     - Change
   * - fol_siso
     - ``u_ctrl.wr_full_r`` to ``o_apri_rd_en`` through the lane issue logic
     - −271.1
     - The loader compares the window counts of the last cycle
       (``*_iss_r``), so its read enables come from registers. A buffer half
       is refilled at most one cycle later than before.
   * - fol_siso
     - ``u_ctrl.fwd_iss_r[0]`` to ``o_apri_rd_en`` (and ``o_llr_rd_en``)
       through the loader's free test
     - −180.7
     - The free test and the store test of the next step are computed one
       cycle ahead and held in ``ld_free_r`` and ``ld_store_r``, and the LLR
       read is gated by ``ld_inner_r``, a copy of the half type. Each read
       enable is one AND gate of three registers. The loader issues in the
       same cycles as before, and assertions check each register against the
       test it replaces.
   * - fol_ilv
     - ``i_ext_wr_idx`` to the write mask of ``u_ext_ram``, through the
       snapshot select and the line mapping of the packed store
     - −1,167.1
     - The store's write port is registered, and inner-half reads are
       addressed from the read counter ``rd_idx_r`` instead of
       ``i_apri_rd_idx``. Assertions check that the two are equal on every
       read and that no read meets its own registered write.
   * - fol_jobq
     - ``ord_rd_ptr_r`` to ``o_evt_fetch_err`` and ``o_evt_job_aborted``,
       through the result status select
     - −95.5
     - The two events are decoded from the result register ``res_r`` in the
       cycle after the result is loaded (``res_new_r``), so they pulse one
       cycle later than before.

After the first ``fol_siso`` change, ``make test`` (``dv/tests/siso``)
passes and the worst accepted burst (K = 80, D = 8, P = 1) takes 11.84
cycles per information bit per iteration, against the budget of 12. After
the second, ``dv/tests/siso`` and ``dv/tests/top/test_top.py`` pass bit-exact
and every cycle figure is unchanged, because the loader's schedule is the
same. The
``dv/tests/ilv`` tests pass after the ``fol_ilv`` change. After the
``fol_jobq`` change, ``dv/tests/jobq``, ``dv/tests/top/test_axi_errors.py``
and ``dv/tests/top/test_resets.py`` pass (17 tests), which include the
counters and interrupt bits of both events. Of the
``fol_ilv`` slack, about 1 ns came from one gate driving 60 mask pins, which
placement buffers. The logic alone took about 1,060 ps from the input, where
an input may spend about 890 ps before the macro setup time.

Results
-------

``fol_out`` and ``fol_ilv`` are laid out and pass ``make pnr`` and
``make pnr-gate``. ``fol_siso`` missed the output budget on two paths. The
RTL change described below is made, and a run on it met the budget up to
global routing but did not finish.
``fol_jobq`` is laid out and passes. Its run used the sources of
``fol_jobq`` and its RAM wrappers as they are now, with the package
``fol_pkg`` from before the two-stage acquisition, whose context record
``fol_jobq`` does not use. ``fol_spill`` and ``fol_regs`` have no finished
layout. The front-end units (``fol_ingress``,
``fol_acq``, ``fol_sync``, ``fol_fade`` and ``fol_mf``) are not laid out.

The figures below were measured by the check of ``make pnr``. The run times
were taken with two threads (``PNR_CORES=2``) on a machine shared with other
jobs at a load of 12 to 30 on 8 cores, so they are several times what an idle
machine needs.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Figure
     - fol_out
     - fol_ilv
     - fol_jobq
   * - Setup slack, WC
     - 56.4 ps, ``o_comp_head[1]`` register to ``o_res_ready``
     - 3.4 ps, ``i_job[14]`` to ``g_r[1]``
     - 6.3 ps, bank RAM row register to ``o_llr_rd_data[1]``
   * - Setup slack, BC
     - 439.7 ps, ``i_cfg[2128]`` to ``o_res_ready``
     - 362.3 ps, ``u_ext_ram`` macro read data to ``o_apri_rd_data[4]``
     - 350.0 ps, bank macro read data to ``o_llr_rd_data[3]``
   * - Hold slack, WC
     - 19.6 ps, ``i_cfg[2159]`` to ``comp_addr_r[19]``
     - 56.5 ps, ``ext_wr_data_r[0]`` to ``u_ext_ram`` macro write data
     - 35.8 ps, ``i_cfg[4]`` to ``u_fetch.ring_beats_r[13]``
   * - Hold slack, BC
     - 24.6 ps, ``i_cfg[2159]`` to ``comp_addr_r[19]``
     - 3.6 ps, ``ext_wr_data_r[0]`` to ``u_ext_ram`` macro write data
     - 25.3 ps, ``i_cfg[4]`` to ``u_fetch.ring_beats_r[13]``
   * - Die size, core utilization
     - 102.80 × 102.80 µm, 4.8 %
     - 111.08 × 111.08 µm, 41.3 %
     - 90.79 × 90.79 µm, 42.1 %
   * - Standard cells
     - 3,759 cells, 482.7 µm²
     - 29,982 cells, 3,983.8 µm²
     - 12,047 cells, 1,619.0 µm²
   * - Macros
     - none
     - 9 × ``fakeregfile_32x46``, 919.3 µm²
     - 20 × ``fakeram7_64x25`` and 2 × ``fakeram_64x20``, 1,692.4 µm²
   * - Power, WC and BC
     - 0.520 mW and 0.826 mW
     - 20.458 mW and 22.648 mW
     - 23.408 mW and 24.348 mW
   * - Router DRC violations, unrouted nets
     - 0 and 0
     - 0 and 0
     - 0 and 0
   * - Run time, peak memory
     - 124.9 min, 5.2 GB
     - 198.8 min, 9.0 GB
     - 161.5 min, 4.7 GB
   * - ``make pnr-gate`` on the routed netlist
     - 11 one-bit outputs known in every cycle after reset, pass
     - 6 one-bit outputs known in every cycle after reset, pass
     - 10 one-bit outputs known in every cycle after reset, pass (6 bits of
       ``o_llr_rd_data`` unknown, not judged)

The ``fol_out`` run predates the per-unit configuration ports. Its die was
set by the 3,957 pins of the whole register set, not by its cells, on a 4 %
core, and it has 418 pins now (see the synthesis document, section
Configuration ports). Its tightest path is ``o_res_ready``, which depends on
the ring state and on ``i_quiesce`` and the ring size in ``i_cfg`` through
logic alone.

The tightest ``fol_ilv`` path is the backward generator step, from the job
input through the modular add into ``g_r``. The macro read path to
``o_apri_rd_data`` was the worst after clock tree synthesis (−3.5 ps) and
was repaired during global routing.

Every figure of ``check.log`` is taken as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Taken from
   * - Worst setup and hold slack, WC and BC
     - the routed design with OpenRCX parasitics and propagated clocks
   * - Die size, core utilization
     - the die and core boxes, with standard cells and macros over the core
       area
   * - Standard-cell and macro area
     - the cell footprints, without taps, end caps and fillers
   * - Power, WC and BC
     - OpenSTA with every data input toggling in 10 % of the cycles
       (activity 0.1, duty 0.5), propagated through the logic
   * - Router DRC violations
     - the count of the last detailed-routing iteration
   * - Unrouted nets
     - signal nets of two or more pins without wires
   * - Run time
     - the sum of the flow step times and their peak memory

fol_siso
~~~~~~~~

A second run on the RTL with the registered loader tests reached detailed
routing. Its worst setup slack at the slow corner was +234.9 ps after clock
tree synthesis and +145.5 ps after global routing with its repair, with no
negative slack, so the two outputs below now meet the budget. Detailed
routing was stopped at 80 % of its first pass, with 6,369 violations still
to repair, when the machine ran out of memory beside other jobs, so the unit
has no finished layout and no sign-off figures.

The ``fol_siso`` run was stopped in global routing, once the timing after
clock tree synthesis showed that two outputs cannot meet the budget without
an RTL change. The figures below are from that point, with placement
parasitics and the propagated clock.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - fol_siso, after clock tree synthesis
   * - Setup slack, WC
     - −180.7 ps, ``u_ctrl.fwd_iss_r[0]`` to ``o_apri_rd_en``
   * - Setup slack of the next output, WC
     - −170.7 ps, ``o_llr_rd_en`` on the same logic
   * - Setup slack of every other endpoint, WC
     - 239.2 ps or more
   * - Hold slack, BC
     - 2.1 ps
   * - Cells after synthesis, core area
     - 36,611 cells, 13,495 µm² at 40 %
   * - Macros
     - 8 × ``fakeregfile_32x46``, 817.2 µm²

Both outputs are ``ld_issue``, the loader's free test (``fwd_iss_r + 1 >=
ld_win_r`` and its warm and backward forms) combined with ``ld_active_r``
and ``ld_store``. The path has about 650 ps of logic behind a clock tree of
354 ps, and it had 5.2 ps with ideal clocks after floorplanning.

The RTL now computes the free test one cycle ahead and holds it in
``ld_free_r``. It is taken from the counts that ``fwd_iss_r``,
``warm_iss_r`` and ``bwd_iss_r`` take in the next cycle (``fwd_iss_now`` and
the others), the next ``ld_win_r`` and ``cfg_r.outer``. At ``i_half_start``
the register is set, because window 0 is always free. The store compare is
registered in the same way (``ld_store_r``), and ``o_llr_rd_en`` is gated by
its own copy of the half type (``ld_inner_r``), because ``cfg_r.outer``
drives a buffer tree across the unit that put five cells in front of that
output. Both read enables are now one ``AND3`` gate behind registers, and
the loader issues in the same cycles as before. This RTL has not been laid
out yet.

The table below compares the netlists of ``make synth-unit UNIT=fol_siso``
before and after the change. The port-budget rows come from an OpenROAD
timing report run by hand on each netlist with the constraints of
``syn/pnr_constraint.sdc``, with ideal clocks and no wires.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - Path to ``o_apri_rd_en``
     - ``u_ctrl.warm_iss_r[3]`` and 12 gates
     - ``u_ctrl.ld_active_r`` and one ``AND3x1``
   * - Arrival at ``o_apri_rd_en``, WC
     - 644.9 ps
     - 148.2 ps
   * - Arrival at ``o_llr_rd_en``, WC
     - 602.9 ps
     - 148.9 ps
   * - Worst slack at the port budget, WC
     - 292.6 ps, ``o_apri_rd_en``
     - 454.0 ps, ``i_half_outer`` to ``cfg_r``, an input path whose RTL
       is unchanged
   * - Worst setup slack of ``make synth-unit``
     - 1,161.8 ps
     - 1,126.0 ps
   * - Standard cells, flops, cell area
     - 37,183, 3,254, 4,624.7 µm²
     - 37,802, 3,257, 4,687.8 µm²

The loader (``u_ctrl``) grows by 123 cells and 13.5 µm². The rest of the
difference in cells lies in ``u_dp``, whose RTL is unchanged, and is within
the spread between runs of the flow. The early tests are register to
register and reach ``ld_free_r`` 958.2 ps after the clock edge. With a clock
tree of about 350 ps, both read enables should keep about 440 ps of the
budget for their wires.

fol_spill
~~~~~~~~~

``fol_spill`` registers its whole front-end token (about 700 bits) straight
from its inputs, and once its clock tree is built every such flop violates
the 62.5 ps minimum input delay by up to 53.7 ps. The first run stopped in
clock tree synthesis, when hold repair reached the platform's limit of
buffers at 20 % of the instances after 5,467 hold buffers. The repair limit
of every unit layout is now half the instances (``syn/pnr_repair.tcl``),
which leaves the results of the units laid out before unchanged, because
none of them reached the old limit. The second run inserted 7,471 hold
buffers, had a worst setup slack of +0.1 ps after clock tree synthesis and
−0.8 ps after global routing (``i_cfg[1877]`` to ``u_wr.addr_r[39]``), and
was still in detailed routing when these figures were taken, so it has no
sign-off figures. A hold margin this costly suggests a register stage with
a later clock or a shorter tree on the token path, which has not been
tried.

What the layout does not cover
------------------------------

- The top level is not assembled from the unit layouts, so the clock skew
  between units and the wires between them are not timed. The port budget
  leaves them 40 % of the period (15 % across a unit's input-to-output path).
- ``fol_out`` has not been laid out again with its own configuration port
  and the common 40 % core. Its result above is from the earlier port, which
  carried the whole register set (3,957 pins), on a 4 % core.
- ``fol_siso``, ``fol_spill`` and ``fol_regs`` have no passing
  layout, and the front-end units are not laid out.
- ``make pnr-gate`` runs the reset check on a routed netlist from X. It
  holds every data input at 0 during and after reset and checks every
  one-bit output in the eight cycles after reset. Multi-bit outputs are
  listed but not judged. It has been run on ``fol_out``, ``fol_ilv`` and ``fol_jobq``.
