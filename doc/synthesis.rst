Synthesis and timing
====================

We synthesize with OpenROAD-flow-scripts at ASAP7 (config
``syn/asap7/config.mk``, constraints ``syn/asap7/constraint.sdc``) up to the
synthesized netlist, and time that netlist with OpenSTA for setup and hold
at both the slow (WC) and the fast (BC) corner. Nothing is placed, so the clocks are
ideal and there are no wire loads. The clock is 2.5 ns (400 MHz). The
netlist step stops on any driver conflict in the flow log.

The RAM arrays of the plan are all behind ``vt_ram_1r1w``, which maps an
array over 4,096 bits to ``fakeregfile_64x64`` tiles: the write data buffer,
the reorder buffers and their descriptors, the read data queues and the ACT
counters.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - what it does
   * - ``make synth-small``
     - the whole small build, flat
   * - ``make synth-small-units``
     - the small build kept hierarchical, with its cells counted by unit
       instance
   * - ``make synth-large``
     - every unit of the large build on its own, at the large build's
       parameters (``make synth-large-<unit>`` for one)
   * - ``make synth-large-top``
     - the whole large build timed from the unit netlists of
       ``synth-large`` and a synthesized netlist of the glue
   * - ``make synth-large-subch-units``
     - one large-build subchannel kept hierarchical, so its units are timed
       against each other

By default each design is elaborated flat with Yosys ``read_slang`` first and
handed to the flow as one netlist. With ``SYNTH_SOURCES=direct`` the flow
reads the build's file list itself, and its slang front end keeps the
hierarchy until synthesis flattens it. That route needs every modport to list
as outputs only what its module drives, because the front end gives a listed
output that the module leaves undriven an X driver of its own, and the flow's
``opt_clean`` then resolves the conflict in favour of the constant.
``vt_sched_maint`` and ``vt_sched_slot`` take their own views of
``vt_maint_if``, ``vt_tcheck_if`` and ``vt_safe_if`` for this reason. Both
routes give the same unit results within the noise of technology mapping:

.. list-table::
   :header-rows: 1

   * - unit (large parameters)
     - cells, flat / direct
     - area (um^2), flat / direct
     - setup WNS (ps), flat / direct
   * - ``vt_port``
     - 23,676 / 24,063
     - 3,401.4 / 3,404.8
     - +395.2 / +414.5
   * - ``vt_init``
     - 35,639 / 35,617
     - 4,911.6 / 4,885.2
     - +126.4 / +174.7
   * - ``vt_ecc_log``
     - 2,614 / 2,621
     - 431.4 / 431.3
     - +1,185.4 / +1,188.8

Flat stays the default because the small build has not been compared on
both routes. Its direct synthesis was stopped by the out-of-memory killer in
technology mapping (``yosys-abc`` at 5.0 GB) while other jobs shared the
machine.

Large build by unit
-------------------

The large build does not fit next to the simulations on a 24 GB machine, so
``make synth-large`` synthesizes one unit at a time from the same config and
SDC. Every unit port gets the SDC's budget: an input arrives at 40% of the
period and an output must be stable 40% before the edge. A path from an
input straight to an output therefore gets only 0.5 ns. These budgets do not
add up across a unit boundary, so the whole build is timed separately (next
section). Results for one instance of each unit, each from its own ``make
synth-large-<unit>`` (the unit's name without the prefix), all from one
``make synth-large`` on commit 637a4a4 of the release RTL except the
``vt_refm`` row, which is from ``make synth-large-refm`` on commit 9f01850,
whose ABO sequencer orders the first RFMs by the end of each rank's running
refresh. The other units are the same RTL in both commits. These runs
kept no clock uncertainty. The figures of the current RTL with the
uncertainty of the constraints are in the README, under Measured results:

.. list-table::
   :header-rows: 1

   * - unit
     - instances
     - cells
     - RAM macros
     - area (um^2)
     - setup WNS, slow / fast (ps)
     - hold WNS, slow / fast (ps)
   * - ``vt_sched``
     - 2
     - 383,964
     - 0
     - 40,747.9
     - +96.7 / +848.8
     - +58.5 / +46.7
   * - ``vt_txq``
     - 2
     - 103,149
     - 17
     - 16,770.0
     - +274.6 / +924.0
     - +15.1 / +7.2
   * - ``vt_refm``
     - 2
     - 4,977
     - 0
     - 556.8
     - +10.4 / +263.8
     - +60.5 / +46.9
   * - ``vt_ecc``
     - 2
     - 7,300
     - 0
     - 1,388.8
     - +376.1 / +441.3
     - +42.2 / +37.2
   * - ``vt_pwr``
     - 2
     - 760
     - 0
     - 85.1
     - +142.0 / +329.0
     - +96.4 / +51.2
   * - ``vt_qos``
     - 1
     - 52,356
     - 0
     - 5,811.3
     - +44.1 / +281.2
     - +62.2 / +46.9
   * - ``vt_rdret``
     - 1
     - 179,833
     - 162
     - 61,442.7
     - +476.9 / +1,075.7
     - +15.1 / +7.2
   * - ``vt_port``
     - 8
     - 23,676
     - 0
     - 3,401.4
     - +395.2 / +449.8
     - +35.9 / +37.0
   * - ``vt_init``
     - 1
     - 35,876
     - 0
     - 4,920.5
     - +120.2 / +315.6
     - +59.7 / +46.9
   * - ``vt_actgov``
     - 1
     - 108,920
     - 8
     - 15,736.5
     - +475.7 / +1,000.7
     - +31.8 / +1.4
   * - ``vt_ecc_log``
     - 1
     - 2,614
     - 0
     - 431.4
     - +1,185.4 / +1,349.8
     - +35.9 / +43.7

``vt_refm`` had missed setup at the slow corner on its input-to-output
paths from the issued row command (``maint.row_issued``) to the refresh
request (``maint.ref_req``), which get 500 ps under the port budgets: by
140.4 ps and 96.7 ps on earlier commits of this release, and by 35.0 ps on
commit 637a4a4 (12 cells), whose refresh request drops for a cycle instead
of passing to the other rank in the issue cycle. The first-RFM order of
commit 9f01850 leaves the RFM pick one term shorter, and the worst path is
now ``enable`` to ``maint.ref_req`` (9 cells).

The worst setup path of each unit at the slow corner:

.. list-table::
   :header-rows: 1

   * - unit
     - worst setup path
   * - ``vt_sched``
     - ``cfg`` to the idle precharge register ``idle_row_q``
   * - ``vt_txq``
     - ``merge.wq_idx`` to the ``sched.rq_blocked`` register, 22 cells
   * - ``vt_refm``
     - ``enable`` to ``maint.ref_req``, 9 cells
   * - ``vt_ecc``
     - ``cfg`` to ``scrub_valid``, 4 cells
   * - ``vt_pwr``
     - ``cfg`` to ``maint.pwr_req``, 12 cells
   * - ``vt_qos``
     - ``wr_valid`` to ``wr_ready``, 15 cells
   * - ``vt_rdret``
     - read data queue ``out_tag`` to ``mrr.tag``, 3 cells
   * - ``vt_port``
     - ``cfg`` to ``s_axi_arready``, 2 cells
   * - ``vt_init``
     - ``maint.row_issued`` to ``maint.tbl_req``, 11 cells
   * - ``vt_actgov``
     - ``act.act_port`` to the ACT-cap counters, 25 cells
   * - ``vt_ecc_log``
     - ``clear`` to ``ue_addr``, 9 cells

Every unit meets setup and hold at both corners. The whole ``make
synth-large`` took 66 minutes with two cores while another synthesis shared
the machine, ``vt_sched`` alone 2,316 s of flow synthesis (about 10 GB in
technology mapping), ``vt_txq`` 486 s, ``vt_rdret`` 231 s, ``vt_actgov`` 182 s
and ``vt_qos`` 115 s. The tightest hold is +1.4 ps at the fast corner in ``vt_actgov``,
from the ACT counter read stage into the counter RAM tiles, then +7.2 ps in
``vt_txq`` and ``vt_rdret``, into the RAM tiles from a unit input that
arrives 50 ps after the edge.

Four units needed changes to get here, all of them on paths that start at a
unit input. ``vt_txq`` reports queue releases and partial-write commits from
registers, one cycle after the entry is freed (it was at -1,595.8 ps, from
``cfg.phy_wrlat`` through the write data buffer's read-out tap to the
release port). ``vt_sched`` works from a registered copy of the timing set
and registers its count of eligible WQ entries, corrected for the writes
issued since (it was at -430.9 ps). ``vt_refm`` keeps its own copies of
``CTRL.REFSB_MODE`` and of the rank power states and compares the debt with
its levels a cycle ahead (it was at -249.6 ps). ``vt_qos`` keeps registered
copies of the configuration it reads and its own copy of the queues' free
counts (it was at -868.5 ps). Copies of the timing set are safe because the
timing commit holds its claim for one cycle after the new set is live.

Whole large build
-----------------

``make synth-large-top`` links the unit netlists under a synthesized netlist
of the glue and runs OpenSTA over the whole of ``vt_dmc_large`` with the same
SDC. The glue is everything in ``vt_dmc_large``, ``vt_dmc`` and ``vt_subch``
that is not a unit instance: the reset synchronizers, ``vt_safe_ctrl`` and
the queue-empty and status logic (about 620 cells). We get it in three steps.

1. Yosys elaborates ``vt_dmc_large`` with ``read_slang --keep-hierarchy``
   (``syn/top_glue.tcl``). slang refuses to black-box a module that has
   interface ports, so the whole build is elaborated and the unit modules are
   emptied afterwards. Every instance of a unit points at one black box
   ``vt_large_<unit>``, and the glue is flattened.
2. The flow synthesizes the glue with the black boxes passed in
   ``SYNTH_BLACKBOXES`` and stops at its Yosys netlist, because its database
   step wants a LEF view of every instance.
3. OpenSTA reads the glue netlist and the eleven unit netlists, links
   ``vt_dmc_large`` and times it (``syn/sta_top.tcl``).

When read_slang keeps a module that has interface ports it names the ports
as the unit netlists do (``admit.rq_release``, ``req[0].rd_valid``, ``cfg``
as one vector), so no renaming is needed, and ``syn/top_ports.py`` checks the
match. Port 0's netlist stands for all eight ports, which differ only in
``PORT_INDEX``, and subchannel 0's ``vt_ecc`` for both subchannels, whose
``SUBCH_INDEX`` only sets the subchannel bit of the scrub address.

The target does not rebuild the unit netlists, because ``vt_sched`` alone
takes over an hour. It fails when a unit netlist is missing, when a unit
netlist's ports differ from the current RTL, when an instance port is left
open or connected at the wrong width (except the two outputs of ``u_rdret``
that the RTL leaves open), when OpenSTA warns while it links, or when the
summary lacks a field. Its reports are in ``<build>/synth/vt_large_top``:
``sta/summary.txt`` has the same fields as a unit run, ``sta/units.txt`` the
cells by unit instance, and ``sta/across.txt`` the failing endpoints by unit,
the worst slack of every pair of connected units and the worst paths through
those crossings.

On the unit netlists of ``make synth-large`` on commit 637a4a4 it gave the
figures below. Its ``vt_refm`` is the one of that commit, not the shorter
one of 9f01850, and the whole build was not rerun on the latter:

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 1,569,959 (the unit runs' counts and the glue cells)
   * - area
     - 234,736.9 um^2
   * - RAM macros
     - 204
   * - setup WNS / TNS (slow corner)
     - +146.8 ps / 0
   * - setup WNS / TNS (fast corner)
     - +847.4 ps / 0
   * - hold WNS / TNS (slow corner)
     - +43.1 ps / 0
   * - hold WNS / TNS (fast corner)
     - -2.3 ps / -4,634.4 ps, 2,036 endpoints
   * - run time
     - glue elaboration 29 s, glue synthesis 8 s, OpenSTA 223 s at 7.0 GB

The worst setup path starts at ``phy0_alert_n``, a top-level input with the
SDC's input budget, and runs through ``vt_refm`` into the scheduler's idle
precharge register (49 cells). The tightest crossing between two units is
``vt_refm`` to ``vt_sched`` at +146.8 ps, then ``vt_pwr`` to ``vt_sched``
(+340.3 ps) and ``vt_rdret`` to ``vt_txq`` (+395.5 ps). The ``vt_refm``
paths that miss in the unit run of that commit meet here, with +146.8 ps
from ``vt_refm`` into ``vt_sched`` and +690.3 ps the other way. Every other crossing
has more than 800 ps.

Hold fails only where a flop in one unit drives the data input of a RAM tile
in another with no logic between: the admit data of ``vt_qos`` into the write
data buffer of each ``vt_txq`` (512 endpoints each) and the read line of
``vt_ecc`` into the read data queues of ``vt_rdret`` (1,012). The unit runs
could not see this, because their inputs arrive 50 ps after the edge. With
ideal clocks and no placement these paths are left for hold fixing after
clock tree synthesis, which no target here runs.

Before the unit changes above, the same target gave -80.6 ps on the path
from ``PHY_CFG`` through ``vt_txq`` to the release port and into the free
counts of ``vt_qos``, which ``vt_txq`` now registers.

One subchannel kept hierarchical
--------------------------------

``make synth-large-subch-units`` synthesizes one ``vt_subch`` at the large
build's parameters with the flow's hierarchical mode, so abc maps one module
at a time (a flat ``vt_subch`` ran abc out of memory at 10 GB). It was run
once, on the design before the unit changes above, and took 78 minutes. It
gave 522,860 cells (``vt_sched`` 396,552, ``vt_txq`` 113,174) and a setup
WNS of -1,642.7 ps, set by the same ``cfg`` input paths that failed the unit
runs. Nothing is optimized across a kept module's ports, so its cell count is
above the sum of the flat unit runs.

Small build
-----------

``make synth-small`` on commit 8598983, with the clock uncertainty of the
constraints (50 ps setup, 20 ps hold), gave these figures. That commit has
every mend of this release except the issue-stage drop of late ABO drain
columns, which adds one term to the column issue test.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 339,864
   * - area
     - 52,050.9 um^2
   * - RAM macros
     - 44
   * - setup WNS / TNS, slow corner
     - +425.2 ps / 0
   * - setup WNS / TNS, fast corner
     - +957.8 ps / 0
   * - hold WNS / TNS, slow corner
     - +22.2 ps / 0
   * - hold WNS / TNS, fast corner
     - -22.3 ps / -22,940.8 ps
   * - run time
     - elaboration 36 s, flow synthesis 2,986 s (on a loaded machine)

The 20 worst setup paths run from ``phy0_alert_n`` into the scheduler's
maintenance and idle precharge registers (``maint_row_q``, ``idle_row_q``)
and the write drain's counters (``wq_count_q``, ``high_left_q``), 21 to 33
cells deep. The slack includes the 50 ps setup uncertainty, and the paths
between ``clk`` and ``pclk`` meet their one-period bound within it. Hold
fails at the fast corner before clock tree synthesis (ideal clocks) on the
same flop-to-RAM paths as before, now by the 20 ps hold uncertainty more.
Each is a flop wired straight to a RAM tile's write data with no cell
between, whose clock-to-Q of 47.7 ps is below the tile's 50 ps hold time:

.. list-table::
   :header-rows: 1

   * - from
     - into
   * - ``admit[*].data`` of ``vt_dmc``
     - write data buffer tiles of ``vt_txq`` (``u_wdb.u_adm_ram``)
   * - ``rdline[*].data`` and ``rdline[*].status`` of ``vt_dmc``
     - read data queue tiles of ``vt_rdret`` (``u_line_ram``)

These are the flop-to-RAM paths between units that the layout section below
closes.

``make synth-small-units`` synthesizes
the small build hierarchically through the direct route
(``SYNTH_HIERARCHICAL=1``, ASAP7's minimum keep size of 1,000 NAND2
equivalents) and adds up the kept modules by unit instance. The flow
dissolves smaller modules into their parents, so the own logic of
``vt_subch``, ``vt_pwr`` and ``vt_safe_ctrl`` counts as top glue. These
counts were taken before the timing changes of the large build:

.. list-table::
   :header-rows: 1

   * - unit instance (small build)
     - cells
     - area (um^2)
   * - ``vt_sched``
     - 163,248
     - 17,118.0
   * - ``vt_txq``
     - 40,134
     - 8,889.5
   * - ``vt_init``
     - 35,770
     - 4,639.9
   * - ``vt_actgov``
     - 25,311
     - 3,398.1
   * - ``vt_rdret``
     - 21,328
     - 9,124.0
   * - ``vt_port`` (port 0)
     - 18,893
     - 2,609.2
   * - ``vt_port`` (port 1)
     - 18,718
     - 2,598.3
   * - ``vt_ecc``
     - 8,255
     - 1,476.8
   * - ``vt_qos``
     - 6,748
     - 888.2
   * - ``vt_refm``
     - 3,176
     - 357.0
   * - ``vt_ecc_log``
     - 1,272
     - 212.3
   * - top glue
     - 2,074
     - 292.0
   * - total
     - 344,927
     - 51,603.3

Layout
------

Every unit is placed and routed on its own with OpenROAD-flow-scripts, from
the same config and SDC as synthesis, at sizes cut down until a run is about
30,000 cells or less. ``make pnr-<unit>`` runs one unit through the flow to
its final report and then times the routed netlist at both corners on the
extracted parasitics (``syn/pnr_sta.tcl``). ``make pnr`` runs every unit,
two at a time with ``make -j2``, and ``make pnr-report`` prints the table
below from the flow's reports (``syn/pnr_report.py``). The report fails when
a unit's run or one of its figures is missing, and when a unit has a router
DRC violation, an unrouted net or negative slack at either corner. A run
that the out-of-memory killer ended part way can go on from its last
finished step with ``make pnr-<unit> PNR_RESUME=1``, and its run time then
adds up the attempts.

A unit is elaborated at its reduced parameters, but its interface ports keep
the interface's default sizes, because slang sizes the interfaces of the top
module from their own defaults. Every unit also takes the whole
configuration vector. Before the flow sees the netlist we therefore drop
every port bit that no cell reads or drives (``syn/pnr_ports.py``). vt_txq,
for example, keeps 4,181 of its 14,719 port bits. The pins then go on every
track of M4 and M5 around the core, and ``vt_qos`` and ``vt_sched`` are given
a low utilization so that their pins fit.

The RAMs keep their macros at the reduced sizes. The write data buffer of
``vt_txq`` stays at 16 entries, so both of its arrays stay over the
4,096-bit limit of ``vt_ram_1r1w``.

``vt_sched`` is 101,000 cells even with one rank and eight-entry queues, and
84,000 of them are the timing counters of ``vt_tcheck``, which keeps a set
for each of the 32 banks of a rank. ``vt_tcheck`` can keep counters for only
the lowest banks of a rank (``KEPT_BANKS``). A bank above it is reported as
never ready, so its outputs are constants and ``syn/pnr_ports.py`` drops
their pins. ``KEPT_BANKS`` defaults to the 32 banks of a rank and no build
sets it lower. ``vt_tcheck`` alone is laid out with 8 banks kept (bank
groups 0 and 1), 25,910 cells after synthesis.

The scheduler is laid out with ``vt_tcheck`` inside, which ``vt_sched``
passes ``TCHECK_KEPT_BANKS=4``, so the paths from the checker through the
pick and back into the checker stay flop-to-flop in one layout. With 8 banks
kept the run would have been about 56,000 cells, and a run at 60,000 cells
had taken 18 GB, so 4 banks were kept. The run is 43,003 cells after
synthesis, with 3,569 of its 13,871 port bits left as pins, at 25%
utilization.

Earlier runs cut ``vt_tcheck`` out and made its connections into pins. Each
side of a path through the cut then got the SDC's 40% port budget, which
left 500 ps for the scheduler's part, and eight endpoints at the cut were at
-296.5 ps after global routing. With the checker inside, global routing ends
at +155.4 ps of setup slack at the slow corner and +13.0 ps of hold slack at
the fast corner (``make pnr-sched`` on the scheduler before the rules added
before release).

Constraints in layout
~~~~~~~~~~~~~~~~~~~~~

The port budgets are those of synthesis (input at 40% of the period, output
stable 40% before the edge, earliest input change 50 ps after the edge). In
a layout run they count from the clock at one of the unit's own flops rather
than from the clock port. In the whole build the unit sits under the top's
clock tree, which is balanced against the other units' trees, so its
neighbours' flops are clocked when its own are. Counted from the port, every
input into a flop failed hold by the unit's clock insertion delay (-127 ps in
``vt_ecc``), and hold repair ran out of buffers.

A unit output must also hold for 50 ps after the edge, the earliest input
change that the receiving unit was timed with. This closes the hold paths
that cross from a flop in one unit to a RAM tile in another with no logic
between, which failed the whole large build by 2.3 ps before clock tree
synthesis: ``vt_qos`` into the write data buffer of ``vt_txq`` and ``vt_ecc``
into the read data queues of ``vt_rdret``. The driving unit's run now buffers
the output and the receiving unit's run meets the RAM's 50 ps hold time
with its input arriving at 50 ps. Hold is repaired after clock tree synthesis
with a margin of 10 ps (``HOLD_SLACK_MARGIN``). In the ``vt_txq`` layout the
admit data inputs meet hold into the write data buffer tiles by 9.4 ps at the
fast corner, every hold path of the ``vt_rdret`` layout has 14.0 ps or more
there, and the ``vt_qos`` and ``vt_ecc`` layouts meet hold at their outputs.

Units and results
~~~~~~~~~~~~~~~~~

Each unit's target is ``make pnr-<unit>`` with the unit's name without the
prefix (``make pnr-ecc``). Pins are the port bits left after the unused ones
are dropped.

.. list-table::
   :header-rows: 1

   * - unit
     - parameters
     - pins
     - utilization target
   * - ``vt_ecc``
     - ``NUM_SUBCH=2 NUM_RANKS=2 SUBCH_INDEX=0 WQ_DEPTH=32``
     - 2,462
     - 40%
   * - ``vt_qos``
     - ``NUM_PORTS=4 NUM_SUBCH=2 RQ_DEPTH=32 WQ_DEPTH=16``
     - 7,156
     - 20%
   * - ``vt_txq``
     - ``RQ_DEPTH=16 WQ_DEPTH=16 NUM_RANKS=1``
     - 4,181
     - 35%
   * - ``vt_rdret``
     - ``NUM_PORTS=2 NUM_SUBCH=1 ROB_DEPTH=32``
     - 2,381
     - 30%
   * - ``vt_port``
     - ``NUM_SUBCH=2 NUM_RANKS=2 PORT_INDEX=0``
     - 1,837
     - 40%
   * - ``vt_actgov``
     - ``NUM_PORTS=2 NUM_SUBCH=1 NUM_RANKS=1``
     - 349
     - 40%
   * - ``vt_init``
     - ``NUM_PORTS=2 NUM_SUBCH=1 NUM_RANKS=1 RQ_DEPTH=32 WQ_DEPTH=16 ROB_DEPTH=32``
     - 2,788
     - 40%
   * - ``vt_refm``
     - ``NUM_RANKS=2``
     - 322
     - 40%
   * - ``vt_pwr``
     - ``NUM_RANKS=2``
     - 77
     - 30%
   * - ``vt_sched`` with ``vt_tcheck``
     - ``NUM_PORTS=2 NUM_RANKS=1 RQ_DEPTH=8 WQ_DEPTH=8 TCHECK_KEPT_BANKS=4``
     - 3,569
     - 25%
   * - ``vt_tcheck``
     - ``NUM_RANKS=1 KEPT_BANKS=8``
     - 1,108
     - 40%

``vt_txq`` is globally routed with a layer adjustment of 20% instead of the
platform's 25%, because with 25% one M4 track overflowed, and at 30%
utilization its detailed placement found no row beside the write data
buffer's tiles. ``vt_rdret``'s RAM tiles get halos of 5 um instead of 2 um,
because a buffer that repair put over a block of tiles was out of the
legalizer's reach, and at 25% utilization its global route overflowed.

``vt_init`` has no parameter that shrinks it (its register file and tables
are the same in both builds), so its run is about 36,000 cells.

Figures of the routed units from ``make pnr-report``, timed on the extracted
parasitics with propagated clocks. Cells leave out taps and fillers, and the
area includes the RAM macros. Every run below is on the current RTL. A unit's
detailed routing takes up to 11 GB, so on the 24 GB machine the runs waited
for each other's routing, and the run time of a resumed run includes its
waits.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um^2)
     - utilization
     - setup WNS WC / BC (ps)
     - hold WNS WC / BC (ps)
     - DRC / unrouted
     - run time
   * - ``vt_refm``
     - 5,172
     - 584.2
     - 42.2%
     - +5.8 / +272.3
     - +66.4 / +17.0
     - 0 / 0
     - 12 min
   * - ``vt_tcheck`` (8 banks kept)
     - 27,186
     - 2,893.3
     - 42.5%
     - +61.3 / +344.9
     - +61.6 / +12.6
     - 0 / 0
     - 112 min
   * - ``vt_qos``
     - 32,680
     - 3,701.4
     - 24.0%
     - +27.4 / +278.2
     - +62.4 / +13.3
     - 0 / 0
     - 78 min
   * - ``vt_pwr``
     - 776
     - 85.2
     - 33.3%
     - +70.3 / +306.1
     - +100.9 / +29.3
     - 0 / 0
     - 4 min
   * - ``vt_actgov``
     - 18,306
     - 2,479.3
     - 41.1%
     - +87.8 / +870.3
     - +70.0 / +13.5
     - 0 / 0
     - 33 min
   * - ``vt_port``
     - 25,109
     - 3,644.6
     - 43.1%
     - +235.8 / +379.1
     - +44.8 / +14.3
     - 0 / 0
     - 53 min
   * - ``vt_txq``
     - 29,302
     - 7,517.2
     - 37.9%
     - +152.0 / +871.4
     - +60.3 / +2.2
     - 0 / 0
     - 73 min
   * - ``vt_init``
     - 33,363
     - 4,630.6
     - 41.9%
     - +137.7 / +338.3
     - +84.8 / +14.0
     - 0 / 0
     - 134 min
   * - ``vt_rdret``
     - 28,484
     - 10,203.9
     - 32.3%
     - +429.4 / +994.5
     - +63.0 / +14.0
     - 0 / 0
     - 127 min

``vt_ecc`` comes from an earlier run, and its RTL has not changed since:

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um^2)
     - utilization
     - setup WNS WC / BC (ps)
     - hold WNS WC / BC (ps)
     - DRC / unrouted
     - run time
   * - ``vt_ecc``
     - 9,750
     - 1,615.0
     - 47.6%
     - +261.1 / +390.2
     - +44.3 / +14.9
     - 0 / 0
     - 76 min

The first run of ``vt_refm`` on the new refresh levels missed setup by
65.0 ps at the slow corner, on paths from the scheduler's latency-class wait
flags through the soft level's gate and the pick to the refresh request. The
gate now takes a registered reduction of those flags. The run above is on
commit 9f01850, the refresh request and first-RFM order of the release. On
commit 637a4a4, before the first-RFM order, it gave 5,098 cells and setup
+24.8 / +278.3 ps.

The layout of ``vt_sched`` with ``vt_tcheck`` inside did not finish. Its
latest run was on commit 6954752 (the scheduler before this release's
mends, with the clock uncertainty and the bounded crossings of the
constraints). Global routing ended at +61.1 ps of setup slack at the slow
corner, uncertainty included, and no hold violation, with 516,735 um of
wire. Detailed routing was killed by the machine running out of memory at
16.6 GB in its first iteration (4,076 violations at 30% of it), while
simulations ran beside it. Earlier runs were killed at 11.6 GB and 9.7 GB,
and one was stopped in its second iteration at 16.0 GB. The README lists
it under known issues.

``vt_txq`` was laid out again on the same commit (its RTL has not changed
since) to check the new constraints. Global routing ended at +102.1 ps of
setup slack at the slow corner, and detailed routing was stopped after its
first iteration (7,304 violations, 11.5 GB) to free the machine, so no
routed figure was taken. No other unit was laid out with the new
constraints.

Gate-level simulation
---------------------

``make gls`` simulates the small build's synthesized netlist (from ``make
synth-small``) with the RAM tiles' model in ``syn/asap7/fakeregfile_64x64.v``.
It is not part of CI. Two cases are run (``dv/gls``):

* ``reset_known`` runs on Icarus with the ASAP7 cell models, starting from
  X everywhere, and fails on any X or Z on the control outputs of the top in
  the 200 cycles after both resets are released: every AXI valid and ready,
  ``pready``, ``irq``, ``dram_reset_n`` and the row, column and write valids
  of each PHY slot.
* ``smoke`` runs the top-level smoke case with its checks as in the RTL run,
  on Icarus and the ASAP7 cell models like the reset case, once on each of
  two seeds. Every flop without a reset starts from a random bit of the seed
  (``+vt_randinit=<seed>``), which ``dv/gls/gls_randinit.py`` applies by
  forcing the flop's D net over the first clock edge. From an all-X start
  the cell models keep some of these flops X for good, although a real
  circuit would load a known value. The beat counter ``left`` of
  ``vt_port_wr`` is one. It is loaded when a burst starts, but synthesis
  mapped its bit 0 to an AO22 that mixes Q and its inverse, and Icarus then
  gives X for either value of Q. From all-X the smoke case failed at
  1,507 ns with ``s0_axi_wready`` X, and it passes with that flop forced to
  0 or to 1. The reset case keeps the all-X start, so a missing reset still
  shows there. With ``GLS_SIM=verilator`` the smoke case runs on Verilator
  instead, which starts from its own random state. Verilator takes no UDP
  tables, so Yosys first flattens the netlist onto the Liberty functions of
  its cells. The case then passes in 5.4 s and ends at the same simulation
  time as the RTL run (11,806 ns), and building the model takes about 20
  minutes and 4 GB.

On the netlist of the small build above (commit 637a4a4), ``make gls``
passed all three items in 867 s, which includes compiling the netlist once.
14,261 flops without a reset were started from random bits, and 512 more
take their D straight from the read data inputs, which the testbench drives
before the clocks start.

.. list-table::
   :header-rows: 1

   * - case
     - cycles
     - simulated time
     - simulation run time
   * - ``reset_known``
     - 236
     - 589.5 ns
     - 112 s
   * - ``smoke``, seed 1
     - 4,722
     - 11,806.2 ns
     - 297 s
   * - ``smoke``, seed 2
     - 4,722
     - 11,806.2 ns
     - 368 s

Both smoke runs end at the same time as the RTL run. The Verilator route was
not run on this netlist.
