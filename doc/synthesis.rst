===================================
Wryneck-PF Synthesis and Timing
===================================

1. Flow
=======

Wryneck-PF is synthesized with the Yosys of the OpenROAD flow, which reads
the RTL through the slang front end and maps it onto the ASAP7 RVT standard
cells and the ASAP7 SRAM macros. The netlist is then timed with OpenSTA at the
slow and fast corners. Nothing is placed, so clocks are ideal and nets carry
pin loads only.

The whole block is synthesized and timed with the command below.
``NUM_CORES`` sets how many synthesis runs go at once and defaults to 2.

.. code-block:: sh

   make synth DESIGN=wry_top NUM_CORES=4

1.1 Top-level run
-----------------

The top is built from its units, and each unit keeps its own module in the
netlist. The steps below are run by ``scripts/synth.sh`` in this order.

====  =====================================================================
Step  Action
====  =====================================================================
1     ``wry_top`` is synthesized with the eleven units of ``WRY_UNITS`` as
      black boxes (``SYNTH_BLACKBOXES``). This leaves the reset
      synchronizer, the two clock gates and the gates between units.
2     The parameters of every unit instance are read from that netlist.
      Those declared in the unit's module header are passed to its run
      (``VERILOG_TOP_PARAMS``).
3     Every unit is synthesized flat in its own run, as by
      ``make synth DESIGN=<unit>``, up to ``NUM_CORES`` runs at a time and
      the largest units first.
4     The top netlist and the eleven unit netlists are joined into
      ``wry_top.v``. The parameter values on the unit instances are removed
      because OpenSTA does not read them.
5     ``wry_top.v`` is timed at both corners. The totals of cells, area and
      macros are the sums over the top and the units.
====  =====================================================================

A unit run stops at the netlist (``1_2_yosys.v``) of the flow and then times
it at both corners. A unit alone sees only its own ports, so its
register-to-register paths are exact and its port paths depend on the port
budgets of section 2. The top run times the paths between units with the
real logic on both sides.

The run fails when a synthesis run fails, when a netlist, cell report or
check report is missing, when a unit parameter is not a plain number, when
the joined netlist does not link, when a timing summary line is missing at
either corner, or when a pin of section 1.2 has no timed path.

1.2 Wrapper runs
----------------

A path between two units can be timed without the whole top. A
synthesis-only wrapper under ``syn/`` instantiates the units and is built by
the same five steps, from the units listed for it in ``syn/config.mk``
(``WRY_UNITS_<wrapper>``). Wrappers are not part of ``rtl/wry.f`` and are read
only when ``DESIGN`` names them.

``wry_syn_pctab_keyflt`` holds ``wry_pctab`` and ``wry_keyflt``, connected as
in ``wry_top``. Its ports are the ports of the two units that do not connect
to each other, and ``rst_ni`` drives both units directly.

.. code-block:: sh

   make synth DESIGN=wry_syn_pctab_keyflt

``wry_syn_evin_keyflt`` adds ``wry_evin`` in front of the PC table, so an L2
event is timed from the ports of the block (``ev_i``, ``ev_valid_i``) through
the intake and the PC table to the read address of the filter banks, which it
reaches in its own cycle.

.. code-block:: sh

   make synth DESIGN=wry_syn_evin_keyflt

``wry_syn_combine_pctab`` holds ``wry_combine`` and ``wry_pctab``, so the
key array address ``keys_rd_idx_o`` is timed from the flops of the combiner
into the key array macros of the PC table.

For every pin in ``WRY_THROUGH_<wrapper>`` (``u_keyflt/member_o`` and
``u_combine/keys_rd_idx_o*``) both
timing logs give the worst setup path through the pin twice. The first search
starts anywhere, and the second starts only at flops and macros. Inside the
top most inputs of the wrapper come from registers of other units (the
configuration from ``wry_csr``, for example) and not from ports with the full
625 ps input budget, so the second figure is the closer one.

1.3 Runs on a fixed commit
--------------------------

The checkout is shared with other work, and a unit run can take an hour, so
the runs of section 6 were made on a copy of one commit exported into a
build folder. ``WRY_REVISION`` names that commit in ``summary.txt``, because
git would otherwise describe the checkout that holds the copy.

.. code-block:: sh

   git archive <commit> | tar -x -C build/tree
   WRY_REVISION=<commit> make -C build/tree synth DESIGN=wry_combine

A top or wrapper run synthesizes again every unit except those named in
``WRY_REUSE``, whose netlist and summary already in ``build/syn/<unit>/`` are
joined as they are. The reused runs must come from the same commit, for
example from an unfinished top run, or from a commit whose RTL of that unit
and whose package widths are the same, as in section 6.7. Their own
summaries keep their revision.

.. code-block:: sh

   WRY_REUSE="wry_combine wry_pctab" make synth DESIGN=wry_syn_combine_pctab

1.4 Settings
------------

The settings of every run are listed below.

==================  ==========================================================
Setting             Value
==================  ==========================================================
Front end           slang, with ``SYNTHESIS``, ``WRY_ASAP7_MACROS`` and
                    ``WRY_ASAP7_CELLS`` defined and an unroll limit of 100,000
Cells               ASAP7 7.5-track RVT
Mapping corner      WC (SS, 0.63 V, 100 C)
Timing corners      WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 0 C)
Hierarchy           every unit flat, unit boundaries kept at the top
``SYNTH_ARGS``      ``-noabc``
Cell mapping        ABC speed script of the flow at 2500 ps
Temporary files     ``TMPDIR`` on a short path (ABC can hang on a long one)
==================  ==========================================================

Note that ``-noabc`` only drops the generic ``abc -fast`` pass of the Yosys
``synth`` command. The mapping onto cells is always done by the flow's own
ABC pass with the speed script, and that pass takes most of the run time of
the large units.

1.5 Choice of flow
------------------

The flow's own hierarchical mode (``SYNTH_HIERARCHICAL``) also keeps the
units, but it maps them one after another in a single Yosys process. Separate
runs map the units side by side, so the top run takes about as long as its
largest unit plus the timing of the joined netlist. Logic is not optimized
across unit boundaries in either mode.

The generic ABC pass was measured against ``-noabc`` on ``wry_mdmem`` and
``wry_csr`` of revision b519413, and on an uncommitted version of the
``wry_rank`` with 14-bit compares. The figures below are wall times of the
whole unit run on the shared build machine and slow-corner setup slack over
all paths.

==============  ===========  ==========  ==========  =========  ==========
Unit            Setting      Cells       Area (um2)  Setup WC   Wall time
==============  ===========  ==========  ==========  =========  ==========
``wry_mdmem``   ``-noabc``       10,775       2,003      930.1      184 s
``wry_mdmem``   generic ABC      10,555       1,980     1011.2      183 s
``wry_csr``     ``-noabc``       12,006       1,686      709.2      see below
``wry_csr``     generic ABC      12,220       1,702      769.1      see below
==============  ===========  ==========  ==========  =========  ==========

The Yosys step of ``wry_csr`` took 108 s with ``-noabc`` and 119 s with the
generic pass. On ``wry_rank`` the generic pass ran for 12 minutes and cut the
gates handed to the mapping pass from 227,989 to 211,357. That run was
stopped before the mapping finished, so its result is not known. The generic
pass gives the small units a little more slack, but it lengthens the unit
that sets the wall time of the top run, so ``-noabc`` is kept.

1.6 Output files
----------------

The results of a run are written to ``build/syn/<module>/``. The files are
listed below.

====================  =======================================================
File                  Contents
====================  =======================================================
``summary.txt``       cells, area, macros, check problems, slack, failing
                      endpoints by class, slack through the pins of section
                      1.2 (wrapper only) and the wall time of the run
``sta_WC.log``        slow-corner paths, worst paths by class, unit
                      boundaries, macro addresses, paths through pins and
                      summary lines
``sta_BC.log``        fast-corner paths, worst paths by class, macro
                      addresses, paths through pins and summary lines
``synth.log``         output of the synthesis run
``table.txt``         one line per unit and one for the top or wrapper
``<module>.v``        joined netlist of the top or wrapper
``units/``            unit parameters and the log of every unit run
``reports/``          cell statistics and the Yosys check report
``results/``          netlist of the run (``1_2_yosys.v``)
====================  =======================================================

2. Constraints
==============

Every port is on ``clk_i``. When ``wry_pfq`` is timed alone, its
``clk_gated_i`` port carries the same clock. The SDC
(``syn/constraints.sdc``) is read by synthesis for the top and for every
unit alone, and by the layout flow for every unit. The clock is given below.

=====================  ========  ==========================================
Constraint             Value     Applies to
=====================  ========  ==========================================
Clock period           2500 ps   ``clk_i`` (400 MHz)
Clock uncertainty      50 ps     setup, hold, recovery and removal
=====================  ========  ==========================================

2.1 Port budget
---------------

The logic outside a unit may use a quarter of the cycle before an input and
after an output. The budget below is set on every port except the clock and
is measured from the clock pin of one flop of the design (section 8.1), which
sees the clock edge of the port while clocks are ideal. The maximum values
are used for setup and the minimum values for hold.

=====================  ===========================  ===========================
Constraint             Value                        Applies to
=====================  ===========================  ===========================
Input delay, maximum   625 ps                       every input
Input delay, minimum   50 ps                        every input
Output delay, maximum  625 ps                       every output
Output delay, minimum  -50 ps                       every output
Driving cell           ``BUFx2_ASAP7_75t_R``        every input but ``rst_ni``
                                                    of a unit
Driving cell           ``DFFASRHQNx1_ASAP7_75t_R``  ``rst_ni`` of a unit
                       (``CLK`` to ``QN``)          (section 2.2)
Load                   2.4 fF                       every output
=====================  ===========================  ===========================

The load is about four inputs of ``BUFx2`` (0.58 fF each at the fast corner).
No input transition is given, so every driving cell is timed from a 0 ps
transition at its own input. The clock ports carry no driving cell and no
transition.
For setup, 1825 ps of the cycle are left inside a unit from an input to the
first flop or macro, or from the last flop or macro to an output, and 1200 ps
from an input straight to an output, each net of the uncertainty. A unit
timed alone gets the same setup budget on its own ports, so the paths of
section 6.2 between units are timed again in the top run.

The hold budgets compose across a unit boundary. An input assumes that a
value launched at an edge changes no earlier than 50 ps after it. The
minimum output delay of -50 ps asks every output to change no earlier than
50 ps after the edge plus the 50 ps uncertainty, that is 100 ps. For a path
from a flop of one unit to a flop of the next, the layout of the first unit
therefore delivers at least 100 ps at its output, and the layout of the
second meets hold as long as at least 50 ps arrive. The 50 ps between the
two cover the skew between the reference flops of the two units, and the
wire between the units only adds delay. The layout flow repairs both checks,
so every unit output carries hold buffers where its own path is shorter than
100 ps at the fast corner. Note that the 50 ps is an allowance and not a
measured skew. The top is not laid out, so neither that skew nor any path
between units is timed after layout.

2.2 Reset
---------

``rst_ni`` of the top is asynchronous and enters only the reset synchronizer
(``wry_rst_sync``, two flops). Paths from it are false, because its
assertion has no timing relation to the clock and the synchronizer takes up
the metastability of its release. This is the only exception on the reset.

The synchronizer output is launched by its second flop on ``clk_i`` and
drives the asynchronous reset or set pin of every reset flop of the block,
both in the glue of the top and through the ``rst_ni`` port of every unit.
Its release is timed like data. It must meet the recovery check before the
next edge and the removal check after the launching edge at every such pin,
both within one cycle, so that every flop leaves reset at the same edge.
The datasheet (*Wryneck-PF Interface and Method Datasheet*, section 1.1)
relies on this for every port to behave as out of reset from the third
rising edge after ``rst_ni`` rises.

A unit or wrapper timed alone sees the synchronizer output at its own
``rst_ni``. The port keeps the budget of section 2.1 and is driven by the
flop cell of the synchronizer, and OpenSTA checks recovery and removal at
both corners (``sta_recovery_removal_checks_enabled``). The maximum input
delay of 625 ps is left for the reset tree of the top between the
synchronizer and the unit, and the minimum of 50 ps is the earliest release
that the removal checks of the unit assume. The top is not laid out, so its
part of the tree is not timed against that budget.

The timing script (``syn/sta.tcl``) adds no exception of its own. Before
placement a reset net is not buffered, so one driver carries every reset pin
of the design. Its slew then lies far outside the Liberty tables, and the
recovery and removal figures before layout are extrapolations (section
6.11). In the top run that driver is the synchronizer flop with every reset
pin of the block as its load.

2.3 Other exceptions
--------------------

``scan_mode_i`` is held at 0 by case analysis. The input only opens the two
clock gates (``wry_clk_gate``) in scan test and must be tied low in
functional operation, so it has no functional path to time. Its path to the
test enable of the gates is left to the scan insertion flow.

2.4 Earlier constraints
-----------------------

The runs of sections 6.1 to 6.10 and 8.2 to 8.7 were made with earlier
constraints, which differ from those above in three ways. Paths from
``rst_ni`` were false in every design, and the timing script also made
every path through a reset net and every check at a ``RESETN`` or ``SETN``
pin false, so no recovery or removal check was made. The minimum output
delay was +50 ps, which with the uncertainty asked an output to hold for
0 ps after the edge while every input assumed 50 ps. The ports had no
driving cell and no load. The runs on the constraints above are those of
sections 6.11 to 6.15 and 8.8 to 8.10.

3. Paths by class
=================

Every path is put in one of the classes below, each timed as its own path
group. The worst paths of each class are printed in the timing logs, one per
endpoint, with their slack, their logic levels (cells between the launching
and the capturing element) and the largest fanout along the path.

=============  ==============================================================
Class          From and to
=============  ==============================================================
internal       flop, latch or macro output to flop, clock gate or macro input
input          input port to flop, clock gate or macro input
output         flop or macro output to output port
feedthrough    input port to output port
reset          input port, flop or macro output to ``RESETN`` or ``SETN``
=============  ==============================================================

In the reset class the setup lines are recovery checks and the hold lines are
removal checks, and the summary gives them as ``setup_reset`` and
``hold_reset``. ``make synth`` fails when a design has reset pins and either
check is missing at either corner. It does not check that every reset pin
has a check of its own.

Hold is checked with the full 50 ps uncertainty and no clock tree. At the fast
corner an ASAP7 flop has a clock-to-output delay of about 38 ps and a hold time
of about 9 ps, and the macros have a hold time of 50 ps. A flop that feeds
itself through its enable multiplexer (about 13 ps short), or a flop or input
that drives a macro pin directly (up to 50 ps short), therefore shows negative
hold slack before layout. A registered output is short by about 55 ps,
because the minimum output delay asks for 100 ps after the edge (section
2.1) and a flop with one inverter gives about 45 ps. Such paths are left to
the layout flow, which repairs hold by buffer insertion.

4. Unit boundaries and macro addresses
======================================

In the top and wrapper runs, the slow-corner log lists every output bus of
every unit with the worst setup path through it, over all path classes. Each
line gives the slack, the start and end points, and the cells of the path by
instance in path order, with one entry each time the path enters an instance.
For example, ``u_mdc:1 u_csr:1`` is a registered output of ``wry_mdc`` with
one inverter, followed by one cell in ``wry_csr``, and ``top`` stands for the
logic between the units. A bus whose paths all end in black boxes or
unclocked pins is listed as having no constrained path.

Both timing logs also list the worst setup path into the address pins of
every macro array, once from any start and once from the input ports, with
the 50 ps setup time of the macro included. The first is summarized as
``macro_address_slack`` and the second as ``macro_address_input_slack``. In
the top run the second search finds the addresses that an L2 event or another
port drives in its own cycle, and in a unit run it finds the unit inputs that
reach a macro address without a flop, such as ``keys_rd_idx_i`` of
``wry_pctab``.

5. Macros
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

6. Results
==========

6.1 Top run
-----------

The top was synthesized on revision 4730ad9 with the command below, on the
shared build machine (eight cores, 23 GB) while other builds were running.

.. code-block:: sh

   make synth DESIGN=wry_top NUM_CORES=4

The run finished in 8,653 s of wall time (2 h 24 min) and 10,620 s of
processor time. The largest process held 4.3 GB (the peak resident size
that GNU time reported for the run), and the processes of the run held at
most 4.4 GB together while it was sampled every 20 s. Four unit runs at a
time fit in the memory left by the other builds. More would not
shorten the run, whose length is set by the mapping of ``wry_combine`` and
``wry_rank`` (8,319 s and 7,465 s on a machine at a load average of 30 to
43). The RTL of ``wry_pctab``, ``wry_keyflt``, ``wry_mdc``, ``wry_pfq``,
``wry_thr`` and ``wry_combine`` changed after this revision. Every unit was
synthesized again in the top runs of revisions 0f57725 and c4076d2 (sections
6.6 and 6.7). ``wry_pfq``, ``wry_mdmem``, ``wry_csr`` and the top were run
once more on d65950c (section 6.7), and ``wry_combine`` alone on 347c61c
(section 6.8). The wrapper run of the PC table and filter in section 6.5 is
of the earlier revision 4887356.

The units of the run are listed below. Area includes the macros.

===============  ========  ==========  ======  ==============  =========
Unit                Cells  Area (um2)  Macros  Check problems  Wall time
===============  ========  ==========  ======  ==============  =========
``wry_rank``      113,822      13,692       0               0    7,465 s
``wry_combine``   123,069      20,640      22               0    8,319 s
``wry_mdc``        86,970      37,160      20               0    2,537 s
``wry_pctab``      58,027      12,262      19               0      346 s
``wry_pfq``        78,605       9,394       0               0    3,786 s
``wry_rowupd``     44,110       5,958       0               0    1,765 s
``wry_csr``        12,557       1,752       0               0      360 s
``wry_keyflt``     14,197       3,908       8               0      528 s
``wry_mdmem``      10,760       1,998       2               0      278 s
``wry_evin``        7,057       1,018       0               0      250 s
``wry_thr``         4,533         636       0               0      216 s
``wry_top``       553,746     108,428      71               0    8,653 s
===============  ========  ==========  ======  ==============  =========

The worst slack of the same runs is listed below in picoseconds. A unit
alone sees its ports with the budgets of section 2.1, and the top run times
the paths between units with the logic on both sides.

===============  ============  ================  ========  =======  =======
Unit                 Setup WC  Setup WC reg-reg  Setup BC  Hold WC  Hold BC
===============  ============  ================  ========  =======  =======
``wry_rank``            720.7            1135.4    1197.2     -9.5     -5.5
``wry_combine``         -99.7             306.9     769.9     -2.1    -51.9
``wry_mdc``             136.9             136.9    1098.1     -6.9    -47.6
``wry_pctab``           578.4             578.4    1130.7    -50.0    -50.0
``wry_pfq``             266.2             566.6     960.0    -18.9    -12.0
``wry_rowupd``          954.4             954.4    1580.5     27.0     -1.0
``wry_csr``             689.3            1734.4     954.5      1.1    -10.8
``wry_keyflt``          162.9            1227.9     703.0    -50.0    -50.0
``wry_mdmem``           733.8            1241.9    1030.9    -50.0    -50.0
``wry_evin``           1008.5            1942.2    1109.6      1.7    -19.2
``wry_thr``             952.8            1269.1    1416.1      8.8    -19.2
``wry_top``              -1.7              -1.7     954.5    -50.0    -51.9
===============  ============  ================  ========  =======  =======

The top fails setup at the slow corner by 1.7 ps on two paths, both from
``read_idx_q`` of ``wry_combine`` back into ``read_idx_q``. The path passes
the compare of the next-read selection and a buffer tree of 120 loads, and
ends in one ``AOI21x1`` cell that drives 32 loads with 151 fF. That cell
alone takes 972 ps with a 2,088 ps output slew, because the netlist is not
yet sized or buffered for load. Revision 0f57725 gave the combiner a second
copy of its read index, and the top runs that followed have no failing setup
path (sections 6.6 and 6.7). The ``-99.7`` ps of ``wry_combine`` alone is
the same index leaving through ``keys_rd_idx_o`` with the 625 ps output
budget, which the top replaces with the real path (section 6.2). Every
negative hold slack is of the kinds described in section 3 and is left to
the hold repair of the layout flow.

6.2 Paths between units
-----------------------

Every signal between units must be registered at its source or be timed
from flop to flop in the top run, where the boundary report of section 4
lists every output bus of every unit. That report is not available for this
revision (section 6.1). The crossings below leave their unit without a
register in the wrapper and unit runs. A slack is given where the logic on
both sides was timed together, at the slow corner in picoseconds, and a path
from a port of the block uses the 625 ps input budget. A slack into a macro
pin includes the 50 ps setup time of the macro.

=======================================  ======================  =========  ======  ==================================
Crossing (source unit)                   Into                     Slack WC  Levels  Run
=======================================  ======================  =========  ======  ==================================
``ev_o``, ``ev_valid_o`` (``wry_evin``)  filter read address        1148.9      11  ``wry_syn_evin_keyflt``, 61d5827
``ev_ready_o`` (``wry_pctab``)           ``wry_evin``               1675.2      15  ``wry_syn_evin_keyflt``, 61d5827
``member_o`` (``wry_keyflt``)            ``wry_pctab``               355.4      33  ``wry_syn_evin_keyflt``, 61d5827
``keys_rd_idx_o`` (``wry_combine``)      key array index flop         47.7          ``wry_top``, 4730ad9
``keys_rd_data_o`` (``wry_pctab``)       ``wry_combine``         not timed          ``wry_syn_combine_pctab``, not run
``acc_*_o`` (``wry_evin``)               ``wry_thr``             not timed          none
``md_req_o`` (``wry_pctab``)             ``wry_mdc``             not timed          none
``trig_o`` (``wry_pctab``)               ``wry_combine``         not timed          none
``pred_o`` (``wry_mdc``)                 ``wry_combine``         not timed          none
``pf_member_o`` (``wry_keyflt``)         ``wry_pfq``             not timed          none
=======================================  ======================  =========  ======  ==================================

An L2 event reaches the read address of the filter banks in its own cycle,
through the bypass of the empty skid buffer in ``wry_evin`` (4 cells), the
filter hash of ``wry_pctab`` (3 cells) and the read port selection of
``wry_keyflt`` (4 cells). The slack is 1148.9 ps at the slow corner and
1481.8 ps at the fast corner, so the path is not registered and the
key-to-prefetch latency stays at 12 cycles.

``keys_rd_idx_o`` is taken straight from the next-read selection of
``wry_combine``. In the top run of 4730ad9 it ends at the index register of
the key array in ``wry_pctab`` with 47.7 ps of slack at the slow corner, on
the same unsized 32-load cell as the failing path of section 6.1. The
remaining crossings of the table were not timed with both sides on the
current RTL.

The ``member_o`` figure is the path from ``cfg_i`` with the full input
budget. In the top the configuration comes from the registers of
``wry_csr``, and section 6.5 gives the path from flops.

6.3 Earlier unit runs
---------------------

The two units that had not finished in the top run were synthesized alone on
earlier revisions, with the results below. ``wry_rank`` read a checkout of
0c89e49 with uncommitted changes. ``wry_combine`` was run on an exported copy
of ce04f16, and its mapping pass took 2,725 s of the 3,771 s. Area includes
the macros.

===============  ========  =======  ==========  ======  =========
Unit             Revision    Cells  Area (um2)  Macros  Wall time
===============  ========  =======  ==========  ======  =========
``wry_combine``  ce04f16   123,095      20,666      22    3,771 s
``wry_rank``     0c89e49   113,822      13,692       0    5,399 s
===============  ========  =======  ==========  ======  =========

The worst slack of the same runs is listed below in picoseconds, with the
columns of section 6.1.

===============  ========  ================  ========  =======  =======
Unit             Setup WC  Setup WC reg-reg  Setup BC  Hold WC  Hold BC
===============  ========  ================  ========  =======  =======
``wry_combine``     184.4             502.2     771.1    -18.9    -51.7
``wry_rank``        720.7            1135.4    1197.2     -9.5     -5.5
===============  ========  ================  ========  =======  =======

Neither unit fails setup at either corner. The ``wry_combine`` flops that
drive the write data of its stream macros directly are short of hold by
51.7 ps at the fast corner, 1.7 ps more than the macro hold time.

6.4 wry_combine
---------------

An earlier run of ``wry_combine``, on a checkout of 88bd46c with uncommitted
changes, gave 122,491 cells and failed setup by 213.5 ps on three paths from
``pc_state_i`` to ``keys_rd_idx_o``. At ce04f16 no path from ``pc_state_i``
reaches ``keys_rd_idx_o``, and the unit meets setup at both corners. Commit
4795283 changed ``wry_combine`` again (triggers carry their generation). That
version was synthesized in the top run of section 6.1, and later versions in
sections 6.6 to 6.8. The worst slow-corner paths of ce04f16 by class are
listed below.

=============  ===========================  ==============================  =====  ======
Class          Start                        End                             Slack  Levels
=============  ===========================  ==============================  =====  ======
feedthrough    ``pred_i[586]``              ``keys_rd_idx_o[3]``            184.4       6
input          ``pc_state_i[899]``          ``pool_o[126]``                 212.2      34
output         ``trig_rd_ptr_q[1]``         ``keys_rd_idx_o[3]``            236.7      17
internal       ``u_cut.wr_idx_o[1]``        ``pool_o[126]``                 502.2      34
internal       ``u_cut.order_cand_q[825]``  ``u_cut.wr_stream_o[1001]``     686.2      34
=============  ===========================  ==============================  =====  ======

``keys_rd_idx_o`` is the read address of the key array of ``wry_pctab`` and
is not registered in ``wry_combine``. Its feedthrough and output paths
therefore continue into a macro address pin of ``wry_pctab``, which has a
setup time of 50 ps, and are timed here against the 625 ps output budget.

6.5 Member path
---------------

The filter answer ``member_o`` of ``wry_keyflt`` is not registered and is
used by the key decision in stage B of ``wry_pctab``.
``make synth DESIGN=wry_syn_pctab_keyflt`` timed it on revision 4887356,
which holds the withholding of new keys in stage B. The worst path through
``u_keyflt/member_o`` is listed below in picoseconds. The levels are those of
the slow-corner path, by instance in path order as in section 4.

=================  ========  ========  ======  =====================================
Start              Setup WC  Setup BC  Levels  Levels by unit
=================  ========  ========  ======  =====================================
flops and macros      605.7    1608.8      33  ``u_pctab:1 u_keyflt:22 u_pctab:10``
any (``cfg_i``)       355.4    1122.2      33  ``u_keyflt:24 u_pctab:9``
=================  ========  ========  ======  =====================================

The path meets setup at both corners. From flops, it starts at the insertion
register of ``wry_pctab`` (``flt_insert_o``), runs through the insertion
forwarding of the filter and reaches ``wry_pctab`` 1,423 ps after the clock
at the slow corner. In ``wry_pctab`` it takes 388 ps more through 10 cells to
an entry of the request queue (``u_reqbuf.req_q``). About 300 ps of the path
is the inverter after its first flop, which drives 16 loads before any
buffering, so the figure will change once the layout flow buffers that net
and adds wires. The
path from ``cfg_i`` assumes that the configuration arrives 625 ps after the
clock. In the top it comes from the registers of ``wry_csr``.

6.6 Top run of revision 0f57725
-------------------------------

The top was synthesized again on revision 0f57725, which gives
``wry_combine`` a second copy of its read index for the PC-state select, so
that the next-read compares start from a register with few loads. The run
used ``make synth DESIGN=wry_top NUM_CORES=4`` on the shared machine at a
load average of 20 to 30. Every unit finished, and the units are listed
below with slack in picoseconds.

===============  ========  ==========  ========  ========  =======  =======  =========
Unit                Cells  Area (um2)  Setup WC  Setup BC  Hold WC  Hold BC  Wall time
===============  ========  ==========  ========  ========  =======  =======  =========
``wry_rank``      113,822      13,692     720.7    1197.2     -9.5     -5.5    9,101 s
``wry_combine``   122,315      20,601     101.0     724.3     -1.7    -51.7   12,890 s
``wry_mdc``        87,060      37,277     299.9    1076.9     -6.9    -47.5    5,373 s
``wry_pctab``      53,582      11,683     464.6    1052.5    -50.0    -50.0      258 s
``wry_pfq``        80,548       9,473     297.5     954.4    -18.9    -12.1    5,505 s
``wry_rowupd``     44,110       5,959     954.4    1580.5     27.0     -1.0    1,261 s
``wry_csr``        12,557       1,753     689.3     954.5      1.1    -10.8      305 s
``wry_keyflt``     13,041       3,783     361.2     798.3    -18.9    -16.3      390 s
``wry_mdmem``      10,760       1,998     733.8    1030.9    -50.0    -50.0      209 s
``wry_evin``        7,057       1,018    1008.5    1109.6      1.7    -19.2      135 s
``wry_thr``         4,535         636    1001.0    1436.7      1.2    -19.2      122 s
===============  ========  ==========  ========  ========  =======  =======  =========

Every unit meets setup at both corners. The internal setup slack of
``wry_combine`` at the slow corner rose from 306.9 ps to 642.0 ps, and
``keys_rd_idx_o`` leaves it with 276.1 ps of its output budget, against
-99.7 ps before. The worst slow-corner path of the unit is now a
feedthrough with 101.0 ps. The joined top netlist of this run was timed
later, with a worst slow-corner setup slack of 127.3 ps (an input path) and
299.9 ps between registers, and 954.5 ps at the fast corner.
``wry_pctab`` and ``wry_mdc`` changed after 0f57725, and section 6.7 gives
the later runs.

6.7 Top run of revisions c4076d2 and d65950c
--------------------------------------------

The whole top was synthesized on revision c4076d2 in one run of
``make synth DESIGN=wry_top NUM_CORES=4`` on a copy of that commit (section
1.3), which took 4,412 s of wall time. Revision d65950c then changed the RTL
of ``wry_pfq``, ``wry_mdmem``, ``wry_csr`` and the wiring of ``wry_top`` (a
prefetch request held on the port at a sampled-mode entry, and bus errors
passed as a mask of partitions). Those three units and the top were
synthesized again on a copy of d65950c with the eight other unit runs of
c4076d2 reused (``WRY_REUSE``), whose RTL is the same in both revisions.
The units are listed below with slack in picoseconds. The wall time is
that of each unit in its run, with four units synthesized at a time in the
run of c4076d2 and three in that of d65950c.

===============  ========  ==========  ========  ========  =======  =======  =========  ========
Unit                Cells  Area (um2)  Setup WC  Setup BC  Hold WC  Hold BC  Wall time  Revision
===============  ========  ==========  ========  ========  =======  =======  =========  ========
``wry_rank``      113,822      13,692     720.7    1197.2     -9.5     -5.5    2,750 s  c4076d2
``wry_combine``   122,315      20,601     101.0     724.3     -1.7    -51.7    3,828 s  c4076d2
``wry_mdc``        88,563      37,646     184.5     984.5     -6.9    -47.6    1,223 s  c4076d2
``wry_pctab``      51,414      11,485     675.4    1027.8    -50.0    -50.0      248 s  c4076d2
``wry_pfq``        81,829       9,633     329.0     944.6    -18.9    -12.0      714 s  d65950c
``wry_rowupd``     44,110       5,959     954.4    1580.5     27.0     -1.0      350 s  c4076d2
``wry_csr``        12,288       1,725     665.1     949.5    -11.1    -11.9       45 s  d65950c
``wry_keyflt``     13,041       3,783     361.2     798.3    -18.9    -16.3      146 s  c4076d2
``wry_mdmem``      10,777       1,999     891.5    1049.6    -50.0    -50.0       37 s  d65950c
``wry_evin``        7,057       1,018    1008.5    1109.6      1.7    -19.2       73 s  c4076d2
``wry_thr``         4,535         636    1001.0    1436.7      1.2    -19.2       60 s  c4076d2
``wry_top``       549,845     108,194      81.0     949.5    -50.0    -51.7    1,331 s  d65950c
===============  ========  ==========  ========  ========  =======  =======  =========  ========

The joined top has no failing setup path at either corner. Its worst
slow-corner path runs from ``ev_i`` through ``wry_evin`` and ``wry_pctab``
into a write-mask pin of a filter macro, with 81.0 ps, and its worst path
between registers has 348.7 ps. The wall time of the top row covers the
three unit runs, the joining and the timing. The whole-top run of c4076d2
gave the same figures for the eight reused units and 549,388 cells, 81.0 ps
and 954.5 ps for the top, the same as the earlier join of units from
revisions 79c350f and b84715d, whose unit RTL is that of c4076d2.

``wry_combine``, ``wry_pctab``, ``wry_csr``, the package and the top changed
after d65950c (the trigger queue of the combiner, the key-list slot take,
the ``VERSION`` register and the ``SHED_BATCH`` counter), so these runs are
not of the present RTL. Of the changed units only ``wry_combine`` was
synthesized again (section 6.8).

A first run of ``wry_pctab`` for these runs failed setup by 349.7 ps at the
slow corner. A single unsized inverter drove 46 loads, most of them
write-mask pins of the history macros, whose input load the mapper does not
see, and it took 1.35 ns. The slot of the history ring that an access writes
was decoded from its entry's access count, read through the stage-B entry
select. The stream-end check was first cut to the entry in stage B, which
removed 32 subtractors on the same count and left -54.4 ps. The slot is now
read in stage A, with the count of an access in stage B to the same entry
taken over, and held in a flop, so the mask decode starts from a register.
The unit then meets setup with 675.4 ps.

6.8 wry_combine after the trigger queue change
----------------------------------------------

``wry_combine`` was synthesized alone at full size on revision 347c61c, whose
RTL of the unit is that of revision b01d27b, which CI ran (*Wryneck-PF
Top-Level Verification*, section 11.1), with ``make synth
DESIGN=wry_combine``. The change added the row turn, the key-slot take and
the trigger-queue count, and kept the separate read-index register of the
PC-state select. The run gave 122,404 cells and 20,550 um2 in 3,836 s of
wall time, beside other builds. No setup path fails at either corner. The
worst path of each class at the slow corner is listed below.

=============  ========================  ===========================  =====  ======
Class          Start                     End                          Slack  Levels
=============  ========================  ===========================  =====  ======
feedthrough    ``pred_i[588]``           ``keys_rd_idx_o[4]``         107.8       8
input          ``pc_state_i[1072]``      ``pool_o[1365]``             211.1      33
output         ``trig_rd_ptr_q[1]``      ``keys_rd_idx_o[4]``         241.0      18
internal       ``u_cut.wr_idx_o[5]``     ``pool_o[1365]``             561.9      33
=============  ========================  ===========================  =====  ======

At the fast corner the worst setup slack is 728.8 ps. Hold before layout is
-1.7 ps at the slow corner and -51.7 ps at the fast one, on the write data of
the stream macros as in section 6.4, and is left to the layout flow.

6.9 Top run of the first release candidate
------------------------------------------

The whole top of the first release candidate was synthesized in one run of
``make synth DESIGN=wry_top NUM_CORES=5`` on a copy of revision f068d2f,
whose RTL and flow files are those of c945bd1, with no unit netlist taken
from an earlier run. The run took 4,251 s of wall time on cores 2 to 7,
beside the two-core CI run and ``make test-all``. The units are listed
below with slack in picoseconds, and the wall time of each unit is that of
its part of the run, with five units synthesized at a time.

===============  ========  ==========  ========  ========  =======  =======  =========
Unit                Cells  Area (um2)  Setup WC  Setup BC  Hold WC  Hold BC  Wall time
===============  ========  ==========  ========  ========  =======  =======  =========
``wry_rank``      113,822      13,692     720.7    1197.2     -9.5     -5.5    2,300 s
``wry_combine``   122,815      20,573     -36.6     663.7     -1.7    -51.7    3,655 s
``wry_mdc``        88,563      37,646     184.5     984.5     -6.9    -47.6    1,158 s
``wry_pctab``      55,246      11,919     377.7    1060.4    -50.0    -50.0      339 s
``wry_pfq``        81,829       9,633     329.0     944.6    -18.9    -12.0    1,032 s
``wry_rowupd``     44,110       5,959     954.4    1580.5     27.0     -1.0      294 s
``wry_csr``        12,535       1,779     683.9     950.7      1.1    -13.1       69 s
``wry_keyflt``     13,041       3,783     361.2     798.3    -18.9    -16.3       90 s
``wry_mdmem``      10,777       1,999     891.5    1049.6    -50.0    -50.0       60 s
``wry_evin``        7,057       1,018    1008.5    1109.6      1.7    -19.2       45 s
``wry_thr``         4,535         636    1001.0    1436.7      1.2    -19.2       39 s
``wry_top``       554,436     108,656    -186.4     950.7    -50.0    -51.7    4,251 s
===============  ========  ==========  ========  ========  =======  =======  =========

The top fails setup at the slow corner by 186.4 ps, on 64 paths between
registers, and has no failing path at the fast corner (950.7 ps). Every
failing path starts at ``u_cut.wr_idx_o`` of ``wry_combine`` and ends at
``pc_state_o`` of ``wry_pctab``. The write index selects the entry state of
the written entry, whose valid bit and generation form the stream write
enable ``wr_en``. That enable is driven by an unsized ``INVx1`` that carries
the write enables of the 22 stream macros and 110 fF, and it takes 722 ps.
It leaves ``wry_combine`` as ``stream_wr_valid_o`` and updates the entry
state in ``wry_pctab`` through about 550 ps of logic. The write index has a
fanout of 25, mostly macro write addresses, and reaches the entry select
through five buffers, another 600 ps. The same unit fails its own
feedthrough budget by 36.6 ps on the enable alone. The logic of ``wr_en``
has not changed since the run of section 6.8, where a ``BUFx2`` drove the
same load in 403 ps, so the failure comes from the sizing of one net that
carries macro pins, whose load the mapper does not see. The fix is in the RTL: the stream macros
are written on ``wr_valid`` alone, since a stream whose entry has a new
owner is not live and its contents are never read, and the entry select gets
a copy of the write index of its own. The fix was made in revision f37eddb
and run in section 6.10.

The RTL of ``wry_pctab`` now meets setup with 377.7 ps, against 675.4 ps
before the trigger shed and the taken flags. Hold before layout fails at
both corners in most units, as in the earlier runs, and is left to the
layout flow.


6.10 Top run of the release candidate
-------------------------------------

Revision f37eddb changes ``wry_combine`` in three ways. The stream macros
are written on the write valid alone, and the owner check of a write, which
still gates the base announcement, the live flags and the forward, selects
its entry through a register copy of the write index. The next read index
is built twice, a priority form for the 22 macro read addresses and an
AND-OR form for the index registers and ``keys_rd_idx_o``, and the two take
different values in a cycle that starts no read, so the equivalence merging
of ABC cannot join them again. The macro read enable is a two-level OR of
the four sources of a read. Before the change, the read address carried the
macro pins and the key array index of ``wry_pctab`` on one unsized cell
(section 6.2, 47.7 ps in the run of 4730ad9). The other nets of both units
that drive more than four macro pins were listed from the RTL, and each is
either taken from a flop or has more than 200 ps of slack in the unit runs
below, so no other net was split.

The whole top was synthesized in one run of ``make synth DESIGN=wry_top
NUM_CORES=5`` on a copy of f37eddb, with no netlist taken from an earlier
run, beside one layout of a small unit at two cores and single tests. The
run took 2,638 s of wall time. Its units are listed below with slack in
picoseconds, and each wall time is that of the unit's part of the run.

===============  ========  ==========  ========  ========  =======  =======  =========
Unit                Cells  Area (um2)  Setup WC  Setup BC  Hold WC  Hold BC  Wall time
===============  ========  ==========  ========  ========  =======  =======  =========
``wry_rank``      113,822      13,692     720.7    1197.2     -9.5     -5.5    1,344 s
``wry_combine``   123,921      20,794     275.0     982.5     -1.7    -51.7    2,276 s
``wry_mdc``        88,563      37,646     184.5     984.5     -6.9    -47.6      617 s
``wry_pctab``      55,246      11,919     377.7    1060.4    -50.0    -50.0      214 s
``wry_pfq``        81,829       9,633     329.0     944.6    -18.9    -12.0      704 s
``wry_rowupd``     44,110       5,959     954.4    1580.5     27.0     -1.0      146 s
``wry_csr``        12,535       1,779     683.9     950.7      1.1    -13.1       38 s
``wry_keyflt``     13,041       3,783     361.2     798.3    -18.9    -16.3       45 s
``wry_mdmem``      10,777       1,999     891.5    1049.6    -50.0    -50.0       30 s
``wry_evin``        7,057       1,018    1008.5    1109.6      1.7    -19.2       22 s
``wry_thr``         4,535         636    1001.0    1436.7      1.2    -19.2       20 s
``wry_top``       555,542     108,877     135.1     950.7    -50.0    -51.7    2,638 s
===============  ========  ==========  ========  ========  =======  =======  =========

No setup path fails at either corner. The worst slow-corner path of the top
is the input path from ``ev_i`` through the skid bypass of ``wry_evin`` and
the filter hash of ``wry_pctab`` to a write mask of the filter banks, with
135.1 ps against the 625 ps input budget, and the worst path between
registers (348.7 ps) runs in ``wry_mdc`` from the lookup stage to the write
mask of the key tag array. The crossings of section 6.2 that changed are
listed below, from the boundary report of the same run.

=======================================  ======================  =========  ======
Crossing (source unit)                   Into                     Slack WC  Levels
=======================================  ======================  =========  ======
``stream_wr_valid_o`` (``wry_combine``)  PC-state registers         1103.9      28
``stream_wr_o`` (``wry_combine``)        PC-state registers         1385.7      16
``keys_rd_idx_o`` (``wry_combine``)      key array index flop       1328.5      16
``pred_o`` (``wry_mdc``)                 pool registers              744.6      33
``pc_state_o`` (``wry_pctab``)           pool registers              760.4      34
=======================================  ======================  =========  ======

In ``wry_combine`` the worst path at the slow corner now runs from ``pc_state_i``
to the pool registers (275.0 ps against the input budget), and the
feedthrough to ``keys_rd_idx_o`` has 743.0 ps, against 107.8 ps in section
6.8. Hold before layout fails at both corners, as in the earlier runs, and
is left to the layout flow.

The combiner and PC-table wrapper was then run with ``make synth
DESIGN=wry_syn_combine_pctab`` on the same copy, with the netlists of both
units taken from the top run above (``WRY_REUSE``), in 847 s. It meets setup
with 377.7 ps at the slow corner and 1060.4 ps at the fast one. The worst
path through ``keys_rd_idx_o`` has 1057.1 ps at the slow corner, and
1381.3 ps from registers.

6.11 wry_thr on the composed constraints
----------------------------------------

``wry_thr`` was synthesized with the constraints of section 2 on revision
94c1d12 (``make synth DESIGN=wry_thr``), as the check of the new SDC before
the layouts of section 8.8. The SDC loaded with no warning at either corner.
The results are listed below with slack in picoseconds. The RTL of the unit
has changed since section 6.1, so its cell count differs from the count
given there.

==============================  ==========  ==========
Figure                          WC          BC
==============================  ==========  ==========
Cells                           6,082
Area (um2)                      869.3
Setup, all paths                413.5       1224.6
Setup, register to register     1253.1      1888.3
Hold, all paths                 -6.1        -54.8
Hold, outputs (failing)         -6.1 (12)   -54.8 (20)
Hold, register to register      17.2        -19.2
Recovery                        413.5       1224.6
Removal                         698.3       319.1
==============================  ==========  ==========

Each of the 456 reset and set pins of the unit has a recovery and a removal
check. The worst setup path of the unit at the slow corner is now the
release of ``rst_ni``, which drives 228 flops through one unbuffered net
with a slew of 2,298 ps. That slew lies far outside the Liberty tables,
whose last index is 320 ps, so the recovery time of -355.8 ps is an
extrapolation and the figure says nothing about the laid-out unit. The 20
outputs that fail hold at the fast corner are the registered outputs of
section 3, and the failing register paths are flops that feed themselves.
Both are left to the layout flow.

6.12 wry_mdc, wry_pfq and wry_combine on the composed constraints
-----------------------------------------------------------------

The RTL of ``wry_mdc``, ``wry_pfq`` and ``wry_combine`` and the package
have changed since the runs of section 6.10 (translation requests, the
sampled-mode write-around of the metadata cache, the translation queue of
the issue stage and the translation fields of the pool header). The three
units were synthesized alone at full size with the constraints of section
2, one after the other, with the commands below. The summaries name
revision e08d916. The run of ``wry_mdc`` was started on its parent d0c77f6,
whose RTL and flow files are the same. The machine ran other builds at a
load average of 3 to 11. The runs of section 6.10 used the earlier
constraints of section 2.4, which differ from the present ones only at the
ports and on the reset.

.. code-block:: sh

   make synth DESIGN=wry_mdc NUM_CORES=1
   make synth DESIGN=wry_pfq NUM_CORES=1
   make synth DESIGN=wry_combine NUM_CORES=1

The ``make synth`` run of ``wry_combine`` was ended by a signal from outside
the run while the cells were being mapped. The Yosys process ran on to its
netlist, and the timing and summary steps of ``scripts/synth.sh`` were then
run on that netlist from a copy of the script without its removal and
synthesis steps, with ``WRY_REVISION=e08d916``. Its wall time below is the
2,063 s of the Yosys log plus the 785 s of those steps.

The units are listed below. Area includes the macros.

=================  ========  ==========  ======  ==============  =========
Unit                  Cells  Area (um2)  Macros  Check problems  Wall time
=================  ========  ==========  ======  ==============  =========
``wry_mdc``         105,970      39,256      20               0      626 s
``wry_pfq``         111,780      13,300       0               0    1,081 s
``wry_combine``     132,053      21,728      22               0    2,848 s
=================  ========  ==========  ======  ==============  =========

The worst slack of the same runs is listed below in picoseconds. Data paths
are the internal, input, output and feedthrough classes of section 3, and
all paths add the recovery checks of the reset class.

=================  ========  ========  ========  ========  ========  =======  =======
Unit               Setup WC  Setup WC  Setup WC  Setup BC  Setup BC  Hold WC  Hold BC
                   all       data      reg-reg   all       data
=================  ========  ========  ========  ========  ========  =======  =======
``wry_mdc``        -47503.1    -230.9     262.2  -19000.9     531.9     -6.1    -54.8
``wry_pfq``         -5198.6     158.8     496.5   -1144.3     948.2    -12.1    -54.8
``wry_combine``       -78.4     -78.4     -78.4     893.8     893.8    -13.7    -54.0
=================  ========  ========  ========  ========  ========  =======  =======

The recovery and removal checks of the reset release are listed below in
picoseconds.

=================  ===========  ===========  ==========  ==========
Unit               Recovery WC  Recovery BC  Removal WC  Removal BC
=================  ===========  ===========  ==========  ==========
``wry_mdc``           -47503.1     -19000.9     25256.1     11487.6
``wry_pfq``            -5198.6      -1144.3      3575.3      1627.6
``wry_combine``          930.5       1473.6       551.7       252.3
=================  ===========  ===========  ==========  ==========

The worst slow-corner paths of the data classes are listed below.

=============  ===============  =======================  =========================  ======  ======
Class          Unit             Start                    End                        Slack   Levels
=============  ===============  =======================  =========================  ======  ======
feedthrough    ``wry_mdc``      ``part_fence_i[0]``      ``xlat_done_o[1]``         -230.9      28
output         ``wry_mdc``      ``u_lookup.op_o[17]``    ``xlat_done_o[1]``          -10.1      35
input          ``wry_mdc``      ``part_fence_i[0]``      ``u_wb.gone_row_q[393]``    241.9      32
internal       ``wry_mdc``      ``u_lookup.op_o[13]``    ``u_lookup.dirty_q[748]``   262.2      36
input          ``wry_pfq``      ``batch_i[39]``          ``idle_o``                  158.8      35
internal       ``wry_pfq``      ``u_lbuf.head_q[2]``     ``idle_o``                  496.5      38
internal       ``wry_combine``  ``u_cut.wr_valid_o``     ``pool_o[1184]``            -78.4      30
input          ``wry_combine``  ``pc_state_i[2636]``     ``pool_o[1184]``            172.9      30
feedthrough    ``wry_combine``  ``pc_state_i[1764]``     ``stream_wr_valid_o``       544.8      14
=============  ===============  =======================  =========================  ======  ======

``wry_mdc`` fails setup at the slow corner on its data paths, on the three
bits of ``xlat_done_o``. The port is new since section 6.10 and carries the
sum of the translation requests completed in the cycle. The sum is not
registered and ends in the count of translation requests in flight of
``wry_pctab``. The worst path is the feedthrough from ``part_fence_i[0]``
to ``xlat_done_o[1]``, which arrives 1,431 ps after the port against the
1,200 ps of section 2.1. From registers, ``u_lookup.op_o[17]`` reaches the
same bit with -10.1 ps against the output budget. In the top the three bits
continue into an adder of ``wry_pctab``, and no run has yet timed that path
with both units. The sum also takes ``pred_ready_i``, which ``wry_combine``
drives through a few cells from its registers, so that path spans three
units.

``wry_combine`` fails setup at the slow corner between registers, by up to
78.4 ps on 123 endpoints. Every one is a bit of the pool register
(``pool_o``) reached from the write valid of the cut stage
(``u_cut.wr_valid_o``). The flop drives one unsized ``INVx1`` whose output
carries the write enables of the 22 stream macros, one gate towards the pool
and one flop, 111 fF in all. The inverter takes 729 ps, and the next gate
takes 255 ps more on the 1,569 ps slew. This is the kind of failure of
section 6.9, where an ``INVx1`` on the stream write enable took 722 ps. The
macros have been written on the write valid alone since revision f37eddb,
and in section 6.10 the unit met setup with 275.0 ps. Its RTL has since
gained only the translation fields of the pool header and the observation
record, with the wider types of the package, so the failure again comes from
the sizing of a net that carries macro pins, whose load the mapper does not
see.

The other data paths meet setup at both corners. The internal path of
``wry_mdc`` is the one of section 7 from the stage 1 request into a dirty
bit, with 262.2 ps against 140.8 ps there, and its input path from
``part_fence_i`` into the writeback buffer is not named in section 6, 7 or
8.3. In ``wry_pfq`` the worst path starts at ``batch_i`` as in section 7,
where it ended at ``ent_flush_q[10]`` with 266.2 ps, and now ends at
``idle_o`` with 107.4 ps less. The register path from the head of the line
buffer is not named in the earlier sections. The input path of
``wry_combine`` from ``pc_state_i`` to the pool registers is the worst path
of section 6.10, with 172.9 ps against 275.0 ps there.

The negative recovery figures of ``wry_mdc`` and ``wry_pfq`` come from the
reset release. ``rst_ni`` drives the 8,127 reset flops of ``wry_mdc`` and
the 1,154 of ``wry_pfq`` through one unbuffered net, with a slew of
80,911 ps and 11,506 ps at the slow corner. These lie far outside the
Liberty tables, as in section 6.11, so the recovery and removal figures are
extrapolations and say nothing about the laid-out units. ``wry_combine``
has 182 reset flops and meets both checks.

The negative hold slack is left to the hold repair of the layout flow. In
every unit it comes from the registered outputs and from feedthroughs of
one or two cells, which are shorter than the 100 ps of section 2.1 (up to
-54.8 ps at the fast corner), and from flops that drive the write data
of macros through at most one cell, in the wait array of ``wry_mdc``
(-47.6 ps) and the stream macros of ``wry_combine`` (-51.7 ps). In
``wry_pfq`` it also comes from flops that feed themselves (-12.8 ps) and
from 13 inputs that reach a flop with no cell between, the worst from
``cfg_i[200]`` with -12.1 ps at the slow corner.

Each unit has more cells than in section 6.10, ``wry_mdc`` 105,970 against
88,563, ``wry_pfq`` 111,780 against 81,829 and ``wry_combine`` 132,053
against 123,921. The layout size set of section 8.3 was not synthesized on
this revision.

6.13 Top run on the composed constraints
----------------------------------------

The whole top was synthesized on revision 1161b4c, which holds the mends of
the row order, the stale verdict, the generation, the writeback count and the
aged translation head, with the command below. The run took 3,183 s beside
one unit run and single tests, and the longest of its unit runs was that of
``wry_combine`` (2,685 s).

.. code-block:: sh

   make synth DESIGN=wry_top NUM_CORES=5

The units are listed below with slack in picoseconds. Setup WC counts every
class of section 3, so the units whose reset net carries thousands of flops
show the extrapolated recovery figures of section 6.12.

===============  ========  ==========  ======  =========  ========  ========  =======  =======
Unit                Cells  Area (um2)  Macros  Setup WC   WC        Setup BC  Hold WC  Hold BC
                                                          reg-reg
===============  ========  ==========  ======  =========  ========  ========  =======  =======
``wry_rank``      115,309      13,818       0      715.4    1181.8    1180.1    -17.7    -54.1
``wry_combine``   132,053      21,728      22      -78.4     -78.4     893.8    -13.7    -54.0
``wry_mdc``       105,083      39,284      20   -47503.1     203.2  -19000.9    -19.8    -54.8
``wry_pctab``      75,450      14,674      19   -70718.5     379.9  -28801.8     -6.1    -54.8
``wry_pfq``       111,780      13,300       0    -5198.6     496.5   -1144.3    -12.1    -54.8
``wry_rowupd``     43,611       5,925       0     1010.9    1010.9    1574.0     -6.7    -54.1
``wry_csr``        16,073       2,224       0   -14241.8    1676.6   -4961.0    -14.5    -54.8
``wry_keyflt``     13,041       3,783       8    -4484.0    1478.3    -642.3     -3.3    -53.1
``wry_mdmem``      11,134       2,051       2      540.9    1019.0    1043.9    -34.9    -54.8
``wry_evin``       10,429       1,452       0    -7480.7    1862.7   -1813.5     -6.1    -54.8
``wry_thr``         6,082         869       0      413.5    1253.1    1224.6     -6.1    -54.8
``wry_top``       640,168     119,132      71  -165101.2     -78.4  -68901.8    -34.9    -54.8
===============  ========  ==========  ======  =========  ========  ========  =======  =======

The joined top fails setup at the slow corner in two places. Between
registers, 123 bits of the pool register of ``wry_combine`` fail by up to
78.4 ps from the write valid of the cut, as in section 6.12. Revision
b639015 gives the stream macros a write enable from an inverted register
copy of that valid, and ``make synth DESIGN=wry_combine NUM_CORES=1`` on
that revision met setup with 161.1 ps at the slow corner (506.4 ps between
registers) and 940.7 ps at the fast one, with 129,068 cells, in 2,408 s.

From a port, ``ev_valid_i`` fails by 232.7 ps into ``b_way_q`` of
``wry_pctab`` and by 99.8 ps into the read address of its history macros.
The path leaves the 625 ps input budget through the skid bypass of
``wry_evin`` and the way select of the PC table, 21 cells in all. Two of
them carry the read addresses of 12 macros each, 55.5 fF, and are left at
the smallest size (``AO21x1`` in ``wry_evin`` with 378 ps and ``AOI211x1``
in ``wry_pctab`` with 544 ps, at slews of 787 and 1,151 ps). This is the kind
of net of section 6.9, whose macro load the mapper does not see. The RTL was
not changed for it, and no layout of ``wry_pctab`` has sized it.

The worst boundary paths between units are listed below, from the boundary
report of the same run, with slow-corner slack in picoseconds.

==============================  ======  ==========================================
Bus                             Slack   Path (cells by unit)
==============================  ======  ==========================================
``u_evin/ev_o``                 -232.7  ``ev_valid_i`` to ``b_way_q`` of the PC
                                        table (``wry_evin`` 4, ``wry_pctab`` 17)
``u_evin/ev_valid_o``             30.6  ``ev_valid_i`` to a filter macro write
                                        mask (4, 4 and 15 cells)
``u_mdc/xlat_done_o``            280.3  stage 1 of ``wry_mdc`` to the count of
                                        translation requests in flight (40 and 4)
``u_keyflt/member_o``            448.6  the filter insert of the PC table through
                                        the filter, ``xlat_room_o``, the
                                        metadata-prefetch send and the admission
                                        of ``wry_mdc`` back to the PC table
``u_pctab/xreq_o``               509.9  the translation queue head to the miss
                                        registers (7 and 27)
``u_mdc/xreq_ready_o``           658.2  the translation queue head through the
                                        admission back to the PC table
``u_pctab/md_req_wait_o``        997.5  the data queue head to the miss
                                        registers (6 and 20)
``u_mdc/req_ready_o``           1020.0  the translation queue head through the
                                        data admission back to the PC table
==============================  ======  ==========================================

The sum ``xlat_done_o`` of ``wry_mdc``, which fails the output budget of the
unit run in section 6.12, meets setup with 280.3 ps in the top, so that
failure comes from the budget alone. The chains through three units named in
section 6.12 and the admission outputs of the PC table are all timed here.
The RTL of ``wry_mdc`` changed after this revision (the write-around entry
rule and the closed waiter list), and section 6.14 gives the unit run on
those changes.

6.14 wry_mdc after the closed waiter list
-----------------------------------------

``wry_mdc`` was synthesized alone at full size on revision 32a8ecb, which
holds the write-around decided at fill entry, the closed waiter list of a
drained fill and the closed-row compare per request source. The run used the
command below on the shared machine, beside a layout, and took 1,962 s of
wall time. Its largest process held 0.96 GB.

.. code-block:: sh

   make synth DESIGN=wry_mdc NUM_CORES=1

The figures are listed below against the run of section 6.12 (e08d916), with
slack in picoseconds. Data paths and all paths are as defined there.

==========================  ===========  ===========
Figure                      e08d916      32a8ecb
==========================  ===========  ===========
Cells                           105,970      103,270
Area (um2)                       39,256       39,077
Macros                               20           20
Check problems                        0            0
Setup WC, all paths            -47503.1     -47588.1
Setup WC, data paths             -230.9       -240.9
Setup WC, reg-reg                 262.2        132.6
Setup BC, all paths            -19000.9     -19036.8
Setup BC, data paths              531.9        520.2
Hold WC                            -6.1         -6.1
Hold BC                           -54.8        -54.8
Recovery WC                    -47503.1     -47588.1
Recovery BC                    -19000.9     -19036.8
Removal WC                      25256.1      25299.6
Removal BC                      11487.6      11507.4
==========================  ===========  ===========

The worst slow-corner paths of the data classes are listed below.

=============  ========================  =========================  ======  ======
Class          Start                     End                        Slack   Levels
=============  ========================  =========================  ======  ======
feedthrough    ``xreq_i[442]``           ``xlat_done_o[1]``         -240.9      27
output         ``u_lookup.op_o[12]``     ``xlat_done_o[1]``          -85.5      36
internal       ``u_lookup.op_o[17]``     ``u_lookup.dirty_q[778]``   132.6      37
input          ``xreq_i[442]``           ``u_miss.train_seen_q``     167.0      28
=============  ========================  =========================  ======  ======

The unit still fails setup at the slow corner only on ``xlat_done_o``, on
three feedthrough endpoints and two output endpoints. The worst path now
starts at the translation request ``xreq_i`` and not at ``part_fence_i``,
and reaches the port 1,441 ps after its input against the 1,200 ps of
section 2.1. In the top run of section 6.13 the sum met setup with 280.3 ps
on the earlier RTL, and the present RTL of ``wry_mdc`` has not been timed
in the top.

The worst register path lost 129.6 ps against section 6.12. On it an unsized ``INVx1`` drives
``u_lookup.addr_wmask[26]``, which carries 13 write-mask pins of the tag
array and 9 gates (72.1 fF), and it takes 482 ps at a slew of 1,020 ps. This
is the kind of net of section 6.9, whose macro load the mapper does not
see. ``wry_mdc`` has not been laid out on the composed constraints.

The recovery and removal figures come from one unbuffered reset net, now
with 8,141 reset pins, and are extrapolations as in section 6.12. The
negative hold slack is of the kinds of section 6.12 and is left to the
layout flow.

Section 6.17 gives the unit after the rewrite of this path.

6.15 wry_pfq after the credit change
------------------------------------

``wry_pfq`` was synthesized alone at full size with ``make synth
DESIGN=wry_pfq NUM_CORES=1`` after revision 18f905b, in which a compare of
the prefetches outstanding with ``CREDITS`` gates ``pf_valid_o`` and the
issue. The summary names 7c9c62a, whose RTL is that of 32a8ecb. The run
took 2,146 s beside a layout. The figures are listed below against section
6.12, with slack in picoseconds.

==========================  ===========  ===========
Figure                      e08d916      7c9c62a
==========================  ===========  ===========
Cells                           111,780      112,326
Area (um2)                       13,300       13,344
Setup WC, all paths             -5198.6      -5168.3
Setup WC, data paths              158.8        214.4
Setup WC, reg-reg                 496.5        526.4
Setup BC, all paths             -1144.3      -1131.5
Setup BC, data paths              948.2        947.8
Hold WC                           -12.1        -11.8
Hold BC                           -54.8        -54.8
==========================  ===========  ===========

The credit paths at the slow corner are listed below.

=================  =======================  ==================  ======  ======
Class              Start                    End                 Slack   Levels
=================  =======================  ==================  ======  ======
output             ``outst_q[0]``           ``pf_valid_o``      1511.4       6
feedthrough        ``cfg_i[204]``           ``pf_valid_o``      1003.6       4
input              ``batch_i[47]``          ``idle_o``           214.4      34
internal           ``u_lbuf.head_q[1]``     ``ent_flush_q[5]``   526.4      39
=================  =======================  ==================  ======  ======

``pf_valid_o`` meets its port budgets with more than 1 ns of slack from the
outstanding count and from ``CREDITS`` (``cfg_i[204]``). No data path of the
unit fails setup at either corner, and the worst is again an input path from
``batch_i``. The issue path from ``pf_ready_i`` was not reported on its own.
The negative setup figure over all paths is the extrapolated recovery of
section 6.12.

6.16 Event valid path
---------------------

In the top run of section 6.13 the L2 valid ``ev_valid_i`` failed setup into
the way register ``b_way_q`` and the history read address of ``wry_pctab``.
Two nets of that path carried the read address pins of the 11 history
macros: a set bit of ``ev_o``, driven by an ``AO21x1`` in ``wry_evin``, and a
bit of the way select, driven by an ``AOI211x1`` in ``wry_pctab``. Revision
8cfbe00 takes the history read address from the set and way ANDed with the
ready flop of the PC table. The macros are read only while that flop is high,
so no cycle behaves differently. The gated address differs from the ungated
one while the flop is low, so synthesis cannot merge the two and the macro
pins load a net of their own. No port changed, and ``wry_evin`` is
unchanged.

The path is timed by the wrapper ``wry_syn_evin_pctab``, which holds
``wry_evin`` and ``wry_pctab`` connected as in ``wry_top``. The filter
answer ``flt_member_i`` is a port of the wrapper, and the pins of section 1.2
are ``u_evin/ev_o*``. The wrapper was run with the command below, first on a
copy of 0e8772e, whose RTL of both units is that of the top run, and then on
8cfbe00 with the netlist of ``wry_evin`` taken from the first run
(``WRY_REUSE``). The runs took 744 s and 955 s beside a layout.

.. code-block:: sh

   make synth DESIGN=wry_syn_evin_pctab NUM_CORES=1

The figures of the two runs are listed below, with slack in picoseconds.
Data paths are the classes other than reset.

==================================  ===========  ===========
Figure                              0e8772e      8cfbe00
==================================  ===========  ===========
Cells                                    85,879       85,996
Area (um2)                               16,127       16,154
``ev_valid_i`` to ``b_way_q``, WC        -232.7        824.9
``ev_valid_i`` to history, WC             -99.8        500.3
``ev_valid_i`` to query valid, WC         574.7        565.5
``ev_valid_i`` to ``b_way_q``, BC         960.0       1354.5
``ev_valid_i`` to history, BC             974.8       1187.9
``ev_valid_i`` to query valid, BC         913.3        909.5
Setup WC, data paths                     -232.7        387.0
Setup WC, reg-reg                         141.9        387.0
Setup BC, data paths                      890.6        881.2
Setup BC, reg-reg                        1460.4       1658.7
Hold WC                                    -6.1         -6.1
Hold BC                                   -54.8        -54.8
==================================  ===========  ===========

The query valid is the output ``flt_query_valid_o`` of the wrapper, timed
against the 625 ps output budget. The first run gives the two failing
figures of section 6.13 exactly. On 8cfbe00 the worst path from
``ev_valid_i`` ends at the history read address at the slow corner and at the
query valid at the fast corner. On the slow-corner path the set bit of
``ev_o`` now takes 25.6 ps in ``wry_evin`` against 378.3 ps, and the last cell
is the ``AND3x1`` of the gate, which drives the 11 macro pins (55.0 fF) in
387.7 ps because the mapper still does not see their load. The worst path
between registers in both units is now inside ``wry_pctab``, from the ring
slot register to the forward register of the ring.

The unit runs of ``wry_pctab`` made by the same two wrapper runs are listed
below with slow-corner slack. ``make synth DESIGN=wry_pctab NUM_CORES=1`` on
be2ba56, which changes only a comment of 8cfbe00, gave the same figures in
541 s.

==============================  ===========  ===========
Figure                          0e8772e      8cfbe00
==============================  ===========  ===========
Cells                                75,450       75,567
Setup WC, input                       172.7        680.6
Setup WC, reg-reg                     379.9        387.0
History read address, WC              305.6        680.6
==============================  ===========  ===========

The whole top was not synthesized again, and the routed layout of
``wry_pctab`` in section 8.11 is of the earlier RTL. A lookup of the L2 event
and the held word side by side with a final select on the valid was not
built, because ``wry_pctab`` receives only the selected word on ``ev_i`` and
would need both words at new ports.

6.17 wry_mdc after the admission rewrite
----------------------------------------

Revision 5497171 rewrites the logic of ``wry_mdc`` that feeds
``xlat_done_o`` with no change in any cycle. The admission drop of a
metadata prefetch reads the row check of the translation head directly, as
``mdpf_valid_i && mdpf_short && !s1_mdpf && (!admit_free || req_valid_i ||
(xreq_valid_i && !xrow_busy))``, because the data head is low whenever
``admit_free`` is high and ``req_valid_i`` is low. The waiter drop of the
miss handling and the admission drop are added after the other four terms,
and the sum is formed for both values of the row check, which selects it at
the port. The replay take compares the replay set with the result write
itself and no longer passes the stall of S0, which follows the source select
of a new request. An equivalence check in Yosys proved every output and
register input of the new top level of the unit equal to that of 32a8ecb,
with the lookup stage included and the other submodules cut at their ports.

The unit was synthesized alone at full size with the command below, beside
a layout. The summary names 5497171-dirty, because an edit of the design
notes was not yet committed, and the RTL is that of 5497171. The run took
1,608 s, and its Yosys process held 0.43 GB.

.. code-block:: sh

   make synth DESIGN=wry_mdc NUM_CORES=1 OUT=build

A second form, on revision 524a941, also formed the waiter drop for both
values of the S1 advance and selected the sum by it last. It was run with
the same command in 1,497 s and was taken back, because it missed the
budget by more and lost 44.6 ps between registers. The figures are listed
below against section 6.14, with slack in picoseconds.

==========================  ===========  ===========  ===========
Figure                      32a8ecb      5497171      524a941
==========================  ===========  ===========  ===========
Cells                           103,270      103,085      105,532
Area (um2)                       39,077       39,073       39,214
Macros                               20           20           20
Check problems                        0            0            0
Setup WC, all paths            -47588.1     -47588.1     -47588.1
Setup WC, data paths             -240.9        -48.1        -59.0
Setup WC, reg-reg                 132.6        199.3        154.7
Setup WC, output                  -85.5         -4.1          3.7
Setup BC, all paths            -19036.8     -19036.8     -19036.8
Setup BC, data paths              520.2        600.4        602.8
Hold WC                            -6.1         -6.1         -6.1
Hold BC                           -54.8        -54.8        -54.8
Recovery WC                    -47588.1     -47588.1     -47588.1
Removal WC                      25299.6      25299.6      25299.6
==========================  ===========  ===========  ===========

The worst slow-corner paths of 5497171 are listed below.

=============  ========================  ==================================  ======  ============
Class          Start                     End                                 Slack   Levels
=============  ========================  ==================================  ======  ============
feedthrough    ``part_fence_i[2]``       ``xlat_done_o[1]``                  -48.1   28
output         ``u_lookup.op_o[11]``     ``xlat_done_o[1]``                   -4.1   35
internal       ``u_lookup.op_o[11]``     ``u_lookup.u_keys`` macro           199.3   not recorded
input          ``part_fence_i[2]``       ``u_miss.train_seen_q``             217.5   not recorded
=============  ========================  ==================================  ======  ============

The unit still fails setup at the slow corner on ``xlat_done_o``, on one
feedthrough endpoint and one output endpoint, by far less than in section
6.14. No path from ``xreq_i`` is among the three worst feedthrough paths,
which all start at ``part_fence_i[2]``. The worst path
now leaves ``part_fence_i[2]`` through the fence of the S1 request, the S1
advance, the replay take and the pop of the waiter list, and reaches the
port 1,248 ps after its input against the 1,200 ps of section 2.1. The
register path from the S1 set (``u_lookup.op_o[11]``) joins it at the S1
advance. From the gate where the two paths meet, whose loads include the
hold register and the stage registers as those of the S1 advance do, 14
cells lead to the port, where the RTL has four gates and three selects.
ABC maps for the clock period and does not see the port budgets, so these
paths are mapped for area. The second form showed that the mapper rebuilds
the sum whichever form the RTL gives.

No change that keeps every cycle was found to meet the budget in these
runs. Registering the waiter drop in the count would take the S1 advance
off the path, but ``xlat_done_o`` would then report a waiter dropped at the pop one cycle
late. The count of translation requests in flight in ``wry_pctab`` would
hold that request one cycle longer, which can delay the admission of a
translation request by a cycle, and the datasheet timing of the port, the
model and the checks of the count would have to follow. This was not built.
The recovery, removal and hold figures are of the kinds of section 6.14.

The layout size set of section 8.3 was synthesized on revision 4bb1fdb,
whose RTL is that of 5497171, with the command below. The summary names
4bb1fdb-dirty, because the edits of this document were not yet committed.
The run took 468 s.

.. code-block:: sh

   make synth DESIGN=wry_mdc WRY_SIZE=layout NUM_CORES=1 OUT=build/layout

Its figures are listed below against the run of section 8.3 (042c86a), with
slack in picoseconds.

==========================  ===========  ===========
Figure                      042c86a      4bb1fdb
==========================  ===========  ===========
Cells                            47,005       58,295
Flops                             8,108        8,909
Area (um2)                 not listed         32,726
Macros                               20           20
Setup WC, data paths              496.7        182.9
Setup WC, reg-reg                 530.1        668.3
Setup BC, data paths              952.8        716.5
Hold WC                    not listed           -6.1
Hold BC                    not listed          -54.8
==========================  ===========  ===========

At the layout size set the unit is above 50,000 cells and meets setup on
every data path at both corners. The worst path is again the feedthrough
from ``part_fence_i[2]`` to ``xlat_done_o[1]``. The recovery figures come
from one unbuffered net to 4,113 reset pins, as at full size.

7. Paths to check
=================

The paths that fail setup on the present RTL are those of sections 6.12,
6.13 and 6.14. The paths below had the least margin in the unit runs of
``wry_keyflt`` on revision 16875c2, ``wry_mdc`` on b1e0429, ``wry_pfq`` on 29f492d and
``wry_combine`` on ce04f16 (section 6.3). Later runs found less margin
elsewhere, with 81.0 ps on the path into a filter macro in the joined top of
section 6.7 and 107.8 ps on the feedthrough of ``wry_combine`` in section
6.8. These paths and those of sections 6.7 and 6.8 are the first to be
checked once wires are added. They are listed with their slow-corner slack
in picoseconds.

===============  =======================  =========================  =====  ======
Unit             Start                    End                        Slack  Levels
===============  =======================  =========================  =====  ======
``wry_mdc``      ``u_lookup.op_o[13]``    ``u_lookup.dirty_q[765]``  140.8      33
``wry_keyflt``   ``cfg_i[243]``           ``member_o``               162.9      24
``wry_combine``  ``pred_i[586]``          ``keys_rd_idx_o[3]``       184.4       6
``wry_mdc``      ``u_lookup.op_o[13]``    ``u_lookup.u_keys``        184.6      27
``wry_combine``  ``pc_state_i[899]``      ``pool_o[126]``            212.2      34
``wry_combine``  ``trig_rd_ptr_q[1]``     ``keys_rd_idx_o[3]``       236.7      17
``wry_pfq``      ``batch_i[42]``          ``ent_flush_q[10]``        266.2      36
``wry_combine``  ``u_cut.wr_idx_o[1]``    ``pool_o[126]``            502.2      34
``wry_keyflt``   ``count_q[3]``           ``member_o``               553.2      25
===============  =======================  =========================  =====  ======

The two ``wry_keyflt`` paths end at the output budget of the unit, and
section 6.5 gives ``member_o`` with ``wry_pctab`` behind it. The second
``wry_mdc`` path ends at a write-mask pin of the key-tag array macro. The
``batch_i`` path of ``wry_pfq`` holds 36 levels after the port, and its slack
of 266.2 ps assumes that ``wry_rank`` spends no more than the 625 ps input
budget before its output. The ``pc_state_i`` path of
``wry_combine`` makes the same assumption of the registered ``pc_state_o`` of
``wry_pctab``, which leaves that unit after two cells. The ``pred_i`` path of
``wry_combine`` starts at ``pred_o`` of ``wry_mdc``, six cells after a flop,
and continues into the key array address of ``wry_pctab`` (section 6.4).

The outputs below were checked for registers in the ``wry_mdc`` run of
b1e0429 and the wrapper run of 4887356. Each is driven by a flop through the
number of cells given.

========================  ==============  ======  ==================
Output                    Unit            Levels  Output slack (ps)
========================  ==============  ======  ==================
``pred_o``                ``wry_mdc``          6              1467.5
``md_req_valid_o``        ``wry_pctab``        1              1720.5
``pc_state_o``            ``wry_pctab``        2              1685.0
``md_req_o``              ``wry_pctab``        8              1407.9
========================  ==============  ======  ==================

8. Layout
=========

Every unit is laid out alone by the OpenROAD flow of the platform, from the
same ``syn/config.mk`` and SDC as synthesis. The flow repairs setup and hold
after clock tree synthesis and again after global routing, with both corners
loaded. The five smaller units are laid out at full size, and the six units of
more than 40,000 cells at the layout size set (``WRY_SIZE=layout``), as below.

.. code-block:: sh

   make -j3 pnr PNR_UNITS="wry_thr wry_evin wry_csr" NUM_CORES=2
   make -j2 pnr PNR_UNITS="wry_rowupd wry_pctab" NUM_CORES=2 WRY_SIZE=layout

``scripts/pnr.sh`` runs the flow steps from synthesis to the final report in
``build/pnr/<unit>/``, leaving out the GDS merge, and records the revision at
the start of the run and the size set. The routed database is then timed at
both corners with the extracted parasitics and propagated clocks
(``syn/pnr_sta.tcl``), which also counts the unrouted nets, that is, the
signal nets with two or more terminals and no wire, and gives the worst
recovery and removal slack to the ``RESETN`` and ``SETN`` pins at each
corner. ``scripts/pnr_report.py`` reads the results of every unit and fails
the target when a report or a summary line is missing, or when a line of
the run record, a result line of the routed timing or a line of the router's
violation report cannot be parsed. The other lines of the routed timing log,
warnings included, are not read. It also fails the target when a unit has
an unrouted net, any violation in the detailed router report, or negative
or missing setup, hold, recovery or removal slack at either corner. A unit without a result is reported with
the last flow step it reached and, in detailed routing, the last violation
count of the router. Cells exclude fill, tap and end cells, and area includes
the macros.

A stopped run can be resumed from its first unfinished step. ``WRY_RESUME``
names the folder of the earlier run, which is copied to
``build/pnr/<unit>/``, and ``WRY_RESUME_AT`` can name an earlier step to run
again (``5_1_grt``, for example). Every step from there on is run with the
settings of the checkout, and its logs, reports and results are first removed
from the copy. The revision and size set are those of the earlier run, read
from its ``start.txt``. A run made before ``start.txt`` was written must be
given both as ``WRY_REVISION`` and ``WRY_SIZE``. The wall time of a resumed
run covers the resumed steps only.

.. code-block:: sh

   WRY_RESUME=<folder>/wry_mdmem WRY_RESUME_AT=5_1_grt \
     WRY_REVISION=98b52f0 WRY_SIZE=full make pnr PNR_UNITS=wry_mdmem

8.1 Settings
------------

The settings of the layout flow that differ from its defaults are listed
below.

======================  =====================  ===============================
Setting                 Value                  Step
======================  =====================  ===============================
Core utilization        40 % (30 % in          floorplan
                        ``wry_rank``)
Placement density       0.55 (0.45 in          global placement
                        ``wry_rank``)
Cell padding            one site either side   global and detailed placement
                        in ``wry_rank`` only
Hold margin             0 ps                   repair after clock tree
Hold margin             10 ps                  repair after global routing
Macro hold uncertainty  70 ps (110 ps in       repair after global routing
                        ``wry_mdmem``)
Port delay reference    clock pin of one flop  every step
======================  =====================  ===============================

The port budget of section 2.1 is measured from the clock pin of one flop of
the unit, which is given to ``set_input_delay`` and ``set_output_delay`` as
the reference pin. With ideal clocks, as in synthesis, the reference pin sees
the clock edge of the port, so the figures of section 6 do not change. The
reference is the first flop that OpenSTA lists, so the budget of a port moves
by the clock skew between that flop and the flops on its paths. Measured from
the port after clock tree synthesis, every path from an input to a flop would
lack the insertion delay of the tree as hold slack, although the neighbouring
units in the top are clocked by the same tree. This was the failure of
``wry_evin``. In a run of the flow steps of ``make pnr`` on ``wry_evin`` at
revision 2c44288, with the port as reference, the clock reached the flops 106
ps after the port at BC and 165 ps at WC. After clock tree synthesis 1,326
endpoints were below a hold margin of 20 ps, most of them flops of the skid
buffer fed from ``ev_i``, and the worst was short by 131 ps at WC. The repair
stopped at its limit of 1,749 buffers, and the step failed. The ports are not
the cause, because the pin placer found 2,124 slots for the 449 ports of
``wry_evin``, of which 174 have a sink. The earlier run of ``wry_evin`` that
stopped in detailed routing was not examined.

Hold is repaired with a margin of 10 ps after global routing, because detailed
routing still moves short paths at the fast corner. The routed ``wry_thr`` of
revision 3ac8b06 failed BC hold by 1.8 ps, from ``s2_high_terms_q[56]`` to
``s3_high_q[28]``, after a repair with zero margin. The repair after clock
tree synthesis keeps zero margin. Flops that feed themselves through an
enable multiplexer or a counter are close to or below zero hold slack before
layout (section 3), and with a margin of 20 ps at that step they took one to
two buffers each. The repair then stopped at its buffer limit in ``wry_evin``
(1,748 buffers for 1,311 endpoints) and ``wry_csr`` (3,075 buffers for 1,571
endpoints).

The clock pins of the macros are given a hold uncertainty of 70 ps in place
of 50 ps (110 ps in ``wry_mdmem``, section 8.6) for the repair after global
routing, which covers every path into a macro input. The insertion delay of a macro clock pin moves against that of
the flops between the global-route estimate and extraction, and the repair
only sees the estimate. The extra uncertainty is set by
``syn/pnr_macro_hold.tcl`` at the start of the step and removed before its
SDC is written, so detailed routing and the routed timing use the clock
uncertainty of section 2.

The hold repair after global routing of ``wry_combine`` is capped at 2.5 % of
the instances in buffers (``WRY_HOLD_MAX_BUFFER_PERCENT``). About twenty
write-data pins of its stream macros stay at -20.0 ps against the raised
uncertainty, and from its 330th iteration, with about 750 buffers in, the
repair inserted one buffer an iteration with no change in slack or total. It
would have run for hours to the default cap of 20 %, and neither an
iteration nor a pass limit of ``repair_timing`` ends that loop. The repair
raises RSZ-0060 at the cap, which ``syn/pnr_macro_hold.tcl`` takes as its end.

8.2 Results
-----------

The results read by ``scripts/pnr_report.py`` (``make pnr``) are listed
below, with slack in picoseconds. Each unit was run with ``NUM_CORES=2`` on
the shared machine. ``wry_thr``, ``wry_evin`` and ``wry_csr`` ran three to five
layouts at a time at a load average near 25. The resumed runs shared three
cores, two or three layouts at a time, at a load average between 4 and 27.

===============  ====  ======  ==========  ========  =======  ========  =======  ===  ========  =========  ========  ======
Unit             Size  Cells   Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Unrouted  Wall time  Revision  Result
===============  ====  ======  ==========  ========  =======  ========  =======  ===  ========  =========  ========  ======
``wry_thr``      full   4,718       661.2     797.6     22.7    1347.0      5.6    0         0    3,460 s  98b52f0   pass
``wry_evin``     full   8,125     1,128.1     792.7     37.2    1022.1      4.4    0         0    5,124 s  98b52f0   pass
``wry_csr``      full  14,157     1,929.0     572.4     29.0     896.8      1.1    0         0    7,508 s  98b52f0   pass
``wry_mdmem``    full  13,544     2,267.8     482.7     14.7    1013.0      5.8    0         0    7,870 s  98b52f0   pass
``wry_keyflt``   full  15,026     4,037.7      15.3     69.6     637.6      4.4    0         0    8,822 s  98b52f0   pass
===============  ====  ======  ==========  ========  =======  ========  =======  ===  ========  =========  ========  ======

Hold was repaired to 10 ps after global routing, and the worst BC hold slack
after detailed routing is 5.6 ps in ``wry_thr``, 4.4 ps in ``wry_evin`` and
1.1 ps in ``wry_csr``, so detailed routing took up to 8.9 ps of the margin.
The hold repairs after clock tree synthesis and after global routing took 893
and 397 buffers in ``wry_evin`` and 168 and 1,405 buffers in ``wry_csr``.
Detailed routing peaked at 2.2 GB for ``wry_thr``, 3.2 GB for ``wry_evin``
and 5.1 GB for ``wry_csr``.

The first layout of ``wry_mdmem`` at 98b52f0 failed BC hold by 6.0 ps after
routing, from the input ``m_axi_rid_i[2]`` through two hold buffers to
``waddr_in[4]`` of a ``u_beat_buf`` macro. Every net was routed and the router
reported no violation. The same path was timed on the database after global
routing, with the parasitics estimated from the global routes as the repair
sees them, and had 7.8 ps of slack. The clock reached the reference flop of
the port budget (``ar_key_q[0]``) at 126.5 ps and the macro write clock at
112.1 ps in the estimate, and at 107.3 ps and 103.2 ps after extraction, both
at BC. The skew in favour of the path fell from 14.5 ps to 4.1 ps, and the
data path became 3.5 ps shorter. The five worst endpoints are all write
addresses and write data of the same macro. This is the reason for the macro
hold uncertainty of section 8.1.

The ``wry_mdmem`` row above is that run resumed at global routing
(``WRY_RESUME_AT=5_1_grt``) with the macro hold uncertainty, so its wall
time covers global routing, detailed routing and the final steps. The repair
after global routing took 1,736 hold buffers, against 1,492 in the first run.
Detailed routing took 79 minutes and 4.8 GB, and its violation count fell
from 3,180 after the first pass to 240, 174 and 0. The worst BC hold path now
runs from the flop ``rd_err_q[10]`` back to itself. The worst macro input is
``waddr_in[5]`` of the same ``u_beat_buf`` macro, fed from
``m_axi_rid_i[3]`` through three hold buffers, with 8.3 ps at BC. It had 29.6
ps in the global-route estimate, so detailed routing took 21.3 ps of the 30
ps that the repair aimed for at the macro inputs, and the margin left there is
small.

The ``wry_keyflt`` row is the run of 98b52f0 resumed at detailed routing, so
its wall time covers detailed routing and the final steps. The earlier run
had been stopped within the first pass of the router, at 2,752 violations.
The first pass ended at 4,553 violations, and the next four passes left 579,
437, 4 and 0, so the router converges on this floorplan and its settings were
not changed. Detailed routing took 144 minutes and 6.1 GB. The worst WC setup
path is the feedthrough from ``insert_i[20]`` to ``member_o``, and the worst
BC hold path runs from the flop ``word_valid_q[338]`` back to itself. The
global routing of this run came before the macro hold uncertainty, and its
worst macro input is ``raddr_in[1]`` of a ``g_bank[1]`` macro, fed from
``query_i``, with 5.9 ps at BC.

The other units did not finish. The state of each is listed below.
The cell counts of the layout size set are given in section 8.3. Every unit
of the table was started on revision 98b52f0 or on a later revision with the
same flow settings and RTL. The third attempt of section 8.4 ran on revision
b5d2984, whose RTL of ``wry_pfq`` and of the package and whose flow scripts
differ from those of 98b52f0.

===============  ======  ==============================================
Unit             Size    State after the attempts of sections 8.4 and 8.5
===============  ======  ==============================================
``wry_rank``     layout  stopped after two router passes, 18,066
                         violations
``wry_pfq``      layout  stopped after one router pass, 12,778
                         violations
``wry_combine``  layout  stopped in the first router pass of an earlier
                         attempt, not started since
``wry_pctab``    layout  not started
``wry_rowupd``   layout  not started
``wry_mdc``      layout  not started
===============  ======  ==============================================

The earlier runs of ``wry_combine`` and ``wry_rank`` were stopped so that
the machine could run the checks of the revision. ``wry_combine`` was then
resumed at global routing and ``wry_rank`` at clock tree synthesis, and both
were left running. A first resumed run of ``wry_combine`` was stopped in the
hold repair after global routing to keep the layouts within the memory set
aside for them, and was started again. ``wry_pctab``, ``wry_pfq``,
``wry_rowupd`` and ``wry_mdc`` were not started in the time available.

In ``wry_rank`` the hold repair after clock tree synthesis took 345 buffers
for 342 endpoints, and the repair after global routing took 1,210 buffers
for 1,702 endpoints. The unit has no macros. In ``wry_combine`` the repair
after global routing took 2,487 buffers for 2,922 endpoints.

The write data of the ``wry_combine`` stream macros, short of BC hold by
51.7 ps before layout (section 6.4), was checked after the hold repair of
clock tree synthesis, at the layout size set and with placement parasitics.
The worst path, from ``u_cut.wr_stream_o[67]`` to ``wdata_in[3]`` of a
``u_stream`` macro, passes six hold buffers and is short by 0.2 ps. The
check was repeated after the hold repair of global routing, with the macro
hold uncertainty of section 8.1 in the repair, and with the parasitics
estimated from the global routes and the 50 ps of the SDC in the check. The
worst write input of the stream macros is then ``wdata_in[61]`` of
``g_col[2]``, from ``u_cut.wr_stream_o[189]`` through five hold buffers,
with 30.0 ps at BC. The path was not checked after detailed routing, which
took 21.3 ps from a path of this kind in ``wry_mdmem``.

8.3 Layout size sets
--------------------

The array sizes of ``wry_pkg`` come in two sets. The full set is the block
as specified, and every document, model and top-level test describes it.
The layout set is selected by the define ``WRY_SIZE_LAYOUT`` and shrinks the
arrays of the largest units, so that each can be laid out alone on the
shared machine. Only the number of entries changes. Every pipeline stage and
register boundary, the row format (11 entries in 64 bytes), the history
length and every field width that does not follow from an array size stay as
in the full set, and all widths are derived from the sizes in the package.

``SIZE=layout`` selects the set for ``make lint``, ``make elab`` and the unit
tests, whose results go to ``build/unit-layout/``. ``syn/config.mk`` turns
``WRY_SIZE=layout`` into the define for synthesis and layout, and the
``Makefile`` passes ``SIZE`` on as ``WRY_SIZE``. Note that ``make synth``
writes to ``build/syn/<unit>/`` at either size. The top-level tests run at
full size only, and so does the unit test of ``wry_mdmem``, whose testbench
drives the read and write IDs of the full set.

.. code-block:: sh

   make lint SIZE=layout
   make elab SIZE=layout
   make unit-rank SIZE=layout
   make synth DESIGN=wry_rank WRY_SIZE=layout

The sizes that differ between the sets are listed below. The metadata
prefetch threshold (``MDPF_MIN_FREE_MSHR``) is a quarter of the MSHRs, so it
falls from 4 to 1 with them.

================  ============  ===========  ===============================
Constant          Full          Layout       Units
================  ============  ===========  ===============================
``PC_SETS``       16 (64 PCs)   4 (16 PCs)   ``wry_pctab``, ``wry_combine``
``STREAM_CANDS``  24 (35 pool)  6 (17 pool)  ``wry_combine``, ``wry_rank``
``NUM_MSHR``      16            4            ``wry_mdc``, ``wry_mdmem``
``NUM_WB``        8             2            ``wry_mdc``, ``wry_mdmem``
``REPLAY_DEPTH``  32            8            ``wry_mdc``
``PFQ_DEPTH``     16            4            ``wry_pfq``
``XPFQ_DEPTH``    8             4            ``wry_pfq``
``LBUF_DEPTH``    32            16           ``wry_pfq``
``RECENT_SETS``   16 (64)       2 (8)        ``wry_pfq``
``MDC_SETS``      128 (1,024)   16 (128)     ``wry_mdc``, ``wry_rowupd``
================  ============  ===========  ===============================

The pool is the stream candidates plus the 11 row entries. The recent filter
keeps its 4 ways, and its set index folds the low 16 line bits into as many
bits as the set count needs.

The metadata cache keeps its 8 ways, so it holds 128 rows in place of 1,024.
The slot number narrows from 10 to 7 bits, in the update commands and
results of ``wry_rowupd`` as well, and the address tag widens from 13 to 16
bits. The valid, dirty and pseudo-LRU bits are flops, so they shrink with
the sets. The data banks stay 256 rows deep, because the RAM wrapper has a
macro of that depth only, and the rows above the 16 sets are not used. The
two tag arrays become register files of 64 words in place of 128, of the
same width, so the unit keeps its 20 macros.

The six units that were over 40,000 cells in the top run are listed below,
all before placement. The full-size figures are those of the top run of
revision 4730ad9 (section 6.1). The layout figures are from ``make synth
DESIGN=<unit> WRY_SIZE=layout``, on revision 8564e7f for ``wry_rank``,
``wry_combine``, ``wry_pfq`` and ``wry_pctab`` and on revision 042c86a for
``wry_mdc`` and ``wry_rowupd``. The summaries of the last two runs name
042c86a-dirty, because edits of the unit testbenches were not yet
committed. The RTL and flow files were those of 042c86a. Setup is the worst
slack of any path at the slow corner (WC), with the port budgets of section
2.1, reg-reg the worst from flop to flop at that corner, and BC setup the
worst slack of any path at the fast corner, all in picoseconds. The BC setup
slack of the four runs on 8564e7f was not recorded.

===============  ==========  ==========  ============  ============  ============  ==============  ===============
Unit             Full cells  Full setup  Full reg-reg  Layout cells  Layout setup  Layout reg-reg  Layout BC setup
===============  ==========  ==========  ============  ============  ============  ==============  ===============
``wry_rank``        113,822       720.7        1135.4        36,034         815.5          1354.9     not recorded
``wry_combine``     123,069       -99.7         306.9        34,941         427.2           872.4     not recorded
``wry_mdc``          86,970       136.9         136.9        47,005         496.7           530.1            952.8
``wry_pfq``          78,605       266.2         566.6        37,422         383.7           783.9     not recorded
``wry_pctab``        58,027       578.4         578.4        37,379         549.2           606.1     not recorded
``wry_rowupd``       44,110       954.4         954.4        44,107         985.4           985.4           1585.3
===============  ==========  ==========  ============  ============  ============  ==============  ===============

The reduced ``wry_rank``, ``wry_combine``, ``wry_pfq`` and ``wry_pctab`` are
below 40,000 cells. ``wry_mdc`` falls from 58,906 cells with 128 sets to
47,005 with 16, of which 8,108 are flops, and stays above 40,000. Most of
what is left carries a whole row or a request with its eight successor
lines: the stage registers, the two entries each of the response and update
queues, the fill register and the writeback entries. The row format, the
history length and the queue depths are the same at both sizes, so no size
of the set reduces them further. Halving the MSHRs and replay entries again,
to 2 and 4, was tried on a copy of the tree and gave 45,218 cells, so it was
not taken into the set. ``wry_rowupd`` keeps 44,107 cells. Its only
size of the set is the slot number, and the rest follows from the row
format and the eight history steps, which also fix its five stages. The
ways of the PC table and of the metadata cache (4 and 8) are written into
their pseudo-LRU logic and are the same in both sets. Both units go to
layout at the layout set all the same.

Every reduced unit meets setup at the slow corner before placement, and
``wry_mdc`` and ``wry_rowupd`` at the fast corner as well. The fast-corner
setup slack of the other four was not recorded. The slow-corner slack is
larger than at full size in every unit but ``wry_pctab``, whose RTL changed
after the top run (section 6.1), so its two figures are not of the same
logic. Every negative hold slack is of the kinds described in section 3 and
is left to the hold repair of the layout flow.
The runs took between 832 s and 4,375 s of wall time on the shared machine
at a load average near 25, with at most 0.65 GB in one process. The runs of
``wry_mdc`` and ``wry_rowupd`` on 042c86a took 1,546 s and 1,132 s, side by
side and with one core each, at a load average of 16 to 27.

The reduced units keep the timing shape of the full ones, because each
stage holds the same logic over fewer entries. The deep paths of these
units are compares of fixed width, followed by selects, priority picks and
OR or adder trees over the entries, and only the trees become shallower, by
about one level per halving of the entries. The layout slack of the same
RTL is therefore larger than at full size, and the full-size figures remain
the ones that count for timing. The differences by unit are:

* ``wry_rank`` compares the same 14-bit keys for every pair. The win count
  tree has 32 inputs in place of 64, and the placement OR spans 17
  candidates in place of 35, so each is one level shorter.
* ``wry_combine`` selects the PC state from 16 entries in place of 64, two
  mux levels fewer. Its merge compares and its cut are those of ``wry_rank``
  at the smaller pool, and the stream array is 6 macros wide in place of 22.
* ``wry_mdc`` compares the same row keys in its MSHRs and writeback buffer,
  and picks among 4 and 2 entries in place of 16 and 8. Its address tag is 3
  bits wider, so the tag compare of the 8 ways is not shorter. The valid,
  dirty and pseudo-LRU bits are read from 16 sets in place of 128 and
  written through a decode of 16 sets, three levels fewer. The worst
  full-size path runs from the set number of the stage 1 request into a
  dirty bit (section 7). At the layout set the paths from the same start
  into the valid and dirty bits have 865.2 ps of slack or more, and the
  worst paths end at the stage 1 tag word (530.1 ps) and at ``obs_o``
  (496.7 ps). The replay queue and the data array are macros of the same
  shape at both sizes, and the tag arrays are register files of 64 words in
  place of 128.
* ``wry_pfq`` checks 4 lanes against 4 issue queue entries in place of 16
  and 4 translation queue entries in place of 8, and selects the recent set
  from 2 in place of 16. Each lane takes its line from 16 buffer slots in
  place of 32. The set of revision 8564e7f, timed in the table above, had 8
  queue entries and 4 recent sets.
* ``wry_pctab`` keeps its per-entry state for 16 PCs in place of 64, and its
  macros stay 64 words deep, because the register-file wrapper pads a
  shallower array to the macro.

``wry_rowupd`` differs from its full size only in the slot number, of 7
bits in place of 10. Its worst path at both sizes starts at the slot of
stage 0, which is compared with the slot on the output to select the
stored row, and ends at the stage 1 register. The path is one level
shorter (28 levels in place of 29) and has 31.0 ps more slack at the slow
corner. Apart from the width of the slot compare, its logic is the same at
both sizes. A run of ``make synth DESIGN=wry_rowupd WRY_SIZE=layout`` on
revision ea8a0d2, whose layout set left the unit at full size, gave the
44,110 cells and 954.4 ps of the top run.

The three units below were synthesized again at the layout size set on the
constraints of section 2, one run at a time with one core beside a layout.
``wry_combine`` and ``wry_rank`` ran on revision d0db969. ``wry_pfq`` ran on
d0db969 with the earlier set and on e3d180a, which holds the present set.

.. code-block:: sh

   make synth DESIGN=wry_pfq WRY_SIZE=layout NUM_CORES=1

The figures are listed below with slack in picoseconds. Setup is the worst
slack of the data paths (the internal, input, output and feedthrough classes
of section 3), because the recovery checks of ``wry_pfq`` on its unbuffered
reset net are the extrapolations of section 6.12. Reg-reg is the internal
class at the slow corner. Flops count every flip-flop cell, and area
includes the macros.

===============  ========  ======  =====  ==========  ======  ========  ========  ========  =======  =========
Unit             Revision  Cells   Flops  Area (um2)  Macros  Setup WC  WC        Setup BC  Hold BC  Wall time
                                                                        reg-reg
===============  ========  ======  =====  ==========  ======  ========  ========  ========  =======  =========
``wry_combine``  d0db969   38,479  4,023     6,549.7       6     280.9     754.6     942.3    -54.0      138 s
``wry_rank``     d0db969   36,183  2,474     4,542.7       0     844.9    1355.7    1180.1    -54.1      208 s
``wry_pfq``      d0db969   60,267  4,487     7,067.2       0     263.4     583.4     942.4    -54.8      300 s
``wry_pfq``      e3d180a   42,057  3,379     4,968.0       0     275.3     603.2     876.9    -54.8      144 s
===============  ========  ======  =====  ==========  ======  ========  ========  ========  =======  =========

The largest process of the four runs held 0.56 GB. ``wry_combine`` has 3,538
cells more than on 8564e7f. Its RTL has changed since, and the package has
widened the PC entry generation from 4 to 20 bits (``GEN_W``). It stays
below 40,000 cells and meets setup at both corners. Its worst slow-corner
path runs from ``pc_state_i[664]`` into ``pool_o[123]``, and its worst
register path from ``state_idx_q[1]`` into the same bit. ``wry_rank`` meets
setup at both corners. Every negative hold slack is of the kinds of section
6.12 and is left to the layout flow.

The cell mix of the same runs is listed below, with the pins of each cell
taken from its Liberty. The many-pin cells are ``AO222``, ``OA222``,
``AO32``, ``AO33``, ``OA33`` and ``MAJ``, and cell area leaves out the
macros. ``wry_keyflt`` was synthesized at full size on e3d180a (``make synth
DESIGN=wry_keyflt NUM_CORES=1``) for comparison, because its router
converged on the common floorplan (section 8.8).

===============  ========  ======  =========  ============  ===============  ==============
Unit             Revision  Cells   Pins per   Pins per um2  Many-pin cells   Cells of six
                                   cell       of cell area                   pins or more
===============  ========  ======  =========  ============  ===============  ==============
``wry_combine``  d0db969   38,479       3.62          27.0    2,220 (5.8 %)   3,333 (8.7 %)
``wry_rank``     d0db969   36,183       4.11          32.7   8,931 (24.7 %)  9,999 (27.6 %)
``wry_pfq``      e3d180a   42,057       3.49          29.5      809 (1.9 %)   1,536 (3.7 %)
``wry_keyflt``   e3d180a   13,041       3.74          30.8      231 (1.8 %)     455 (3.5 %)
===============  ========  ======  =========  ============  ===============  ==============

``wry_combine`` has a quarter of the share of many-pin cells of ``wry_rank``
and fewer pins per cell and per area of cells than ``wry_keyflt``, so it
keeps the common floorplan settings of section 8.1. It has not been laid
out on these settings.

The cells of ``wry_pfq`` were split by part in runs that keep every
submodule as its own module, with the command below on the same two
revisions. Logic is then not optimized across the submodule boundaries, so
these runs count 57,396 and 41,722 cells, four of them the submodule
instances, against 60,267 and 42,057 in the flat runs above.

.. code-block:: sh

   SYNTH_HIERARCHICAL=1 make synth DESIGN=wry_pfq WRY_SIZE=layout NUM_CORES=1 OUT=build/hier

The parts are listed below. The issue queue row is the logic of ``wry_pfq``
outside its submodules, which also holds the probe tracking, the credit
count, the request register and the observation record.

=============================================  ========  =======  ========  =======
Part                                           d0db969   d0db969  e3d180a   e3d180a
                                               cells     flops    cells     flops
=============================================  ========  =======  ========  =======
Line buffer (``wry_pfq_lbuf``)                   18,040    1,213    18,601    1,213
Recent filter (``wry_pfq_recent``)               13,613      952     6,511      476
Issue queue (``wry_pfq``)                        12,143    1,125     8,071      828
Translation queue (``wry_pfq_xlat``)             10,327      748     5,175      413
Metadata-prefetch lookups (``wry_pfq_mdpf``)      3,269      450     3,360      450
Total                                            57,392    4,488    41,718    3,380
=============================================  ========  =======  ========  =======

The set of e3d180a shrinks the issue queue and the translation queue to 4
entries, the fewest that take the four lanes of one cycle, and the recent
filter to 2 sets of 4 ways. The unit falls from 60,267 to 42,057 cells and
stays 2,057 cells above 40,000. The line buffer is the largest part, and no
size of the set reduces it further, because its lane rotation shifts a batch
of 16 lines by the low four bits of its tail pointer and so needs at least
16 slots (``MAX_PICK``). A set of 4 recent sets of 2 ways in place of 2 sets
of 4 ways was synthesized on an uncommitted copy of the tree and gave 42,850
cells, so the ways were kept.

The reduced ``wry_pfq`` meets setup on its data paths at both corners. Its
worst slow-corner path runs from ``batch_i[53]`` into ``idle_o`` and its worst
register path from ``u_lbuf.head_q[0]`` into the same flop, where the earlier
set ended both in the translation queue (``u_xlat.ent_q``). Recovery at the
slow corner fails by up to 3081.4 ps on every one of its 805 reset flops,
against 3833.6 ps on 929 before, the extrapolation of section 6.12.

``make unit-pfq SIZE=layout`` passes on e3d180a with 538,857 checks and
``make unit-pfq`` with 340,704. The testbench takes the translation queue
depth from the package. Its credit cases feed the lines that must wait in
the issue queue in a later batch, once the earlier lines have issued. Its
recent-filter case fills no more sets than the set count, and its phase of
repeats behind a probe hit runs for 3,000 cycles times 16 over the queue
depth. Every case then holds at both sizes. ``make lint-one`` and
``make elab-one`` pass at both sizes on the same revision. No other unit
reads ``PFQ_DEPTH``, ``XPFQ_DEPTH`` or ``RECENT_SETS``, so the layout set of
every other unit is unchanged.

8.4 Third layout attempt
------------------------

A third attempt laid out ``wry_rank`` and ``wry_pfq`` at the layout size set,
started together on revision b5d2984 with four cores each (``NUM_CORES=4``).
Beside them only edits, unit tests and single top-level tests ran. The steps
up to global routing took about an hour for each unit, and the detailed
router then needed about 10 GB per unit, against 2.2 to 6.1 GB for the units
of section 8.2. The progress of each run is listed below, with times in
minutes.

===============  ======  ==============  ===========  =====================================  =========
Unit             Cells   Synthesis to    Peak memory  Detailed routing when stopped          Stopped
                         global routing  (GB)
===============  ======  ==============  ===========  =====================================  =========
``wry_pfq``      37,775  56              11.6         pass 0 done in 34 min with 12,778      pass 1
                                                      violations, pass 1 at 40 %
``wry_rank``     36,034  62              10.0         pass 0 at 50 % after 23 min with       pass 0
                                                      9,186 violations
===============  ======  ==============  ===========  =====================================  =========

``wry_rank`` was stopped first, because the two routers together held 21.4
GB of the machine's 23.5 GB and were still growing, above the 20 GB set aside
for layouts. ``wry_pfq`` was stopped in its second pass so that the checks
of the revision could run, since its remaining passes could not end within
the time left. The hold repair of ``wry_rank`` took 345 buffers after clock
tree synthesis and 1,210 after global routing, as in section 8.2.

From these runs, one unit of about 36,000 cells needs about an hour to
global routing and, at four cores, 30 to 40 minutes for each pass of the
detailed router, so a layout of such a unit is estimated at three to four hours. Only
one detailed router of this size fits within the 20 GB at a time. A pass
count like that of ``wry_keyflt`` (five passes) puts ``wry_mdc`` and
``wry_rowupd``, the two units above 40,000 cells, at four hours or more
each, so every layout of the large units must run alone, with about four
hours free.

8.5 Fourth layout attempt
-------------------------

The fourth attempt ran ``wry_rank`` alone on the machine, with seven threads
(``NUM_CORES=7``), resumed at detailed routing from the global route of the
run of section 8.4. That run was made on b5d2984, and its RTL of
``wry_rank`` was checked against that of the release RTL by elaborating both
with the flow's own first synthesis step: the two designs are the same, line
for line, once the source-location attributes are removed. The router's
progress is listed below.

=============  ============  ==========  =========
Step           Wall time     Violations  Peak (GB)
=============  ============  ==========  =========
pin access     3 min 42 s
pass 0         32 min 52 s   38,854      13.8
pass 1         34 min 51 s   18,066      15.7
=============  ============  ==========  =========

After pass 0, 26,349 violations lay on M2, 7,486 on M3, 3,290 on M4 and
1,035 on the vias. By type there were 20,935 end-of-line keep-outs, 6,280
shorts, 4,654 end-of-line spacings, 3,497 metal spacings and 785 cut
spacings. Global routing had no overflow on any layer, and every standard
cell pin had an access point. The first pass thus left about 1,080
violations per 1,000 cells, against 338 in ``wry_pfq`` (section 8.4), 303 in
``wry_keyflt`` and 235 in ``wry_mdmem``, whose routers converged. The
placement of ``wry_rank`` reached a local pin density of 19 to 20 pins per
square micrometre, and the unit has more many-pin cells (``AO222``,
``AO32``, ``MAJ``) than the others, with 147,692 cell pins for 36,034 cells.
Pass 1 removed about 55 % of the violations, where ``wry_keyflt`` kept 13 %
of its first count after its second pass.

The run was stopped after pass 1, after 72 minutes of detailed routing, so
that the whole-top synthesis, the gate-level checks and the CI runs of the
release revision could run on the free machine. At the rate of pass 1 the
router was estimated to need another two to three hours. After this
attempt ``wry_rank`` was placed at a density of 0.48 in place of 0.55, which
spreads its cells over the whole core and lowers the local pin density by
about 15 %. Its setup slack before routing (815 ps at WC) leaves room for
the longer wires. The run at that density stopped at global routing, and the
settings of ``wry_rank`` in ``syn/config.mk`` are now those of section 8.7.
``wry_pfq``, whose first pass left a count close to those of the converged units, keeps the
common settings.


8.6 Small units on the release candidate
----------------------------------------

The five small units were laid out again with ``make pnr`` settings
(``scripts/pnr.sh`` with ``NUM_CORES=2``), one or two at a time, on copies
of revisions d93a65b and f37eddb, whose RTL of these units and of the
package and whose flow files are those of the release candidate b001c76.
They ran beside the whole-top synthesis of section 6.10 and the test and CI
runs of the candidate, and the running layout was stopped while the
eight-core CI run went on. The results are listed below with slack in
picoseconds.

===============  ====  ======  ==========  ========  =======  ========  =======  ===  ========  =========  ========  ======
Unit             Size  Cells   Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Unrouted  Wall time  Revision  Result
===============  ====  ======  ==========  ========  =======  ========  =======  ===  ========  =========  ========  ======
``wry_thr``      full   4,718       661.2     797.6     22.7    1347.0      5.6    0         0    1,199 s  d93a65b   pass
``wry_evin``     full   8,125     1,128.1     792.7     37.2    1022.1      4.4    0         0    1,149 s  f37eddb   pass
``wry_csr``      full  14,256     1,963.9     523.5     24.1     872.9      1.9    0         0    2,814 s  f37eddb   pass
``wry_mdmem``    full  13,370     2,255.1     712.4     17.1    1050.2     -0.8    0         0    3,856 s  f37eddb   fail
``wry_mdmem``    full  13,823     2,288.1     714.4     19.6    1048.7      4.2    0         0    2,082 s  f37eddb   pass
``wry_keyflt``   full  15,142     4,046.1      14.8     70.3     635.4      4.6    0         0    1,239 s  b001c76   pass
===============  ====  ======  ==========  ========  =======  ========  =======  ===  ========  =========  ========  ======

``wry_thr`` and ``wry_evin`` give exactly the figures of section 8.2, as
their RTL and the flow settings that act on them are unchanged. The wall time of ``wry_csr`` includes
the 21 minutes for which it was stopped.

The first run of ``wry_mdmem`` failed hold at the fast corner by 0.8 ps,
from ``m_axi_rdata_i[40]`` through two hold buffers to the write data of a
``u_beat_buf`` macro, with every net routed and no router violation. The
repair after global routing had left every endpoint at least 10 ps above
zero with 70 ps of uncertainty on the macro clock pins, so this input lost
about 31 ps between the global-route estimate and extraction, as the input
of section 8.2 did. The macro hold uncertainty of ``wry_mdmem`` alone was
raised to 110 ps (``syn/config.mk``, revision fd66153), and the run was
resumed at global routing (``WRY_RESUME_AT=5_1_grt``). The repair then
took more hold buffers (453 more cells), the router left 4,016 violations
after its first pass and none after its sixth, and the unit passes with 4.2 ps of hold at the fast
corner, whose worst path now runs from the flop ``rd_err_q[4]`` back to
itself. The second row is that resumed run, and its wall time covers global
routing, detailed routing and the final steps. Detailed routing of the units
peaked at 2.3 GB (``wry_thr``), 3.2 GB (``wry_evin``), 5.2 GB (``wry_csr``)
and 5.2 GB (``wry_mdmem``).

The layout of ``wry_keyflt`` was started on f37eddb after that of
``wry_csr`` and was still in its first pass of detailed routing (3,355
violations at 30 %) when the runs of the candidate ended. It was run again
on b001c76 with two cores beside the layout of ``wry_rank`` (section 8.7).
Its detailed router was stopped in the first pass, when the two routers
together held 19.8 GB, and the run was resumed at detailed routing with four
cores once ``wry_rank`` had finished. The router left 4,791 violations after
its first pass and none after its seventh, and peaked at 6.8 GB. The wall
time in the table covers detailed routing and the final steps, and the steps
up to global routing took a further 8 minutes. The worst setup path at the
slow corner has 14.8 ps of slack.

8.7 Large units on the release candidate
----------------------------------------

``wry_rank`` was laid out at the layout size set on the release candidate
b001c76, with the flow files of e83a02a (``scripts/pnr.sh`` with
``NUM_CORES=5``). It ran alone among the layouts for most of its detailed
routing, beside edits, unit tests and single top-level tests on the other
three cores. An earlier run on this revision at a placement density of 0.48
stopped at global routing, and its log was not kept. The core of the unit
was then made larger, to 30 % utilization (a die of 124.5 um square), and
two runs followed. Both globally routed with no overflow on any layer.

=====  ==============================  ======  ============  ====================  ==========
Run    Placement                       Cells   First pass    Per 1,000 cells       Outcome
=====  ==============================  ======  ============  ====================  ==========
A      density 0.40, no padding        37,115  30,318        817                   stopped
B      density 0.45, one site of       38,594  28,578        740                   routed
       padding on either side
=====  ==============================  ======  ============  ====================  ==========

In both runs about half of the first-pass violations were end-of-line
keep-outs on M2 (15,003 and 14,007), followed by end-of-line spacings and
shorts on M2. Run A was stopped after its first pass, above the limit of
about 500 violations per 1,000 cells, and run B was resumed from its
floorplan at the new placement. The padding lowered the count by only
6 %, so the M2 keep-outs are not set by the spacing of neighbouring cells.
Run B was kept, because its second pass removed 67 % of the violations,
against 55 % at the common density (section 8.5). Its passes left 28,578,
9,477, 8,829, 447, 26, 1 and 0 violations. Detailed routing took 67 minutes
and peaked at 16.9 GB. The result is listed below with slack in
picoseconds.

===============  ======  ======  ==========  ========  =======  ========  =======  ===  ========  =========  ========  ======
Unit             Size    Cells   Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Unrouted  Wall time  Revision  Result
===============  ======  ======  ==========  ========  =======  ========  =======  ===  ========  =========  ========  ======
``wry_rank``     layout  36,775     4,694.8     251.3     33.4    1065.2      1.7    0         0    4,898 s  b001c76   pass
===============  ======  ======  ==========  ========  =======  ========  =======  ===  ========  =========  ========  ======

The wall time runs from placement to the routed timing, and the synthesis
and floorplan of run A took a further 5 minutes. The setup slack at the slow
corner fell from 815 ps before routing to 251.3 ps, because the larger core
lengthens the wires of the comparison matrix.

8.8 Small units on the composed constraints
-------------------------------------------

The small units were laid out on the constraints of section 2 one at a time,
in the order ``wry_thr``, ``wry_evin``, ``wry_keyflt`` and ``wry_csr``, each
with the command below and two cores, while other builds shared the machine.

.. code-block:: sh

   make pnr-<unit> NUM_CORES=2

The results read by ``scripts/pnr_report.py`` are listed below with slack
in picoseconds. Recovery and removal are the worst checks at the reset pins.

===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======
Unit             Cells   Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  Recovery  Removal   Recovery  Removal   DRC  Unrouted  Wall time  Revision  Result
                                                                           WC        WC        BC        BC
===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======
``wry_thr``       6,417       918.3     670.2     31.3    1268.5      1.8    1433.0      41.7    1634.5      20.5    0         0      817 s  94c1d12   pass
``wry_evin``     12,185     1,630.2     644.3     39.5     946.7      1.0    1171.7      43.9    1492.3      26.3    0         0    1,444 s  94c1d12   pass
``wry_keyflt``   15,313     4,060.2      14.5     35.5     622.0      4.8    1191.7      35.5    1513.0      14.9    0         0    2,533 s  f1bb4bf   pass
``wry_csr``      19,226     2,526.7     496.0     23.5     874.3      1.8    1123.0      32.1    1483.7      20.3    0         0    2,017 s  05506f6   pass
===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======

In ``wry_thr`` the hold repairs took 431 buffers after clock tree synthesis
and 214 after global routing. The worst hold path at the fast corner is the
registered output ``sampled_o``, so the minimum output delay of section 2.1
is met at every output. The reset input is buffered by the flow, and the
worst removal check at the fast corner has 20.5 ps of slack.
Detailed routing left 1,618 violations after its first pass and none after
its sixth, and the run peaked at 3.3 GB.

In ``wry_evin`` the hold repairs took 1,482 buffers after clock tree
synthesis and 491 after global routing. The worst hold path at the fast
corner runs from the flop ``seq_q[6]`` to the output ``ev_o[10]`` with 1.0 ps
of slack, and the worst removal check is at a flop of the skid buffer.
Detailed routing left 2,302 violations after its first pass and none after
its fourth, and the run peaked at 4.3 GB.

``wry_keyflt`` was run on f1bb4bf, whose flow files are those of 94c1d12.
The hold repairs took 1,018 buffers after clock tree synthesis and 1,285
after global routing. The worst setup path at the slow corner is still the
feedthrough from ``insert_i[19]`` to ``member_o``, with 14.5 ps of slack, and
the worst hold path at the fast corner runs from the flop
``word_valid_q[688]`` back to itself. Detailed routing left 4,925 violations
after its first pass and none after its seventh. The run peaked at 6.2 GB,
which is above the 6 GB set aside for one layout on the shared machine.

``wry_csr`` was run on 05506f6, whose flow files are also those of
94c1d12. The hold repairs took 1,138 buffers after clock tree synthesis and
1,982 after global routing. Detailed routing left 4,331 violations after its
first pass and none after its fifth, and the run peaked at 6.5 GB, also
above the 6 GB set aside for one layout.

All four units meet setup, hold, recovery and removal at both corners, with
no router violation and no unrouted net.

8.9 Changed units on the composed constraints
---------------------------------------------

``wry_mdmem`` and ``wry_pfq``, whose RTL the mends of the generation, the
read order, the writeback count and the stale verdict changed, were laid out
on revision d0c77f6, whose RTL of ``wry_mdmem``, package and flow files are
those of the present revision. The credit count has changed the RTL of
``wry_pfq`` since (section 6.15). ``wry_mdmem`` ran at full size with two
cores and ``wry_pfq`` at the layout size set with five, side by side.

.. code-block:: sh

   make pnr-wry_mdmem NUM_CORES=2
   make pnr-wry_pfq SIZE=layout NUM_CORES=5

The result of ``wry_mdmem`` is listed below with slack in picoseconds.

===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======
Unit             Cells   Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  Recovery  Removal   Recovery  Removal   DRC  Unrouted  Wall time  Revision  Result
                                                                           WC        WC        BC        BC
===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======
``wry_mdmem``    16,872     2,535.5     421.6     14.6    1035.6      5.6    1307.2      56.3    1551.2      38.0    0         0    2,321 s  d0c77f6   pass
===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======

Detailed routing of ``wry_mdmem`` left 3,622 violations after its first pass
and none after its fifth, and peaked at 5.3 GB. The unit meets setup, hold,
recovery and removal at both corners on its first attempt with the macro
hold uncertainty of section 8.6.

``wry_pfq`` was not routed. Its layout size set now synthesizes to 59,766
cells, against 37,775 in section 8.4, because the translation queue, line
buffer and recent-filter ports of the issue stage were added since, so it is
above the 40,000 cells that the set was sized for. Global routing had no
overflow on any layer and left 12.4 ps of setup slack missing at the slow
corner in its estimate. The first pass of the detailed router took 23
minutes and left 21,580 violations (about 360 per 1,000 cells) at a peak of
17.7 GB. The second pass was killed by the kernel for lack of memory after
37 minutes of routing, at 30 % with 16,683 violations and 19.4 GB, while
unit tests and a synthesis run shared the machine. This is the second
attempt at the unit after that of section 8.4, and neither routed it.
``wry_rank`` is laid out on the composed constraints in section 8.11.

8.10 Credit count on the composed constraints
---------------------------------------------

The credit count of the issue stage removed the reload output of
``wry_csr``, so that unit was laid out again at full size on revision
18f905b, whose RTL of ``wry_csr``, package and flow files are those of the
present revision. ``wry_pctab`` was laid out at the layout size set on
523d2eb, whose RTL of the unit and package is that of the present revision.
The two ran side by side, with two and five cores.

.. code-block:: sh

   make pnr-wry_csr NUM_CORES=2
   make pnr-wry_pctab SIZE=layout NUM_CORES=5

The result of ``wry_csr`` is listed below with slack in picoseconds.

===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======
Unit             Cells   Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  Recovery  Removal   Recovery  Removal   DRC  Unrouted  Wall time  Revision  Result
                                                                           WC        WC        BC        BC
===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======
``wry_csr``      18,950     2,526.6     591.0     20.7     897.2      0.2    1101.7      20.7    1456.3      10.4    0         0    5,749 s  18f905b   pass
===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======

``wry_csr`` meets setup, hold, recovery and removal at both corners, with no
router violation and no unrouted net. Its hold slack at the fast corner is
0.2 ps, against 1.8 ps in section 8.8, so detailed routing took nearly all
of the 10 ps margin of the repair after global routing.

``wry_pctab`` was not routed. It was stopped at 2 minutes into the first
pass of the detailed router, with no violation reported at 10 % and 8.0 GB
held, so that the CI runs of the revision could use the machine. The steps
before it are listed below, with the setup and hold slack of the slow corner
as each step estimates it, in picoseconds.

=================  ==========  =============  ========  ========  ==============
Step               Wall time   Instances      Setup WC  Hold WC   Hold buffers
=================  ==========  =============  ========  ========  ==============
Placement          28 min      63,803            132.6     -41.7
Clock tree         12 min      73,521            120.8       0.0           8,795
Global routing     51 min      77,897             66.8       8.3           4,374
=================  ==========  =============  ========  ========  ==============

Instances count every standard cell, tap cells and hold buffers included.
Global routing had no overflow on any layer and peaked at 2.2 GB. The hold
repairs took 13,169 buffers, about a third of the synthesized cells, and the
repair after global routing ended at its 10 ps margin on
``pc_state_o[85]``. Synthesis and floorplan took a further 13 minutes,
including 6 minutes of macro placement.

8.11 Large units on one revision
--------------------------------

The large units were laid out one at a time at the layout size set, each with
five cores while only single unit tests, single top-level runs and unit
synthesis runs shared the machine. ``wry_rank`` ran on revision d0db969,
whose RTL of the unit, package and flow files are those of the present
revision apart from the layout set of ``wry_pfq`` (section 8.3), which
``wry_rank`` does not read.

.. code-block:: sh

   make pnr-wry_rank WRY_SIZE=layout NUM_CORES=5

The result is listed below with slack in picoseconds.

===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======
Unit             Cells   Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  Recovery  Removal   Recovery  Removal   DRC  Unrouted  Wall time  Revision  Result
                                                                           WC        WC        BC        BC
===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======
``wry_rank``     39,590     4,918.4     178.6     39.9    1023.3      3.8    1734.0      49.0    1773.4      22.2    0         0    4,664 s  d0db969   pass
===============  ======  ==========  ========  =======  ========  =======  ========  ========  ========  ========  ===  ========  =========  ========  ======

``wry_rank`` meets setup, hold, recovery and removal at both corners, with
no router violation and no unrouted net, on the sparse floorplan of section
8.1. The steps before detailed routing took 15 minutes, and the hold repairs
took 2,575 buffers after clock tree synthesis and 1,433 after global
routing. The detailed router left 29,505 violations after its first pass,
10,255 after the second, 9,429, 430 and 14 after the next three and none
after the sixth, in 60 minutes at a peak of 17.4 GB. Its worst slow-corner
setup path runs from the input ``cfg_i[265]`` into ``s1_cand_q[936]`` with
178.6 ps, against 251.3 ps on the earlier constraints (section 8.7).

``wry_pctab`` was laid out after it on revision f096ca6, with the same
command and ``WRY_SIZE=layout``. The present RTL of the unit differs from
that revision in the history read address of section 6.16 only. The run was stopped for 22 minutes
during global routing while the CI run of section 11.1 of *Wryneck-PF
Top-Level Verification* used the machine, and its wall time includes that
stop. It routed with no violation left after its seventh pass (19,228, 2,821, 1,998, 88, 10, 10 and 0), in 61 minutes at a peak of 23.4 GB, and has 66,327 cells and 19 macros. Setup is met with 92.5 ps at the slow corner and 687.0 ps at the fast one, recovery with 938.7 and 1354.1 ps and removal with 118.0 and 46.5 ps, and slow-corner hold with 32.8 ps. Fast-corner hold fails by 14.4 ps on the registered output ``pc_state_o[856]``, whose flop reaches the port through an inverter and an output buffer 84.5 ps after its clock, against the 100 ps that the output minimum delay of section 2.1 asks after the reference flop's clock. ``scripts/pnr_report.py`` therefore fails the unit (wall time 8,225 s). This is the third attempt at the unit, and the first that routed it.

``wry_combine`` was started on revision f8f138f with the same command and
``WRY_SIZE=layout``. Its RTL differs from the present one only in internal
names, comments and simulation checks, which an equivalence check of the two
at full size proved equal. The steps up to clock tree synthesis took 28
minutes. The hold repair after global routing then stalled on about twenty
write-data pins of the stream macros at -20.0 ps against the raised macro
uncertainty. The run was stopped after 1,720 iterations and resumed from clock
tree synthesis with the buffer cap of section 8.1, where the repair ended at
1,170 buffers with those pins unchanged (they meet the 50 ps of sign-off with
about zero margin in the estimate). Setup was met in the repair with 3.7 ps.
The first pass of detailed routing left 20,318 violations in 23 minutes at a
peak of 14.8 GB, and the second pass had 13,074 left at 60 % when the run
was stopped for the CI run of section 11.1 of *Wryneck-PF Top-Level
Verification*, because the machine could not hold both. The unit therefore
has no routed result. ``wry_rowupd`` and ``wry_mdc`` were not started.

9. Gate-level checks
====================

9.1 Reset check
---------------

``make gate DESIGN=<unit>`` simulates the netlist of ``make synth
DESIGN=<unit>`` in Icarus Verilog with the Verilog models of the ASAP7 cells.
Every flop starts unknown. A generated testbench holds ``rst_ni`` low for
four cycles with every other input at 0, releases it and checks at every
falling clock edge, from the last reset cycle to 16 cycles after release, that
no control output holds an unknown bit. Control outputs are those whose
names hold ``valid``, ``ready``, ``busy``, ``idle``, ``irq``, ``_en_o``,
``allow``, ``sampled``, ``degree``, ``done``, ``drop``, ``cfg``, ``fence``,
``clear``, ``load``, ``epoch``, ``pready``, ``pslverr`` or ``pmu``, and the
list is written to ``build/gate/<unit>/checked.txt``. The check fails on any
unknown bit, a compile or simulation error, or a missing result line.

The RAM macros are simulated with the models of ``syn/wry_macro_models.v``.
Their contents start unknown, and their read data is unknown in every cycle
after one without a read, because the macros are not known to hold it. A
control output that depends on stale read data therefore fails the check.

The unit netlists below were checked while the top run of revision 4730ad9
(section 6.1) was still mapping ``wry_rank`` and ``wry_combine``. Once the run
finished, the joined top netlist was checked with the same script
(``scripts/gate.py wry_top build/syn/wry_top/wry_top.v``, as ``make gate
DESIGN=wry_top`` runs it). The netlists of ``wry_rank`` and ``wry_combine``
were checked only as part of the top.

===============  =======  ===============  =======  =======
Netlist            Cells  Control outputs  Unknown  Result
===============  =======  ===============  =======  =======
``wry_mdc``       86,970               11        0  pass
``wry_pctab``     58,027                8        0  pass
``wry_pfq``       78,605               10        0  pass
``wry_rowupd``    44,110                3        0  pass
``wry_csr``       12,557               10        0  pass
``wry_keyflt``    14,197                2        0  pass
``wry_mdmem``     10,760               11        0  pass
``wry_evin``       7,057                5        0  pass
``wry_thr``        4,533                8        0  pass
``wry_rank``                                        not run alone
``wry_combine``                                     not run alone
``wry_top``      553,746               22        0  pass
===============  =======  ===============  =======  =======

The joined top netlists of revision 0f57725 (section 6.6), of the whole-top
run of c4076d2 (549,388 cells) and of the join of d65950c (section 6.7,
549,845 cells) were checked the same way, and each left reset with all 22
control outputs known.
The joined top netlist of the first release candidate (section 6.9, 554,436
cells) was
checked with ``make gate DESIGN=wry_top`` on the output of that run, and it
left reset with all 22 control outputs known, from the last reset cycle to
16 cycles after release. The joined top netlist of the release candidate
(section 6.10, 555,542 cells) was checked in the same way and also left
reset with all 22 control outputs known.

9.2 Test against the model
--------------------------

``make gate-test`` runs one test of ``dv/tests/cases/top_tests.txt`` on a top
netlist in Verilator, in lockstep with the reference model, with the C++
harness of the RTL tests. The netlist keeps the port names and widths of
``wry_top``, with packed structures as plain vectors, so the harness links to
it unchanged. The test passes when the harness exits with status 0 and its
last result line is ``result PASS``. A divergence from the model, an
assertion of an RTL unit, a crash, a build error or a run longer than 7,200 s
fails it. The variables below select the run.

=================  ==================  =====================================
Variable           Default             Use
=================  ==================  =====================================
``NETLIST``        ``GATE_NETLIST``    netlist holding ``wry_top``
``GATE_REVISION``  ``HEAD``            commit the netlist was synthesized from
``GATE_TEST``      ``smoke_listwalk``  test of the list
``GATE_UNITS``     (none)              unit netlists added to a top netlist
                                       whose units are black boxes
``GATE_JOBS``      2                   Verilator and compiler jobs
=================  ==================  =====================================

The harness, the model, the RTL and the test list are exported from
``GATE_REVISION`` into ``build/gate/test/tree``, because the observation
records of the top change between revisions. The ports of the netlist top
are compared with those of the RTL top of that revision, elaborated by slang,
and any difference in name, direction or width stops the run. For example,
the 25-bit ``obs_acc_o`` of 0f57725 does not match the 26-bit record of the
next revision.

The ASAP7 Verilog models are built on UDP tables, which Verilator does not
read. The combinational cells are therefore written by Yosys from the RVT TT
Liberty files at every run, and the flops and the clock gate are modelled in
``dv/gate/wry_gate_cells.v`` after the ff and latch groups of the same
library. The RAM macros use ``syn/wry_macro_models.v``, in which unknown read
data becomes a random value under ``--x-assign unique``. A cell or macro of
the netlist without a model stops the run. Every flop and every macro word
starts at a random value (``+verilator+rand+reset+2``), and the harness
applies the reset of the RTL tests.

Every unit netlist is verilated alone into a static library with a wrapper
module (``verilator --lib-create``), up to ``GATE_JOBS`` units at a time, and
the glue logic of ``wry_top`` is verilated with the harness around the
wrappers. A library is kept while its netlist, the cell models and the
options are unchanged, so the units can be built as their netlists appear and
only the last ones are left once the top run ends. The whole netlist is not
verilated in one piece, because the time grows faster than the netlist. With
the other units in RTL, the glue and ``wry_pctab`` (53,622 instances) took
115 s, and the glue, ``wry_pctab`` and ``wry_mdc`` (140,682 instances) took
1,177 s and 3.1 GB. A library runs its unit model on every change of its
inputs and on every clock edge, so a combinational path through several units
settles in the scheduling loop of the harness.

A unit missing from the netlists runs as the RTL of ``GATE_REVISION``. The
parameters that the top netlist sets on an RTL unit are kept where its module
header declares them. This allows the flow to run on the netlist of a top run
whose large units are still being mapped, for example:

.. code-block:: sh

   make gate-test DESIGN=wry_top GATE_REVISION=0f57725 \
     NETLIST=$SYN/wry_top/results/asap7/wry_top/base/1_2_yosys.v \
     GATE_UNITS="$SYN/wry_pctab/results/asap7/wry_pctab/base/1_2_yosys.v"

The runs below were made on the netlists of the top run of revision 0f57725,
with the harness, model and RTL of that revision, on the shared build machine
at a load average near 28. Each ran ``smoke_listwalk`` (2,048-node list walk
of 4 PCs through a 16 KB L2, seed 1) to its end. The units not listed as
gate-level ran as RTL. Build time is the wall time of the unit libraries and
the harness, and memory is the peak resident size of the largest process.

===  ===================================  =========  =========  ===========  =========  ======
Run  Gate-level                           Instances  Build      Memory       Test       Result
===  ===================================  =========  =========  ===========  =========  ======
1    glue, ``wry_pctab``                     53,622     586 s     1,607 MB       29 s    pass
2    glue, ``wry_pctab``, ``wry_mdc``       140,682   1,615 s     3,790 MB       43 s    pass
3    glue and every unit except             313,290   1,854 s     1,839 MB      657 s    pass
     ``wry_rank`` and ``wry_combine``
4    glue and every unit except             427,112   2,809 s     2,710 MB    1,319 s    pass
     ``wry_combine``
5    glue and every unit                    549,427   3,816 s     2,877 MB    1,158 s    pass
===  ===================================  =========  =========  ===========  =========  ======

Every run took 152,238 cycles. Run 1 was built in one piece, before the
libraries were used, and run 2 built its libraries at ``-O1``. The build
time of runs 3 and 4 is the sum over their libraries, built one after
another at ``-O0`` as their netlists appeared, and their harness.
``wry_combine`` had not finished mapping when run 4 was started. Run 5 is
the whole top, with no unit in RTL. It took the glue netlist and the eleven
unit netlists that the joined top netlist is made of, because the joined
file is written only after the top timing, which had not finished. Its build
time is that of run 4 plus the library of ``wry_combine`` (376 s to
verilate and 532 s to compile) and the harness (99 s).

The joined top netlist of revision d65950c (section 6.7, 549,856 instances)
was run the same way with the harness, model and RTL of that revision
(``make gate-test GATE_REVISION=d65950c``). ``smoke_listwalk`` passed, with
152,238 cycles in 853 s. The unit library of ``wry_combine``, the largest,
took 155 s to verilate and 219 s to compile. The joined netlist of an
earlier join with the same RTL for every unit but ``wry_pfq``, ``wry_mdmem``
and ``wry_csr`` (549,399 instances, revision 03f347d) had passed the same
test in 1,031 s.

The joined top netlist of the first release candidate (section 6.9) was run
with
``make gate-test GATE_REVISION=c945bd1 GATE_JOBS=4``. Every unit library was
the one built from the same module text of the unit netlists while the top
run went on, so only the glue and the harness were built for it. ``smoke_listwalk`` passed in lockstep with the model, with 151,882 cycles in 860 s.

The joined top netlist of the release candidate (section 6.10, synthesized
from f37eddb) was run with ``make gate-test GATE_REVISION=b001c76``, whose
RTL is that of f37eddb and whose harness is that of the candidate. Every
unit library was built anew, ``wry_combine`` in 350 s of Verilator and 279 s
of compile at 2.9 GB. ``smoke_listwalk`` passed in lockstep with the model,
with 151,882 cycles in 596 s, and the whole run took 23 minutes on two
cores.

As a check of the flow, run 1 was built again with the ``AO21x1`` model
changed from an AND to an OR of ``A1`` and ``A2``, and the test failed at
cycle 155 with a model divergence on the ``obs_acc`` record.

10. Not run
===========

The following were not run or not finished:

* The layouts of ``wry_combine``, ``wry_rank``, ``wry_pctab``, ``wry_pfq``,
  ``wry_rowupd`` and ``wry_mdc`` at the layout size set (sections 8.2, 8.4
  and 8.5). ``wry_rank`` was stopped after two passes of the detailed router
  in the fourth attempt, ``wry_pfq`` after one in the third, and the other
  four were not started in either.
* ``make pnr`` of ``wry_keyflt`` on the release candidate (section 8.6).
  Its routed figures are of 98b52f0 (section 8.2).
* The hold of the ``wry_combine`` flops that drive the write data of its
  stream macros after detailed routing. It was checked after the hold
  repairs of clock tree synthesis and global routing only (section 8.2).
* Layouts on the constraints of section 2 of the six large units. The
  layout of ``wry_pfq`` in section 8.9 did not route, and the others in
  sections 8.2 to 8.7 were made on the earlier constraints of section 2.4,
  so they show neither recovery and removal nor hold against the composed
  output budget.
* Synthesis of the wrappers on the constraints of section 2, and a top run
  with the present RTL of ``wry_mdc`` (section 6.14). The resizer check of
  the ``ev_valid_i`` path of section 6.13 was not run for lack of time. The recovery and
  removal figures of the synchronizer output in the top run of section 6.13
  are extrapolations, because the reset net is not buffered before layout.
* Timing of the reset tree of the top, between the synchronizer and the
  ``rst_ni`` port of every unit, against the budget of section 2.2, and
  timing of the paths between units in an assembled layout. The top is not
  laid out, so hold between units rests on the composed budgets of section
  2.1.

The crossings of section 6.2 marked as not timed, and the 1.7 ps failure of
section 6.1, belong to the top run of revision 4730ad9. Every path between
units is timed in the top runs of sections 6.9 and 6.10, and the second has
no failing setup path.

Timing before placement holds no wire delay and no clock tree, so the
figures of section 6 are not a sign-off.
