Test plan
=========

The top-level testbench measures functional coverage with cocotb-coverage.
Every cover point is sampled by a monitor the environment already has, so
coverage adds no per-cycle loop of its own: the slot monitor of ``DmcEnv``
samples the command slots, the cocotbext-axi channels of each port sample
the AXI handshakes, and the DDR5 device model samples refresh and ABO events
as it checks them. The points are defined in ``dv/tb/vt_cover.py``. A test
never fails on a coverage hole. The holes are listed at the end of this
document instead.

Each simulation (one ``top_*.py`` module on one build, or one known-failure
case) writes ``coverage.yml`` into its run folder, for example
``<build>/sim/top_large/run_top_axi/coverage.yml``. The file is cocotb-coverage's
YAML export and holds every point with its bin hit counts, so a point that a
run never samples still appears with zero hits. The merge sums the hits of
every file found under the given folders and prints one table:

.. code-block:: sh

   cd dv && ../.venv/bin/python -m tb.vt_cover <build>/sim --holes --by-run

``--holes`` lists every bin that no run hit and ``--by-run`` names the runs
that hit each point.

Sampling
--------

.. list-table::
   :header-rows: 1

   * - where
     - what it sees
     - points
   * - slot monitor (``DmcEnv._monitor``), each command
     - decoded row and column commands with rank and phase, and the
       device's RD events
     - ``top.slot``, ``top.page``, ``top.power``, ``top.ecc``
   * - AR, AW and W sources of each port, when a beat is driven
     - burst shape, length, W strobes
     - ``top.axi``, ``top.hazard``, ``top.queue``
   * - R and B sinks of each port, on each handshake
     - responses, read ID order, completions
     - ``top.axi``, and the ends of outstanding requests
   * - device model (``Ddr5Subchannel``), each refresh, alert and ABO release
     - refresh debt, running refreshes, RFMs of each recovery
     - ``top.refresh``, ``top.abo``
   * - register writes of ``DmcEnv``, each ``CTRL`` write
     - ``CTRL.TIMING_SAFE`` changes, with the requests outstanding at the
       AXI hooks
     - ``top.safe``

Because the AXI hooks sit on the channels, they see traffic from both the
``PortDriver`` of ``dv/tb/vt_traffic.py`` and direct ``AxiMaster`` use.

Cover points
------------

Bins that a build cannot reach (rank 1 on the small build) count in the
totals, so the figures are given per build and merged.

.. list-table::
   :header-rows: 1

   * - point
     - bins
     - rule
   * - ``top.slot.row.command_rank_phase``
     - 11 row commands x 2 ranks x 8 phases (176)
     - every decoded row command, with its rank and DRAM-clock phase
   * - ``top.slot.column.command_rank_phase``
     - RD, WR, MRR x 2 ranks x 8 phases (48)
     - every decoded column command
   * - ``top.page.outcome_policy``
     - hit, miss on a closed bank, conflict x open, closed, adaptive (9)
     - see page outcome below
   * - ``top.axi.read.shape``, ``top.axi.write.shape``
     - burst type x size x alignment, 28 legal combinations each
     - each AR or AW
   * - ``top.axi.read.length``, ``top.axi.write.length``
     - 1, 2, 3-4, 5-8, 9-16, 17-64, 65-256 beats
     - each AR or AW
   * - ``top.axi.read.response``, ``top.axi.write.response``
     - OKAY, SLVERR, DECERR
     - each R beat, each B
   * - ``top.axi.read.id_switch``
     - after the last beat of a burst, in the middle of a burst
     - an R beat whose ID differs from the port's previous R beat
   * - ``top.hazard.between_ports``
     - RAW, WAR, WAW, partial write next to a full write
     - a new request to a line on which another port has a request
       outstanding (AR or AW sent, last R or B not yet seen)
   * - ``top.ecc.access_status``
     - read, RMW read x clean, corrected, uncorrectable (6)
     - each RD, decoded from the line the device returns
   * - ``top.ecc.scrub_read``
     - clean, corrected, uncorrectable
     - patrol-scrub reads
   * - ``top.refresh.kind_timing``
     - REFab, REFsb x pulled in, due, postponed, urgent (8)
     - each refresh, by the debt owed just before it
   * - ``top.refresh.cadence_rfm``
     - one bin
     - an RFMab issued while no alert recovery runs, which only a cadence
       window of timing-safe mode sends
   * - ``top.abo.rfms_per_alert``
     - 1, 2, 4
     - RFMs per rank when a recovery ends
   * - ``top.abo.alert_during_refresh``
     - REFab, REFsb
     - ALERT_n raised at the device within ``T_RFC`` of a REFab or
       ``T_RFCSB`` of a REFsb of a rank it covers
   * - ``top.abo.second_alert_after_recovery``
     - one bin
     - ALERT_n raised again within 180 ns (576 tCK) of the previous
       recovery's end
   * - ``top.abo.alert_during_rfm``
     - cadence, recovery
     - ALERT_n raised at the device while an RFMab of a rank it covers is
       still within its ``T_RFM``, the RFMab being the last of the previous
       recovery or one of a cadence window
   * - ``top.safe.mode_change``
     - entry under traffic, exit under traffic
     - ``CTRL.TIMING_SAFE`` set or cleared by a register write while some
       port has a request outstanding
   * - ``top.power.transition``
     - PDE, PDX, SRE, SRX, PDX then refresh, SRX then refresh, PDX then RFMab
     - row commands of a rank, and the command that follows a PDX or SRX
   * - ``top.queue.ready_low_at_limit``
     - AR, AW
     - ``ARREADY`` (``AWREADY``) seen low with ``ARVALID`` high while the
       port has 32 reads (16 writes) outstanding

The single points that feed each cross (for example
``top.slot.row.command``) are in the table of results as well.

Page outcome
   A column command is a row hit when its row has already served a column
   command since its ACT. The first column command after an ACT is a
   conflict when the bank was closed by a single-bank PRE of a different row
   no more than ``T_RC`` before that ACT, and a miss on a closed bank
   otherwise. The policy is ``CTRL.PAGE_POLICY`` at the column command.

Refresh timing
   With ``d`` refreshes owed just before a refresh (in refreshes of the
   current mode), the refresh is pulled in for ``d < 1``, due for ``d = 1``,
   urgent for ``d`` at or above ``POSTPONE - U`` (at least 1, ``U`` is 1 in
   REFab and 4 in REFsb mode) and postponed in between.

ECC access
   An RD counts as an RMW read when its line has a partial write outstanding
   at a port and no read, and as a read the other way round. An RD whose
   line has both, or neither, is not sampled. The PHY model checks the ECC
   lanes of every write, so a stored line is clean unless a test changed it
   with ``inject_error``. Only those lines are decoded, with the Hsiao code
   of the specification, which keeps the decode off the row-hit streams.

Hazards
   A write is classified full or partial per line once all its W beats have
   been driven, from ``WSTRB``, so its write hazards are sampled then.

Directed stimulus
-----------------

``dv/tests/top/top_cover.py`` drives the cases that no other module reached.
Its checks come from the specification and the models, like every other
top-level test.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``outstanding_limits``
     - 36 reads with ``RREADY`` held low, then 20 writes with ``BREADY``
       held low, on port 0
     - exactly 32 AR and 16 AW handshakes, then ``ARREADY`` and ``AWREADY``
       low with the address valid, data through the model
   * - ``alert_with_one_rfm``, ``alert_with_two_rfms_refsb``,
       ``alert_with_four_rfms``
     - a row hammer on one bank with the device's alert threshold at 16,
       random traffic on the other ports, ``RFM_COUNT`` 1, 2 (in REFsb mode)
       and 4
     - device-model ABO and timing checks, every alert recovered, data
       through the model
   * - ``alert_during_refresh``
     - one hammer read each time a refresh starts, so that the row close
       which trips the alert falls inside the refresh (REFab of rank 1
       with ``PD_EN`` on the large build, REFsb on the small build)
     - as above
   * - ``self_refresh_entry_and_exit``
     - ``SR_EN`` with ``SR_IDLE`` 256, four idle periods with traffic
       between them
     - every rank in self-refresh in each idle period, data of the traffic,
       device-model checks
   * - ``partial_write_over_corrected_line``
     - a single-bit error injected before each of eight partial writes
     - merged data read back through the model

``outstanding_limits`` found the port taking a 17th write address with
``BREADY`` held low, because the response waiting in the B register was not
counted. The port now holds ``AWREADY`` low at 16, and a checker assertion
counts the writes between the AW and B handshakes.

Timing-safe mode
----------------

``dv/tests/top/top_safe.py`` checks the claim of timing-safe mode. Most of
its cases run the same stimulus twice in one simulation, first with the
attacker idle and then with it active. Between the runs both clock domains
are reset together and released on an edge that ``clk`` and ``pclk`` share
with the first release (every 182.5 ns), and the init sequence, the mode's
registers and the entry run again. The victim therefore starts at the same
``tau`` in both runs, and the test checks that it does. A monitor on the
victim's AXI channels records the latency from each AR handshake to the
first and to the last R beat, and from each AW handshake to its B, in bins of
8 cycles. Every bin's share must differ by at most 2 percentage points
between the runs, for each of the three. The device model's alert threshold
is 32, and no alert may be raised.

Every case uses the same slot table. Ports 0 and 1 own a read slot and a
write slot on each bank group of rank 0, and in the large build ports 2 to 7
own rank 1 slots for a background load, which runs in both runs. Slots are
5 cycles long, each RFM window gives every rank 4 RFMs, and the cap is 4
ACTs per port and bank, so a rank 0 bank sees at most 8 ACTs per cadence
period against 4 RFMs. The table and window settings are checked against the
specification's rules before they are loaded.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``use_case_histogram``
     - victim (port 1) reads random lines of 8 rows over every bank of its
       bank groups, 100 one at a time and 300 with four outstanding. The
       attacker (port 0) alternates two rows of one of those banks with 16
       reads outstanding.
     - histograms, no alert, data through the model
   * - ``open_row_of_bank_5``
     - victim reads the 64 lines of one row of bank 5 in turn, the attacker
       reads eight other rows of bank 5
     - as above
   * - ``victim_partial_writes_against_write_stream``
     - victim partial writes and reads, half each, against full-line writes
       that port 0 keeps in every one of its write slots
     - as above, write latency included
   * - ``attacker_writes_before_windows``
     - victim reads as in the use case against the same write stream, so the
       slots just before every window carry an attacker write
     - as above
   * - ``spread_hammer_no_alert``
     - ports 0 and 1 read and write bank 5 of rank 0, each request to the
       row with the fewest ACTs among the 40 rows that a device with one RFM
       per window would not yet have mitigated. A shadow of the row counters
       with one RFM per window follows the ACTs and PREs on the slots.
     - no alert from the device model until two cadence periods after the
       shadow reaches 32, and the shadow must reach it within 100 periods
   * - ``entry_and_exit_under_traffic``
     - every port runs random traffic in its own slots, port 0 throttled to
       0.024 ACT per cycle with 64 requests outstanding. The mode is entered
       once the device's refresh debt is within two of the postpone limit,
       kept for three cadence periods and left under the same traffic.
     - ``SAFE_ENTRY`` and the polled entry within the specification's bound
       ``D`` for full queues, no ``CONFIG_ERR``, debt never above the
       postpone limit, every response once and correct
   * - ``mode_off_histogram``
     - the use case with the mode off
     - a measurement only: the largest bin difference is logged and given in
       the README
   * - ``alert_during_cadence_rfm``
     - an alert injected in the device model 40 cycles into the first RFMab
       of a cadence window, under traffic
     - the device model counts the running RFMab for the alert, recovery
       with no device-model violation
   * - ``alert_during_recovery_rfms``
     - an alert injected 4 cycles after the last RFMab of a recovery, first
       out of the mode and then in it
     - as above

The device model also has cases of its own for the running-RFMab rule
(``dv/tests/models/test_ddr5_model.py``): an alert from rank 1 during a
cadence RFM of rank 0, a second alert during the last recovery RFMs, a
running RFMab that makes up the whole recovery, and an RFMab that ended
just before the alert.

Results
-------

The figures below come from one ``make test`` run over every test on both
builds, merged by ``make cover``. The merge reads one coverage file per
top-level case.

.. code-block:: sh

   make test
   make cover

.. list-table:: Bins hit per group
   :header-rows: 1

   * - group
     - large
     - small
     - both builds
     - bins
   * - ``top.abo``
     - 4
     - 5
     - 5
     - 6
   * - ``top.axi``
     - 102
     - 102
     - 102
     - 102
   * - ``top.ecc``
     - 11
     - 11
     - 11
     - 14
   * - ``top.hazard``
     - 4
     - 4
     - 4
     - 4
   * - ``top.page``
     - 15
     - 15
     - 15
     - 15
   * - ``top.power``
     - 6
     - 6
     - 6
     - 7
   * - ``top.queue``
     - 2
     - 2
     - 2
     - 2
   * - ``top.refresh``
     - 14
     - 14
     - 14
     - 15
   * - ``top.slot``
     - 149
     - 72
     - 149
     - 258
   * - all 38 points
     - 307
     - 231
     - 308
     - 423

The small build has one rank, so 112 of its slot bins (rank 1) cannot be
hit there. Per point, over both builds:

.. list-table:: Points
   :header-rows: 1

   * - point
     - bins hit
     - bins
   * - ``top.abo.alert_during_refresh``
     - 1
     - 2
   * - ``top.abo.rfms_per_alert``
     - 3
     - 3
   * - ``top.abo.second_alert_after_recovery``
     - 1
     - 1
   * - ``top.axi.read.alignment``
     - 3
     - 3
   * - ``top.axi.read.burst``
     - 3
     - 3
   * - ``top.axi.read.id_switch``
     - 2
     - 2
   * - ``top.axi.read.length``
     - 7
     - 7
   * - ``top.axi.read.response``
     - 3
     - 3
   * - ``top.axi.read.shape``
     - 28
     - 28
   * - ``top.axi.read.size``
     - 6
     - 6
   * - ``top.axi.write.alignment``
     - 3
     - 3
   * - ``top.axi.write.burst``
     - 3
     - 3
   * - ``top.axi.write.length``
     - 7
     - 7
   * - ``top.axi.write.response``
     - 3
     - 3
   * - ``top.axi.write.shape``
     - 28
     - 28
   * - ``top.axi.write.size``
     - 6
     - 6
   * - ``top.ecc.access``
     - 2
     - 2
   * - ``top.ecc.access_status``
     - 6
     - 6
   * - ``top.ecc.scrub_read``
     - 0
     - 3
   * - ``top.ecc.status``
     - 3
     - 3
   * - ``top.hazard.between_ports``
     - 4
     - 4
   * - ``top.page.outcome``
     - 3
     - 3
   * - ``top.page.outcome_policy``
     - 9
     - 9
   * - ``top.page.policy``
     - 3
     - 3
   * - ``top.power.transition``
     - 6
     - 7
   * - ``top.queue.ready_low_at_limit``
     - 2
     - 2
   * - ``top.refresh.cadence_rfm``
     - 0
     - 1
   * - ``top.refresh.kind``
     - 2
     - 2
   * - ``top.refresh.kind_timing``
     - 8
     - 8
   * - ``top.refresh.timing``
     - 4
     - 4
   * - ``top.slot.column.command``
     - 3
     - 3
   * - ``top.slot.column.command_rank_phase``
     - 33
     - 48
   * - ``top.slot.column.phase``
     - 8
     - 8
   * - ``top.slot.column.rank``
     - 2
     - 2
   * - ``top.slot.row.command``
     - 11
     - 11
   * - ``top.slot.row.command_rank_phase``
     - 82
     - 176
   * - ``top.slot.row.phase``
     - 8
     - 8
   * - ``top.slot.row.rank``
     - 2
     - 2

The hooks cost little run time. ``top_perf`` of the small build was run
side by side with and without them (``pytest`` on
``test_top[small-top_perf]``, the same compiled model, on the shared
machine): ``row_hit_streams_one_rank`` took 119.1 s against 114.6 s and
``row_hit_streams_two_ranks`` 49.5 s against 47.9 s, about 4%. Most of that
is the per-beat R sampling and the per-command slot sampling.

Holes
-----

Every hole of the merged run is listed here with its reason.

.. list-table::
   :header-rows: 1

   * - point and bins
     - reason
   * - ``top.ecc.scrub_read``, all 3
     - the patrol scrubber is not built yet
   * - ``top.refresh.cadence_rfm``
     - timing-safe mode is not built yet
   * - ``top.abo.alert_during_refresh`` REFab
     - not hit. ``alert_during_refresh`` on the large build sends a hammer
       read to rank 0 at each REFab of rank 1, but in this run no alert
       was raised inside a REFab.
   * - ``top.power.transition`` PDX then RFMab
     - not hit. It needs an alert while a rank is in power-down. The
       large-build ``alert_during_refresh`` sets ``PD_EN``, but no RFMab
       followed a PDX in this run.
   * - ``top.slot.row.command_rank_phase``, 94 of 176
     - not hit by the current tests. MRW, SRE and SRX were seen only at
       phase 0, PDE and PDX at two to four phases of each rank, REFsb and
       RFMab mostly at even phases, REFab and PREab at five to seven of the
       eight phases of each rank. ACT and PRE were seen at every phase of
       both ranks.
   * - ``top.slot.column.command_rank_phase``, 15 of 48
     - MRR was seen only on rank 0 at phase 0. The init table of
       ``DmcEnv`` sends its MRR to rank 0 only. RD and WR were seen at
       every phase of both ranks.
