===================================
Wryneck-PF Synthesis and Timing
===================================

1. Flow
=======

The block is synthesized with the Yosys of the OpenROAD flow, which reads the
RTL through the slang front end and maps it onto the ASAP7 RVT standard cells
and the ASAP7 SRAM macros. The netlist is then timed with OpenSTA at the slow
and fast corners. Nothing is placed, so clocks are ideal and nets carry pin
loads only.

One module is synthesized and timed with the command below. ``DESIGN`` names
any module of ``rtl/wry.f`` and defaults to ``wry_top``.

.. code-block:: sh

   make synth DESIGN=wry_rowupd

A unit run alone sees only its own ports, so its register-to-register paths
are exact and its port paths depend on the port budgets of section 2. The
results of a run are written to ``build/syn/<module>/``. The run fails when
synthesis fails, when the netlist, the cell report or the check report is
missing, or when a timing summary line is missing at either corner.

The settings of the flow are listed below.

==================  ==========================================================
Setting             Value
==================  ==========================================================
Front end           slang, with ``SYNTHESIS``, ``WRY_ASAP7_MACROS`` and
                    ``WRY_ASAP7_CELLS`` defined and an unroll limit of 100,000
Cells               ASAP7 7.5-track RVT
Mapping corner      WC (SS, 0.63 V, 100 C)
Timing corners      WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 0 C)
Hierarchy           flattened
Logic mapping       ABC speed script at the clock period of the SDC
Parallel jobs       ``NUM_CORES`` from the environment, 2 if unset
==================  ==========================================================

The output files of a run are listed below.

======================  =======================================================
File                    Contents
======================  =======================================================
``summary.txt``         cells, area, macros, check problems, slack and TNS
``sta_WC.log``          slow-corner paths, worst paths by class, summary lines
``sta_BC.log``          fast-corner paths, worst paths by class, summary lines
``synth.log``           output of the synthesis step
``reports/``            cell statistics and the Yosys check report
``results/``            netlist (``1_2_yosys.v``)
======================  =======================================================

2. Constraints
==============

Every port is on ``clk_i``. The SDC (``syn/constraints.sdc``) is the one the
layout flow reads as well. Its values are listed below.

=====================  ========  ==========================================
Constraint             Value     Applies to
=====================  ========  ==========================================
Clock period           2500 ps   ``clk_i`` (400 MHz)
Clock uncertainty      50 ps     setup and hold
Input delay, maximum   625 ps    every input except ``clk_i``
Input delay, minimum   50 ps     every input except ``clk_i``
Output delay, maximum  625 ps    every output
Output delay, minimum  50 ps     every output
=====================  ========  ==========================================

The SDC has one exception. Paths from ``rst_ni`` are false, because the reset
is asynchronous and its release is synchronized inside the block.

The timing script (``syn/sta.tcl``) adds two more, which the layout flow does
not use. Reset nets are not buffered before placement, so every path through a
net whose name contains ``rst_n`` is false, and the recovery and removal
checks on the asynchronous ``RESETN`` and ``SETN`` pins are not made.

3. Paths by class
=================

Every endpoint is reported by its worst path, and the paths are grouped into
the classes below. The worst paths of each class are printed in the timing
logs with their slack, their logic levels (cells between the launching and
the capturing element) and the largest fanout along the path.

=============  ==============================================================
Class          From and to
=============  ==============================================================
internal       flop, latch or macro output to flop, clock gate or macro input
input          input port to flop, clock gate or macro input
output         flop or macro output to output port
feedthrough    input port to output port
=============  ==============================================================

Hold is checked with the full 50 ps uncertainty and no clock tree. At the fast
corner an ASAP7 flop has a clock-to-output delay of about 38 ps and a hold time
of about 9 ps, and the macros have a hold time of 50 ps. A flop that feeds
itself through its enable multiplexer (about 13 ps short), or a flop or input
that drives a macro pin directly (up to 50 ps short), therefore shows negative
hold slack before layout. Hold is repaired in layout by buffer insertion.

4. Macros
=========

Arrays over 4,096 bits are built from ASAP7 macros through the RAM wrappers
when ``WRY_ASAP7_MACROS`` is defined. The LEF and Liberty views of the three
macros below are listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, so
Yosys keeps the macros as black boxes and both timing corners read them.

==========================  =======  =====================================
Macro                       Wrapper  Use
==========================  =======  =====================================
``fakeram7_256x256``        1p       metadata data array
``fakeregfile_64x64``       1r1w     arrays of up to 64 words
``fakeregfile_128x64``      1r1w     arrays deeper than 64 words
==========================  =======  =====================================

``wry_ram_1p`` accepts only 256 x 256, and elaboration stops with an error for
any other shape. ``wry_ram_1r1w`` tiles an array in columns of 64 bits and in
rows of 64 words (for depths up to 64) or 128 words. Each row of macros has
its own read and write enables, decoded from the upper address bits, and the
read data is selected by the row of the last read. The write mask of the
padding bits in the last column is zero.

The wrapper pins are connected as listed below. The pin names were checked
against the LEF and Liberty views of the platform. Every enable is active
high.

==================  ======================  ==============================
Wrapper pin         ``fakeram7_256x256``    ``fakeregfile_*x64``
==================  ======================  ==============================
``clk_i``           ``clk``                 ``rclk``, ``wclk``
``ce_i``            ``ce_in``               (none)
``we_i``            ``we_in``               ``wen_in``
``re_i``            (none)                  ``ren_in``
``addr_i``          ``addr_in``             (none)
``raddr_i``         (none)                  ``raddr_in``
``waddr_i``         (none)                  ``waddr_in``
``wmask_i``         (none)                  ``wmask_in``
``wdata_i``         ``wd_in``               ``wdata_in``
``rdata_o``         ``rd_out``              ``rdata_out``
==================  ======================  ==============================

The three Liberty views share one set of figures at both corners. A read has
a clock-to-output delay of 218 ps, and every input has a setup and a hold time
of 50 ps.

Note the following differences between the macros and the simulation models
of the wrappers:

* ``fakeram7_256x256`` has no light-sleep pin, so ``ls_i`` is left
  unconnected in the ASAP7 build and light sleep has no effect there.
* The Liberty views give no function. The simulation models hold ``rdata_o``
  until the next read, which the macros are not known to do. The platform's
  behavioural model of ``fakeram7_256x256`` drives its output on a write as
  well. The logic must therefore take read data only in the cycle after the
  read.

5. Results
==========

Each unit was synthesized alone with ``make synth DESIGN=<unit>``. Its size is
listed below. Area includes the macros.

==============  =======  ==========  ======  ==================================
Unit            Cells    Area (um2)  Macros  Measured by
==============  =======  ==========  ======  ==================================
``wry_evin``      7,182       1,069       0  ``make synth DESIGN=wry_evin``
``wry_pctab``    47,636      10,273      18  ``make synth DESIGN=wry_pctab``
``wry_keyflt``   10,887       3,577       8  ``make synth DESIGN=wry_keyflt``
``wry_mdc``      84,683      36,020      17  ``make synth DESIGN=wry_mdc``
``wry_rowupd``   44,110       5,959       0  ``make synth DESIGN=wry_rowupd``
``wry_mdmem``    10,775       2,003       2  ``make synth DESIGN=wry_mdmem``
``wry_rank``    228,375      27,568       0  ``make synth DESIGN=wry_rank``
``wry_pfq``      47,623       6,196       0  ``make synth DESIGN=wry_pfq``
``wry_thr``       4,371         621       0  ``make synth DESIGN=wry_thr``
``wry_csr``      11,747       1,635       0  ``make synth DESIGN=wry_csr``
==============  =======  ==========  ======  ==================================

The worst slack of the same runs is listed below in picoseconds. The
register-to-register column holds the internal class of section 3, and the
levels are those of its worst path. The other columns cover every path of the
unit, including its ports.

===============  ========  ======  ========  ========  ========  ========
Unit             Setup WC  Levels  Setup WC  Setup BC  Hold WC   Hold BC
                 reg-reg           all       all       all       all
===============  ========  ======  ========  ========  ========  ========
``wry_evin``       1935.4      10    1167.8    1183.4       0.6     -13.2
``wry_pctab``      1064.9      20     336.6     814.0     -50.0     -50.0
``wry_keyflt``     1346.7      17     731.0    1115.2     -50.0     -50.0
``wry_mdc``         582.7      32     170.7     830.6       8.6     -47.6
``wry_rowupd``      954.4      29     954.4    1580.5      27.0      -1.0
``wry_mdmem``      1315.2      24     930.1    1397.9     -50.0     -50.0
``wry_rank``       1109.0      25     683.5    1197.2      -9.5      -5.5
``wry_pfq``        1402.5      23     751.6     990.2     -18.9     -12.7
``wry_thr``        1164.8      22     877.0    1382.2     -18.9     -19.2
``wry_csr``        1686.9      10     756.3     987.5       8.8     -13.1
===============  ========  ======  ========  ========  ========  ========

No path of these units fails setup at either corner. Every negative hold slack
is of the two kinds described in section 3.

``wry_rank`` is the largest unit, with 228,375 cells, of which 40,717 are
XNOR gates of the line and order comparisons and 4,544 are flops. Its
synthesis takes about 70 minutes, most of it in ABC.

6. Paths to fix
===============

No setup path over 2.5 ns was found. The paths below meet timing with the
least margin before placement, so they are the first to be checked once wires
are added.

* ``wry_mdc``, from ``s1_q[13]`` to the output ``pmu_o[1]``. The path has 34
  levels inside the unit and leaves 170.7 ps of the 625 ps output budget.
  The PMU output is not registered, so the counter logic of ``wry_csr`` adds
  to it at the top level.
* ``wry_pctab``, from ``s2_idx_q[1]`` to the outputs ``flt_insert_valid_o``
  (20 levels, 552.6 ps) and ``md_req_valid_o`` (20 levels, 716.1 ps). Both
  outputs are combinational, so their arrival of about 1.3 ns adds to the
  input logic of ``wry_keyflt`` and ``wry_mdc``.

7. Not run
==========

Place and route was not run. ``wry_combine`` and ``wry_top`` are not in the
tables above because their synthesis had not finished. Timing before placement
holds no wire delay and no clock tree, so these figures are not a sign-off.
