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
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - hold is repaired to 20 ps above zero, for the slack lost after
       detailed routing (section Port budget)
   * - ``MACRO_PLACEMENT_TCL``
     - ``syn/pnr_macros_<unit>.tcl``, where present
     - fixed macro places for a unit where the macro placer turns pin edges
       toward other macros (``fol_siso``, below)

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
     - 155 ps
   * - Output delay, maximum
     - every output
     - 2,187.5 ps (70 %)
   * - Output delay, minimum
     - every output
     - −155 ps
   * - Maximum delay, input to output
     - every input to every output
     - 5,156.25 ps
   * - Driving cell
     - every input but ``i_clk``
     - ``BUFx2_ASAP7_75t_R``
   * - Load
     - every output
     - 1 fF

The minimum delays stand for the neighbouring unit. When two units are
joined, the register that launches an input sits on the same clock tree as
the register that captures it, so an input cannot change before the
insertion delay of the launching register plus its clock-to-output time.
Hold is tightest at the fast corner (BC). There the leaves of a unit's tree
start at about 120 ps (118 to 166 ps in ``fol_spill``), and a ``DFFHQNx1``
switches about 35 ps after its clock. Every input is therefore checked
against a change 155 ps after the clock edge, and every output must hold its
value for 155 ps, which is what the next unit's inputs assume. The figure is
taken from the earliest leaf, because a register on an early leaf drives its
output soonest after the edge.

The flow repairs hold after clock tree synthesis and after global routing,
but not after detailed routing. A register that drives an output through the
output buffer alone loses 10 to 17 ps of hold slack at BC between the
estimate after global routing and the extracted routed design, so
``HOLD_SLACK_MARGIN`` makes the repair aim 20 ps above zero.

An SDC gives one minimum delay for both corners. At the slow corner (WC) the
trees are longer and the registers slower, so there the 155 ps is
pessimistic, and a register fed from an input through little logic gets a
hold buffer or two at WC.

The port delays are counted from the clock edge at ``i_clk``, and the routed
design is timed with its propagated clock tree. A unit's own tree, about 250
to 350 ps at WC in these units, is therefore spent out of the 937.5 ps of every
register-to-output path, while an input-to-register path gains it. An output
behind more than about 500 ps of logic after its register can pass with
ideal clocks after floorplanning and then fail once the clock tree is built.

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

``fol_out``, ``fol_jobq`` and ``fol_spill`` are laid out with the budget
above (minimum port delays of ±155 ps and a hold margin of 20 ps) and pass
``make pnr`` and ``make pnr-gate``. ``fol_jobq`` was laid out from its
present sources, after its split into ``fol_jobq``, ``fol_jobq_head`` and
``fol_jobq_decode``, and ``fol_spill`` from its present sources, with the
spill write path sized for a burst end in every slot. ``fol_ilv`` passes both
targets with the earlier minimum port delays of ±62.5 ps.

The figures below were measured by the check of ``make pnr``. ``fol_out``
ran with three threads (``PNR_CORES=3``) on six of the eight cores of a
machine at a load of about 5, and ``fol_jobq`` with four threads on eight
cores at a load of about 4. The run time of ``fol_ilv`` was taken with two
threads on a machine shared with other jobs at a load of 12 to 30 on 8 cores,
so it is several times what an idle machine needs. ``fol_spill`` ran with
four threads beside a two-core CI run, a two-core ``make synth`` and a
two-core load test, at a load of about 10 on 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Figure
     - fol_out
     - fol_ilv
     - fol_jobq
     - fol_spill
   * - Setup slack, WC
     - 81.1 ps, ``o_comp_head[3]`` register to ``o_res_ready``
     - 3.4 ps, ``i_job[14]`` to ``g_r[1]``
     - 19.9 ps, bank RAM row register to ``o_llr_rd_data[1]``
     - 34.8 ps, ``u_wr.beat_r[0]`` to ``o_w[41]``
   * - Setup slack, BC
     - 493.2 ps, ``i_cfg[3]`` to ``o_res_ready``
     - 362.3 ps, ``u_ext_ram`` macro read data to ``o_apri_rd_data[4]``
     - 373.6 ps, bank macro read data to ``o_llr_rd_data[1]``
     - 459.6 ps, ``u_wr.beat_r[0]`` to ``o_w[41]``
   * - Hold slack, WC
     - 48.3 ps, ``i_b_valid`` to ``state_r[3]``
     - 56.5 ps, ``ext_wr_data_r[0]`` to ``u_ext_ram`` macro write data
     - 58.1 ps, ``i_r[26]`` to ``u_head.u_fetch.hdr_r[2][23]``
     - 66.7 ps, ``i_tok[497]`` to ``o_tok[497]``
   * - Hold slack, BC
     - 6.5 ps, ``state_r[3]`` to ``o_evt_job_done``
     - 3.6 ps, ``ext_wr_data_r[0]`` to ``u_ext_ram`` macro write data
     - 21.3 ps, ``u_decode.o_dec_job[40]`` register to ``o_dec_job[40]``
     - 32.8 ps, ``b_word_r[6]`` to ``u_ring`` macro write data
   * - Die size, core utilization
     - 33.88 × 33.88 µm, 46.4 %
     - 111.08 × 111.08 µm, 41.3 %
     - 90.88 × 90.88 µm, 41.4 %
     - 123.27 × 123.27 µm, 43.6 %
   * - Standard cells
     - 3,512 cells, 466.3 µm²
     - 29,982 cells, 3,983.8 µm²
     - 11,298 cells, 1,563.1 µm²
     - 38,231 cells, 4,862.5 µm²
   * - Macros
     - none
     - 9 × ``fakeregfile_32x46``, 919.3 µm²
     - 20 × ``fakeram7_64x25`` and 2 × ``fakeram_64x20``, 1,692.4 µm²
     - 11 macros, 1,530.0 µm²
   * - Power, WC and BC
     - 0.532 mW and 0.850 mW
     - 20.458 mW and 22.648 mW
     - 23.216 mW and 24.042 mW
     - 15.110 mW and 17.542 mW
   * - Router DRC violations, unrouted nets
     - 0 and 0
     - 0 and 0
     - 0 and 0
     - 0 and 0
   * - Run time, peak memory
     - 8.0 min, 3.2 GB
     - 198.8 min, 9.0 GB
     - 17.0 min, 5.2 GB
     - 55.5 min, 12.4 GB
   * - ``make pnr-gate`` on the routed netlist
     - 11 one-bit outputs known in every cycle after reset, pass (``o_aw``
       and ``o_w`` unknown, not judged)
     - 6 one-bit outputs known in every cycle after reset, pass
     - 10 one-bit outputs known in every cycle after reset, pass (6 bits of
       ``o_llr_rd_data`` unknown, not judged)
     - 12 one-bit outputs known in every cycle after reset, pass (``o_aw``
       and ``o_w`` unknown, not judged)

The tightest setup path of ``fol_out`` is ``o_res_ready``, which depends on
the ring state and on ``i_quiesce`` and the ring size in ``i_cfg`` through
logic alone. Its tightest hold path at BC runs from a register through one
hold buffer and the output buffer. Its utilization is above the common 40 %
because the die is sized from the synthesized cells, before clock tree
synthesis adds its 448 hold buffers.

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

Hold buffers
~~~~~~~~~~~~

The table gives the hold buffers that the flow inserted with the earlier
minimum port delays of ±62.5 ps, with ±205 ps and no hold margin, and with
the present ±155 ps and the 20 ps margin. Clock tree synthesis inserts them.
The repair after global routing found no further hold violation in
``fol_spill``, ``fol_siso``, ``fol_out`` and ``fol_jobq``.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - ±62.5 ps
     - ±205 ps
     - ±155 ps, 20 ps margin
   * - fol_out
     - none recorded
     - stopped at the platform limit of 20 % of the instances (658 buffers)
     - 448
   * - fol_spill
     - 7,471, with the buffer limit raised to half the instances
     - 212
     - 3,272
   * - fol_siso
     - about 1,400
     - 218
     - not laid out
   * - fol_ingress
     - none recorded
     - 739
     - not laid out
   * - fol_regs
     - 698
     - not laid out
     - not laid out
   * - fol_ilv
     - about 1,400
     - not laid out
     - not laid out
   * - fol_jobq
     - none recorded
     - not laid out
     - 551

A unit with a short clock tree needs many hold buffers for its size. The
tree of ``fol_out`` is two to three buffers deep, with a leaf on the worst
hold path at 68 ps at BC, so its registers switch about 50 ps before the
figure assumes and its outputs take hold buffers. In ``fol_spill`` 708 of
the 3,272 hold buffers are driven straight from ``i_tok`` pins, because most
bits of the token reach the token register through no logic at all, and an
input may change 155 ps after the clock edge.

Units without a finished layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fol_ingress`` stopped in global routing with 176 overflows, all in the
4 µm channel between two ``fakeram7_64x256`` tiles of the context store
(about 33 × 47 µm each) whose pin edges the macro placer turned to face each
other, where their read data nets cross. It also misses the output budget by
125.6 ps after clock tree synthesis, on ``o_tok[695]``. The token channel
register ``tok_ch_r`` drives about 500 ps of select logic (eight gates) into
the output, behind a clock tree of 308 ps at WC. The output must come from a
register, which is an RTL change, and the tiles need fixed places as in
``fol_siso``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - State
   * - fol_siso
     - in detailed routing with the fixed macro places, with +385.2 ps of
       setup slack at WC after clock tree synthesis, +419.6 ps after global
       routing, 10,824 violations after the first routing pass and 1,698 after
       the second
   * - fol_regs
     - not laid out with the present budget. With ±62.5 ps it reached
       +102.1 ps of setup and +26.6 ps of hold slack after global routing.
   * - fol_ingress
     - stopped in global routing (above)
   * - fol_acq, fol_sync, fol_fade, fol_mf
     - not laid out

fol_siso floorplan
~~~~~~~~~~~~~~~~~~

The eight ``fakeregfile_32x46`` tiles of the alpha stores (6.08 × 16.8 µm)
have their 152 signal pins on one short edge, on M4 at about 0.1 µm pitch,
and obstruct M1 to M4 over the rest of the tile. The macro placer put three
tiles in a row at the bottom left with 4 µm between them (the two halos),
two of them with their pins facing the back of the next tile, so every net
of those two pin edges had to leave a channel 4 µm wide with no cells in it.
``syn/pnr_macros_fol_siso.tcl`` places the tiles instead in two columns at
the left and right core edges, four a column spread over the height, with
their pins facing the core. The unit keeps the common utilization and
density, so its die stays 116.9 µm square.

The channel is not the main source of the routing violations. Global routing
has no overflow on any layer with either placement (M2 and M3 are the
busiest at 34 % and 31 %), and the first detailed-routing pass ended with
10,824 violations on the fixed places, against 11,200 on the placer's, and
the second with 1,698 against 1,750. That run was stopped in its third
pass, so fol_siso has no finished layout. The earlier run stalled at about 1,400
violations in its third pass. Where the remaining violations
lie has not been read, because the router writes its report only every fifth
pass. If they sit in the add-compare-select datapath, a lower
``PLACE_DENSITY`` or ``CORE_UTILIZATION`` for ``fol_siso`` is the next
floorplan change to try.

What the layout does not cover
------------------------------

- The top level is not assembled from the unit layouts, so the clock skew
  between units and the wires between them are not timed. The port budget
  leaves them 40 % of the period (15 % across a unit's input-to-output path).
- The minimum port delays are one figure for every unit and both corners,
  taken from the earliest leaf of a long tree. A unit with a short tree
  (``fol_out``) holds its outputs that long only with hold buffers, and the
  figure has been checked on ``fol_out``, ``fol_jobq`` and ``fol_spill``
  alone.
- ``fol_ilv`` was laid out with the earlier minimum delays of ±62.5 ps.
- ``make pnr-gate`` runs the reset check on a routed netlist from X. It
  holds every data input at 0 during and after reset and checks every
  one-bit output in the eight cycles after reset. Multi-bit outputs are
  listed but not judged. It has been run on ``fol_out``, ``fol_ilv``,
  ``fol_jobq`` and ``fol_spill``.
