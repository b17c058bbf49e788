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

The input-to-output maximum delay is the one timing exception. Some outputs
depend on an input through logic alone (``o_res_ready`` of ``fol_out`` on
``i_quiesce`` and the ring size in ``i_cfg``). Such a path sits between the
output budget of one unit and the input budget of the next, and the two port
delays alone would leave it no time. The exception includes both port delays
and leaves 25 % of the period (781.25 ps) inside the unit, so a chain of three
units still leaves 15 % for the wires.

RTL changes for the port budget
-------------------------------

Two units had paths that fit the period in ``make synth`` but not the port
budget. Both were pipelined in the RTL. The slacks below are from the timing
report after floorplanning, with ideal clocks and no wires.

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
   * - fol_ilv
     - ``i_ext_wr_idx`` to the write mask of ``u_ext_ram``, through the
       snapshot select and the line mapping of the packed store
     - −1,167.1
     - The store's write port is registered, and inner-half reads are
       addressed from the read counter ``rd_idx_r`` instead of
       ``i_apri_rd_idx``. Assertions check that the two are equal on every
       read and that no read meets its own registered write.

After the ``fol_siso`` change, ``make test`` (``dv/tests/siso``) passes and
the worst accepted burst (K = 80, D = 8, P = 1) takes 11.84 cycles per
information bit per iteration, against the budget of 12. The
``dv/tests/ilv`` tests pass after the ``fol_ilv`` change. Of the
``fol_ilv`` slack, about 1 ns came from one gate driving 60 mask pins, which
placement buffers. The logic alone took about 1,060 ps from the input, where
an input may spend about 890 ps before the macro setup time.

Results
-------

Only ``fol_out``, the smallest unit with AXI ports, which served to bring up
the flow, has been laid out to the end. Runs of ``fol_siso`` and
``fol_ilv`` with the RTL changes above were started but did not finish in
the time they had, and ``fol_jobq``, ``fol_spill`` and ``fol_regs`` have no
finished layout either. The figures below were measured by the check of ``make pnr``. The run time was
taken on a machine shared with other jobs at a load of about 30 on 8 cores,
so it is several times what an idle machine needs.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - fol_out
   * - Setup slack, WC
     - 56.4 ps, ``o_comp_head[1]`` register to ``o_res_ready``
   * - Setup slack, BC
     - 439.7 ps, ``i_cfg[2128]`` to ``o_res_ready``
   * - Hold slack, WC
     - 19.6 ps, ``i_cfg[2159]`` to ``comp_addr_r[19]``
   * - Hold slack, BC
     - 24.6 ps, ``i_cfg[2159]`` to ``comp_addr_r[19]``
   * - Die size, core utilization
     - 102.80 × 102.80 µm, 4.8 %
   * - Standard cells
     - 3,759 cells, 482.7 µm²
   * - Macros
     - none
   * - Power, WC and BC
     - 0.520 mW and 0.826 mW
   * - Router DRC violations, unrouted nets
     - 0 and 0
   * - Run time, peak memory
     - 124.9 min, 5.2 GB
   * - ``make pnr-gate`` on the routed netlist
     - 11 one-bit outputs known in every cycle after reset, pass

That run predates the per-unit configuration ports. Its die was set by the
3,957 pins of the whole register set, not by its cells, and it has 418 pins
now (see the synthesis document, section Configuration ports). Its
tightest path is ``o_res_ready``, which depends on the ring state and
on ``i_quiesce`` and the ring size in ``i_cfg`` through logic alone.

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

The synthesis and floorplan steps of the two started units give these
figures. The slack is from the floorplan timing report, with ideal clocks, no
wires and the synthesized buffer chains, so it is no sign-off figure.

.. list-table::
   :header-rows: 1
   :widths: 16 14 18 18 14 20

   * - Unit
     - Cells
     - Cell area (µm²)
     - Macros
     - Core (µm²)
     - Setup slack after floorplan, WC (ps)
   * - fol_siso
     - 36,339
     - 4,496.7
     - 8 × fakeregfile_32x46, 817.2 µm²
     - 13,198.5
     - −2.7, a buffer chain on ``u_ctrl.o_cfg[56]`` to ``o_apri_rd_en``
   * - fol_ilv
     - 26,869
     - 3,424.8
     - 10 × fakeregfile_32x46, 1,021.4 µm²
     - 11,093.8
     - 92.3, ``i_ext_wr_idx[6]`` to ``pi_w_r[5]``

The ``fol_siso`` path is 175 ps of logic behind a chain of 18 buffers that
synthesis put on a net of about 180 loads. Placement rebuilds that net as a
tree. The ``fol_ilv`` path runs from the write index through the snapshot
select into the backward generator step. After placement, still with ideal
clocks, it has 27.0 ps, so it is the path to watch through clock tree and
routing.

What the layout does not cover
------------------------------

- The top level is not assembled from the unit layouts, so the clock skew
  between units and the wires between them are not timed. The port budget
  leaves them 40 % of the period (15 % across a unit's input-to-output path).
- No unit has been laid out with its own configuration port and the common
  40 % core utilization. The ``fol_out`` result above is from the earlier
  port, which carried the whole register set (3,957 pins), on a 4 % core.
- ``make pnr-gate`` runs the reset check on a routed netlist from X. It
  holds every data input at 0 during and after reset and checks every
  one-bit output in the eight cycles after reset. Multi-bit outputs are
  listed but not judged. It has been run on ``fol_out`` only.
