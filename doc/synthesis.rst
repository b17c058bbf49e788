Synthesis
=========

Foligno-RX is synthesized for ASAP7 with the stock OpenROAD-flow-scripts
(ORFS) at 320 MHz, one clock of 3,125 ps. Every RAM wrapper above 4,096 bits
is mapped to the platform's memory macros, and everything else becomes
standard cells. ``make synth`` first takes the RAM inventory of both builds
against the 160,000-bit SRAM budget. It then synthesizes the default build and
the lean build (``FADE_EN = 0``, ``MAXSTAR_EN = 0``) and reports standard-cell
area and the worst setup paths of every unit at the slow corner. The target
fails if the budget is exceeded, if a flop array of 512 bits or more sits
outside the wrappers, if any setup slack is negative, or if a tool or report
does not finish.

Running the flow
----------------

You need Yosys with ``read_slang``, OpenROAD, Python 3 and an ORFS checkout
with the ASAP7 platform, named by ``FLOW_HOME``.

.. code-block:: text

   make ram-report                  # RAM inventory only, about 30 s
   make synth                       # inventory, then both builds
   make synth FOL_BUILDS=default    # inventory, then one build

The two builds are synthesized side by side. Each takes 15 to 17 minutes and
about 1 GB on one core, most of it in ABC technology mapping. The whole
design is synthesized in one run, because at about 290,000 cells it is still
quick enough on an 8-core machine. Every file below is written to
``build/synth/``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``ram_report.txt``
     - RAM wrapper instances of both builds, logical and macro-rounded bits,
       budget verdict
   * - ``area_<build>.txt``
     - standard-cell count and area and macro area by unit
   * - ``timing_<build>.txt``
     - worst setup slack by unit and by instance, the five worst endpoints of
       every unit, and every failing register with its worst start point
   * - ``paths_<build>.txt``
     - the full worst path of every unit
   * - ``stat_<build>.txt``
     - the Yosys cell statistics by module
   * - ``orfs_<build>.log``, ``report_<build>.log``
     - flow and report logs, with the ORFS work area in ``orfs/``

The flow settings are in ``syn/config.mk``: the slang front end with
``SYNTH_ARGS = -noabc``, hierarchical synthesis with every module kept so
that area can be split by unit, the slow corner (WC) for synthesis and both
WC and BC corners defined for timing. ``make synth`` passes the source tree
and the build to it, and you can call the flow directly in the same way:

.. code-block:: text

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk \
     FOL_BUILD=lean WORK_HOME=$PWD/build/synth/orfs synth

Memory macros
-------------

``fol_ram_sp`` and ``fol_ram_1r1w`` keep their behavioral arrays for
simulation, lint and ``make elab``. The macro mapping is compiled only when
``FOL_ASAP7_MACROS`` is defined, which ``syn/config.mk`` and the wrapper test
do. A wrapper of 4,096 bits or less stays in flops in every build.

A single-port wrapper is tiled in depth and width from one ``fakeram`` shape.
Of the fifteen shapes, the one with the fewest macro bits is used, and among
equals the one with the fewest macros. The ``fakeram`` macros have no write
mask, so every word has a row of its own.

A one-read one-write wrapper uses a ``fakeregfile`` shape. These macros have
a bit write mask, so narrow words are packed several to a row, and a write
drives only its own lane's mask bits. Any word count that fits the row can be
chosen. The row address is the word address divided by that count, computed
as a multiply by the reciprocal rounded up to enough fraction bits to be
exact for every address of the port, and the lane is the remainder. A
power-of-two count reduces to an address slice. The shape and packing with
the fewest macro bits are used, then the fewest macros.

``syn/ram_report.py`` searches the shapes in the same order with the same
tie rule, so its mapping column is what the flow instantiates. The wrapper
test (``dv/tests/ram``) checks that for every wrapper size of the design and
one power-of-two packing. It elaborates the mapped wrapper on macro models
written for the test, finds the expected macro in every tile, and compares
random reads and writes with a Python memory on every cycle.

Note the following about the mapped wrappers, because the behavioral model
cannot show them:

- The read data of a tiled wrapper is selected by the tile row and lane
  registered at the last read. The mapping therefore relies on a macro
  holding its output until its next read, as the behavioral array and the
  test's macro models do. The platform's placeholder macros define no
  behavior for this.
- A read of the word written in the same cycle returns the old word in the
  behavioral ``fol_ram_1r1w``. The placeholder register file does not define
  this case either, so a unit must not depend on it, and the wrapper test
  does not exercise it.
- The divider of a packed register file lies in the read and write address
  paths. In the extrinsic store it is a 12-bit multiply by 4,682 (seven words
  a row).
- The gate-level test of the synthesized netlist, which belongs to the layout
  sign-off, has not been run.

Constraints
-----------

``syn/constraint.sdc`` holds one clock and separate maximum and minimum
delays on every port. It has no timing exception. The quasi-static profile and
configuration registers could take multicycle paths, but no path through them
fails, so none is declared.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Constraint
     - Ports
     - Value
   * - Clock ``core_clock``
     - ``i_clk``
     - 3,125 ps
   * - Input delay, maximum
     - every input but ``i_clk``
     - 781.25 ps (25%)
   * - Input delay, minimum
     - every input but ``i_clk``
     - 62.5 ps (2%)
   * - Output delay, maximum
     - every output
     - 781.25 ps (25%)
   * - Output delay, minimum
     - every output
     - 0 ps

Timing is taken from the synthesized netlist with ideal clocks, pin loads
only and no wire parasitics, and the input ports are driven ideally. Layout
will therefore lose some of the slack shown below. The macro libraries have
one timing view, which is used at both corners. ``i_rst_n`` is timed like
any other input. Its paths are listed apart in ``timing_<build>.txt`` so that
they do not hide the data paths into the same registers.

Results
-------

RAM inventory
~~~~~~~~~~~~~

Measured by ``make ram-report`` (and the first step of ``make synth``). The
default and the lean build have the same RAMs.

.. list-table::
   :header-rows: 1
   :widths: 11 27 8 13 9 21 11

   * - Unit
     - Wrapper instance
     - Ports
     - Words × bits
     - Bits
     - Mapping
     - Bits after rounding
   * - fol_ingress
     - ``u_ctx_ram`` channel context
     - single
     - 128 × 512
     - 65,536
     - 4 × fakeram7_64x256
     - 65,536
   * - fol_spill
     - ``u_stage_ram`` soft-symbol staging
     - single
     - 256 × 96
     - 24,576
     - 3 × fakeram7_256x32
     - 24,576
   * - fol_spill
     - ``u_ring.u_ring_ram`` ring state and pending slots
     - single
     - 128 × 80
     - 10,240
     - 8 × fakeram_64x20
     - 10,240
   * - fol_jobq
     - ``g_bank[0].u_bank_ram`` working bank
     - single
     - 294 × 48
     - 14,112
     - 10 × fakeram7_64x25
     - 16,000
   * - fol_jobq
     - ``g_bank[1].u_bank_ram`` working bank
     - single
     - 294 × 48
     - 14,112
     - 10 × fakeram7_64x25
     - 16,000
   * - fol_jobq
     - ``u_queue_ram`` job queue
     - 1R1W
     - 64 × 40
     - 2,560
     - flops
     - 2,560
   * - fol_ilv
     - ``u_ext_ram`` extrinsic store
     - 1R1W
     - 2,088 × 6
     - 12,528
     - 10 × fakeregfile_32x46, 7 words a row
     - 14,720
   * - fol_ilv
     - ``u_dec_ram`` decision bank
     - 1R1W
     - 130 × 8
     - 1,040
     - flops
     - 1,040
   * - fol_ilv
     - ``u_chk.u_map_ram`` check map
     - 1R1W
     - 2,112 × 1
     - 2,112
     - flops
     - 2,112
   * - fol_siso
     - ``g_alpha[0]``, ``g_alpha[1]`` forward metrics
     - 1R1W
     - 2 × 64 × 80
     - 10,240
     - 2 × 4 × fakeregfile_32x46
     - 11,776
   * - fol_siso
     - ``g_buf[0]``, ``g_buf[1]`` input buffers
     - 1R1W
     - 2 × 32 × 13
     - 832
     - flops
     - 832
   * - Total
     -
     -
     -
     - 157,888
     -
     - 165,392

The logical total is 157,888 bits, within the 160,000-bit budget, and no flop
array of 512 bits or more sits outside the wrappers. After rounding to the
macro shapes, 158,848 bits are in macros, also within 160,000, and 6,544 bits
stay in flops. The budget is judged at the logical size. The macro figure is
reported against the same limit but not judged, and the flop arrays are not
SRAM.

Three RAMs round up, each for its own reason:

- A working bank word holds the eight LLRs of one 64-bit AXI beat, so it is
  48 bits wide. Two ``fakeram7_64x25`` side by side are the closest fit. The
  register files would need a 64-bit row for every 48-bit word (20,480 bits),
  because a row cannot hold a second word.
- The extrinsic store packs seven 6-bit words into each 46-bit row of
  ``fakeregfile_32x46``, which leaves 4 bits a row and 21 rows of the last
  macro unused. The best power-of-two packing, eight words into a 64-bit row,
  needs five ``fakeregfile_64x64`` (20,480 bits).
- A forward-metric word is 80 bits, wider than any register-file row, so it
  spans two 46-bit columns. A narrower word would mean a change to
  ``fol_siso``, which was left as it is.

The working banks were one-read one-write RAMs of five ``fakeregfile_64x64``
each, and the extrinsic store packed eight words a row in five
``fakeregfile_64x64``. That mapping held 173,568 bits in macros.

Standard-cell area
~~~~~~~~~~~~~~~~~~

Measured by ``make synth`` on both builds. Areas are in µm² from the cell
footprints. Macro area is the macros' own footprint and is the same in both
builds.

.. list-table::
   :header-rows: 1
   :widths: 20 14 16 16 14 20

   * - Unit
     - Cells, default
     - Cell area, default (µm²)
     - Macro area (µm²)
     - Cells, lean
     - Cell area, lean (µm²)
   * - fol_acq
     - 33,438
     - 4,094.5
     - 0
     - 33,438
     - 4,094.5
   * - fol_sync
     - 20,959
     - 2,548.0
     - 0
     - 20,628
     - 2,510.1
   * - fol_fade
     - 23,944
     - 2,938.5
     - 0
     - absent
     - absent
   * - fol_mf
     - 33,652
     - 4,081.9
     - 0
     - 33,652
     - 4,081.9
   * - fol_ingress
     - 11,327
     - 1,321.5
     - 6,224.4
     - 11,458
     - 1,338.6
   * - fol_spill
     - 24,732
     - 3,147.2
     - 1,530.0
     - 24,732
     - 3,147.2
   * - fol_jobq
     - 25,022
     - 3,487.8
     - 2,340.8
     - 25,002
     - 3,485.8
   * - fol_siso
     - 37,723
     - 4,686.3
     - 817.2
     - 36,393
     - 4,532.8
   * - fol_ilv
     - 25,077
     - 3,283.1
     - 1,170.4
     - 25,077
     - 3,283.1
   * - fol_out
     - 2,702
     - 396.0
     - 0
     - 2,702
     - 396.0
   * - fol_regs
     - 33,029
     - 4,232.0
     - 0
     - 33,185
     - 4,241.7
   * - fol_axi_wr_arb
     - 318
     - 28.6
     - 0
     - 318
     - 28.6
   * - fol_top glue
     - 33
     - 2.4
     - 0
     - 33
     - 2.4
   * - Total
     - 271,956
     - 34,247.9
     - 12,082.8
     - 246,618
     - 31,142.7

The lean build leaves out ``fol_fade`` and the max* table, which saves
3,105 µm² of standard cells. Its macro area is the same.

Setup timing at 320 MHz
~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth`` at the slow corner (SS, 0.63 V, 100 °C). Slack is
the worst over every endpoint in the unit.

.. list-table::
   :header-rows: 1
   :widths: 16 13 26 28 13

   * - Unit
     - Slack, default (ps)
     - Start point
     - End point
     - Slack, lean (ps)
   * - fol_acq
     - 1,360.2
     - ``u_acq/cyc_r[1]``
     - ``u_acq/energy_r[23]``
     - 1,360.2
   * - fol_sync
     - 1,572.9
     - ``u_sync/cyc_r[4]``
     - ``u_sync/v_re_r[14]``
     - 1,393.8
   * - fol_fade
     - 1,473.7
     - ``g_fade.u_fade/cyc_r[1]``
     - ``g_fade.u_fade/prod_rr_r[28]``
     - absent
   * - fol_mf
     - 769.1
     - ``u_mf/u_scale/amp_pos_r``
     - ``u_mf/et_prod_r[26]``
     - 769.1
   * - fol_ingress
     - 1,658.1
     - ``i_s_axis_tuser[1]``
     - ``u_ingress/u_fifo/slots_r[8][30]``
     - 1,652.8
   * - fol_spill
     - 1,975.4
     - ``i_m_axi_awready``
     - ``u_spill/u_wr/trk_r[156]``
     - 1,975.4
   * - fol_jobq
     - 1,846.3
     - ``i_m_axi_rvalid``
     - ``u_jobq/u_fetch/end_left_r[6]``
     - 1,846.3
   * - fol_siso
     - 1,194.3
     - ``u_siso/u_ctrl/o_cfg[56]``
     - ``u_siso/u_dp/cor_r[74]``
     - 1,394.5
   * - fol_ilv
     - 1,655.8
     - ``u_ilv/wr_top_r``
     - ``u_ilv/u_ext_ram`` macro ``wmask_in[12]``
     - 1,655.8
   * - fol_out
     - 1,853.9
     - ``i_m_axi_wready``
     - ``u_out/o_w[5]``
     - 1,853.9
   * - fol_regs
     - 1,081.3
     - ``u_acq/o_tok[697]``
     - ``u_regs/u_prof/o_hold_cnt[94]``
     - 1,081.3
   * - fol_axi_wr_arb
     - 2,190.4
     - ``i_m_axi_wready``
     - ``u_wr_arb/busy_r``
     - 2,190.4
   * - Output ports
     - 1,479.4
     - ``i_m_axi_bid[0]``
     - ``o_m_axi_bready``
     - 1,479.4

Every unit meets 320 MHz in both builds, with no negative slack anywhere, so
no timing exception is needed. The start and end points are those of the
default build. The tightest unit is ``fol_mf``, where the path runs from the
scale sign through the timing-error product. In ``fol_siso`` the worst default
path ends in the max* correction register and has 1,194.3 ps, and the worst
lean path, in the extrinsic output stage (``u_dp/u_out``), has 1,394.5 ps.
The worst ``fol_regs`` path starts in ``fol_acq``. The worst ``fol_ilv``
path ends at the lane mask of the extrinsic store, which one gate drives into
many macro pins. Its fanout is buffered only at placement, so that slack is
pessimistic.

What was not run
----------------

The following checks belong to later stages and were not run by
``make synth``:

- placement, clock tree, routing and the timing after them (``make pnr``)
- hold timing at the fast corner, which means little before the clock tree
  is built
- maximum transition and capacitance checks, which need the buffering that
  placement adds
- gate-level simulation of the synthesized netlist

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
     - 40 %, 4 % for ``fol_out``
     - every unit has close to 4,000 pins, because ``i_cfg`` carries the
       whole register set, and the die edge must hold them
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
the flow, has been laid out to the end. The runs of ``fol_siso`` and
``fol_ilv`` were started with the RTL changes above, and those of
``fol_jobq``, ``fol_spill`` and ``fol_regs`` have not been started. The
figures below were measured by the check of ``make pnr``. The run time was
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

The die of ``fol_out`` is set by its 3,957 pins, not by its cells. Its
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
- Every unit's ``i_cfg`` port carries the whole register set. Most of its
  bits are unused in any one unit, but each is a pin, and the pins set the
  die size of the small units.
- ``make pnr-gate`` runs the reset check on a routed netlist from X. It
  holds every data input at 0 during and after reset and checks every
  one-bit output in the eight cycles after reset. Multi-bit outputs are
  listed but not judged. It has been run on ``fol_out`` only.
