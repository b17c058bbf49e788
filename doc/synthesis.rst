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
   make synth NUM_CORES=1           # one thread a build
   make synth-unit UNIT=fol_jobq    # one unit as its own top
   make synth-unit UNIT=fol_regs UNIT_BUILD=lean

The two builds are synthesized side by side. Each takes 15 to 30 minutes,
depending on the load of the machine, and about 1.1 GB on one core, most of
it in ABC technology mapping. The whole design is synthesized in one run,
because at about 275,000 cells it is still quick enough. The timing report
runs OpenROAD on ``NUM_CORES`` threads, every core by default, so pass
``NUM_CORES=1`` to keep the whole target on two cores. Every file below is
written to ``build/synth/``.

``make synth-unit`` runs the same flow settings on one unit, with the unit
as the top and the lean parameters passed only to the units that have them.
It takes 5 to 10 minutes for a unit of about 30,000 cells and writes the
cell count, flop count, standard-cell and macro area and the worst setup
slack to ``build/synth_unit/<unit>_<build>/area.txt``. The unit's ports get
the same input and output delays as the block's ports.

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
do.

A single-port wrapper is tiled in depth and width from one ``fakeram`` shape.
Of the fifteen shapes, the one with the fewest macro bits is used, and among
equals the one with the fewest macros. The ``fakeram`` macros have no write
mask, so every word has a row of its own. A single-port wrapper of 4,096 bits
or less is mapped only when a shape tiles it with no spare bit, and otherwise
stays in flops.

A one-read one-write wrapper uses a ``fakeregfile`` shape. These macros have
a bit write mask, so narrow words are packed several to a row, and a write
drives only its own lane's mask bits. Any word count that fits the row can be
chosen. The row address is the word address divided by that count, computed
as a multiply by the reciprocal rounded up to enough fraction bits to be
exact for every address of the port, and the lane is the remainder. A
power-of-two count reduces to an address slice. When the last macro row
would hold 512 bits or fewer, those lines stay in flops inside the wrapper,
with the same lane masks and read timing. The shape and packing with the
fewest macro bits are used, then the fewest macros. A one-read one-write
wrapper of 4,096 bits or less stays in flops.

``syn/ram_report.py`` searches the shapes in the same order with the same
tie rule, so its mapping column is what the flow instantiates. The wrapper
test (``dv/tests/ram``) checks that for every mapped wrapper size of the
design and one power-of-two packing. It elaborates the mapped wrapper on
macro models written for the test, finds the expected macro in every tile
and the flop tail where the report expects one, and compares random reads
and writes with a Python memory in every cycle after a read. The whole block
also runs on the same macro models in ``make test`` (verification document).

Note the following about the mapped wrappers, because the behavioral model
cannot show them:

- The read data of a tiled wrapper is selected by the tile row and lane
  registered at the last read. The mapping needs the macro's output only in
  the cycle after a read, which is the read timing of every wrapper
  (architecture document, SRAM budget). The test's macro models show
  pseudo-random data in every other cycle, so the wrapper test fails if the
  mapping or a test relies on a held output.
- A read of the word written in the same cycle returns the old word in the
  behavioral ``fol_ram_1r1w``. The placeholder register file does not define
  this case either, so a unit must not depend on it, and the wrapper test
  does not exercise it.
- The divider of a packed register file lies in the read and write address
  paths. In the extrinsic store it is a 12-bit multiply by 4,682 (seven words
  a row).
- The macro libraries give every input pin 25 fF, which synthesis does not
  see when it buffers. The lane mask of a packed register file is therefore
  gated with each macro row's write enable, so that every mask pin has a
  driver of its own. Without it, one lane select drove 54 mask pins of the
  extrinsic store and the unit missed 320 MHz by 643 ps before placement.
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
   * - fol_spill
     - ``u_wr.u_hdr_ram`` header buffers
     - 1R1W
     - 8 × 231
     - 1,848
     - flops
     - 1,848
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
     - single
     - 64 × 40
     - 2,560
     - 2 × fakeram_64x20
     - 2,560
   * - fol_ilv
     - ``u_ext_ram`` extrinsic store
     - 1R1W
     - 2,088 × 6
     - 12,528
     - 9 × fakeregfile_32x46, 7 words a row, 462 bits in flops
     - 13,710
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
     - 159,736
     -
     - 166,230

The logical total is 159,736 bits, within the 160,000-bit budget, and no flop
array of 512 bits or more sits outside the wrappers. After rounding to the
macro shapes, 159,936 bits are in macros, also within 160,000, and 6,294 bits
stay in flops. The budget is judged at the logical size. The macro figure is
reported against the same limit but not judged, and the flop arrays are not
SRAM.

Three RAMs round up:

- A working bank word holds the eight LLRs of one 64-bit AXI beat, so it is
  48 bits wide. Two ``fakeram7_64x25`` side by side are the closest fit. The
  register files would need a 64-bit row for every 48-bit word (20,480 bits),
  because a row cannot hold a second word.
- The extrinsic store packs seven 6-bit words into each 46-bit row of
  ``fakeregfile_32x46``, which leaves 4 bits a row unused. Nine macros hold
  2,016 words, and the last 72 words sit in flops inside the wrapper. The
  best power-of-two packing, eight words into a 64-bit row, needs five
  ``fakeregfile_64x64`` (20,480 bits).
- A forward-metric word is 80 bits, wider than any register-file row, so it
  spans two 46-bit columns. A narrower word would mean a change to
  ``fol_siso``, which was left as it is.

The job queue fits two ``fakeram_64x20`` with no spare bit, and the macros
take far less area than 2,560 flops. The other arrays stay in flops because
no shape takes them within the 64 macro bits that are left: the check map
would need two ``fakeregfile_32x46`` (2,944 bits), the header buffers six
(8,832 bits), and the decision bank and each input buffer one (1,472 bits).

The working banks and the job queue were one-read one-write RAMs, the banks
on five ``fakeregfile_64x64`` each and the queue in flops, and the extrinsic
store packed eight words a row in five ``fakeregfile_64x64``. That mapping
held 173,568 bits in macros and 6,544 bits in flops.

Standard-cell area
~~~~~~~~~~~~~~~~~~

Measured by ``make synth`` on both builds of the present RTL, which passed
in both. Areas are in µm² from the cell footprints. Macro area is the macros'
own footprint and is the same in both builds.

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
     - 34,202
     - 4,270.3
     - 0
     - 34,202
     - 4,270.3
   * - fol_sync
     - 20,378
     - 2,552.4
     - 0
     - 20,331
     - 2,543.5
   * - fol_fade
     - 24,153
     - 3,022.1
     - 0
     - absent
     - absent
   * - fol_mf
     - 32,246
     - 3,994.2
     - 0
     - 32,246
     - 3,994.2
   * - fol_ingress
     - 13,591
     - 1,586.9
     - 6,224.4
     - 13,776
     - 1,620.5
   * - fol_spill
     - 35,515
     - 4,732.5
     - 1,530.0
     - 35,542
     - 4,737.2
   * - fol_jobq
     - 11,259
     - 1,522.5
     - 1,692.4
     - 11,313
     - 1,525.2
   * - fol_siso
     - 37,685
     - 4,677.0
     - 817.2
     - 36,232
     - 4,510.1
   * - fol_ilv
     - 29,747
     - 3,873.1
     - 919.3
     - 29,747
     - 3,873.1
   * - fol_out
     - 2,937
     - 415.0
     - 0
     - 2,937
     - 415.0
   * - fol_regs
     - 33,315
     - 4,232.7
     - 0
     - 33,127
     - 4,221.0
   * - fol_axi_wr_arb
     - 322
     - 28.8
     - 0
     - 322
     - 28.8
   * - fol_top glue
     - 33
     - 2.6
     - 0
     - 33
     - 2.6
   * - Total
     - 275,383
     - 34,910.2
     - 11,183.2
     - 249,808
     - 31,741.5

The lean build leaves out ``fol_fade`` and the max* table, which saves
3,168.7 µm² of standard cells. Of that, 1,453 cells (166.9 µm²) are the
max* table in fol_siso. fol_spill, fol_jobq and fol_regs differ by 27, 54
and 188 cells between the builds although their RTL is the same in both,
which is within the spread between runs of the flow (see Area before and
after the area review).

fol_spill holds the spill write path sized for a burst end in every slot.
Its eight header buffers in flops and its two response trackers add about
1,600 µm² to the unit, which took 24,451 cells and 3,123.9 µm² with two
header buffers and one tracker of eight writes.

Setup timing at 320 MHz
~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth`` on both builds of the present RTL at the slow
corner (SS, 0.63 V, 100 °C). Slack is the worst over every endpoint in the
unit.

.. list-table::
   :header-rows: 1
   :widths: 16 13 26 28 13

   * - Unit
     - Slack, default (ps)
     - Start point
     - End point
     - Slack, lean (ps)
   * - fol_acq
     - 1,037.9
     - ``u_acq/u_slot_input/o_cyc[1]``
     - ``u_acq/ref_energy_r[13]``
     - 1,037.9
   * - fol_sync
     - 1,358.2
     - ``u_sync/u_slot_input/o_cyc[4]``
     - ``u_sync/v_re_r[17]``
     - 1,353.0
   * - fol_fade
     - 1,529.0
     - ``g_fade.u_fade/u_slot_input/o_cyc[1]``
     - ``g_fade.u_fade/prod_ii_r[27]``
     - absent
   * - fol_mf
     - 789.3
     - ``u_mf/u_scale/amp_pos_r``
     - ``u_mf/ec_prod_r[28]``
     - 789.3
   * - fol_ingress
     - 1,654.2
     - ``i_s_axis_tuser[1]``
     - ``u_ingress/u_fifo/slots_r[8][30]``
     - 1,653.5
   * - fol_spill
     - 1,922.0
     - ``i_m_axi_awready``
     - ``u_spill/u_wr/hdr_trk_r[435]``
     - 1,917.3
   * - fol_jobq
     - 1,452.6
     - ``i_m_axi_rvalid``
     - ``u_jobq/g_bank[1].u_bank_ram/g_macro.g_tile_row[2].g_tile_col[0].g_fakeram7_64x25.u_macro/ce_in``
     - 1,452.6
   * - fol_siso
     - 1,114.2
     - ``u_siso/u_dp/s2_tag_r[21]``
     - ``u_siso/u_dp/cor_r[142]``
     - 1,330.2
   * - fol_ilv
     - 1,717.9
     - ``u_ilv/outer_r``
     - ``u_ilv/u_ext_ram/g_macro.g_tail.tail_rdata_r[40]``
     - 1,717.9
   * - fol_out
     - 1,890.9
     - ``i_m_axi_bid[0]``
     - ``u_out/o_aw[47]``
     - 1,890.9
   * - fol_regs
     - 1,358.8
     - ``u_acq/u_slot_input/o_tok[415]``
     - ``u_regs/u_prof/o_hold_cnt[71]``
     - 1,358.8
   * - fol_axi_wr_arb
     - 2,200.7
     - ``i_m_axi_wready``
     - ``u_wr_arb/busy_r``
     - 2,200.7
   * - Output ports
     - 1,479.4
     - ``i_m_axi_bid[0]``
     - ``o_m_axi_bready``
     - 1,479.4

Every unit meets 320 MHz in both builds, with no negative slack anywhere, so
no timing exception is needed. The start and end points are those of the
default build. The tightest unit is ``fol_mf`` (789.3 ps), where the path
runs from the scale sign through the carrier-error product. Next is
``fol_acq`` (1,037.9 ps), from the slot cycle count through the reference
energy of the floor. In ``fol_siso`` the worst default path runs through an
ACS unit into the max* correction register. The worst ``fol_regs`` path
starts in the slot input of fol_acq, because the profile hold counts
follow the front-end tokens. The worst ``fol_ilv`` path runs from the
half-iteration flag through the read address and the row divider of the
extrinsic store into the read register of its flop tail.

The worst fol_spill path runs from ``i_m_axi_awready`` into the push of a
header write awaiting its response. The busy lookup of fol_spill (16 queued
requests, the engine and 24 writes) is registered, and its path into that
register had 2,475.6 ps of slack in a run before the write priority waited
for room in the response trackers.

Area before and after the area review
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This table is the record of the area review below and does not give the
RTL of the tables above. It was measured by
``make synth-unit`` on each unit, on the RTL before the RAM mapping of the
inventory above and the changes of the area review, and on the RTL right
after them. Cell counts and areas are of standard cells, and macro area is
the macros' own footprint. fol_jobq, fol_spill and fol_ilv take no build
parameter and contain no fade logic, so one run stands for both builds.
fol_regs is unchanged, and the lean run of fol_siso was not repeated, so
their after columns repeat the before runs. The RTL of fol_siso is
unchanged too, but its two default runs differ by 615 cells (70 µm²), all
in ``u_dp.u_out``. That is the spread between runs of the flow, so smaller
differences in this table are not significant. The fol_siso
rows predate the loader change for the port budget, which adds 123 cells to
``u_ctrl`` (see the layout document, section RTL changes for the port
budget).

.. list-table::
   :header-rows: 1
   :widths: 12 9 11 11 12 12 11 11 11

   * - Unit
     - Build
     - Cells before
     - Cells after
     - Cell area before (µm²)
     - Cell area after (µm²)
     - Macro area before (µm²)
     - Macro area after (µm²)
     - Slack after (ps)
   * - fol_regs
     - default
     - 33,415
     - 33,415
     - 4,262.0
     - 4,262.0
     - 0.0
     - 0.0
     - 1,619.2
   * - fol_regs
     - lean
     - 33,208
     - 33,208
     - 4,239.0
     - 4,239.0
     - 0.0
     - 0.0
     - 1,659.8
   * - fol_jobq
     - both
     - 24,978
     - 11,140
     - 3,475.3
     - 1,508.7
     - 2,340.8
     - 1,692.4
     - 1,056.6
   * - fol_spill
     - both
     - 24,480
     - 24,480
     - 3,122.9
     - 3,122.9
     - 1,530.0
     - 1,530.0
     - 1,471.5
   * - fol_siso
     - default
     - 37,431
     - 36,816
     - 4,656.1
     - 4,585.8
     - 817.2
     - 817.2
     - 1,161.8
   * - fol_siso
     - lean
     - 35,804
     - 35,804
     - 4,471.9
     - 4,471.9
     - 817.2
     - 817.2
     - 1,208.1
   * - fol_ilv
     - both
     - 25,104
     - 29,541
     - 3,283.0
     - 3,846.1
     - 1,170.4
     - 919.3
     - 815.4
   * - Total
     - default
     - 145,408
     - 135,392
     - 18,799.3
     - 17,325.5
     - 5,858.4
     - 4,958.9
     -

Over the five units, cell area falls by 1,473.8 µm² (7.8%) and macro area by
899.5 µm². The job queue gives the whole saving: fol_jobq loses 1,966.6 µm²
of cells and 648.4 µm² of macros, while fol_ilv gains 563.1 µm² of cells for
the flop tail, the address divider and the mask gates, and loses 251.1 µm²
of macros.

Front-end budget
~~~~~~~~~~~~~~~~

The four front-end units (fol_acq, fol_sync, fol_fade and fol_mf) must
together stay within 111,993 cells in ``make synth``, and each must meet
320 MHz at the slow corner. In ``make synth`` of the present RTL (default
build) they take 110,979 cells, 1,014 within the budget, and every unit
meets 320 MHz.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Unit
     - Cells
     - Cell area (µm²)
     - Slack (ps)
   * - fol_acq
     - 34,202
     - 4,270.3
     - 1,037.9
   * - fol_sync
     - 20,378
     - 2,552.4
     - 1,358.2
   * - fol_fade
     - 24,153
     - 3,022.1
     - 1,529.0
   * - fol_mf
     - 32,246
     - 3,994.2
     - 789.3
   * - Total
     - 110,979
     - 13,839.0
     -

The margin of 1,014 cells is less than twice the 615 cells by which runs
of unchanged RTL have differed. fol_sync took 20,319 cells in the run before
this one on the same RTL. The run before the burst gain, the floor rules and
the shared slot input gave 110,135 cells.

While the two-stage acquisition was designed, each unit was measured by
``make synth-unit`` in the default build, and the table below keeps those
runs as the record of the change. The before columns are the RTL with the
single-stage acquisition and no lead mode. The after columns are the RTL
with the two-stage acquisition (the coherent hypothesis bank in fol_acq,
lead mode in fol_sync and fol_mf) and the fol_acq area changes listed
below. They predate the later changes to the level and floor rules of
fol_acq and the rounding functions of all four units, which were rewritten
to return once for the coverage counts. ``make synth-unit`` synthesizes
each unit as its own top with the block's port delays, while ``make synth``
keeps every unit as a module of the whole block, so the two sets of figures
cannot be compared cell for cell.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 15 15 15 15

   * - Unit
     - Cells before
     - Cells after
     - Cell area before (µm²)
     - Cell area after (µm²)
     - Slack before (ps)
     - Slack after (ps)
   * - fol_acq
     - 33,231
     - 33,499
     - 4,064.8
     - 4,130.4
     - 114.8
     - 517.7
   * - fol_sync
     - 20,578
     - 20,773
     - 2,498.6
     - 2,524.1
     - 761.5
     - 821.3
   * - fol_fade
     - 24,234
     - 24,234
     - 2,983.2
     - 2,983.2
     - 900.1
     - 900.1
   * - fol_mf
     - 33,717
     - 32,246
     - 4,075.6
     - 3,923.0
     - 581.2
     - 691.9
   * - Total
     - 111,760
     - 110,752
     - 13,622.2
     - 13,560.7
     -
     -

In those runs the four units were 1,241 cells within the budget, and every
unit met 320 MHz. fol_fade is unchanged. fol_mf is smaller because the
lead verification sum needs one narrow product where the old verification
test needed two wide ones.

As first written, the new fol_acq took 47,905 cells (5,842.4 µm², 543.9 ps
of slack), which put the four units 13,165 cells over the budget. Most of
the growth was in multipliers. The following changes bring it back to the
after column above, and the fol_acq unit test (``dv/tests/acq``) still
matches the model on every output token:

- One 25 × 16 multiplier serves every product of the statistic, one a
  cycle. These are the level and floor squares (cycles 1 and 2), the
  strong-signal factor 13 applied to L² − F² (cycle 4), X (cycle 9), the
  threshold product (cycle 10), the two halves of 13 X (L² − F²)
  (cycles 11 and 12) and the metric times L² (cycle 16). Each had a
  multiplier of its own before.
- The power of h = 0 is taken in cycle 10 by the +h power stage, which is
  idle in that cycle, so two power stages remain instead of three.
- The powers square the magnitude of Vq bit by bit with each cross term
  once at double weight, which needs about half the partial products of a
  general multiplier.
- The correlator forms each term as r or 3r with the sign of the code
  instead of multiplying by the code value.
- The search view is rebuilt combinationally from the slot input, which
  holds still for the whole slot, instead of being copied into a 416-bit
  register in cycle 0. Only the 4-bit code of the new sample is registered.

The burst gain of fol_sync and the floor rules of fol_acq (architecture
document, sections Burst gain and Early commits) were measured the same way,
by ``make synth-unit`` in the default build on the RTL before and after the
change. ``make synth`` was not run on them.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 15 15 15 15

   * - Unit
     - Cells before
     - Cells after
     - Cell area before (µm²)
     - Cell area after (µm²)
     - Slack before (ps)
     - Slack after (ps)
   * - fol_sync
     - 20,662
     - 20,687
     - 2,604.8
     - 2,604.1
     - 902.1
     - 929.2
   * - fol_acq
     - 33,358
     - 33,981
     - 4,171.8
     - 4,258.2
     - 488.8
     - 529.8

fol_sync gains 47 flops. As first written, with two 15 × 8 multipliers for
the sine and cosine and four 12 × 16 derotation multipliers in one cycle, it
took 22,822 cells (2,842.7 µm², 830.4 ps of slack), which would have used
the whole margin of the front-end budget. One gain multiplier now serves
the cosine and the sine in two cycles, and two derotation multipliers form
the cosine products and then the sine products, so the unit is back to its
size before the gain. fol_acq grows by 623 cells, about the spread between
runs of unchanged RTL, for the variable shift on the wide floor
accumulator, the rounding of the floor level and the drop test. Added to
the ``make synth`` figures above, the two changes leave the four units at
about 110,783 cells, 1,210 within the budget, an estimate and not a
measurement.

Area review
~~~~~~~~~~~

Each unit was reviewed against what it must store and compute. The cell
breakdowns below come from the Yosys statistics of the ``make synth-unit``
runs of that review (``synth_stat.txt`` in each run's ORFS reports), so they
describe the RTL of that time. In these runs every flop maps to ``DFFHQx4``
(0.364 µm²), and a flop array costs 5 to 7 cells and 0.7 to 0.85 µm² a bit
with its write decode and read multiplexer, against 0.05 to 0.07 µm² a bit
in a macro. The macros now hold 159,936 of the
160,000 bits, so no further array can move into macros without a cut
elsewhere.

fol_jobq
   The 64-entry queue held 2,560 flops (13,408 cells, 1,890 µm², over half
   the unit's cell area). It is now a single-port RAM on two
   ``fakeram_64x20``, and a push holds the head read off for one cycle. The
   working banks are single-port too. The fetch no longer keeps its own
   copy of the ring start, the ring start is added as a page number, and the
   header beats keep only the bits that ``fol_jobq`` reads (``HDR_READ_MASK``),
   so 91 header flops have no load and are removed. What remains is required:
   the channel of every queued entry in flops (448 bits and 64 comparators,
   so that an abort marks every entry in one cycle), the two bank job
   records, the order queue and the result register.

fol_regs
   The unit holds 4,790 flops (about 1,750 µm² of 4,262), and nearly all of
   them are software state that the register map or the front-end ports
   need: sixteen profile copies and the shadow (2,244 bits), the acquisition
   reference (512), the channel profile selects (384), the channel enables,
   overflow flags and reset strobes (3 × 128), the matched-filter
   coefficients (192), thirteen 32-bit and two 48-bit counters, and the
   holder counts. The rest is the APB read multiplexer over about 4,000
   bits of state and the write decode, so no cut was made. Sharing one
   incrementer and one decrementer among the sixteen holder counts, since at
   most one capture and one release arrive in a cycle, made
   ``fol_regs_prof`` 692 cells (42.7 µm²) larger than sixteen 8-bit
   counters with their own adders, because of the two 16:1 count selects
   and the write steering, and was not kept. The event counters keep their own incrementers, because the
   register map counts every event in its own cycle, including the cycle of
   a clearing write.

fol_spill
   No cut was made. The unit holds the front-end token for one slot (704
   flops, the 512-bit context record included), because fol_ingress
   writes the record back in the slot after fol_spill. It also holds the
   profile fields of the burst, the 16-entry write queue, the eight header
   buffers (8 × 231 bits, in flops inside their RAM wrapper), the write
   engine's copy of the header it sends, the two response trackers (24
   writes, and 10 headers with their job fields), and the spill error flag
   of every channel (128 bits). The staging and ring-state RAMs
   are macros with no spare bit.

fol_ilv
   The check map (2,112 × 1) and the decision bank (130 × 8) are flop arrays
   of 13,972 and 5,682 cells (1,800 and 790 µm²), about 80% of the unit's
   cell area. The extrinsic store now keeps its last 72 words in 462 flops
   so that the job queue fits the macro budget, which adds cells here and
   removes many more in fol_jobq. The read and write QPP generators run in
   different directions at once and cannot share their adders.

fol_siso
   Reviewed on paper and in synthesis only, because its RTL is not changed in
   this round. The eight ACS units take 616 µm², which is what the trellis
   needs. The output stage (``u_dp.u_out``, 12,098 cells, 1,480 µm²) has one
   pipeline for inner steps and one for outer steps, and only one of them
   works in a half-iteration. The two input buffers (2 × 32 × 13) are flop
   arrays of 634 µm² together, and the forward-metric RAMs round 10,240 bits
   up to 11,776 because an 80-bit word spans two 46-bit columns. The max*
   correction costs 1,627 cells (184.2 µm²), the difference between the
   default and the lean build.

Configuration ports
~~~~~~~~~~~~~~~~~~~

Every unit takes on ``i_cfg`` a struct of only the configuration fields it
reads, formed in fol_top from the register set (see the microarchitecture
document, section Configuration). Before, every unit took the whole
register set (``cfg_t``, 3,679 bits). The table gives the input and output
bits of every unit elaborated as its own top, measured with ``make pins``
(Yosys ``read_slang`` and ``stat`` of the input and output ports). The
before column is the RTL just ahead of the change. Each slot-pipeline unit
has 3 more output bits and fol_ingress, fol_acq, fol_sync, fol_fade, fol_mf
and fol_spill 3 more token input bits, because the token now carries the
channel's profile select (``prof_sel``). fol_regs still drives the whole
register set, and fol_ilv takes no configuration, so neither changed.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12

   * - Unit
     - Inputs before
     - Inputs after
     - Outputs before
     - Outputs after
     - Total before
     - Total after
   * - fol_regs
     - 119
     - 119
     - 3,975
     - 3,975
     - 4,094
     - 4,094
   * - fol_ingress
     - 4,553
     - 1,391
     - 720
     - 723
     - 5,273
     - 2,114
   * - fol_acq
     - 4,386
     - 1,890
     - 710
     - 713
     - 5,096
     - 2,603
   * - fol_sync
     - 4,386
     - 746
     - 704
     - 707
     - 5,090
     - 1,453
   * - fol_fade
     - 4,386
     - 1,978
     - 704
     - 707
     - 5,090
     - 2,685
   * - fol_mf
     - 4,386
     - 2,418
     - 705
     - 708
     - 5,091
     - 3,126
   * - fol_spill
     - 4,408
     - 2,637
     - 891
     - 894
     - 5,299
     - 3,531
   * - fol_jobq
     - 3,828
     - 198
     - 287
     - 287
     - 4,115
     - 485
   * - fol_siso
     - 3,799
     - 152
     - 72
     - 72
     - 3,871
     - 224
   * - fol_ilv
     - 295
     - 295
     - 20
     - 20
     - 315
     - 315
   * - fol_out
     - 3,802
     - 263
     - 155
     - 155
     - 3,957
     - 418

Next steps
~~~~~~~~~~

The following cuts were left out of this round, either because they change
``cfg_t``, ``prof_t``, the front-end ports or the context record, which are
being redesigned, or because they need a proof or a review of their own.
The savings are estimates from the unit breakdowns, not measurements.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Change
     - Estimated saving
   * - fol_ilv
     - Replace the check map with an arithmetic test of the coefficients.
       Every accepted N is a multiple of 8, and then the polynomial is a
       bijection exactly when f1 is coprime to N and f2 is divisible by
       every prime factor of N. A GCD and a few modular steps can test that
       in some tens of cycles. The bijection proof and the checker tests
       would be redone against it.
     - 1,700 µm² of 3,283 in fol_ilv, 2,112 logical bits
   * - fol_regs and the front end
     - Read the profile copies once per slot from a 16 × 132 RAM instead
       of the 16:1 selects of up to 132 bits in fol_acq, fol_fade, fol_mf
       and fol_spill. In flops the copies cost the same, and three
       ``fakeram_32x46`` would take 4,416 macro bits that the budget does
       not have, so the saving is in the selects.
     - up to 150 µm² a consumer, about 500 µm² in all
   * - fol_regs and fol_ingress
     - Read the channel profile select once per slot from a 128 × 3 RAM in
       the slot pipeline, instead of the 128:1 select in fol_ingress. The
       acquisition reference is read in parallel by the correlator and must
       stay in flops.
     - about 50 µm²
   * - fol_spill and fol_ingress
     - Let fol_ingress write the context record back from the token that
       leaves fol_mf, one slot earlier, so that fol_spill keeps only the
       token fields it reads. This changes the hazard window of the slot
       pipeline.
     - about 600 flops, 250 µm²
   * - fol_siso
     - Run inner and outer output steps through one set of adders and
       maximum trees in ``u_out``, since the two halves never overlap.
     - 300 to 500 µm² of 1,480 in ``u_out``
   * - fol_jobq
     - Narrow the queue's ring offset to 15 bits, since an offset is always
       below the largest ring of 32,768 units. The queue is a macro, so this
       saves no area unless the entry drops to one 20-bit macro column.
     - none in area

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

``make synth-unit`` times a unit with its ports at the block's port delays,
not at the delays of the units it connects to.
