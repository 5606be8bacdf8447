Design review
=============

This table keeps the faults found when the architecture was checked against
concrete cases before design work, each with its failing case, severity, the
fix now in the specification (or the reason for none) and the test or run
that covers it. Top-level tests are named as ``module::test`` under
``dv/tests/top``. A test marked planned does not exist yet and will carry the
name given.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - DR1
     - A port writes line X and then reads it. The read chains behind the write,
       the write queue is below the high watermark and reads keep arriving, so
       no drain starts and both requests wait for ever. A scrub write-back or a
       merged partial write gets stuck the same way.
     - high
     - A drain also starts when a write is older than ``WR_AGE_CAP`` or is the
       chain predecessor of a waiting read, and that write takes the read's
       priority. Reads that wait on a write do not count as waiting reads.
     - ``top_review::dr1_full_write_then_read_under_read_load``,
       ``top_review::dr1_partial_write_then_read_under_read_load``
   * - DR2
     - A refresh claims a rank while a row hit to one of its banks is eligible,
       and the same cycle carries PREab and a RD to that bank. Separately, a
       steady stream of hits keeps pushing tRTP and tWR out, so an urgent
       refresh never gets its PREab.
     - high
     - Column candidates of a bank or rank that is being closed are masked, so
       the column pick never targets what the row pick of the same cycle
       closes. The timing checker checks the same-cycle pair.
     - ``top_review::dr2_refab_under_row_hit_stream``,
       ``top_review::dr2_refsb_under_row_hit_stream`` (device model checks
       timing, the pair rule and the debt bound)
   * - DR3
     - A PRE to a bank issues in the cycle a read to its open row is inserted.
       The insert sees the old open row, marks a row hit, and the RD goes to a
       closed bank. With ACT instead of PRE an extra ACT follows.
     - high
     - Row-hit state at insert is computed against the bank's next state,
       including the same cycle's ACT, PRE, PREab and refresh.
     - ``top_review::page_policy_closed``, ``top_review::page_policy_adaptive``,
       ``top_random::random_long``; vt_txq unit test
       ``txq_insert_same_cycle_pre_act`` (a read and a write inserted in the
       cycle of every row command to their bank or rank and to others, with
       the row-hit bit and the ACTs the access then needs checked)
   * - DR4
     - A scrub at the tail of line X retires clean in the cycle a read of X is
       inserted. The read takes the retiring scrub as its predecessor and waits
       for ever. A partial write dropped after an uncorrectable read does the
       same.
     - high
     - A predecessor that issues, retires or is dropped in the insert cycle is
       not taken. A checker asserts that every predecessor pointer names a live
       entry.
     - Murphi pipeline model (``make model``); ``vt_txq_chk`` proved by
       ``make formal`` at two read and two write entries on two and on three
       lines (every predecessor names a live entry of the same line, older
       than its successor, and is the youngest such entry at insert); vt_txq
       unit test ``txq_retire_insert_same_cycle`` (a read, full write, partial
       write or scrub at the tail issues, retires or is dropped as a read or
       write of its line is inserted, and an RMW read or merge that does not
       release it); ``top_ecc::scrub_under_same_line_traffic``
   * - DR5
     - A latency-class read waits behind aged row misses of other ports to
       other rows of its bank, about 23 cycles each, and its worst latency goes
       past 120 cycles plus one ABO recovery.
     - high
     - Latency-class reads outrank aged entries, a queued latency-class read
       reserves its bank against other PRE and ACT, and an ordinary refresh
       does not start on that bank. A latency-class read that hits keeps the
       reservation while it waits on a same-line predecessor. The recounted
       worst case is about 115 cycles.
     - ``top_latency::worst_read_under_mixed_load_refab``,
       ``top_latency::worst_read_under_mixed_load_refsb`` and their seeded
       cases ``_seed_1`` to ``_seed_4`` (AR handshake to last R beat of every
       latency-class read against 120 cycles plus one recovery, with alerts
       and refresh), ``top_latency::same_line_predecessor_keeps_row`` (no PRE
       or ACT to the bank between the RD of a same-line predecessor and the
       latency-class RD); scheduler unit case
       ``latency_hit_keeps_row_behind_predecessor``
   * - DR6
     - An urgent refresh allowed between an alert and the first RFM, after a
       write-recovery close, puts the first RFM at about 229 ns (REFab) or
       199 ns (REFsb), past 180 ns. The running-refresh condition also left
       out the pick and output latency.
     - high
     - No refresh starts between an alert and the first RFM of every rank. A
       due refresh goes after the RFMs and before ACTs resume. The window
       condition counts every latency, and ranks stay interleaved so that four
       RFMs fit one refresh interval.
     - ``top_abo::alert_during_refab`` (alerts at eight offsets into a
       REFab), ``top_abo::max_with_one_rfm``, ``top_abo::max_with_two_rfms``,
       ``top_abo::max_with_four_rfms`` (the device model checks the window
       and that no refresh starts before the first RFMs); the refresh-debt
       bound of vt_refm, changes of ``REFSB_MODE`` included, proved by
       k-induction for every ``POSTPONE`` from 1 to 15 with shortened
       refresh timing and a scheduler that need not keep device timing, and
       the ABO gate proved by k-induction (``make formal``, tasks
       ``vt_refm.debt``, ``vt_refm.debt_postpone_all`` and ``vt_refm.gates``,
       see ``dv/formal/README.rst``),
       and the debt bound across a change of ``CTRL.REFSB_MODE`` at the top
       level by the ``top_refmode`` cases (both directions at ``POSTPONE`` 1,
       at reset and with an alert, the device model counting the debt per
       rank in the mode in force)
   * - DR7
     - Rank 1 is in self-refresh when rank 0 raises the shared ALERT_n. RFMab to
       every rank either hits a rank in self-refresh or waits for an SRX that
       nothing triggers, so ACTs stay blocked for ever.
     - high
     - Recovery skips ranks in self-refresh. A rank in power-down is woken
       with PDX first, and tXP counts in the window.
     - ``top_abo::alert_around_self_refresh_entry`` (alerts at random
       points of idle periods, with ranks active, in power-down and in
       self-refresh), ``top_power::alert_during_self_refresh_entry``
       (alerts 0 to 38 cycles after the precharge of an entry: the entry is
       aborted, or an SRE picked before the alert goes and the recovery
       skips the rank)
   * - DR8
     - The ``clk`` domain is reset alone in mid-traffic. The controller believes
       every bank is closed and no refresh is owed while the DRAM has open rows
       and debt, so the first ACT hits an active bank.
     - high
     - ``dram_reset_n`` is driven low with the domain reset and released by the
       init sequence, so the DRAM and PHY restart with the controller and
       memory contents are lost.
     - ``top_reset::clk_reset_in_mid_traffic`` (the device model resets on
       ``dram_reset_n``)
   * - DR9
     - In timing-safe mode refreshes are pulled in while the attacker is idle
       and postponed while it hammers, and a cadence RFM can slip behind a
       running refresh. The victim's latency tail moves far beyond 2%.
     - high
     - Postpone and pull-in are off in timing-safe mode. REFs and cadence RFMs
       go in fixed, non-overlapping slots with the ACT block a fixed close time
       ahead of each.
     - ``top_safe::use_case_histogram`` (victim read latency, idle against
       hammering attacker)
   * - DR10
     - Two ports stream row hits into different ranks of one subchannel.
       Oldest-first picking alternates ranks, and the rank turnaround holds bus
       use at 80 to 89%.
     - high
     - Within the row-hit class the pick stays on the rank of the last column
       command until it has no eligible hit or ``RANK_SWITCH`` column commands
       have gone.
     - ``top_perf::row_hit_streams_two_ranks``
   * - DR11
     - The Max register counts ACTs only from when the alert is seen, while the
       device also counts the ACTs of the input latency (up to 5 per rank). A
       per-bank figure is always at most 1 and cannot show a late gate.
     - medium
     - ACTs over the input latency are kept in a history, counting starts at
       the alert at the device, and the maximum is reported per rank and per
       bank against the README bounds.
     - Unit test ``actgov_tests::max_with_acts_inside_the_input_latency``.
       ``top_abo::max_with_one_rfm``, ``top_abo::max_with_two_rfms``,
       ``top_abo::max_with_four_rfms``, ``top_abo::hammering_tenant`` and
       its seeded and deep-attacker cases compare ``ABO_MAX_RANK`` and
       ``ABO_MAX_BANK`` with the device model's count and the README bound.
       Every other ``top_abo`` case that raises an alert does the same.
   * - DR12
     - The second pick stage (correction, class priority, 64-wide age matrix,
       wide one-hot mux, phase fix) is about 23 gate levels, more than 2.5 ns
       at the ASAP7 slow corner.
     - medium
     - The pick is split into three stages: eligibility for both outcomes of
       the previous command, a 2:1 select with a parallel class pick, and the
       command mux.
     - ``make synth-large-sched``, timing of vt_sched at the large build's
       parameters, slow corner: register-to-register paths meet timing
       (+465.9 ps), paths from the unit's inputs miss by up to 430.9 ps
       under the unit budgets (see the README's known issues)
   * - DR13
     - The read data queue was sized small, but the credit loop from RD issue
       to its exit is about 17 cycles, so fewer than 16 lines hold RD issue
       below one per cycle.
     - medium
     - The read data queue holds at least 16 lines in a 1R1W RAM.
     - ``top_perf::row_hit_streams_one_rank``
   * - DR14
     - After recovery ACTs could run while ALERT_n was still low until a stuck
       timeout. A new alert with a short high gap would be missed and ACTs
       would run inside it.
     - medium
     - ACTs stay blocked until ALERT_n has been seen high since the last RFM.
       If it stays low past ``ABO_STUCK``, recovery repeats.
     - ``top_abo::second_alert_after_recovery``, ``top_abo::stuck_alert``
   * - DR15
     - A timing commit that waits for a natural quiet point may never get one
       under steady open-page traffic with REFsb.
     - medium
     - The commit blocks ACTs, closes every bank and applies the set within
       ``T_RAS + T_WRP + T_RP + T_RFC`` tCK plus 64 cycles. It holds refresh,
       table and power-state starts until the set is applied, so no command
       runs under a mix of the two sets.
     - ``top_commit::commit_under_full_traffic``,
       ``top_commit::commit_with_refsb_and_open_pages``,
       ``init::commit_waits_for_rank_commands``,
       ``refm::commit_holds_urgent_refab``
   * - DR16
     - Admission and read-modify-write merges share the write data buffer's
       write port, so a partial-write stream cannot move a line per cycle.
     - low
     - Merges and admissions write separate RAMs of the write buffer, so
       neither waits for the other. Partial writes move at most half a line
       per cycle, which matches their two bursts each.
     - ``top_review::dr16_partial_write_stream`` (data, and the partial-write
       line rate against at least 95% of the rate of the same lines sent as a
       full-line read and a full-line write)

Second review
-------------

The second review looked at the fixes above together with the QoS, refresh
and ACT-governor rules and found six more cases.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - R2-1
     - A queued write waits on an older read of the same line. The write
       counts toward the watermarks and starts a drain, but it cannot issue
       before the read, and the drain holds the read back, so both hang.
     - high
     - A write entry that waits on a read, directly or through its chain,
       neither starts nor sustains a drain and does not count toward the
       watermarks. The read it waits on is promoted.
     - ``top_review::read_write_read_same_line``
   * - R2-2
     - Timing-safe mode fixed only the maintenance schedule. A tenant's ACTs
       still turn a victim's row hits into misses and ports still share
       tFAW, the bus turnarounds and the slots, so demand traffic still shows
       the attacker in the victim's latency.
     - high
     - Timing-safe mode also schedules demand traffic by time: a fixed slot
       table per subchannel, fixed per-port admission cycles and queue
       shares, and a row opened and closed within each slot.
     - ``top_safe::use_case_histogram``, ``top_safe::open_row_of_bank_5``
   * - R2-3
     - A latency-class read that cannot proceed still reserves its bank. It can
       hang behind a same-line write that needs an ACT to that bank, or lock
       every other port out of the bank while the latency port has no ACT
       token.
     - high
     - The reservation holds only while the read's own port has an ACT
       token for it, and entries of the read's own predecessor chain may
       use the reserved bank.
     - ``top_review::latency_read_without_act_token``
   * - R2-4
     - In REFsb mode one ABO recovery with its catch-up refreshes spans several
       refresh intervals, so the refresh debt passes the postpone limit and the
       latency-class bound is broken.
     - high
     - Under traffic the refresh waits only for a soft level and is forced at
       an urgent level, both below the critical level by the interval ticks
       one recovery can span (RF1 below). After the RFMs, ACTs are released
       to banks outside the REFsb in progress, and waiting latency-class
       reads go before their banks are refreshed.
     - ``top_review::refsb_alert_recovery``
   * - R2-5
     - A throttled tenant reads back its own held writes. The writes become
       chain predecessors of waiting reads, their promotion exempts them from
       the ACT-token hold, and the tenant escapes its ACT limit.
     - high
     - A promoted write takes its ACT only on a token of its own port or of
       a port waiting on it, so a port reading back its own writes pays with
       its own tokens.
     - ``top_review::throttled_port_reading_own_writes``
   * - R2-6
     - An alert that falls just after an epoch boundary is charged to the
       victims, because the attacker's hot-bank count was just reset.
     - medium
     - Attribution uses the larger of the current and the previous epoch's
       hot-bank maximum.
     - Unit test ``actgov_tests::attribution_over_epoch_boundaries``.
       ``top_abo::alert_after_epoch_boundary`` (port 0 builds the alert in
       one epoch and trips it after the boundary, every other port makes
       three ACTs to one bank first; only port 0 is charged and throttled)

Admission review
----------------

These cases came up in the admission rules after the design work.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - AD1
     - The patrol scrubber is admitted only in cycles in which no port is
       eligible. Steady traffic from any port on a subchannel therefore holds
       its scrubber back without bound, and a pass never ends under load.
     - medium
     - A scrub that has waited ``SCRUB_INTERVAL`` cycles is overdue and goes
       ahead of every port once the write queue has room for it, while ports
       that hold write-queue entries leave it that room. The specification
       states the bound in cycles (Patrol scrub) and adds the overdue scrub
       to the admission bound.
     - Unit tests ``vt_qos_tests::scrub_overdue_timer`` and
       ``vt_qos_tests::scrub_progress_under_load``, formal ``vt_qos``
       starvation tasks
   * - AD2
     - With ``SCRUB_INTERVAL`` 2 and row-hit streams on both ports of the
       small build, the ports' shares move 3.5 points further from their
       weights while the scrubber runs. The holders of the write queue keep
       the overdue scrub's room only once it is overdue, so the queue has to
       drain by two entries first, and a port that holds no WQ entry writes
       in the meantime.
     - medium
     - Holders of the write queue leave the scrub's room from half its
       interval on, so the overdue scrub goes with the next release.
     - ``top_scrub::scrub_progress_under_row_hit_streams`` (small), unit
       test ``vt_qos_tests::scrub_progress_under_load``, checker property
       ``f_wq_scrub_room``, formal ``vt_qos`` starvation tasks
   * - AD3
     - QoS registers written under traffic. A quantum cut below a port's
       deficit left the rest of its turn at the old quantum, so the other
       ports waited longer than the bound of the new values. A lowered
       ``SCRUB_INTERVAL`` reached the overdue timer a cycle after the
       arbiter's copies, and the timer could stop past its new limit. The
       checker's invariants assumed a fixed configuration, so such writes, or
       clearing ``LAT_EN`` while the latency-class port held the reserve,
       could fire them. A queued latency-class read of a former
       latency-class port kept its bank reserved on the new port's ACT
       token.
     - medium
     - Every write is in force from the second cycle after the register file
       takes it, before its APB access completes. A deficit is cut to less
       than the new quantum (or a line), buckets are cut to a new burst, a
       port above a new cap keeps its entries, the overdue timer compares
       with the interval being loaded, and queued entries keep the class
       they were admitted with. The starvation bound holds with the new
       values from the write, and after ``LAT_EN`` clears the reserve is
       back once the entries queued then have left. In the scheduler the
       reservation of a queued latency-class read follows its own port's
       ACT token (Writes under traffic in the specification).
     - Unit tests ``vt_qos_tests::quantum_write_mid_turn``,
       ``quantum_writes_under_load``, ``quantum_zero_and_back_under_load``,
       ``byte_bucket_writes_under_load``,
       ``act_bucket_writes_under_load``, ``cap_writes_under_load``,
       ``latency_class_writes_under_load``,
       ``latency_class_cleared_with_full_queue``, ``scrub_interval_writes``;
       formal ``vt_qos`` tasks with the configuration free in every cycle

Timing-safe review
------------------

Timing-safe mode was redesigned as a fixed-service schedule after the second
review and read once more against these cases.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - TS1
     - An alert is seen while a cadence RFMab runs on a rank. The rank takes
       no command until its ``T_RFM`` ends (350 ns), so its first recovery
       RFM cannot start within 180 ns.
     - high
     - An RFMab whose ``T_RFM`` had not ended when the device drove ALERT_n
       counts as that rank's first RFM for the alert, in both modes. The
       controller counts the same RFMabs from the cycle it sees the alert,
       and the device model and the refresh unit's bench model apply the
       same rule.
     - ``top_safe::alert_during_cadence_rfm``,
       ``top_safe_alerts::alert_at_cadence_rfm_end_counted``,
       ``top_safe_alert_sweep::*``, ``top_alert_sweep::*``,
       ``top_safe::alert_during_recovery_rfms``, the refm unit cases
       ``refab_alert_during_last_rfm``, ``refsb_alert_during_last_rfm`` and
       ``abo_running_rfm_is_whole_recovery``, and the device model cases
       ``test_alert_during_cadence_rfm`` and ``test_alert_during_recovery_rfms``
   * - TS2
     - Entering the mode through the timing commit blocks ACTs before the
       queues are empty, so the commit never finishes. Draining first with
       refresh held takes about 5 us behind a throttled port and takes the
       debt past the postpone limit, which fixed windows never pay back.
     - high
     - Entry is its own sequence: admission stops, the queues drain under
       normal scheduling with refresh running and ACT-token holds kept, the
       debt is paid to zero, and the frame and windows start at a fixed time.
       The drain is bounded in the specification. A slot whose owner holds
       no ACT token stays idle, so the bucket never goes below zero in the
       mode.
     - ``top_safe::entry_and_exit_under_traffic``, and the slot engine's unit
       case ``held_owner_leaves_slot_idle``
   * - TS3
     - A victim's partial write in a write run issues its RMW read right after
       another port's WR and misses tWTR_S, so whether it goes depends on that
       port. If that port writes before every victim slot, the write and every
       read behind it never complete.
     - high
     - The RMW read of a partial write or a scrub goes only in a read slot of
       its owner, and the merged WR in a later write slot.
     - ``top_safe::victim_partial_writes_against_write_stream``
   * - TS4
     - A maintenance window opens right after a slot whose write is still in
       flight, so its REF starts late or its tRFC overlaps the next victim
       slots, depending on what the attacker did in the last slot.
     - medium
     - The first command of each window goes a fixed lead time (the longest
       access in flight) after the start of the last slot, and the lead time
       counts in the window length. ZQ table runs and software MRW or MRR use
       windows of the same kind.
     - ``top_safe::attacker_writes_before_windows``
   * - TS5
     - A per-port, per-bank ACT cap does not stop alerts. Spreading the capped
       ACTs over rows not yet mitigated drives the highest count to about
       (cap / RFMs) x H(rows), so with a cap of 8 and one RFM per window an
       alert comes after about 137 us and its ABO stalls every port.
     - medium
     - The specification sizes the total of all ports' caps per bank against
       the RFMs per cadence window, and attribution throttling is off in the
       mode.
     - ``top_safe::spread_hammer_no_alert``
   * - TS6
     - With two ranks, an alert is seen after an RFM window's RFMab to rank 0
       and before its RFMab to rank 1. Rank 0 has its first RFM by TS1, but
       the recovery's RFM request waits on rank 0 until its ``T_RFM`` ends,
       so rank 1 takes its first RFM about 180 ns too late.
     - high
     - A rank still owed its first RFM goes ahead of every rank that already
       has one. Likewise, a REFab that a critical rank takes before its first
       RFM goes ahead of every other rank's refresh, which may wait for a
       running ``T_RFM``.
     - The refm unit cases ``safe_alert_during_window_rfm`` and
       ``abo_refresh_first_ahead_of_rank_in_rfm`` (a critical rank free at a
       new alert takes its REFab ahead of a critical rank still inside its
       RFMab, and both meet the window) and the formal task
       ``vt_refm.window``

Refresh review
--------------

Five cases came up in the refresh manager when the latency-class target was
measured in REFsb mode, the alert rules for critical ranks were read again
and the first-RFM window was proved.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - RF1
     - Under steady traffic a rank's debt sat at the urgent level, one
       refresh below critical in REFab mode and two in REFsb mode. A
       recovery of 355 cycles spans two REFsb intervals, so it could see the
       rank turn critical and had to fit a REFab of its own. In the large
       build a latency-class read took 512 cycles against 475.
     - high
     - The refresh under traffic is forced at the urgent level ``C - H``,
       where ``H`` is the number of intervals one recovery can span, so a
       recovery that starts below it ends below ``C``. In REFsb mode a soft
       REFsb goes from ``C - H - 2`` whenever no latency-class read of the
       rank waited in the cycle before, and closes only its own bank index. Under steady traffic
       the number of refreshes per interval does not change. A REFab soft
       level of ``C - H - 2`` was tried and dropped, because it put REFabs
       right behind recoveries and a large-build REFab seed took 487 cycles.
     - ``top_latency::worst_read_under_mixed_load_refsb`` and its seeds on
       both builds (known failures on the large build: seed 6 meets the
       bound but its hammer raises no alert in the window, and seed 4 takes
       493 cycles since the first-RFM order of RF5 moved its recoveries),
       ``top_perf::row_hit_streams_one_rank``, the refm unit cases
       ``refab_postpone_under_demand``, ``refsb_postpone_under_demand``,
       ``refab_no_burst_under_demand`` and ``refsb_no_burst_under_demand``
   * - RF2
     - In timing-safe mode with ``POSTPONE`` of 2 or less, a new alert right
       after a recovery marks a critical rank to take a REFab before its
       first RFM. The windows own the refresh request, so that REFab waits
       for the next REF window and the first RFM misses 180 ns.
     - high
     - During a recovery the refresh manager's own critical REFab goes
       whenever no window has a command ready, the one taken first included.
     - The refm unit cases ``safe_refresh_first_postpone_one`` and
       ``safe_refresh_first_postpone_two`` (the bound checker flags the
       first RFM as late without the fix)
   * - RF3
     - Two ranks both owe a REFab at a new alert, and they take them one
       after the other. The second rank's REFab waits for the first one's
       issue, so its first RFM can start a cycle or more past the window,
       which has no slack at the reset values.
     - high
     - The recovery requests one REFab and the refresh manager's own request
       the other, the issue of one leaves the other's request in place, and
       the first RFMs go in the order the REFabs end.
     - The refm unit cases ``refab_both_critical_at_new_alert`` and
       ``refsb_both_critical_at_new_alert`` (every ``POSTPONE``, both modes),
       ``top_refresh_load::both_ranks_critical_at_alert_*`` and
       ``safe_both_ranks_critical_at_alert_*``
   * - RF4
     - In timing-safe mode the RFM window sends its RFMab to a critical rank
       in the cycle after a new alert. That RFM is the rank's first, yet the
       rank kept its mark to take a REFab first, and the sequencer's own
       REFab request stayed on it while the rank sat in ``T_RFM``. The other
       critical rank's REFab waited behind it and its first RFM came 74
       cycles past the window. The ``vt_refm.window`` proof found it.
     - high
     - An RFMab issued to a rank clears its refresh taken first and the
       sequencer's own REFab request for it.
     - The formal task ``vt_refm.window`` (k-induction, ``POSTPONE`` 1 to 15)
       and the refm unit cases ``safe_window_rfm_to_last_rank_*``, which fail
       without the fix
   * - RF5
     - A new alert is seen in the cycle rank 1's critical REFab issues, and
       rank 0 is idle and critical, so rank 0 takes a REFab first. Rank 1's
       REFab ends first, but the RFM request went to the preferred rank 0
       and waited out its ``T_RFC``, and rank 1's first RFM came 16 tCK past
       the window. The order by end time covered only ranks that took a
       REFab first.
     - high
     - Every rank still owed its first RFM takes it in the order in which
       the refresh or RFM running on it ends.
     - ``top_refab_first::refab_first_beside_refab_issued_at_alert`` and
       the formal task ``vt_refm.window``

Scheduler review
----------------

One more case came up in the drain rules when the large build's starvation
bound was measured.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - SC1
     - A drain's writes miss in a bank whose open row ordinary queued reads
       hit. The read hits keep the row open against the writes, but they
       cannot issue in the drain, so the drain holds the bus until the
       writes pass ``WR_AGE_CAP``. An aged read of another bank waited 2320
       cycles from its AR to its RD against the bound of 897.
     - high
     - While an aged read waits, a WQ entry's miss in a drain counts only
       the hits that can issue in the drain (WQ entries and latency-class or
       promoted reads), so the drain closes the row, writes and ends. Drain
       writes may open a bank that a WQ entry closed even when an aged read
       owns it, since the owner cannot open it during the drain. The rule is
       limited to drains with an aged read waiting because applying it to
       every drain made a latency-class read of ``top_latency`` take 492
       cycles against 475. With the rule alone the large build's REFsb
       cases missed (seed 1 took 512 cycles, and the base case saw no
       hammer alert in its window). The soft REFsb of RF1 mended both.
     - ``top_qos::starvation_bound_at_minimum_weight``, scheduler unit case
       ``stalled_drain_lets_aged_read_go``

Tenant isolation review
-----------------------

The first use case was run once more with a deeper attacker, and the loss
was measured at the ports.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - TI1
     - Port 0 keeps 32 reads of two rows of one bank in flight. FR-FCFS
       serves its hits to the open row and then its older misses to the
       other row, so a victim's read to that bank waits 343 cycles on
       average against 58. A victim refills only when its oldest read
       returns, so its reads in flight fall and port 4 keeps 76.1% of its
       baseline bandwidth against the target of 85%.
     - high
     - Bank turns between ports (BT1, BT2) are built and behind
       ``ROW_TURN``, which resets to 0 (off). With turns on the deep
       attacker did worse: 65.1% at ``ROW_TURN`` 4 and 78.6% at 8 on the
       base case, 42.6% to 68.4% on the three seeds. Row turns without the
       ACT order had given 81.2% and 42.3% to 53.9% before. The miss stands
       (README, known issues).
     - ``top_abo::hammering_tenant_deep_attacker`` and its seeds, known
       failures, with the per-port measurement, the alerts in the window and
       port 0's throttle state in their logs

Review of the rules added before release
----------------------------------------

The bank-turn, reservation and admission-turn rules were read against the
refresh, scheduling and admission rules of the specification before they were
built.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - BT1
     - A bank turn goes to a miss that cannot take its ACT: another port's
       write in read mode below ``WATERMARK.HIGH``, or a read chained behind
       the opener's older read of the same line. The bank closes and sits
       idle until a drain or the age cap, and the chained case waits on
       itself.
     - high
     - Only a miss that could take its ACT now waits for a turn (a read in
       read mode, a write in a drain or an RMW read, no pending predecessor,
       rank not claimed, bank not reserved, its port holding an ACT token). A
       turn lapses when its ACT does not follow within tRP plus the pick
       latency of the close.
     - scheduler unit cases ``no_turn_for_write_below_high_or_chained_read``,
       ``no_turn_for_throttled_port`` and ``turn_lapses``;
       ``top_turns::mixed_traffic_at_shared_banks`` (issue bound and cycle
       watchdog, turns on)
   * - BT2
     - One ACT token starts turns at every bank. An attacker with one miss
       queued at each of 32 banks closes 32 victim rows per ACT it pays for,
       and the victims' reopening ACTs raise alerts that attribution then
       charges to them.
     - high
     - A port waits for a turn at one bank at a time. The opener's hits are
       cut only while the opener also has a miss queued at that bank, so a
       port that sends only hits keeps its row.
     - scheduler unit case ``one_turn_per_token``;
       ``top_turns::misses_at_every_bank_against_row_hits`` (streaming ports'
       bandwidth, alerts and attribution)
   * - BT3
     - Under full queues with a cap of 8, a throttled port's turn waits on
       its own cap or held entries while the other deficits are never
       refilled, so nothing is admitted, or deficits fall without a floor and
       the starvation bound depends on the throttle floor.
     - high
     - A turn waits only for queue room. A port held back by its own cap or
       tokens ends its turn and keeps its deficit up to one quantum. A passed
       entry is paid from the receiver's next quantum while that quantum
       still covers a line, and otherwise starts the receiver's turn, so no
       deficit falls below one quantum. The starvation bound is restated
       with carried deficits and one release wait per turn.
     - ``make formal`` (``vt_qos`` tasks with caps, tokens and every field
       free, ``starvation_three_ports`` among them); vt_qos unit cases
       ``turn_kept_for_queue_room``, ``turn_ends_on_cap_or_tokens``,
       ``shares_under_full_queues``;
       ``top_qos_full::throttled_port_at_cap_keeps_bound_and_shares`` and
       ``top_qos_full::shares_under_full_queues`` (known failures where the
       2-point share rule is missed)
   * - BT4
     - Holding urgent refreshes for latency-class reads that keep one bank
       index busy pushes the debt to the critical level, where a refresh
       starts under a chained read anyway (about 121 cycles in REFsb, 127 in
       REFab), and the refreshes owed at a mode change never finish.
     - high
     - A refresh below the urgent level notes the reserved banks in the
       first cycle it is wanted and waits once until each noted holder has
       left. Urgent and critical refreshes, the refresh owed at SRX and the
       refreshes owed at a mode change never wait. REFsb takes a free index
       of its set first.
     - ``make formal`` (``vt_refm.debt*`` with ``lat_bank`` and ``lat_left``
       free); refresh unit cases ``refsb_catch_up_holds_once``,
       ``refsb_catch_up_urgent_does_not_wait``,
       ``refsb_soft_takes_free_index_first``, ``refab_pullin_holds_once``,
       ``srx_refresh_does_not_wait``, ``mode_change_does_not_wait``;
       ``top_latency_refresh::one_bank_index_refsb``,
       ``one_bank_index_refab`` (a known failure on the large build) and
       ``refresh_mode_change_under_latency_load``
   * - BT5
     - Two latency-class reads chained behind other ports' writes to
       different rows of one bank each reserve it for their own chain, so
       neither chain can PRE or ACT, and the bank and the latency-class port
       hang.
     - high
     - One reservation per bank, held by its oldest latency-class read also
       while it waits on its chain. Only the holder may PRE or ACT the bank,
       and younger latency-class reads and their chains wait. A bound
       checker asserts that a reserved bank issues a command of its holder's
       chain within 64 counted cycles.
     - scheduler unit cases ``latency_two_chains_one_bank``,
       ``latency_holder_behind_write``, ``latency_younger_read_waits``;
       ``vt_sched_chk`` properties ``a_resv_one_holder`` and
       ``a_resv_progress`` in every simulation
