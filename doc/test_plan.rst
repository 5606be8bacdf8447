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

Each top-level run writes ``coverage.yml``, cocotb-coverage's YAML export,
which holds every point with its bin hit counts, so a point that a run never
samples still appears with zero hits. ``make coverage`` sums the hits of the
files of every top-level case of the last ``make test``, lists every bin that
no case hit and fails on a point of the table below that no case hit. The
runs that hit each point are listed by:

.. code-block:: sh

   cd dv && ../.venv/bin/python -m tb.vt_cover <build>/sim/coverage --holes --by-run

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
     - patrol-scrub reads, graded from the stored line (sampled by the
       ``top_ecc`` scrub tests, which know the lines the scrubber reads)
   * - ``top.refresh.kind_timing``
     - REFab, REFsb x pulled in, due, postponed, urgent (8)
     - each refresh, by the debt owed just before it
   * - ``top.refresh.mode_change``
     - to REFsb owed, to REFsb not owed, to REFab owed, to REFab not owed,
       in self-refresh
     - each rank at a change of ``CTRL.REFSB_MODE``, by whether it owes
       refreshes of the old mode (sampled by the device model)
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
   * - ``top.abo.acts_to_first_rfm``
     - 0, 1, 2, 3-4, 5 or more
     - ACTs the device saw on a rank between its ALERT_n assertion and that
       rank's first RFM, at the first RFM
   * - ``top.abo.stuck_repeat``
     - one bin
     - a rank gets an RFM beyond ``CTRL.RFM_COUNT`` for one alert, which only
       the stuck-alert repeat does
   * - ``top.abo.writes_after_release``
     - none, some, half of the write queue or more
     - WRs a subchannel issues from the end of a recovery to its first RD
   * - ``top.abo.hazard_while_gated``
     - RAW, WAR, WAW
     - a hazard between ports (as ``top.hazard.between_ports``) sampled while
       an alert on some subchannel has not yet been released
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
   * - ``top.latency.read_across_recovery``
     - REFab, REFsb
     - a latency-class read whose AR handshake and last R beat enclose an
       alert at the device, by refresh mode (``top_latency``)
   * - ``top.qos.starved_request``
     - read, write
     - a request of a port at ``QOS_QUANTUM`` 64 reaches the device while
       the other ports keep both queues full of row hits (``top_qos``)
   * - ``top.qos.write_queue_at_cap``
     - one bin
     - a single writer port holds as many write-queue entries as its
       ``WQ_CAP`` and the reserve for the other ports allow (``top_qos``)
   * - ``top.power.alert_in_self_refresh_entry``
     - aborted, picked before seen
     - ALERT_n raised after the precharge of a self-refresh entry: the entry
       is aborted and the rank takes its RFMs, or an SRE picked before the
       alert was seen goes and the recovery skips the rank (``top_power``)
   * - ``top.power.commit_in_self_refresh``
     - one bin
     - a timing commit completes while every rank is in self-refresh
       (``top_power``)

The last five points are sampled by the tests named with them, from
their own port probes, rather than by the environment's monitors.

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
   * - ``zq_table_under_traffic``
     - ``ZQ_INTERVAL`` 1,500 and random reads and writes on every port, in
       eight passes of 4,500 cycles with ``T_RP`` at 116 to 123. The passes
       alternate between two ZQ tables, one starting with three MRWs and
       ending with two MRRs, the other starting with an MRR to every rank.
       Each table is written with ``ZQ_EN`` clear, after a run has ended.
     - at least two runs per pass on every rank (counted from the device's
       MRWs), every rank's mode registers as the init and ZQ tables wrote
       them, ``MRR_DATA`` valid with the ZQ bit, the last MRR entry, the
       last rank and subchannel and that rank's MR 0x0C, device-model
       timing checks and data through the model
   * - ``power_commands_off_the_cycle_grid``
     - ``PD_EN`` and ``SR_EN`` with ``PD_IDLE`` 12 and ``SR_IDLE`` 200,
       ``T_PD`` 27, ``T_XP`` 29, ``T_CSR`` 51, ``T_XS`` 549 and ``T_RFC``
       515 tCK, then 120 bursts of one to four random reads and writes from
       a random port with gaps of 1 to 30, 30 to 180 or 200 to 700 cycles.
       In every sixth gap an alert is raised as soon as a rank of
       subchannel 0 is in power-down.
     - every rank enters power-down and self-refresh, at least one alert
       finds a rank of subchannel 0 in power-down, every alert is recovered,
       device-model checks (PDX before any other command to a rank in
       power-down) and data through the model

``dv/tests/top/top_abo.py`` holds the ABO isolation cases. The device model
raises ALERT_n from its PRAC counters at threshold 32, or at a cycle the test
chooses (``force_alert``), and can hold it low past the RFMs to model a stuck
alert. Every case that raises an alert ends by comparing ``ABO_MAX_RANK`` and
``ABO_MAX_BANK`` with the device model's worst count of ACTs between its
ALERT_n assertion and the first RFM of each rank, checks that count against
the README bounds, and compares ``ABO_COUNT`` with the alerts the device
raised. A case marked large runs on the large build only (``only_on`` in
``dv/tb/vt_env.py``), because it needs eight ports.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``hammering_tenant`` (large)
     - port 0 keeps one read of each of two rows of one bank in flight, so
       every read is an ACT. Ports 1 to 7 read random lines at quanta of 128
       to 512 bytes, with one read in flight per 32 bytes of quantum. 2 RFMs
       per alert. A baseline follows with port 0 sending row hits at the
       request rate it got while hammering. For both runs the log gives a
       table per port, taken at the AR and R channels: the mean reads its
       master holds, the mean reads past their AR handshake, the share of
       cycles with ARVALID waiting for ARREADY, and the mean and worst
       latency from AR to the last R beat of reads to the hammered bank, to
       the rest of its subchannel and to the other subchannel (banks placed
       by the address map).
     - each of ports 1 to 7 gets at least 85% of its baseline bytes per
       cycle, ``THROTTLE_RATE(0)`` is at the floor after the warm-up, only
       port 0 has ABO cost, no alert in the baseline. The log also gives the
       alerts raised in the measured window and port 0's throttle state at
       its end (``THROTTLE_RATE(0)``, ``QOS_ABO_COST(0)`` and
       ``ACTGOV_COUNT`` for port 0 at the hammered bank).
   * - ``hammering_tenant_seed_<n>`` (large)
     - as above under the seed name ``abo-hammer-seed<n>``, with ``n`` from
       ``dv/tests/cases/hammer_seeds.txt`` (1 to 3), one pytest item per seed
     - as above
   * - ``hammering_tenant_deep_attacker`` (large)
     - as ``hammering_tenant`` with port 0 keeping 32 reads in flight, so
       most of its reads are row hits
     - the bandwidth share, ``QOS_ABO_COST(0)`` and the baseline as above.
       The floor and the cost on port 0 alone are not checked, because with
       few ACTs per read port 0 charges fewer ABOs and the victims' hot-bank
       counts come within half of its own.
   * - ``hammering_tenant_deep_attacker_seed_<n>`` (large)
     - as ``hammering_tenant_deep_attacker`` under the seed name
       ``abo-hammer-deep-seed<n>``, with ``n`` from
       ``dv/tests/cases/hammer_deep_seeds.txt`` (1, 2, 3, 932538, 461435,
       686349 and 30990), one pytest item per seed
     - as ``hammering_tenant_deep_attacker``
   * - ``max_with_one_rfm``, ``max_with_two_rfms``, ``max_with_four_rfms``
     - a row hammer on port 0, random reads and writes on the other ports
       and extra alerts at random times, at each ``RFM_COUNT``
     - exactly ``RFM_COUNT`` RFMs per rank and alert, Max and ``ABO_COUNT``
   * - ``alert_during_refab``
     - ALERT_n raised 0 to 60 cycles into a REFab, on each subchannel and
       rank in turn, under random traffic
     - first RFM of every rank within 180 ns (device model), no refresh
       start before it
   * - ``second_alert_after_recovery``
     - a second alert 0 to 40 cycles after the gate opens, then a hammer
       with one RFM per alert, whose other row trips the next alert as soon
       as ACTs resume
     - both alerts recovered, ``ABO_COUNT`` counts each
   * - ``write_drain_while_gated``
     - during a four-RFM recovery every port writes full lines into one
       subchannel's closed rows
     - exactly a write queue of writes acknowledged per subchannel while
       the gate is closed, then every line read back by another port
   * - ``same_line_raw_across_rfm``
     - port 0 writes lines before the alert and during the gate, port 1
       reads them during the gate, port 0 writes a second version behind
       the read and port 1 reads again after its B
     - read data and order through the transaction model
   * - ``stuck_alert``
     - ALERT_n held low 1500 cycles past the RFMs with ``ABO_STUCK`` 400,
       random traffic on every port
     - repeated RFMs (2 to 5 rounds), ``STATUS.ALERT_STUCK`` and
       ``INT_STATUS.ALERT_STUCK`` set while stuck and the status clear after,
       requests complete on every port after the release, one alert counted
   * - ``alert_after_epoch_boundary``
     - closed pages, ``EPOCH`` 8192: port 0 takes both rows of one bank to
       31 activations within one epoch, every other port makes three ACTs
       to one bank after the next boundary, then port 0 trips the alert
     - ``QOS_ABO_COST`` of port 0 is the recovery time and zero on the
       others, ``THROTTLE_RATE(0)`` stepped down once and the others at
       ``QOS_ACT_RATE``
   * - ``act_rate_below_floor``
     - ``QOS_ACT_RATE`` of every port set to a random value below
       ``THROTTLE.FLOOR`` with the throttle on, then eight row-miss reads per
       port
     - ``THROTTLE_RATE`` of every port equals its ``QOS_ACT_RATE`` before and
       after the traffic, and the throttle checker's floor assertion holds on
       every port
   * - ``alert_around_self_refresh_entry``
     - ``SR_EN`` and ``PD_EN`` with ``PD_IDLE`` 32, ``SR_IDLE`` 256 and no
       pull-in, short read bursts to rank 0 and one alert at a random point
       of each idle period (none when every rank of the subchannel is in
       self-refresh)
     - device-model checks (no RFM or SRE to a rank in self-refresh, PDX
       before the RFMs of a rank in power-down), alerts seen with a rank in
       power-down on both builds and with rank 1 in self-refresh on the large
       build

``dv/tests/top/top_alert_sweep.py`` moves a forced alert over every device
cycle from 8 before to 8 after the cycle in which a reference command's
``T_RFM`` or ``T_RFC`` ends, in normal operation under random traffic on
every port. Offsets go to the subchannels in turn. After each swept alert's
RFMs, when the device lets ALERT_n go high, a follow-up alert comes 4 cycles
later, while a controller that counted one RFMab less than the device would
still owe an RFM. The cases judge every alert in the cycle the device drove
ALERT_n, from the device model's command log. An RFMab counts when its
``T_RFM`` had not ended before that cycle (``rfm_counts_for_alert`` in
``dv/tb/vt_ddr5.py``), so at offset 0 the reference RFMab still counts and at
offset 1 it does not.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``alerts_around_recovery_rfm_end_one_rfm``,
       ``alerts_around_recovery_rfm_end_two_rfms``,
       ``alerts_around_recovery_rfm_end_four_rfms``
     - for each rank, a first alert and then the swept alert around the end
       of that rank's last RFMab of the first recovery, at ``RFM_COUNT`` 1,
       2 and 4
     - each rank's first counted RFMab runs at the alert or starts within
       576 tCK of it and is the one the device model took, exactly
       ``RFM_COUNT`` counted RFMabs per rank before the next alert, and
       ``ABO_COUNT`` steps once for every alert the device raised
   * - ``alerts_around_refab_end_one_rfm``,
       ``alerts_around_refab_end_two_rfms``,
       ``alerts_around_refab_end_four_rfms``
     - the swept alert around the end of the next REFab the refresh timers
       issue on the subchannel, at ``RFM_COUNT`` 1, 2 and 4
     - as above

``outstanding_limits`` found the port taking a 17th write address with
``BREADY`` held low, because the response waiting in the B register was not
counted. The port now holds ``AWREADY`` low at 16, and a checker assertion
counts the writes between the AW and B handshakes.

``dv/tests/top/top_turns.py`` holds the cases of bank turns between ports,
all on the large build. ``ROW_TURN`` resets to 0, which turns the rule off,
so every case writes it (8, or 8 and then 4) before it checks turns. A log of the device models' commands gives every
ACT, RD and WR with its bank and row, and the port probes give the AR and B
handshakes, so a request's wait is taken from the ports and the command
slots alone.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``misses_at_every_bank_against_row_hits`` (large)
     - ports 1 to 7 each read one open row in four or five of the 32 banks
       of subchannel 0 rank 0 (every bank has one), 4 reads in flight, and
       send nothing else. They run alone, then with port 0 keeping one read
       in flight at every one of those banks, each read to the next of 16
       rows of its bank. Alert threshold 32, 2 RFMs per alert. The log gives
       each port's bytes per cycle and ACTs in both runs, the alerts in the
       measured window, ``QOS_ABO_COST`` and port 0's throttle state.
     - each of ports 1 to 7 keeps at least 85% of its bandwidth without
       port 0, port 0 completes reads, no streaming port has ABO cost and
       ``QOS_ABO_COST(0)`` matches the recoveries, no alert while the
       streams run alone
   * - ``mixed_traffic_at_shared_banks`` (large)
     - ports 0 to 5 read and write 128 lines (4 rows of 4 columns in 4 banks
       of rank 0, on both subchannels), 8% full-line writes, 6 requests in
       flight per port, for 20000 cycles. The write queues stay below
       ``HIGH``, so a write waits for a drain started by age or by a read
       behind it, and many reads wait behind another port's read of the same
       line. The log gives the reads, those queued behind a read of their
       line, the writes, the longest AR to RD and B to WR, and the most writes
       queued per subchannel.
     - every RD within the issue bound of its AR (the admission bound,
       ``AGE_CAP`` and 320 cycles, plus 24 cycles per older aged read of its
       bank) and every WR within ``WR_AGE_CAP`` and 320 cycles of its B, each
       counted from the port's previous command on the subchannel where that
       is later. Also the write queues below ``HIGH``, some reads queued
       behind a read of their line, and a cycle watchdog.
   * - ``row_turn_changed_under_traffic`` (large)
     - refresh pushed out of reach. Port 0 keeps 32 reads of two rows of one
       bank in flight, so it always has hits and a miss queued there. Port 1
       reads a new row of the bank every 240 to 270 cycles, 16 times after
       ``ROW_TURN`` is written to 8 and 16 times after it is written to 4.
       The log gives, per probe, port 0's RDs and other ACTs at the bank
       while the turn waits, or why the probe is left out.
     - from the cycle the opener's hits are counted (port 1's AR plus the
       front end, admission and insert, then three cycles, 16 in all) to port
       1's ACT, the bank takes at most ``ROW_TURN`` RDs and no other ACT, in
       both halves, and ``ROW_TURN`` reads back the value written. A probe is
       left out when a refresh falls in that time, when a read of port 0 at
       the bank may be older than ``AGE_CAP``, or when no read of port 0 to
       its other row is surely queued, because the rule does not apply then.
       At least half of the probes of each half must be checked.

``dv/tests/top/top_ecc.py`` and ``dv/tests/top/top_power.py`` hold the ECC,
patrol-scrub and self-refresh cases. Errors are injected into the device
model's stored lines (``inject_error``) or into the next return of one line
on the read path (``flip_next_read`` of the PHY model). The ECC cases grade
every RD that the device serves for a damaged line with the Hsiao decode of
the device model, and from those grades predict each subchannel's
``ECC_CE_COUNT``, ``ECC_UE_COUNT`` and the first logged address and
syndrome. Scrub cases stop the scrubber once ``SCRUB_ADDR`` has passed the
lines they damaged, so no case waits for a whole pass.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top_ecc::single_and_double_bit_errors``
     - one data-bit and one check-bit error, a double-bit error, a
       partial write over the double-bit line, then ``ECC_CLEAR``
     - corrected data, SLVERR on the bad line and on B, the log and
       ``irq``, the dropped write never reaches the DRAM
   * - ``top_ecc::errors_in_memory_and_on_read_path``
     - 48 lines on two rows of every rank, single-bit errors in 12 stored
       lines and on the read path of 12 more, read twice from random
       ports, then double-bit errors in memory and on the read path
     - every R beat through the transaction model (corrected data, SLVERR
       on the beats of an uncorrectable line), counts, first address and
       syndrome per subchannel, ``ECC_CE`` and ``ECC_UE``
   * - ``top_ecc::patrol_scrub_double_bit_error``,
       ``top_ecc::patrol_scrub_corrects_single_bit_error``
     - six of the first 48 lines of every subchannel damaged, random
       traffic on the other ports to other rows, scrub at
       ``SCRUB_INTERVAL`` 16
     - one graded scrub read per damaged line in the log, a single-bit
       line written back once with the corrected data and clean check bits,
       a double-bit line and every clean line never written, the other
       ports' data and responses through the model
   * - ``top_ecc::scrub_under_same_line_traffic``
     - reads, full and partial writes from every port to the first 16
       lines of every subchannel while the scrubber walks them, half of
       the lines with a single-bit error
     - every byte read through the transaction model, in memory order
   * - ``top_ecc::partial_write_over_damaged_lines``
     - random-strobe partial writes over eight lines with a single-bit
       error and eight with a double-bit error
     - a merged line is written once and stored clean, a write over a
       double-bit line gets SLVERR on B and leaves memory unchanged
   * - ``top_power::self_refresh_entry_and_exit``
     - ``SR_IDLE`` 128, three rounds of idle then one read per rank
     - SRE no sooner than ``SR_IDLE`` after the rank's last column command,
       ``STATUS.SR``, an SRX before each read and ``T_XS`` before the next
       command
   * - ``top_power::no_refresh_debt_lost_across_self_refresh``
     - ``T_REFI`` 200, ``SR_IDLE`` 48, 24 bursts of random traffic from
       every port with idle gaps of 20 to 1500 cycles
     - the device model's debt never above the postpone limit (it counts
       refreshes against time outside self-refresh), and the test's own
       count of refreshes against intervals outside self-refresh
   * - ``top_power::alert_during_self_refresh_entry``
     - ALERT_n raised 0 to 38 cycles after the precharge of a self-refresh
       entry on subchannel 0
     - the entry is aborted and the rank takes its RFMs before it enters,
       or an SRE picked before the alert was seen goes within two cycles
       and the recovery skips the rank. At least one entry must be aborted.
   * - ``top_power::timing_commit_in_self_refresh``
     - a commit of ``T_RCD``, ``T_RP`` and ``T_XS`` with every rank in
       self-refresh, then reads of every rank
     - the commit bound, no SRX for the commit, the reads under the new
       set through the device model
   * - ``top_power::scrub_wakes_rank_from_self_refresh``
     - the patrol scrubber enabled over its first 32 lines with every rank
       in self-refresh and no port traffic
     - an SRX on every rank the scrubber reads, and the next SRE no sooner
       than ``SR_IDLE`` after the rank's last scrub access

``dv/tests/top/top_latency.py`` holds the latency-class cases. Port 1 is the
latency-class port (``LAT_EN``) with ``RFM_COUNT`` at two RFMs, so the bound
of 120 cycles plus one recovery is 475 cycles in the large build and 474 in
the small build. Latency is counted from the AR handshake to the last R
beat. A seeded case repeats its base case under the seed name
``lat-worst-<mode>-seed<n>``, with ``n`` from
``dv/tests/cases/latency_seeds.txt`` (1 to 4), one pytest item per seed.
The large build also runs seeds 5 to 8 of
``dv/tests/cases/latency_seeds_large.txt`` under the seed name
``lat-worst-<mode>-large-seed<n>``. Both builds run the four seeds of
``dv/tests/cases/latency_seeds_drawn.txt`` (932538, 461435, 686349 and
30990, drawn at random) under the seed name ``lat-worst-<mode>-drawn-seed<n>``,
so that one file makes 16 items, ``worst_read_under_mixed_load_refab_drawn_seed_<n>``
and ``worst_read_under_mixed_load_refsb_drawn_seed_<n>`` on each build. The
seeds were chosen and committed before any of them was run, and they are
never replaced.

Every case of the family must see at least one alert raised by its hammer
in the measured time, or it does not measure what it claims. Port 0
hammers two rows (0x500 and 0x9A0) of bank group 1, bank 1, rank 0 on every
subchannel, with one read of each row in flight and one AXI ID per row, so
every hammer read misses and closes the other row. It used to hammer
subchannel 0 alone with eight reads in flight. The scheduler then served
the hits to the open row in batches, and in REFsb mode, where a refresh
below the urgent level closes only its own bank index, the large build's
REFsb seed 6 saw none of its alerts come from the hammer. The hammered rows
reached a count of 27 and were reset by the RFMs of other rows' alerts
before they reached the threshold of 32. With one read per row the large
build's cases still saw only 1 to 3 hammer alerts in a run, because a
hammer read took about 220 cycles on average under the load, and the case
with the latency-class port on one bank index saw none. An RFM resets
both hammered rows of a subchannel at every alert there, so a hammer on
each subchannel gives two chances that do not reset each other.

The seeded cases are expanded from the files when the tests are collected
(``seeded`` in ``dv/tb/vt_cases.py``), so a seed added to a file adds its
cases and a seed taken out removes them, with no change to the code.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``worst_read_under_mixed_load_refab``,
       ``worst_read_under_mixed_load_refsb``
     - random reads and writes on every other port over 192 lines of four
       rows, a row hammer on port 0 with the alert threshold at 32 and the
       throttle off, then 24,000 cycles in which port 1 keeps up to two
       one-line reads outstanding, in REFab and REFsb mode. Port 0 also
       hammers two rows on each subchannel, one read of each in flight.
     - every latency-class read within the bound, more than 100 reads, at
       least one alert from the hammer and one refresh of the mode in the
       measured time
   * - ``worst_read_under_mixed_load_refab_seed_<n>``,
       ``worst_read_under_mixed_load_refsb_seed_<n>``
     - as above, under each seed of the file
     - as above
   * - ``worst_read_under_mixed_load_refab_large_seed_<n>``,
       ``worst_read_under_mixed_load_refsb_large_seed_<n>``
     - as above, under each seed of the large build's file, large build only
     - as above
   * - ``worst_read_under_mixed_load_refab_drawn_seed_<n>``,
       ``worst_read_under_mixed_load_refsb_drawn_seed_<n>``
     - as above, under each drawn seed, on both builds
     - as above
   * - ``same_line_predecessor_keeps_row``
     - ``AGE_CAP`` 64 and 16 row hits to row R of one bank in flight from
       port 3. In each of 32 trials port 2 reads another row of the bank,
       and 48 to 79 cycles later (one offset per trial) port 0 reads line X
       of row R, followed one cycle later by the latency-class read of X.
       In the small build port 0 takes the roles of ports 2 and 3.
     - no PRE or ACT to the bank between port 0's RD of X and the
       latency-class RD of X whenever the latency-class read was queued
       before the first RD (8 cycles after its AR, plus two), the bound, and
       at least four trials in which the miss was older than ``AGE_CAP``
       and still queued at the first RD

``dv/tests/top/top_latency_refresh.py`` runs the same load against the
refresh side of the latency class. A refresh below the urgent level waits
once for the latency-class reads that hold a reservation on its rank or bank
index, and we check that this hold never lets the debt grow past
``REF_CFG.POSTPONE``, the refreshes owed at a refresh mode change included. Every case checks the bound, the hammer's alerts, the refreshes
and the read count of ``top_latency``, and the highest debt of every rank as
the device model counts it.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``one_bank_index_refsb``,
       ``one_bank_index_refab``
     - the load of ``worst_read_under_mixed_load``, but the latency-class
       port reads 32 lines of bank index 2 of subchannel 0, rank 0, in every
       bank group, which the other ports read and write as well. The hammer
       stays on bank index 1.
     - as above, the debt of every rank at most ``POSTPONE``, and at least one
       REFsb of index 2 (REFab in REFab mode) on that rank in the measured time
   * - ``refresh_mode_change_under_latency_load``
     - the load of ``worst_read_under_mixed_load_refsb``, with
       ``CTRL.REFSB_MODE`` cleared 8,000 cycles into the measured time and
       set again 8,000 cycles later
     - as above, and every rank switches after each change within the bound
       of ``top_refmode`` (each owed refresh with its close, plus one recovery
       for each alert in between)

Results on the latency-class reservation that follows its chain and the
refresh hold below the urgent level, one run of each item with ``make test``
and a ``test_top.py`` filter. Every item of ``top_latency`` and
``top_latency_refresh`` was run on both builds. All passed except
``one_bank_index_refab`` on the large build, which is listed in
``dv/tests/known_failures.txt``. The worst latency-class read over every
seed of the ``worst_read_under_mixed_load`` cases (base case, seeds 1 to 4,
the large build's seeds 5 to 8 and the drawn seeds) was:

.. list-table::
   :header-rows: 1

   * - build, mode
     - worst read (bound)
     - runs
     - hammer alerts in the measured time, per run
   * - small, REFab
     - 437 cycles (474), seed 2
     - 9
     - 7 to 8, of 8 to 9 alerts
   * - small, REFsb
     - 401 cycles (474), drawn seed 30990
     - 9
     - 6 to 7, of 7 to 8
   * - large, REFab
     - 441 cycles (475), seed 4
     - 13
     - 5 to 9, of 8 to 12
   * - large, REFsb
     - 463 cycles (475), large seed 8
     - 13
     - 5 to 9, of 8 to 11

The cases of ``top_latency_refresh`` gave:

.. list-table::
   :header-rows: 1

   * - test
     - small
     - large
   * - ``one_bank_index_refsb``
     - pass, worst 418 cycles, 31 REFsb of index 2, highest debt 3
     - pass, worst 381 cycles, 31 REFsb of index 2, highest debt 4
   * - ``one_bank_index_refab``
     - pass, worst 402 cycles, highest debt 6
     - fail, worst 542 cycles against 475, highest debt 6
   * - ``refresh_mode_change_under_latency_load``
     - pass, worst 353 cycles, switch to REFsb after 265 cycles owing 5
       REFab (bound 467), highest debt 6
     - pass, worst 381 cycles, switch to REFsb after 265 to 561 cycles owing
       5 REFab (bound 467, or 822 across an alert), highest debt 6

In the failing case the slow read (sc0, rank 0, bank group 6, bank 2) was
chained behind three or four partial writes of other ports to its line. An
alert came 68 cycles after its AR, and right after the recovery the rank
took a REFab at a debt of 6. In REFab mode that REFab is urgent under
traffic, so it does not wait for the holder, and it closed the bank
between two writes of the chain. The read took 542 cycles.

Queues and write drains
-----------------------

``dv/tests/top/top_queue.py`` checks the per-port queue caps, the admission
reserve and the write-drain watermarks at the ports and the device model,
with no internal signal. Two observations carry most of it. A full write is
answered with B at admission, so B less WR is a port's write-queue
occupancy once its WRs have been read out. A port with no ACT token keeps
its row misses queued, while a read of a row that another port left open is
a hit and is served as soon as it is admitted. Because a port admits its
reads into a subchannel in AR order, the RD of such a hit shows that every
earlier read of that port to the subchannel is in the queue. A lone writer
at the reset caps is covered by
``top_qos::single_writer_fills_write_queue_to_cap``, so these cases set a
smaller ``WQ_CAP`` and add the read queue and the ports that start late.

We take the ACT tokens away with ``QOS_ACT_BURST`` 0. Every case sets
``T_REFI`` to 65,535 cycles and waits 1,200 cycles for the pulled-in refreshes, so that no refresh closes a
probe row or splits a drain. The time bounds are those of the issue bound.
A read is served within 6 + *A* + 1 + ``AGE_CAP`` + 320 cycles of its AR,
and a full write gets B within 6 + *A* + 1 cycles of its last W beat, where
*A* is the admission bound at the quanta in force (6 cycles in the small
build and 30 in the large one at reset). A request that would be admitted is
therefore served within that time, and one that is not served by then was
held at admission.

A drain that starts with exactly ``HIGH`` writes queued, while no write is
admitted, ends when ``LOW`` are left, so it issues ``HIGH - LOW`` WRs. The
issue bound counts at most ``HIGH - LOW`` writes per drain, which leaves no
room for a WR that is already picked when the count reaches ``LOW``, so we
expect the count exactly. The drain cases top the write queue up to
``HIGH`` before every drain from the B and WR counts, so a drain that
overshoots does not shift the next one.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``read_cap_below_reserve``
     - ``RQ_CAP`` 6 on port 0. Port 1 opens one row per subchannel. Port 0,
       with no ACT token, reads 5 misses and a hit of that row on every
       subchannel, then one more miss and a second hit.
     - the first hits are served (the port holds its cap), the second hits
       are not served within the read bound plus 200 cycles, and no miss
       issues before the tokens come back
   * - ``read_cap_at_reset``
     - reset ``QOS_QCAP``, so the reserve sets the limit (31 of 32 RQ
       entries in the small build, 57 of 64 in the large one), subchannel 0
       only. In the large build the misses are FIXED bursts of two beats,
       each two reads of one line, because a port has 32 reads outstanding.
     - as above
   * - ``write_cap_below_reserve``
     - ``WQ_CAP`` 5 on port 0 with no ACT token, 7 full-line misses per
       subchannel
     - exactly 5 B per subchannel, and no further B in 1,000 cycles
   * - ``reserve_for_late_writer``
     - no port has ACT tokens. Every port but the last writes misses into
       subchannel 0 until the queue stops taking them. The last port then
       writes two lines.
     - the other ports hold the write queue less ``P - 1`` entries (15 of
       16, 25 of 32), the late port's first write gets B within the bound
       (13 and 37 cycles), its second gets none in 1,000 cycles and the
       other ports get no further entry
   * - ``reserve_for_late_reader``
     - the same on the read queue. The late port opens a row first, and
       once the other ports' misses fill the queue it reads a hit, a miss
       and a second hit.
     - the first hit is served within the read bound (845 and 869 cycles),
       the second is not served within the read bound plus 200 cycles
   * - ``drain_bursts_at_reset_watermarks``, ``drain_bursts_at_other_watermarks``
     - ``WR_AGE_CAP`` 0xFFFF. Port 1 reads row hits of one row of bank
       group 0 at ``QOS_BYTE_RATE`` 0xFFFF with 16 reads outstanding, so a
       read is always queued. Port 0 writes full lines into rows of bank
       groups 1 to 7 in six batches, each bringing the queue to ``HIGH``.
       ``WATERMARK`` at reset (12 / 4 and 24 / 8) and at 9 / 2 (small) and
       16 / 5 (large).
     - six runs of WR with no RD between them, each of ``HIGH - LOW`` WRs
       and each starting after the last W beat of its batch. From the
       second drain on, when its rows are open, the last RD before a drain
       and the first RD after it are at most ``HIGH - LOW`` +
       ceil(``T_WTR_L`` / 8) + ceil(``T_RTW`` / 8) cycles apart, the cost
       of a drain in the issue bound (22, 21, 30 and 25 cycles). The device
       model checks ``T_RTW`` and ``T_WTR_S`` at both turnarounds.
   * - ``aged_write_starts_drain``
     - ``WR_AGE_CAP`` 400 under the same read stream, four single writes
       one after another
     - each WR more than 400 cycles after its last W beat, and at most
       ``WR_AGE_CAP`` + 321 cycles after its B (the insert lies between the
       last W beat and the cycle after B)

The cases were run on both builds. The drain cases failed on both while
every drain issued one WR more than ``HIGH - LOW``, because the pick under
way when the count reached ``LOW`` could still take a write. The drain end
now counts that pick, and the four drain cases pass.

.. list-table:: Results
   :header-rows: 1

   * - test
     - small
     - large
   * - ``read_cap_below_reserve``
     - pass, the hit served 16 cycles after the first read was issued
     - pass, 22 cycles, both subchannels
   * - ``read_cap_at_reset``
     - pass, cap 31, the hit served after 41 cycles
     - pass, cap 57, 67 cycles
   * - ``write_cap_below_reserve``
     - pass, 5 B
     - pass, 10 B (5 per subchannel)
   * - ``reserve_for_late_writer``
     - pass, 15 entries held, late write B 5 cycles after its last W
     - pass, 25 entries held (2 to 4 per port), 5 cycles
   * - ``reserve_for_late_reader``
     - pass, first hit served 11 cycles after it was issued
     - pass, 11 cycles
   * - ``drain_bursts_at_reset_watermarks``
     - fail, 9 WRs in each of the six drains against 8. RD to RD across a
       drain 18 or 19 cycles from the second drain on (24 for the first).
       After the drain-count change: pass, 8 WRs in each drain.
     - fail, 17 against 16, 26 or 27 cycles (32). After the change: pass,
       16 in each drain.
   * - ``drain_bursts_at_other_watermarks``
     - fail, 8 against 7, 17 or 18 cycles (22). After the change: pass, 7.
     - fail, 12 against 11, 21 or 22 cycles (27). After the change: pass,
       11.
   * - ``aged_write_starts_drain``
     - pass, WR 415 or 416 cycles after the last W beat and 410 after B
     - pass, the same

Each case simulates 3,300 to 4,500 cycles and took at most 4.5 s (small) and
9 s (large) of wall time in that run.

Admission and patrol scrub
--------------------------

The admission unit bench (``dv/tests/qos``, both builds) drives ``vt_qos``
from models of the ports, the queues and the ACT reports, and ``vt_qos_chk``
is bound in each arbiter. Expected values come from the admission section
of the specification. The cases below cover the overdue scrub and the
write-queue reserve that the scrubber leaves.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``scrub_overdue_timer``
     - every port backlogged with reads and writes, the write queue freeing an
       entry every cycle, four single scrubs at each ``SCRUB_INTERVAL`` of 0,
       1, 2, 7 and 40
     - each scrub admitted exactly ``max(SCRUB_INTERVAL, 1)`` cycles after it
       was first offered
   * - ``scrub_progress_under_load``
     - every port backlogged at quanta of 64 to 256 bytes, a scrub offered in
       every cycle at ``SCRUB_INTERVAL`` 24, releases in three cycles of ten
     - scrubs wait until they are overdue, and each is admitted within 60
       cycles after that (the model frees a write-queue entry about every
       three cycles, and the scrub needs two), the ports' grants stay in
       proportion to their quanta within 10 %, and the checker asserts the
       admission bound ``W_n`` with the overdue scrub term
   * - ``scrubs_leave_entry_per_port``
     - scrubs alone fill the write queue with no release, then one write of
       every port in the same cycle
     - the scrubs stop with ``P`` entries free, and every port's write is
       admitted within ``P + 1`` cycles

All three cases pass on both builds, together with the bench's other
cases. The formal proof of the admission bound is described in
``dv/formal/README.rst``.

The next cases write the QoS fields under load (Writes under traffic in the
specification). The bench applies each write to ``cfg`` at the start of a
cycle and takes the arbiter's copies to hold it from the next cycle, so a
grant is checked against the class and the cap in force in its own cycle.
Every grant is checked against its port's cap as the arbiter counts it, and
every admission against the class in force at its grant. The waits below
are counted, grant cycle included, from the request's arrival at the
arbiter or from the cycle the last write is in force, whichever is later.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``quantum_write_mid_turn``
     - ports 0 and 1 backlogged with reads, port 0 at quantum 512; the
       quantum is cut to 128 one line into a turn, three times, and later
       raised from 64 to 512
     - after the cut port 0 takes exactly one more line and the turn passes
       to port 1; after the raise, every whole turn of port 0 that starts
       once the write is in force has eight lines and every earlier one has
       one
   * - ``quantum_writes_under_load``
     - every port backlogged, quanta of 64 to 512 bytes written to random
       ports in about 3 % of 5,000 cycles
     - every request admitted within ``E_n + 1`` cycles of the quanta in
       force (latency class and scrubber off)
   * - ``quantum_zero_and_back_under_load``
     - every port backlogged at quanta of 384 and 128 bytes, one port's
       quantum written to 0, 5 to 30 cycles later to 64 and then back, 40
       times
     - every request of a port at 64 bytes or more admitted within
       ``E_n + 1`` cycles of the quanta in force, the cycles in which
       another port is at 0 included
   * - ``quanta_below_a_line_under_load``
     - every port backlogged, port 0 at 64 to 256 bytes and the others at 0,
       16, 40, 64, 128 or 256, written to random ports in about 2 % of 3,000
       cycles
     - every request of a port at 64 bytes or more admitted within
       ``E_n + 1`` cycles, with one cycle for each turn of another port that
       ends without a grant
   * - ``byte_bucket_writes_under_load``
     - every port backlogged, ``QOS_BYTE_RATE`` (1 to 64 bytes per cycle)
       and ``QOS_BYTE_BURST`` (64 to 4,096) written at random, then 8 bytes
       per cycle and 256 bytes on every port
     - no port spends more than a bucket model that is cut to a lowered
       burst allows, and at the end each port gets between 200 and
       ``254 + S`` lines in 2,000 cycles
   * - ``act_bucket_writes_under_load``
     - random ACT reports and picks, ``QOS_ACT_RATE`` (0 to 0xFFFF) and
       ``QOS_ACT_BURST`` (0 to 255) written at random
     - ``act_hold`` equals the bucket model in every cycle
   * - ``cap_writes_under_load``
     - every port backlogged, releases in three cycles of ten, ``RQ_CAP``
       and ``WQ_CAP`` written at random to values from 0 to the whole queue,
       more than ten of them below what the port held
     - no grant to a port at or above its cap in force, and every request is
       admitted after the caps return to the whole queue
   * - ``latency_class_writes_under_load``
     - the other ports backlogged, the latency-class port reading at random,
       ``LAT_EN``, ``LAT_PORT`` and ``LAT_RESERVE`` written at random
     - each admission carries the class in force at its grant, and the
       latency-class port in force is admitted whenever it has a read and
       read-queue room
   * - ``latency_class_cleared_with_full_queue``
     - the latency-class port fills the read queue, ``LAT_EN`` clears, the
       queue releases its oldest entry every cycle, the other ports send a
       read whenever they hold none of the queue
     - once every entry queued at the clear has left, each of those reads is
       admitted within ``E_n + 1`` cycles
   * - ``scrub_interval_writes``
     - every port backlogged, a scrub waiting 40, 9 or 3 cycles at
       ``SCRUB_INTERVAL`` 300 when 10 is written, then an overdue scrub
       without write-queue room when the interval is raised to 5,000
     - the scrub goes in the cycle the write is in force if it has waited
       10 cycles, otherwise after 10; the overdue scrub goes within a few
       cycles of the first room

The ten cases pass on both builds, together with the bench's other cases,
and the checker asserted its properties in every cycle of them.

QoS writes under traffic
------------------------

``dv/tests/top/top_qos_writes.py`` writes the QoS fields while every port
keeps admission busy, on both builds, and checks the effect that Writes
under traffic in the specification gives for each write. The transaction
model checks every response, a watchdog fails a case that hangs, and
``vt_qos_chk`` asserts its properties in every cycle. We take a write to be
in force from the first cycle after its APB access completes, the latest
cycle the specification allows, and count the bounds from there.

The observations are those of the queue cases. A full write is answered with
B at admission and its WR comes before its entry is freed, so B less WR at
each B is never more than the port's write-queue occupancy. A read is
admitted between its AR and its last R beat and a write between its last W
beat and its B, so the requests that lie wholly inside a window are a lower
count of the lines admitted in it. ACTs are counted at the device, in rows
that only the port under test uses.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``quantum_writes_move_shares``
     - every port walks row hits of its own bank in four-line bursts, half
       of them writes, with 48 requests outstanding and open byte buckets.
       Quanta 256 and 128 on alternate
       ports (384 and 128 in the small build), then swapped, then port 0
       through 0 and 64 back to its quantum, then every port through 64
       back to the first quanta, each group of writes back to back.
     - 1,000 cycles after each group, every port's share of the bytes
       completed in 3,000 cycles is within 3 points (large) or 5 points
       (small) of its quantum's share
   * - ``quantum_writes_keep_shares_between_quanta_and_even_split``
     - the same load and writes on other random streams, with windows of
       9,000 cycles
     - every port's share in every window within 2 points of its quantum's
       share (Admission, for every port backlogged and both queues full).
       The name is kept from an earlier form of the check.
   * - ``starvation_bound_from_quantum_write``
     - the load of ``top_qos::starvation_bound_at_minimum_weight``. Port 0's
       quantum drops from 256 to 64 while its first request waits, and port
       1's quantum goes to 512 and back, or to 512, while later ones wait.
     - each request within the bound of that case for the quanta in force
       after the writes, counted from its AR or last W beat, or from the
       cycle the last write is in force if that is later. B to WR within
       ``WR_AGE_CAP`` + 320.
   * - ``queue_caps_rewritten_under_traffic``
     - port 0 at quantum 1024 writes one line to a new row of one bank each
       time and reads back one line in four, the other ports walk row hits.
       After 2,000 cycles port 0's ``WQ_CAP`` goes to 3 and ``RQ_CAP`` to 4
       for 3,000 cycles, then back to the whole queue, then through 0 and 8
       back to the whole queue.
     - port 0 holds more than 3 write-queue entries before the write, at
       most 3 at every B once it is in force, and more than 3 again after
       the caps are reset. The read-queue cap is not observed at the
       ports.
   * - ``byte_bucket_rewritten_under_traffic``
     - every port walks row hits with one-line requests, open byte buckets.
       Port 0's ``QOS_BYTE_BURST`` goes to 256 and ``QOS_BYTE_RATE`` to
       0x0200 (2 bytes per cycle) for 3,000 cycles, then back to the reset
       burst and the open rate, then both through zero and back.
     - in the low window at most ``(256 + 64 (S - 1) + 2 T) / 64`` lines,
       with *T* counted from the write in force, and more than that in the
       windows before the write and after the rate is raised
   * - ``act_bucket_rewritten_under_traffic``
     - port 0 reads lines that alternate between two rows of bank 2 in
       every bank group, 8 reads outstanding, the other ports walk row
       hits, throttling off. Port 0's ``QOS_ACT_BURST`` goes to 2 and
       ``QOS_ACT_RATE`` to 0x0100 for 3,000 cycles, then back to reset,
       then both through zero and back.
     - in the low window at most ``max(2, 3 S) + T / 256`` ACTs, more than
       that before the write and after the rate is raised, and
       ``QOS_ACT_COUNT(0)`` equal to the device's count of port 0's ACTs
   * - ``latency_class_moved_and_toggled``
     - ``LAT_EN`` with ``LAT_PORT`` 1. Every port but 1 sends random mixed
       traffic over 192 shared lines, port 1 keeps two one-line reads
       outstanding. After 6,000 cycles port 1 queues 16 misses and
       ``LAT_PORT`` moves to port 0, and the two ports swap roles. After
       6,000 more ``LAT_EN`` is cleared and set by back-to-back writes.
     - the reads of the latency-class port in force, from the cycle it has
       nothing else outstanding and the write is in force, within 120 + *R*
       cycles (the latency-class target), at least 30 of them in each of
       the three 6,000-cycle windows, and every queued miss answered
   * - ``latency_class_leaves_port_without_act_tokens``
     - the same load. Port 1, still the latency class, gets ``QOS_ACT_BURST``
       and ``QOS_ACT_RATE`` 0 and reads one line in bank 1 of bank groups 0
       to 3. ``LAT_PORT`` then moves to port 0, which reads other rows of
       those banks with two reads outstanding for 3,000 cycles, after which
       port 1's ACT rate and burst are restored.
     - port 0's load answered within 20,000 cycles of the move, none of port
       1's misses answered before its tokens come back, and port 0's reads
       within 120 + *R* cycles, at least 30 of them

.. list-table:: Results
   :header-rows: 1

   * - test
     - small
     - large
   * - ``quantum_writes_move_shares``
     - fail, 66.3% and 33.7% against 75% and 25% before the first write
       under traffic, 32.7% and 67.3% after the swap
     - fail, port 0 at 10.4% (16.7%) and port 1 at 14.2% (8.3%) in the
       first window, every port within 2.1 points in the three later
       windows
   * - ``quantum_writes_keep_shares_between_quanta_and_even_split``
     - fail, 70.8%, 29.9%, 31.3% and 68.1% for port 0 in the four windows
       (75%, 25%, 25% and 75%)
     - pass, every port within 1.7 points in the four windows, for example
       15.8%, 7.5%, 15.7%, 8.6%, 16.2%, 10.0%, 16.7% and 9.5% at the first
       quanta
   * - ``starvation_bound_from_quantum_write``
     - pass, read to RD worst 576 cycles (bound 863 or 887), write to B 7
       (31 or 55), B to WR 1059 (1344)
     - pass, 589 (897 or 905), 9 (65 or 73), 443 (1344), on the bound
       before turns were kept under full queues
   * - ``queue_caps_rewritten_under_traffic``
     - pass, 15 entries held before the write, at most 3 under the cap, 15
       again after it
     - pass, 14, 3 and 15
   * - ``byte_bucket_rewritten_under_traffic``
     - pass, 1109 lines open, 88 at the low rate (bound 97.8), 959 after
     - pass, 225, 78 (98.8) and 276
   * - ``act_bucket_rewritten_under_traffic``
     - pass, 287 ACTs open, 12 at the low rate (bound 14.7), 260 after,
       ``QOS_ACT_COUNT(0)`` and the device both 1060
     - pass, 47, 12 (17.7) and 73, both counts 231
   * - ``latency_class_moved_and_toggled``
     - pass, worst 113, 133 and 130 cycles in the three windows (bound
       474), no alert, port 1's queued misses answered 44 cycles after the
       move
     - pass, 138, 141 and 168 (bound 475), no alert, 40 cycles
   * - ``latency_class_leaves_port_without_act_tokens``
     - pass, port 0's reads to the held port's banks worst 50 cycles (141
       reads, bound 474). Before the scheduler took the reservation on the
       read's own port's token, port 0's read of bank group 3, bank 1 was
       still unanswered 20,000 cycles after the move and answered 46 cycles
       after port 1's ACT rate was restored.
     - pass, port 0's load answered, its reads in those banks worst 61
       cycles (bound 475)

The failing items are in ``dv/tests/known_failures.txt``. The rows of the
two share cases and the small build's row of
``starvation_bound_from_quantum_write`` come from runs on the admission unit
that keeps turns under full queues, with the restated admission bound. The
other figures come from runs of the module on three revisions of the
admission unit that cuts a deficit to a lowered quantum and counts the
checker's waits from each write, which gave the same figures except where
the table says otherwise. An earlier form of the
cases was also run on the admission unit before that change, where
``quantum_writes_move_shares`` and ``starvation_bound_from_quantum_write``
stopped at the first quantum write on ``vt_qos_chk`` (``f_deficit``,
``f_other_grants`` and ``f_admit_cycles``) on both builds. Each case took 8
to 28 s of wall time on the small build and 23 to 118 s on the large build,
and up to 20 minutes on a machine loaded by other compiles.

Both share cases run a load that keeps both queues full, where each port's
share of the admitted bytes must lie within 2 points of its quantum's share
(Admission). ``quantum_writes_keep_shares_between_quanta_and_even_split``
checks exactly that over windows of 9,000 cycles, because reads are counted
at their last R beat and a 3,000-cycle window leaves the reads queued at its
ends too large a part of the bytes. ``quantum_writes_move_shares`` keeps its
3,000-cycle windows and its limits of 3 and 5 points.

The load of both cases was two-line bursts with 24 requests outstanding at
first. On that load every port of the large build
had about the same mean read latency (665 to 716 cycles), so each port's rate
was set by its own outstanding requests and not by admission, and the ports
with the larger quanta had no request waiting. The load then gave 13.5% to
14.6% at quantum 256 and 10.3% to 11.7% at 128 in the first 9,000-cycle window
of the large build. The rule holds only for backlogged ports, so the
bursts are now four lines long with 48 requests outstanding.

Admission with both queues full
-------------------------------

``dv/tests/top/top_qos_full.py`` runs on both builds. When both queues of a
subchannel are full, each grant waits for a release, and each backlogged
port's share of the admitted bytes must still lie within 2 points of its
quantum's share. We check the shares and the starvation bound under such loads from
the ports, and we observe the read-queue limits (``RQ_CAP`` and
``LAT_RESERVE``) from AR and R while they are written under traffic.

Shares are taken from the bytes of reads at their last R beat and of full
writes at B, which comes at admission. A read is admitted between its AR and
its R, so a port's share can be off by the reads it has queued at either end
of the window. Each case prints that error as the read queues' whole depth
in points of the bytes moved, and the windows are long enough to keep it
well below the 2-point limit.

The read-queue limits are seen through reads that cannot issue. Port 0 gets
no ACT token (``QOS_ACT_BURST`` 0), so its misses stay queued, and behind them
it reads hits to a row that port 1 opened, one at a time. A hit comes back
only if it was admitted. With the port holding ``H`` misses, a limit above
``H`` lets the hits flow one by one, and a limit at ``H`` stops them. Refresh is
pushed out as in the queue cases so that the row stays open, and the other
ports write into subchannel 0 and read and write in subchannel 1, so that
the free count of the read queue of subchannel 0 is port 0's alone. A
flowing phase must have hits back, each within the read bound (6 + *A* + 1 +
``AGE_CAP`` + 320 cycles) of its AR or of the write in force. A stopped
phase may return the one hit admitted before the write and no other.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``shares_under_full_queues``
     - every port walks row hits of its own bank in four-line bursts, half
       of them writes, with 48 requests outstanding and open byte buckets, at
       quanta 384, 128, 256, 128, 384, 256, 128 and 256 (large) or 128 and
       320 (small). After 2,000 cycles the bytes are counted for two windows
       of 12,000 cycles (large) or 16,000 (small).
     - each port's share of the bytes of both windows within 2 points of its
       quantum's share
   * - ``throttled_port_at_cap_keeps_bound_and_shares``
     - port 1 at quantum 512 reads lines sixteen to a row, nearly all misses,
       with ``RQ_CAP`` 8 and ACT tokens at rate 0x0100 and burst 2
       (throttling off). Port 0 at quantum 64 sends 16 requests one at a time
       as in ``top_qos::starvation_bound_at_minimum_weight``. In the large
       build ports 2 to 7 stream row hits as above at quanta 384, 128, 256,
       128, 384 and 256.
     - port 0's reads within the read bound from AR to RD, its writes within
       6 + *A* + 1 cycles from the last W beat to B and ``WR_AGE_CAP`` + 320
       from B to WR, and in the large build each of ports 2 to 7 within 2
       points of its quantum's share of their own bytes
   * - ``read_cap_written_under_traffic``
     - port 0 holds 5 misses. ``RQ_CAP`` is written to 6, 5, 7, 0 and 6, one
       phase of 2,500 cycles each.
     - hits flow at 6 and 7 and stop at 5 and 0
   * - ``lat_reserve_written_under_traffic``
     - ``LAT_EN`` with port 1 as the latency-class port. Port 0 holds ``D -
       LAT_RESERVE - P`` misses at the reset reserve of 4 (26 in the small
       build, 52 in the large one, in FIXED bursts of two reads of one line).
       ``LAT_RESERVE`` is written to 5, 3, 7 and 4, one phase of 2,500
       cycles each after one at the reset value.
     - hits flow at 4 and 3 and stop at 5 and 7, because a port that holds
       entries needs ``LAT_RESERVE + P`` free entries. The read bound is kept
       as the limit of a flowing hit although it is stated for ``LAT_EN``
       clear, because port 1 sends no reads.
   * - ``scrub_interval_written_under_traffic``
     - every port reads and writes 256 lines at random with 3 requests
       outstanding. The scrubber is enabled at the reset interval, and
       ``SCRUB_INTERVAL`` is then written to 64, 8 and 4096.
     - ``SCRUB_ADDR0``, polled back to back, advances in each 3,000-cycle
       window (from the first step after each write) by at most one line per
       interval and at least one line per interval plus the scrub bound

The results below were taken on an admission unit that kept turns under full
queues, with the starvation bound restated for the entries a turn passes on
(``E_n = 2 D_n + 1``). That rule was taken out again, and on the admission
unit of the specification the cases give: ``shares_under_full_queues``
fails on the small build (32.3% and 67.7% against 28.6% and 71.4%) and
passes on the large one, ``throttled_port_at_cap_keeps_bound_and_shares``
passes on the small build and fails on the large one (ports 2 and 6 at 22.8%
against 25.0%), ``read_cap_written_under_traffic`` and
``lat_reserve_written_under_traffic`` pass on the small build and fail on
the large one as below, and ``scrub_interval_written_under_traffic`` passes
on both.

.. list-table:: Results
   :header-rows: 1

   * - test
     - small
     - large
   * - ``shares_under_full_queues``
     - fail, 31.9% and 68.1% against 28.6% and 71.4% (3.3 points), read-queue
       depth 0.14 points
     - pass, worst 1.4 points (port 4 at 18.6% against 20.0%, port 7 at
       14.7% against 13.3%), 45.8 bytes per cycle, read-queue depth 0.75
       points
   * - ``throttled_port_at_cap_keeps_bound_and_shares``
     - pass, read AR to RD worst 30 cycles (bound 887), last W to B 5 (55),
       B to WR 1049 (1344), port 1 at 0.51 bytes per cycle
     - fail, the bound holds (read 483 cycles against 1019, write to B 28
       against 187), and of ports 2 to 7 at quanta 384, 128, 256, 128, 384
       and 256 port 6 gets 20.9% against 25.0% (24.8%, 9.9%, 18.1%, 8.4%,
       20.9% and 17.8%), read-queue depth 0.73 points
   * - ``read_cap_written_under_traffic``
     - pass, 76, 0, 75, 0 and 76 hits back in the five phases, worst 35
       cycles (bound 863)
     - fail, no hit back and no RD of a hit at the device in any phase, and
       the run did not end after port 0's ACT tokens were restored (stopped
       by hand), not yet traced
   * - ``lat_reserve_written_under_traffic``
     - pass, 82, 0, 83, 0 and 82 hits back in the five phases, worst 35
       cycles (bound 863)
     - fail, as ``read_cap_written_under_traffic``
   * - ``scrub_interval_written_under_traffic``
     - pass, 0 lines at the reset interval, 46 at 64 (at most 49), 227 at 8
       (at most 389) and 0 at 4096, polls up to 53 cycles apart
     - pass, 0, 46 (49), 346 (390) and 0, polls up to 56 cycles apart

``top_qos::starvation_bound_at_minimum_weight`` checks the restated bound
with the same code. On this admission unit its worst read takes 564 cycles
from AR to RD against 995 in the large build (575 against 863 in the small
build), its worst write 27 cycles from the last W beat to B against 163 (7
against 31), and 430 cycles from B to WR against 1344 (1055 against 1344).

The ``top_scrub`` cases pass on this admission unit with their share limit.
The large build's worst scrub wait is 334 cycles (bound 1,350) and the small
build's 847, and no port moves further from its weight's share with the
scrubber on. Under those loads the shares are not those of the quanta (port
4 of the large build gets 16.7% against 21.1%, and the small build 58.1% and
41.9% against 75% and 25%), and these cases do not check them.

Before turns were kept under full queues the small build's share case gave
32.2% and 67.8% (3.7 points off). With the throttled port also sending
writes, its held writes passed ``WR_AGE_CAP`` and started drains that waited
for its tokens, and port 0's worst read took 994 cycles from AR to RD
against 857. The issue bound does not cover that configuration, so the
throttled port now only reads.

Scheduler rules
---------------

The scheduler's unit bench (``dv/tests/sched``) drives ``vt_sched`` from a
model of the queues that derives every per-entry flag of the scheduler
interface, including promotion along a latency-class read's chain, and
checks each slot command against the bank state and the timing model. Four
directed cases cover bank ownership, the row a blocked latency-class hit
keeps, the drain count and a stalled drain. To make reads wait and age on
demand, the first two spend every RDQ credit on another bank and return
credits late.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``aged_miss_owns_bank``
     - ``AGE_CAP`` 60, credits returned 200 cycles after each RD. Four hits
       to an open row, a miss to another row of the bank, then twelve more
       hits, all aged before the credits come back.
     - the miss issues fifth: after the four older hits and before every
       younger one
   * - ``latency_hit_keeps_row_behind_predecessor``
     - ``AGE_CAP`` 40, credits returned 150 cycles after each RD. A miss to
       the bank, then a hit of port 2 and a latency-class read of the same
       line, which waits on it. The miss ages while the credits are out.
     - no PRE or ACT to the bank between the two RDs, and the miss after
       the latency-class read
   * - ``drain_watermarks``
     - ``WATERMARK`` 12 / 4, reads always eligible, writes added until 12
       are queued
     - the drain issues exactly 8 WRs and leaves 4 writes, and none goes
       below the low watermark while reads flow
   * - ``stalled_drain_lets_aged_read_go``
     - ``AGE_CAP`` 60, ``WATERMARK`` 12 / 4. Twelve write misses and
       fourteen read hits to one open bank arrive together and start a
       drain, then a read miss to a closed bank arrives
     - the read miss issues within ``AGE_CAP + 320`` cycles

``aged_miss_owns_bank`` and ``latency_hit_keeps_row_behind_predecessor``
failed on the scheduler before ownership and the kept row were added. The
second saw a PRE three cycles after the predecessor's RD. The bound checker
``vt_sched_chk`` asserts ownership wherever ``vt_sched`` runs
(``a_owner_col``). A RD of an ordinary read goes to no bank where an older
aged read misses and has an ACT token, taken over three cycles around the
point where the pick sees the queue.

``stalled_drain_lets_aged_read_go`` failed on the scheduler before the drain
rule for aged reads: the read miss issued after 1096 cycles, once the
writes had passed ``WR_AGE_CAP`` and closed the row. It now issues after
114 cycles.

At the top level, ``top_qos::starvation_bound_at_minimum_weight`` measures
every request of a port at ``QOS_QUANTUM`` 64 from its AR handshake to its
RD, while the other ports stream row hits and writes through the same banks,
against the issue bound (897 cycles in the large build and 849 in the small
build). Before the drain rule for aged reads it failed in the large build
at 2320 cycles. A trace of the slow reads showed their banks idle and the
bus in a write drain for most of the wait, with the read already older than
``AGE_CAP``. A drain's write misses gave way to queued read hits, which
cannot issue during the drain, so a drain at ``HIGH`` could stall until its
writes passed ``WR_AGE_CAP``. With the rule the large build's worst read
takes 637 cycles, its worst write 29 cycles from the last W to B and 493
from B to WR, and the small build's 575, 7 and 1055.

``top_queue::aged_read_behind_drain_of_row_misses`` builds that stall on the
small build from the ports. Port 1 reads row hits of one row of a bank with
four reads outstanding, so the row stays open and some of its hits are
queued. Port 0 writes 14 full lines to another row of the bank, two above
``HIGH``, and once it has their B it reads a third row of the bank. Every
read must issue its RD within 6 + *A* + 1 + ``AGE_CAP`` + 320 cycles of its AR,
or of its port's previous RD if that came later, plus 24 cycles for each
read to the same bank that may be older and was still queued once the read
was aged. Reads that may be older are those with an AR before the read's
latest possible insert, so the count errs on the side of a larger bound.
Every write must get B within 6 + *A* + 1 cycles of its last W beat (or of
its port's previous WR) and its WR within ``WR_AGE_CAP`` + 320 cycles of B.
Refresh is pushed out as in the queue cases. Before the drain rule for aged
reads the third-row read took 1134 cycles from AR to RD against 917 and a
hit of port 1 took 1107 against 845. From the B of the write that reached
``HIGH`` to the drain's first WR, 1025 cycles later, the slots carried one
RD. The 14 WRs then went in one run, once the writes had passed
``WR_AGE_CAP``. With the rule the third-row read takes 611 cycles.

The rule kept is the second of the forms below. While an aged read waits, a
drain's write miss counts only the hits that can issue in the drain, and a
drain write may open a bank that a WQ entry closed although an aged read
owns it. Applied to every drain, the rule made a seeded REFab case of
``top_latency`` take 492 cycles against 475. In the form kept, the large
build's REFsb cases of ``top_latency`` miss: seed 1 takes 512 cycles, and
in the base case none of the alerts comes from the hammer, so the case's
precondition fails (both in ``dv/tests/known_failures.txt``). Earlier
changes were tried and not kept. With misses giving way only to
the hits of the current bus mode the case passed, but the large REFab case
of ``top_latency`` then saw none of its 12 alerts come from its hammer,
because the extra row closes added ACTs. Letting drain writes close such
rows only while an aged read waits did not help in the directed unit case.
The closed row's reads, once aged, owned the bank, and a drain write does
not open a bank an aged read owns, so the drain stalled again. Ending a
drain that has put no WQ command on the slots for 32 cycles while an aged
read waits, and then starting no drain at ``HIGH`` until no aged read
waited, passed the case (worst 120 cycles) and the directed unit case, but
the first seeded REFab case of ``top_latency`` then failed (a latency-class
read took 540 cycles against 475). Ending only drains started at ``HIGH``
and holding off the next drain for at most 64 cycles passed the case too
(worst 695 cycles), and the same REFab case still failed at 540 cycles, with
none of its 9 alerts from the hammer.

.. list-table:: Results on the final scheduler
   :header-rows: 1

   * - test
     - small
     - large
   * - sched unit bench (``test_sched``), tcheck unit bench (``test_tcheck``)
     - pass, pass
     - pass, pass (both rank counts)
   * - ``top_qos::starvation_bound_at_minimum_weight``
     - pass, read AR to RD worst 572 (bound 849), write last W to B 8 (17),
       B to WR 1055 (1344)
     - fail, read AR to RD worst 2320 (bound 897)
   * - ``top_queue::drain_bursts_at_reset_watermarks``
     - pass, 8 WRs in each of the six drains, 4 left, RD to RD 17 to 18
       cycles from the second drain on
     - pass, 16 WRs, 8 left, 25 or 26 cycles
   * - ``top_queue::drain_bursts_at_other_watermarks``
     - pass, 7 WRs, 2 left, 16 or 17 cycles
     - pass, 11 WRs, 5 left, 20 or 21 cycles
   * - ``top_latency::worst_read_under_mixed_load_refab``
     - pass, worst 393 cycles (bound 474)
     - pass, worst 461 cycles (bound 475)
   * - ``top_latency::worst_read_under_mixed_load_refsb``
     - pass, worst 356 cycles (bound 474)
     - pass, worst 458 cycles (bound 475)
   * - ``top_perf::row_hit_streams_one_rank``, ``row_hit_streams_two_ranks``
     - pass, 97.6% and 97.6%
     - pass, 97.6% and 94.7% on both subchannels

The other cases of ``top_qos`` and ``top_queue`` on both builds and every
case of ``top_review`` on the large build passed on the same scheduler.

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
     - ports 0 and 1 read and write 48 rows of bank 5 of rank 0. Each port
       sends four requests per cadence period, at the first RFMab of the
       RFM window, and each request goes to the row with the fewest ACTs
       among those that a device with one RFM per window would not yet have
       mitigated. A shadow of that device's row counters follows the row
       commands.
     - the sizing rule gives 8.9 with 4 RFMs per window and 35.7 with one,
       against the threshold of 32. The shadow must reach 32 within 52
       periods, and the device model raises no alert up to two periods
       after that.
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
     - as above. Out of the mode, a rank whose RFMab still runs when the
       controller sees the alert gets ``RFM_COUNT`` - 1 more RFMab and every
       other rank ``RFM_COUNT``.

``dv/tests/top/top_safe_abo.py`` checks the rule for alerts that follow
each other closely while the mode is on, on the large build. It uses the
slot table above with one RFM per alert and per cadence window, and
``REF_CFG.PULLIN`` is 0 from reset. The REF windows are placed about 380
cycles after each tick of the refresh timers, so both ranks owe one REFab
from every tick until the next REF window, which is critical with
``POSTPONE`` 1 or 2. The placement uses the controller's timer phase, taken
from an idle rank's REFab before entry, and the case re-enters once if the
first windows it sees leave no room for the two alerts.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``critical_rank_alert_after_release_postpone_1``,
       ``critical_rank_alert_after_release_postpone_2``
     - ``POSTPONE`` 1 and 2, no traffic on subchannel 0. An alert is forced
       there about 230 cycles before a tick, in a cadence period without an
       RFM window, and a second one 4 cycles after the tick, about 80
       cycles after the first release, with both ranks idle and critical.
       Reads to both ranks of subchannel 0 are issued right after the
       second alert.
     - for both alerts, the first RFM of each rank within 576 tCK of the
       alert at the device and no ACT from ``a + 5`` until the release. The
       second alert comes after ACTs resumed, so it is a fresh one: each
       rank takes its first RFM and then a REFab before ACTs resume, with
       no REFab ahead of the RFM. The case also checks that both ranks were
       critical in the device model at the second alert, that the first
       recovery ended before the tick, that no window command came between
       the alerts and that ACTs resumed.
   * - ``critical_refab_as_recovery_ends_postpone_1``,
       ``critical_refab_as_recovery_ends_postpone_2``
     - as above, but the first alert comes 110 cycles before the tick, so
       the ranks turn critical during the tRFM of its RFMs, and the second
       alert comes in the cycle that tRFM ends at the device, before ACTs
       resume
     - as above, with the ranks critical in the device model from the tick
       on and no RFMab running at the second alert, and a REFab to each rank
       after the first recovery's RFMs and before its own first RFM

Before the refresh manager took the critical REFabs of a timing-safe
recovery itself, all four cases failed. The second alert's RFMab went to
rank 0 at +104 tCK and to rank 1 at +136 tCK with no REFab ahead of them,
and ACTs resumed with both ranks still critical, because the REFab waited
for the next REF window. All four pass on the current design. A case
simulates 6,600 to 9,800 cycles, including a re-entry where the first
windows leave no room.

The device model also has cases of its own for the running-RFMab rule
(``dv/tests/models/test_ddr5_model.py``): an alert from rank 1 during a
cadence RFM of rank 0, a second alert during the last recovery RFMs, a
running RFMab that makes up the whole recovery, and an RFMab that ended
just before the alert.

The victim's own slots set the length of the histogram cases. Each bank
group comes round once per frame, and with these settings the windows take
56% of every cadence period, so nearly all of a case is the victim's reads
in its two runs. The open-row case is the longest because every read goes to
one bank group. Every case logs its simulated cycles and its wall and CPU
time per phase. One run of each case gave these lengths, in ``clk`` cycles.
The simulation took about 0.75 ms of CPU time per cycle on the small build
and 2.7 to 3.2 ms on the large one.

.. list-table::
   :header-rows: 1

   * - case
     - small
     - large
   * - ``use_case_histogram``
     - 146,809
     - 208,538
   * - ``open_row_of_bank_5``
     - 321,852
     - 461,563
   * - ``victim_partial_writes_against_write_stream``
     - 206,108
     - 296,944
   * - ``attacker_writes_before_windows``
     - 142,040
     - 201,064
   * - ``spread_hammer_no_alert``
     - 78,171
     - 78,726
   * - ``entry_and_exit_under_traffic`` (stops on the ACT-token checker)
     - 11,212
     - 12,003
   * - ``mode_off_histogram``
     - 19,632
     - 21,941
   * - ``alert_during_cadence_rfm``
     - 4,940
     - 6,966
   * - ``alert_during_recovery_rfms`` (stops on the RFM count)
     - 3,159
     - 3,226

Rules at corner settings
------------------------

These cases hold the rules of the specification at settings and states that
the regular load never reaches: drains that meet writes they cannot issue,
``T_RAS`` below ``T_RCD``, an alert under a busy column slot, a one-ACT
bucket, an empty ACT bucket on a line shared with other ports, a throttle
floor of 0, WRAP writes that come back to their first line, ZQ runs over
resting ranks, and the edges of timing-safe mode. Each
unit case drives its unit from its bench as the other cases of that bench
do, and each top-level case runs the end checks before its own rule.

.. list-table::
   :header-rows: 1

   * - cases
     - rule checked
   * - ``test_drain`` (``dv/tests/sched/drain_tests.py``):
       ``high_drain_counts_its_writes``, ``held_writes_start_no_drain``,
       ``claimed_rank_writes_start_no_drain``,
       ``writes_waiting_on_merge_start_no_drain``,
       ``writes_behind_read_hits_start_no_drain``,
       ``writes_at_owned_banks_start_no_drain``,
       ``mixed_traffic_drains_keep_writing``; ``top_drain``:
       ``reads_keep_bound_under_write_streams`` (large),
       ``drain_passes_writes_without_act_tokens``,
       ``drain_passes_writes_at_throttle_floor``,
       ``reads_keep_bound_while_zq_holds_written_rank`` (large),
       ``drain_ends_with_scrubs_waiting_for_reads``
     - a drain from ``HIGH`` issues ``HIGH - LOW`` writes, writes it cannot
       issue neither start nor sustain a drain, and every read keeps the
       issue bound
   * - ``top_drain_stall::stream_beside_single_requests_<n>`` (both
       builds, seeds of ``drain_stall_seeds.txt``)
     - every read keeps the issue bound counted from its AR, and the bus
       carries a command at least every ``ceil(T_RFC / 8) + 4`` cycles while
       a read hit or a read miss to a closed bank is queued, which read mode
       would issue, so no drain holds the bus with writes it cannot issue
   * - ``short_tras_aged_entries_share_bank``, ``short_tras_random_traffic``;
       ``top_drain::slow_rcd_rows_stay_open_for_their_writes``,
       ``slow_rcd_rows_stay_open_for_aged_reads``
     - with ``T_RAS`` below ``T_RCD`` a row opened for an entry stays open
       until that entry's column command, and every request is answered
   * - ``test_resv`` (``dv/tests/sched/resv_tests.py``):
       ``missing_holder_closes_row_under_hits``,
       ``holder_write_goes_past_hits``, ``random_shared_lines``,
       ``random_shared_lines_reading_port``;
       ``top_resv_progress::reservation_progress_under_shared_lines``;
       ``top_resv_random::shared_lines_seed_<n>`` and
       ``partial_writes_seed_<n>`` (both builds, seeds of
       ``resv_random_seeds.txt``)
     - the reservation's progress bound under shared lines and random
       valid and ready (``a_resv_progress``), with full writes, and with
       narrow and partial writes at ``CTRL`` 0x22c3 and ``WATERMARK`` 12/2
   * - ``test_refm``: ``abo_drain_sweep``, ``abo_drain_window``,
       ``abo_drain_short``; ``top_abo_window::columns_stop_at_abo_drain``,
       ``first_rfm_in_window_after_long_drain`` (large)
     - no column command after the ABO drain window, and the first RFM
       within 576 tCK of the alert at the device
   * - ``test_qos``: ``act_single_token_every_subchannel``,
       ``act_token_ahead_of_turn``; ``test_drain``:
       ``turn_allowed_writes_drain``, ``turn_allowed_promoted_write``,
       ``turn_allowed_reads_between_drains``;
       ``top_act_tokens::one_act_token_serves_subchannel_zero``,
       ``one_act_token_shares_both_subchannels`` (both large)
     - a bucket of one ACT serves every subchannel at the port's rate, and
       a port that its turn allows one cycle in two to six gets its writes
       drained, its promoted writes drained and its reads served
   * - ``top_act_burst_one``: ``burst_one_writes_at_full_rate``,
       ``burst_one_writes_at_throttled_rate``,
       ``burst_two_writes_at_full_rate``, ``burst_three_writes_at_full_rate``,
       ``burst_one_entry_at_throttled_rate`` (all on both builds)
     - with ``QOS_ACT_BURST`` 1 to 3, every write of a port reaches the DRAM
       within the token time of its requests plus the write issue bound, and
       timing-safe entry over a throttled port's queue ends within the entry
       bound
   * - ``top_safe_pd_ranks``: ``power_down_with_open_rows`` (both builds),
       ``power_down_closed_page``,
       ``power_down_and_self_refresh_open_page``,
       ``power_down_and_self_refresh_closed_page`` (both large)
     - timing-safe entry written while a rank rests in power-down, with its
       rows open or closed and with the other rank in self-refresh, wakes
       the ranks and is on within the entry bound, with the refresh debt
       within ``REF_CFG.POSTPONE``
   * - ``top_token_share``: ``held_read_line_shared_with_writes``,
       ``held_read_line_shared_with_reads`` (both on both builds),
       ``mixed_streams_with_emptied_bucket``
     - an empty ACT bucket holds its own port's misses only, so a port that
       queues behind it on a shared line, or shares its rows, is still
       admitted and answered within the issue bounds
   * - ``test_actgov``: ``throttle_climbs_from_zero``;
       ``top_act_tokens::throttle_climbs_from_zero_floor``
     - the throttled rate climbs back from ``FLOOR`` 0
   * - ``test_sched``: ``held_read_lends_from_waiting_write``,
       ``held_entries_lend_in_both_queues``, ``lender_found_past_held_ports``,
       ``held_port_gets_no_act_from_itself``, ``promoted_write_keeps_own_token``;
       ``test_txq`` (waiting ports of every entry, every cycle);
       ``top_token_line``: ``held_read_shares_line_with_write``,
       ``held_port_fills_write_queue``, ``mixed_traffic_with_empty_bucket``
       (small)
     - an empty ACT bucket holds its own port's misses only: a miss that
       another port's entry waits on takes its ACT on that port's token,
       every other port keeps being admitted and answered, and no ACT is
       debited to the empty bucket
   * - ``test_safe``: ``held_heads_go_in_waiting_slots``,
       ``shared_lines_with_held_ports``
     - a slot serves the head of a line chain on which an entry of its owner
       waits, in a slot of the head's direction, and every slot ACT is
       debited to the slot's owner; chains made only of a held port's
       entries stay queued until its tokens return
   * - ``top_safe_token_line``: ``held_read_ahead_of_shared_write``,
       ``chain_of_three_on_shared_line``,
       ``held_write_ahead_of_shared_read`` (all on both builds)
     - in timing-safe mode an empty ACT bucket holds its own port's
       requests only: port 0's requests behind port 1's read or write of a
       shared line are answered with the mode on, within one frame per
       slot they wait for plus the windows, no ACT is debited to port 1,
       port 1's reads of its own lines wait for its tokens, and port 0's
       answers do not move with port 1's requests to its own lines
   * - ``test_port``: ``wrap_write_back_to_first_line``;
       ``top_wrap::wrap_write_merges_revisited_line``
     - a WRAP write that visits a line twice is one staged full line
   * - ``test_init``: ``zq_wakes_resting_ranks_first``;
       ``top_zq_wake::zq_run_wakes_rank_in_self_refresh``,
       ``zq_run_wakes_rank_in_power_down``;
       ``top_zq_rest::zq_run_with_ranks_in_self_refresh``,
       ``zq_run_with_ranks_in_power_down`` (both large)
     - a ZQ run wakes the resting ranks of its mask and busy ranks keep
       the issue bound
   * - ``test_safe``: ``entry_closes_open_rows``,
       ``act_to_open_bank_not_driven``;
       ``top_safe_entry::entry_closes_rows_before_first_slot``
     - every bank is closed before the first slot
   * - ``test_safe``: ``leaving_hands_over_unserved_requests``,
       ``off_drops_a_launched_slot``; ``test_safe_ctrl``:
       ``leaving_ends_with_a_request_left``;
       ``top_safe_entry::leaving_serves_write_to_unowned_bank_group``
     - leaving ends, and a request that no slot of its port serves is
       served after off
   * - ``test_safe_ctrl``: ``no_window_after_off``,
       ``deferred_rfm_window_runs_before_off``;
       ``top_safe_entry::no_window_after_off``, ``no_ref_window_after_off``
     - no window opens once the mode reads off
   * - ``test_safe``: ``alert_block_lifting_before_act``; ``test_refm``:
       ``safe_alert_at_window_rfm_end``;
       ``top_safe_alerts::alert_block_drops_slots_without_config_error``,
       ``alert_at_cadence_rfm_end_counted``;
       ``top_safe_alert_sweep::alerts_around_window_rfm_end``,
       ``alerts_around_window_rfm_end_one_rfm``,
       ``alerts_around_window_rfm_end_two_rfms``,
       ``alerts_around_window_rfm_end_large``,
       ``alerts_around_window_rfm_end_large_one_rfm``,
       ``alerts_around_window_rfm_end_large_two_rfms`` (the last three large)
     - a slot that an alert blocked sets no ``CONFIG_ERR``, and every alert
       after a recovery's RFMs counts in ``ABO_COUNT``, also when the device
       drives it up to 8 cycles before or after the cycle in which a window
       RFMab's ``T_RFM`` ends, at ``RFM_COUNT`` 1, 2 and 4. Every rank's
       first counted RFMab, judged in the device's alert cycle as under
       ``top_alert_sweep``, runs at the alert or starts within 180 ns.
   * - ``top_latency_refmode::worst_read_across_mode_change_in_recovery``,
       ``top_latency_refmode_seeds::worst_read_across_mode_change_in_recovery_seed_<n>``
       (both large, seeds of ``latency_refmode_seeds.txt``)
     - the latency-class worst read across changes of ``CTRL.REFSB_MODE``
       written inside recoveries

The top-level cases without a build named run on the small build only.

Code coverage
-------------

Every simulation of ``make test``, unit benches and both top-level builds,
is built with Verilator's ``--coverage-line`` and leaves one ``.dat`` file.
``make coverage`` merges them with ``verilator_coverage`` and counts the
points of ``rtl/`` alone, summed over instances and builds. Verilator gives
two kinds of point. A line point is a process, a case item or an arm of an
``if``-``else if`` chain. A branch point is the ``if`` or the ``else`` arm of
an ``if`` (an ``if`` without ``else`` has both) or one arm of a ``?:``
conditional. Either kind must reach 90%.
A point that no test can reach (a default that the decode rules out, a
parameter branch that neither build takes) is listed in
``dv/coverage/exclusions.txt`` with its reason and leaves the count. An
excluded point that a test hits fails the target, as does a simulation that
left no ``.dat`` file. ``make coverage`` writes every point still missed to
``<build>/sim/coverage/holes.txt``.

Note that Verilator 5.052 increments the counter of an arm after its last
statement, so an arm that ends in ``return`` (common in the functions of
``vt_tcheck_pkg`` and the scheduler) is never counted and shows as missed
even when it runs. We leave those points in the count rather than exclude
what we cannot measure. An arm written as an assignment to the function's
result is counted.

Proofs and models
-----------------

Some rules are checked outside simulation, at sizes small enough for every
state to be covered. The checker properties are also compiled into every
simulation, so the same rules run in the unit and top-level tests at full
size.

.. list-table::
   :header-rows: 1

   * - rule
     - check
     - size
     - target
   * - same-line order in ``vt_txq``: no request lost or duplicated, every
       predecessor live, older and of the same line, and the youngest such
       entry at insert
     - ``vt_txq_chk``, ``abc pdr`` (and ``abc bmc3`` at the larger size)
     - RQ 2, WQ 2, two and three lines; RQ 4, WQ 2, three lines
     - ``make formal``
   * - per-ID order of ``vt_rdret``: each line picked once per allocation,
       after every older line of its ID, and every R beat from the oldest
       picked line with its ID, beat count and ``RLAST``
     - ``vt_rdret_chk``, ``abc pdr`` on the reorder buffer and ``abc bmc3``
       on the whole unit
     - one port, one subchannel, two IDs, 4 slots
     - ``make formal``
   * - same-line order, data and progress of the queue pipeline and the
       drain rule, with the scheduler's write count a cycle late
     - Murphi, ``vt_txq_pipeline.m``
     - RQ 2, WQ 2, four accesses per run
     - ``make model``
   * - same-line memory order across ports, scrubber and DRAM
     - Murphi, ``vt_line_protocol.m``
     - two ports and the scrubber on one line, four accesses per run
     - ``make model``
   * - no latch, combinational loop, multiply driven net, or undriven net
       that is read
     - Yosys
     - both builds
     - ``make elab``

Refresh mode change
-------------------

``dv/tests/top/top_refmode.py`` changes ``CTRL.REFSB_MODE`` while every rank
owes refreshes and checks the rule for a change (Refresh, under Refresh, ABO
and power rules): a rank that owes refreshes pays them in the old mode,
each requested as at a soft level of one owed refresh, with its timer still
running in the old mode, and switches once its debt is at or below zero. Its timer then restarts with the new
interval and any credit is restated in the new mode.

The device model follows each rank through the change. While the rank owes,
it keeps the old mode's interval and expects refreshes of the old kind, and
it switches at the refresh that pays the debt. It flags a refresh of the
wrong kind for the mode in force and any debt above ``REF_CFG.POSTPONE``,
counted in the mode in force. Two refreshes of the other kind are accepted.
A REFab in REFsb mode belongs to an ABO recovery from the alert to the first
ACT after its release. A refresh of the old kind may reach the slots up to
24 cycles after the model has switched, because the controller sees the
write about 8 cycles after the model does and may have picked that refresh
before. The model's timers start at the first pulled-in refresh, a few
cycles off the controller's, so when the change falls within 32 cycles of a
debt increment the controller may owe one refresh more or less. One more
refresh of the old kind is then accepted within the urgent latency after the
switch, or a rank that the model counts one refresh in debt may switch
without paying it. For the same reason a rank whose debt the model sees
paid within 32 cycles before its next increment may still owe that
increment in the controller. The model switches, and a refresh of the old
kind that follows before any of the new kind takes the rank back to the old
mode, with the increments since, to pay it there and switch again.

Every case commits ``T_REFI`` 320 cycles (above the 251-cycle ABO wait, so
the window condition still holds) and keeps ``T_REFISB`` at 195. The init
sequence runs with ``REF_CFG.PULLIN`` 1, so the one refresh pulled in at
``INIT_DONE`` starts the model's timers with the controller's. ``PULLIN``
is then set back to 8. Every port sends full-line random reads and writes
to every rank (12 in flight per port in the large build, 32 in the small),
so every rank holds queued entries and its refreshes are postponed. The
write of ``CTRL`` is timed so that the model sees it 10 cycles after a debt
increment, which the controller has then counted as well, and before an
urgent REFab at ``POSTPONE`` 1 reaches the slots. Each rank must
switch within the time of paying its debt at once, ``d`` owed refreshes
taking ``d (ceil(T_WRP / 8) + ceil(T_RP / 8) + ceil(T / 8)) + 12`` cycles,
where ``T`` is ``T_RFC`` or ``T_RFCSB`` of the old mode and 12 is the pick
and output latency. ``d`` is the number of refreshes of the old kind paid
before the switch, at least the debt at the change, because the old timer
runs on while the rank pays. One ABO recovery is added for each alert that
overlaps the payment. The run then goes on for four intervals of the new mode under
traffic and two idle.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``refab_to_refsb_at_postpone_1``, ``refsb_to_refab_at_postpone_1``
     - ``POSTPONE`` 1, the change just after an increment. At ``POSTPONE``
       1 an urgent refresh can beat the write, so a change that meets no
       debt is changed back and tried again, up to three times.
     - device-model kind and debt checks, a rank owing at the change, every
       rank switched within the bound
   * - ``refab_to_refsb_at_reset_postpone``,
       ``refsb_to_refab_at_reset_postpone``
     - ``REF_CFG`` at reset (``POSTPONE`` 8), the change once every rank
       owes one refresh less than the urgent level (5 REFab or 3 REFsb)
     - as above
   * - ``refab_to_refsb_with_alert``, ``refsb_to_refab_with_alert``
     - as at reset, with the device's alert threshold at 32, a two-row
       hammer on port 0 and an alert forced as the write starts
     - as above, and at least one alert raised
   * - ``mode_change_in_self_refresh``
     - ``SR_EN`` with ``SR_IDLE`` 256. Once every rank is in self-refresh
       ``REFSB_MODE`` is set, and 200 cycles later reads of every rank wake
       them. The same again with the mode cleared.
     - each rank sees the change in self-refresh, switches after SRX and
       pays exactly one refresh of the old kind before the switch,
       device-model kind checks

``mode_change_in_self_refresh`` was added later and passes on both builds.
Every rank switched 279 to 284 cycles after each change (200 of them in
self-refresh), with its one refresh of the old kind. The other cases pass
on both builds. Before the rule was built, every case
failed: a change from REFab mode restated the debt at once as four REFsb per
REFab, so ``vt_refm_chk`` stopped the run on its debt bound, and a change
from REFsb mode restated 3 owed REFsb as one postponed REFab, so the debt
reached 9 REFsb against 8.

Run to its end, a case simulates 3,500 to 5,200 cycles, or up to 13,600 when
the change must be tried again, and took about 20 s in the small build and
105 s in the large one on the shared machine.

The refresh manager's unit bench (``dv/tests/refm``) runs ``vt_refm`` and
``vt_pwr`` against a scheduler stand-in that issues what they request after
a random delay, and a model of the specification's refresh, ABO and power
rules that checks every request and claim each cycle. The model keeps each
rank's own mode, so it checks the kind of every refresh requested during a
change, the urgent flag and claim of the debt paid ahead of it, and the
cycle of the switch. The bound checker (``vt_refm_chk``) asserts the debt
bound in every cycle. Every case runs with two ranks and with one.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - checks
   * - ``mode_change_restates_credit``
     - idle ranks at -3 REFab (``PULLIN`` 3), then ``REFSB_MODE`` set, later
       cleared
     - switch at once to -12 REFsb, first REFsb nine intervals after the
       switch, -3 REFsb restated as no REFab credit
   * - ``mode_change_pays_refab_debt``, ``mode_change_pays_refsb_debt``
     - reset values, traffic on every rank, the change made once 6 REFab
       (4 REFsb) are owed
     - the owed refreshes of the old kind go with entries queued, then the
       switch, then the first refresh of the new kind at the soft level of
       the restarted timer (latency-class reads hold the soft refreshes back
       until the change, so the debt can reach the urgent level)
   * - ``mode_change_postpone_one``
     - ``POSTPONE`` 1 under traffic, the scheduler held for three cycles
       so that one refresh is still owed at the change, both directions
     - the owed refresh of the old kind before the switch, debt never above 1
   * - ``mode_change_postpone_one_idle``
     - ``POSTPONE`` 1, ``PULLIN`` 0, four changes at random times
     - four switches per rank, debt never above 1
   * - ``mode_change_alert_after``, ``mode_change_alert_before``
     - an alert seen two cycles after the change with 6 REFab owed, and one
       seen 20 cycles before a change with 4 REFsb owed
     - RFMs first, at most one (critical) refresh before them, the rest paid
       in the old mode after the release, then the switch
   * - ``mode_change_in_self_refresh``
     - the change while every rank is in self-refresh, SRX on traffic
     - no switch in self-refresh, the refresh owed at SRX of the old kind,
       then the switch and refreshes of the new kind
   * - ``mode_change_random_postpone_one``,
       ``mode_change_random_postpone_eight``
     - random traffic, latency-class reads, alerts and changes at
       ``POSTPONE`` 1 and 8, intervals that leave room for the alert wait
     - every rule of the model, debt never above ``POSTPONE``
   * - ``mode_change_waits_for_holders``
     - REFsb mode under traffic with 2 REFsb owed, latency-class reads on
       every bank index, then the change to REFab, and the reads leave 60
       cycles later
     - no owed REFsb below the urgent level while the reads stay, then the
       debt paid in REFsb and the switch
   * - ``mode_change_in_recovery_catch_up``
     - the change to REFab written 30 cycles into a recovery with 2 REFsb
       owed, a latency-class read on bank index 3 from the last RFM
     - the owed REFsb after the release claim no rank, the one of index 3
       waits for its read, then the switch
   * - ``mode_change_in_recovery_refab_hold``
     - the change to REFsb written 30 cycles into a recovery with 3 REFab
       owed, latency-class reads on every bank index from the last RFM
     - no owed REFab in the 300 cycles after the release while the reads
       stay, then the debt paid in REFab and the switch

The refresh-debt bound across a change, the ABO gate and the first-RFM
window are also proved unbounded with SymbiYosys (``dv/formal/README.rst``).
The window proof found a hang: a new alert seen in the very cycle the
critical REFab of the last recovery issued made the rank wait for a second
REFab before its RFMs, which never came, so ACTs stayed blocked.
``abo_new_alert_as_critical_refab_issues`` issues that REFab in the alert
cycle and checks that the RFM follows and the gate lifts.

The levels under traffic and the refresh taken first after a new alert have
their own cases. In the cases with a refresh taken first the stand-in
issues each request as soon as it is legal, because the first-RFM window
leaves no room for its random delays. It holds refreshes back from the end
of the RFMs until the new alert, so that a critical rank is still owed one.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - checks
   * - ``refab_postpone_under_demand``, ``refsb_postpone_under_demand``
     - traffic on every rank, no latency-class read, ``T_REFI`` 100 and
       ``T_REFISB`` 60
     - the highest debt is the soft level, which one recovery of four (six)
       intervals takes down to three (one) owed refreshes
   * - ``refab_no_burst_under_demand``, ``refsb_no_burst_under_demand``
     - steady traffic for 30 intervals, then none
     - every refresh at the soft level, none back to back, the rest paid and
       pulled in once the traffic stops
   * - ``abo_refresh_first_ahead_of_rank_in_rfm``
     - ``POSTPONE`` 1, one RFM per alert, a new alert once a critical rank is
       free after the RFMs and, with two ranks, another critical rank is
       still inside its RFMab
     - every rank not inside an RFMab starts its first RFM within 180 ns of
       the alert at the device, the rank that takes a REFab first takes it
       before that RFM and ahead of the refresh of every rank that does not
   * - ``safe_refresh_first_postpone_one``, ``safe_refresh_first_postpone_two``
     - timing-safe mode at ``POSTPONE`` 1 and 2, REF windows placed just
       before each tick so a rank is critical for most of an interval, a new
       alert once a critical rank is free after the RFMs
     - the same window and order checks; the bound checker's window
       assertion fails on the design before the fix
   * - ``safe_window_rfm_to_rank_0_*``, ``safe_window_rfm_to_last_rank_*``
       (``postpone_one``, ``postpone_two``, ``reset_postpone``)
     - timing-safe mode at ``POSTPONE`` 1, 2 and 8, one RFM per alert, both
       ranks critical and free at a new alert after the RFMs, and the RFM
       window's RFMab to rank 0 (or, with rank 0's window RFMab ended, to the
       last rank) in the cycle after the alert
     - each rank's first RFM within 180 ns of the alert, no refresh ahead of
       the window rank's RFM, one REFab taken first on the other rank and
       ahead of every refresh of the window rank, no rank critical when ACTs
       resume. With the refresh-taken-first mark left on the window rank, the
       last-rank cases fail at every ``POSTPONE`` (first RFM 74 cycles late)

Refresh under load
------------------

``dv/tests/top/top_refresh_load.py`` checks the refresh levels and the
alert rules for critical ranks at the top level of the large build, with
both ranks of each subchannel kept busy. In normal operation every port
reads (or reads and writes) lines of one rank of one subchannel only, so
that reads held up on one rank never leave another rank without queued
entries. The cases read
the row commands of a subchannel as its device model takes them, and the
debt of each rank from the device model. No register reports the debt.

The device model's timers start at the first refresh of each rank. To keep
them within a few cycles of the controller's, every case runs the init
sequence with ``REF_CFG.PULLIN`` 1, so each rank pulls one refresh in as
``INIT_DONE`` is set, and then writes ``PULLIN`` back to its reset value 8.
The normal-operation cases also measure, before the load starts, how far an
idle rank's pulled-in REFab comes before the model's tick, and keep that
margin wherever a test must fall after the controller's tick.

Both ranks critical at an alert
   Reads keep every rank's queue full, so refreshes wait for the urgent
   level, and alerts are forced in the device model of subchannel 0. We put
   a tick of the refresh timers into the tRFM of the last RFMs of a
   recovery, so that both ranks turn critical while the subchannel is held
   and neither rank can start a refresh. With ``POSTPONE`` 1 and 2 the
   critical level is 1, one above the debt between ticks, so one alert
   placed about 250 cycles before the tick does it. With ``POSTPONE`` 8 the
   critical level is 7 and the urgent level 6, so the debt must be held
   through two ticks: a chain of alerts, each raised in the tRFM of the
   previous one so that ACTs never resume, covers the first tick and ends
   with the second one in its last tRFM. A first alert under the load
   measures how long the RFMs take and how long one link adds. The final
   alert then comes at a fixed offset from the end of that last tRFM at the
   device, one offset per tick. The ranks' RFMs go about 3.5 cycles apart,
   and each rank takes its critical REFab as soon as its own tRFM ends, so
   the final alert finds the later rank still inside its RFMab (offsets -2
   and -1) or both ranks inside their REFab (0 and 1). A state with both
   ranks critical and idle at a new alert, each owing a REFab before its
   first RFM, is not reached at the top level for that reason.

   In timing-safe mode the case takes the slot table, the windows and the
   one RFM per alert and per cadence window of ``top_safe_abo``, with every
   port reading in its own slots. A REF window pays each tick, so a
   critical REFab taken inside a recovery leaves the ranks one REFab ahead
   of the windows for good, and each case has one final alert, at the end
   of the tRFM. Postpone is off in the mode, so with ``POSTPONE`` 8 the
   ranks owe one REFab at the alert, below the critical level of 7, which
   they cannot reach.

Levels under steady traffic
   Port 0 alternates two rows of one bank of rank 0, subchannel 0, the
   device's alert threshold is 32 and the throttle is off, as in
   ``top_latency``. Ports 1 to 7 send random reads and writes, full,
   partial and narrow, 12 in flight each, port 1 to rank 0 of subchannel 0
   and two ports to each other rank. After the load has used up the
   pulled-in credit, 16,000 cycles are checked. A refresh counts as inside
   a recovery from ``a + 5`` of an alert to its release (a refresh picked
   as the alert is seen may still go), and in REFsb mode as catch-up from
   an alert until the debt is back at zero.

A second alert across the critical REFabs
   As for both ranks critical at ``POSTPONE`` 1, but the final alert comes
   0 to 70 cycles after the last tRFM ends, one offset per tick. The two
   critical REFabs start as each rank's tRFM ends, so the alert meets both
   ranks inside their REFab, then one inside it and one done, then both
   done.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``both_ranks_critical_at_alert_postpone_1``,
       ``both_ranks_critical_at_alert_postpone_2``,
       ``both_ranks_critical_at_alert_reset_postpone``
     - normal operation, registers at reset apart from ``POSTPONE`` (1, 2
       and 8), two ports reading each rank of each subchannel, final alerts
       at offsets -2, -1, 0 and 1 cycles from the end of the last tRFM
     - both ranks critical in the device model from the tick on, every
       rank's first RFM of every alert within 576 tCK of the alert at the
       device, no ACT from ``a + 5`` until the release, for the final alert
       each rank's one REFab after the previous RFMs and ahead of its first
       RFMab issued after the alert (after its first RFM instead if ACTs
       had resumed), no other refresh inside the recovery, the debt never
       above ``POSTPONE``, every read's data and response through the
       transaction model
   * - ``safe_both_ranks_critical_at_alert_postpone_1``,
       ``safe_both_ranks_critical_at_alert_postpone_2``
     - timing-safe mode with the windows of ``top_safe_abo``, ``POSTPONE`` 1
       and 2, every port reading in its slots, the first alert 110 cycles
       before a tick clear of the windows and the second one as the tRFM of
       its RFM ends
     - as above
   * - ``safe_ranks_owing_at_alert_reset_postpone``
     - as above with ``POSTPONE`` 8
     - the window and ACT checks, one REFab owed by each rank and no REFab
       from the first alert's RFM to the second alert's release
   * - ``levels_under_traffic_refab``, ``levels_under_traffic_refsb``
     - REFab and REFsb mode at the reset values, the hammer and the mixed
       load above
     - every refresh outside a recovery and a catch-up at or above the soft
       level (6 REFab, 2 REFsb), every refresh inside a recovery at or
       above the critical level, at each alert no rank above the urgent
       level (6 REFab, 4 REFsb) for longer than its urgent refreshes take
       (the close, 12 cycles of pick and output and ``T_RFC`` or
       ``T_RFCSB`` each), the debt never above ``POSTPONE``, at least one
       alert, every response through the transaction model, and the cycles
       from a refresh of one rank to the other rank's pending refresh logged
       (below)
   * - ``second_alert_across_refresh``
     - ``POSTPONE`` 1, final alerts 0, 2, 4, 8, 16, 32, 48, 56, 60, 62, 64,
       66 and 70 cycles after the end of the last tRFM
     - as for both ranks critical, and at least one alert seen while a REFab
       runs

The device model's own checks of the debt bound and of the 180 ns window
also run in every case, so a debt above ``POSTPONE`` or a late first RFM
fails it even where the case's own checks do not look.

The ranks of a subchannel share one refresh request, which passes to the
other rank in the cycle after a refresh is issued. That is a rule of the request
(Refresh), which the slots do not show, and the specification gives no
bound from the request to the row slot. The levels cases therefore log,
without a limit, the cycles from a refresh of one rank to the other rank's
refresh where that one was pending (its debt at the soft level and its own
timing met in the cycle of the first one), and whether other row commands
came in between. A refresh that no other refresh comes near issues in the
cycle its own timing allows (the last close plus ``T_RP``, and ``T_RFC``,
``T_RFCSB`` or ``T_RFM`` of the rank's last refresh or RFM) in these runs,
bar a few that waited 5 or 9 cycles for the row slot. In REFab mode all 21
pending refreshes issued exactly 4 cycles after the other rank's, with the
row slot free in between. In REFsb mode one issued 4 cycles after it and
three 6 or 7 cycles after it, with other row commands in between.

Every case passes on the current design. With both ranks critical, the final
alerts found the later rank still inside its RFMab (offsets -2 and -1) or
both ranks inside their REFab (0 and 1), at every ``POSTPONE``. The first
RFMs came at most 528 tCK after the alert, against 576 (rank 1, whose REFab
was issued as the device raised the alert). In the second-alert case both
ranks were inside their REFab up to offset 56, one of them at 60, and from
62 on both were done and ACTs had resumed. The first RFMs came 104 to 512
tCK after the alert. The timing-safe cases met the second alert with rank
1's REFab issued in that cycle and rank 0's about 4 cycles before
(``POSTPONE`` 1 and 2), and the first RFMs 480 to 512 tCK after it. With
``POSTPONE`` 8 no REFab went in the recovery and the first RFMs came at 104
and 136 tCK. Under the mixed load the debt reached 6 REFab and 3 REFsb at
most, the debt at an alert was at most 6 REFab and 2 REFsb, and no refresh
started inside a recovery.

A case simulates 6,000 to 32,000 cycles and took 20 to 335 s on the shared
machine.

``dv/tests/top/top_refab_first.py`` runs the chain of alerts of the cases
with both ranks critical at the reset values and moves the final alert
around the end of the last tRFM. From the device model's command log it
takes each rank's RFMab as counted when its ``T_RFM`` had not ended before
the cycle the device drove ALERT_n, and each rank's REFab as running in the
cycle the alert is seen. Every rank's first counted RFMab must run at the
alert or start within the 180 ns window.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - checks
   * - ``two_ranks_refab_first_side_by_side``
     - final alerts 3, 0, 1 and 2 cycles before the first cycle after the
       last tRFM
     - some alert finds both ranks critical, with no RFMab counted and no
       REFab started, and there the first REFab issues within 5 cycles and the second
       within 6 of the alert at the controller input, with the first RFMs at
       least a cycle apart (Two ranks that both take such a REFab)
   * - ``refab_first_beside_refab_issued_at_alert``
     - the final alert 2 cycles before the first cycle after the last tRFM,
       where one rank's critical REFab issues by the cycle the alert is
       seen
     - each rank's first counted RFMab runs at the alert or starts within
       the window. Rank 1's REFab ends first, so its RFM must not wait for
       rank 0's ``T_RFC``, which it did before the first RFMs went in the
       order the ranks' refreshes end (16 tCK late)

The first case fails on its precondition. At the top level each rank's
critical REFab issues in the very cycle its own tRFM ends, so an alert
driven before the later rank's tRFM ends counts that RFMab, and one driven
after finds both ranks running their REFab when it is seen. The two REFabs
taken first side by side are
reached only in the ``vt_refm`` unit bench
(``refab_both_critical_at_new_alert``).

Patrol scrub under load
-----------------------

``dv/tests/top/top_scrub.py`` measures the scrubber's progress while every
port keeps admission busy, against the scrub bound of the specification
(Patrol scrub). A line is admitted at most ``SCRUB_INTERVAL + WR_AGE_CAP +
320 + PHY_CFG.WRLAT`` cycles after it is first offered. A pass over ``N``
lines takes at most ``N`` times the offer delay and that bound, plus the
stops at the limit of outstanding scrub reads, each at most ``WR_AGE_CAP +
320`` cycles, and the return of the last reads. We count one stop after every
line, which is the most there can be. ``CAPACITY`` is 1 MiB, so a pass covers
16,384 lines in the small build and 8,192 per subchannel in the large one,
and ``SCRUB_INTERVAL`` is 2. A line is then offered 2 cycles after the
previous admission and waits at most 1,350 cycles.

The quanta are 384 and 128 in the small build and 256, 128, 256, 384, 512,
128, 256 and 512 in the large one, and no port is limited by its byte rate.
After a warm-up of 1,000 cycles each port's bandwidth (bytes of completed
reads and writes) is measured for 4,000 cycles with the scrubber off. The
scrubber is then enabled and runs one whole pass, and the bandwidth is
measured again over the pass.

``SCRUB_ADDR`` of each subchannel is read back to back, one read every 26
cycles or so (alternating between the subchannels in the large build). The
register holds a line from the admission of its predecessor to its own, so
the time between the polls that first see two values, less the offer delay,
is the wait of the line, within one poll interval. The case fails as soon as
a value is held longer than the offer delay and the bound, and when the pass
(from the write of ``CTRL.SCRUB_EN`` to the first poll that sees
``SCRUB_ADDR`` wrap) takes longer than its bound. ``SCRUB_PASS`` must then
read at least 1.

With both queues full, a port whose request finds the queue short of its
reserve waits, so the reserve rule rather than the quantum decides which
port gets a freed entry. The shares then differ from the weights with the
scrubber off already (59.1% and 40.9% against 75% and 25% in the small
build). We therefore require that no port's share of the port bandwidth
moves more than 2 points further from its weight's share when the scrubber
runs.

.. list-table::
   :header-rows: 1

   * - test
     - load
   * - ``scrub_progress_under_full_queues`` (large)
     - every port reads and writes full lines at random below the capacity
       (one write in three), 48 requests in flight, so both queues stay full
   * - ``scrub_progress_under_row_hit_streams`` (small)
     - every port walks its own part of the capacity line by line (one
       write in four), 48 requests in flight. The reads are row hits and
       leave the read queue about as fast as they come, so some port has a
       read eligible in almost every cycle while the writes fill the write
       queue.

Each load runs on one build, because a whole pass takes 40,000 to 320,000
cycles. Both cases also pass on a design without the overdue scrub, so the
scrubber does not starve under these loads: with both queues full, some
cycles find every port waiting for its reserve, and the scrubber takes them.
With the first form of the overdue scrub, in which a port holding
write-queue entries left the scrub's entry only once the scrub was overdue,
the small-build case failed its share check (ports 0 and 1 moved 3.5 points
further from their weights). Since write-queue holders leave the scrub its
room from half its interval on, the shares move 1.5 points (limit 2) and the
worst scrub wait is 1,061 cycles against 1,350. The table below was
measured before the overdue scrub was added.

.. list-table:: Results without the overdue scrub
   :header-rows: 1

   * - test
     - pass
     - worst wait (bound 1,350)
     - shares, scrubber off and on
   * - ``scrub_progress_under_full_queues`` (large)
     - 49,401 and 34,614 cycles, 6.0 and 4.2 cycles per line
     - 661 and 422 cycles, mean 13.7 and 8.7
     - port 4 (weight 21.1%) 15.0% and 18.7%, every port closer to its
       weight with the scrubber on. The ports' bandwidth falls from 26.2 to
       21.0 bytes per cycle.
   * - ``scrub_progress_under_row_hit_streams`` (small)
     - 287,512 cycles, 17.5 cycles per line
     - 1,006 cycles (line 6, right after ``SCRUB_EN``), mean 33.1
     - 59.1% and 40.9%, then 60.3% and 39.7% (weights 75% and 25%)

The large-build case took 325 s and the small-build case 380 s on the
shared machine.

End checks and known failures
-----------------------------

Every top-level case runs its end checks before it asserts the figures of
its run. ``Bench.finish`` waits for the response to every request, checks
that the transaction model is idle and checks the device and PHY models'
timing records, and the ABO cases add the RFM count of every alert and
``ABO_MAX_RANK`` and ``ABO_MAX_BANK`` against the device models. A figure
gathered over the run (a share, a count, a wait or a register read under
traffic) is taken where the run produces it and asserted after these
checks, so a missed figure never hides a failed end check. A check of a
response or a register at a step of the stimulus stays at its step.

A case listed in ``dv/tests/known_failures.txt`` is an expected failure
only while its failure matches the pattern listed with it. Each line holds
the test id, the pattern between slashes and the reason. The pattern must
match the whole of the failure's exception type and message, for example
``AssertionError: ports \[[0-9, ]+\] got less than 85% of their baseline
bandwidth, lowest [0-9.]+% \(port [0-9]\)`` for the deep-attacker cases. A
listed case that fails on anything else fails its item with the failure
shown, and one that passes is reported as an unexpected pass and does not
fail the run.

Results
-------

The figures below come from one ``make test`` run over every test on both
builds, merged by ``make coverage``. The merge reads one coverage file per
top-level case.

.. code-block:: sh

   make test
   make coverage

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

The four ``top.abo`` points added with ``top_abo.py`` (12 bins) are not in
these figures, because the merged run predates them. Merged over the 21
``top_abo`` runs alone (both builds), they hit 11 of their 12 bins. No rank
saw 5 or more ACTs before its first RFM (the worst was 3). The same runs hit
``top.abo.alert_during_refresh`` REFab, a hole of the merged run below, but
not ``top.power.transition`` PDX then RFMab, although
``alert_around_self_refresh_entry`` raised alerts with ranks in power-down.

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
   * - ``top.refresh.mode_change``, all 5
     - the run above predates the point. In their own runs the
       ``top_refmode`` cases hit to REFab owed and both bins not owed. The
       cases that change to REFsb mode with a debt stop on ``vt_refm_chk``
       before the coverage is written, so to REFsb owed is not hit on the
       current design. ``mode_change_in_self_refresh`` hits the bin in
       self-refresh in its own runs, twice on the small build and eight
       times on the large build.
   * - ``top.ecc.scrub_read``, all 3
     - the run above predates the patrol scrubber. No merged run has been
       made since. In their own runs on both builds,
       ``patrol_scrub_corrects_single_bit_error`` and
       ``patrol_scrub_double_bit_error`` hit all three bins (6 corrected or
       6 uncorrectable reads, and 42 clean ones on the small build and 90
       on the large)
   * - ``top.refresh.cadence_rfm``
     - the run above predates timing-safe mode. The ``top_safe`` cases,
       run on their own on both builds, hit this point and both bins of
       ``top.abo.alert_during_rfm``.
   * - ``top.safe.mode_change`` exit under traffic
     - not hit. ``entry_and_exit_under_traffic`` is stopped by the ACT-token
       checker in the mode, before it leaves.
   * - ``top.abo.alert_during_refresh`` REFab
     - not hit in the merged run. ``alert_during_refresh`` on the large
       build sends a hammer read to rank 0 at each REFab of rank 1, but in
       this run no alert was raised inside a REFab. In its own run on the
       small build, ``top_abo::alert_during_refab`` hits it with all 8 of
       its alerts.
   * - ``top.power.transition`` PDX then RFMab
     - not hit in the merged run. It needs an alert while a rank is in
       power-down. The large-build ``alert_during_refresh`` sets ``PD_EN``,
       but no RFMab followed a PDX in this run. In its own runs
       ``power_commands_off_the_cycle_grid`` hits it once on the small
       build (9 alerts raised with a rank of subchannel 0 in power-down)
       and twice on the large build (2 such alerts).
   * - ``top.slot.row.command_rank_phase``, 94 of 176
     - not hit by the tests of the merged run. MRW, SRE and SRX were seen
       only at phase 0, PDE and PDX at two to four phases of each rank,
       REFsb and RFMab mostly at even phases, REFab and PREab at five to
       seven of the eight phases of each rank. ACT and PRE were seen at
       every phase of both ranks. Two cases of ``top_cover`` were added
       since and run on both builds, each on its own.
       ``zq_table_under_traffic`` put the ZQ table's MRWs at phases 0, 2, 4
       and 6 of rank 0 and at 0 and 6 of rank 1. With ``T_RP`` stepped from
       116 to 123 tCK no MRW went at an odd phase.
       ``power_commands_off_the_cycle_grid`` put REFab at all eight phases
       of every rank, PREab at seven or eight phases of rank 0 and four of
       rank 1, SRE at phases 0 and 4 of rank 0, SRX at phases 0 and 3 of
       both ranks of the large build, and RFMab at 0 and 4 (small) or 0 and
       5 (large). PDE and PDX went at phase 0 only in those runs.
   * - ``top.slot.column.command_rank_phase``, 15 of 48
     - MRR was seen only on rank 0 at phase 0. The init table of
       ``DmcEnv`` sends its MRR to rank 0 only. RD and WR were seen at
       every phase of both ranks. ``zq_table_under_traffic`` sends MRRs to
       every rank from the ZQ table, so MRR on rank 1 at phase 0 is hit on
       the large build. On both builds every MRR went at phase 0.
