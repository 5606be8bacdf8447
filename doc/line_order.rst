Line order in the queues
~~~~~~~~~~~~~~~~~~~~~~~~

Each subchannel keeps its own memory order per line, and ``vt_txq`` enforces
it with one pointer per entry. When a request is admitted, a CAM over the
read queue (RQ) and the write queue (WQ) looks for the tail of that line's
chain, the youngest entry of the line that has not yet left its chain. The new
entry stores that tail as its predecessor and becomes the new tail. It is
blocked while its predecessor is in its chain. Because each entry waits for
exactly the one admitted just before it on the same line, column commands to a
line go out in admission order, and the one pointer covers RAW, WAR and WAW.
There is no forwarding from the write data buffer (WDB). A read always gets
its data from the DRAM, after every earlier write of the line has issued its
WR.

An entry leaves its chain, and releases its successor, at the event below.

.. list-table::
   :header-rows: 1

   * - entry
     - leaves its chain when
     - frees its queue entry when
   * - read
     - its RD issues
     - its RD issues
   * - full write
     - its WR issues
     - its line is read out of the WDB, cycle ``c + WRLAT - 2`` for a WR in cycle ``c``
   * - partial write
     - its WR issues, or its RMW read returns uncorrectable (dropped)
     - read-out as above, or when dropped
   * - scrub
     - its WR issues, or its RMW read returns clean or uncorrectable (retired)
     - read-out as above, or when retired

A partial write or scrub first issues an RMW read. Its corrected line is
written into the WDB under the inverted strobes (every byte for a scrub), and
the entry's WR then becomes eligible. The RMW read does not release the
successor. Only the WR or the retirement does. A partial write is committed
(``vt_wcommit_if`` with ``err`` low) in the cycle after its merge, or dropped
(``err`` high) in the cycle after its uncorrectable read.

Rules the RTL implements
^^^^^^^^^^^^^^^^^^^^^^^^

These are the ordering decisions ``vt_txq`` makes beyond the chain rule.

Which tails the CAM may match
   Only an entry that is still in its chain and is its line's tail. A line
   therefore has at most one tail, and the CAM finds at most one match (the
   checker asserts it). A write whose WR has issued is not a tail, even though
   it still holds its WQ entry and WDB line until the read-out. A read
   admitted after that WR has no predecessor and may issue right away, because
   the DRAM executes the RD after the WR.

Events in the insert cycle
   The insert sees every event of its own cycle. A tail that issues its last
   column command, retires or is dropped in the insert cycle is not taken as
   predecessor, so the new entry is unblocked from its first cycle. A
   successor whose predecessor leaves in cycle ``c`` is unblocked from cycle
   ``c + 1``.

Row hit on insert
   The row-hit bit of a new entry is computed against the bank's state after
   the row command of the insert cycle. An ACT to the entry's bank in that
   cycle counts as open with its row, and a PRE to the bank or a PREab to its
   rank counts as closed. Refresh, RFM and power commands change no open row.
   Queued entries follow the same commands by broadcast (an ACT sets the bit
   on entries of that bank and row, a PRE or PREab clears it).
   ``bank_open`` / ``bank_row`` are indexed by ``{rank, bg, bank}``.

Entry allocation
   An entry freed in cycle ``c`` is allocated again from cycle ``c + 1`` on.
   ``rq_free`` and ``wq_free`` are registered and count every insert and
   every release reported before the current cycle. A release is reported
   one cycle after its entry is freed, so for that cycle the counts are one
   below the free entries.

Merges and admission in the WDB
   The WDB holds each entry's admitted line with a byte-select mask in one
   RAM and its corrected read line in a second RAM, so a merge and an
   admission in the same cycle both write. At read-out each byte comes from
   the admitted line where its select bit is set and from the merged line
   elsewhere. A full write selects every admitted byte and a scrub none.
   ``wq_free`` counts every free entry whose release has been reported.

Partial-write commit
   A partial write is committed (``vt_wcommit_if`` with ``err`` low) in the
   cycle after its merge, or dropped (``err`` high) in the cycle after its
   uncorrectable read data arrives at the queue. Its WR is ready from the
   cycle after the merge on.

Releases
   ``rq_release`` is asserted in the cycle after the RD and ``wq_release``
   in the cycle after the read-out of a WR. A scrub retirement or
   partial-write drop frees its entry in the first cycle without a read-out,
   because the admission interface carries one WQ release per cycle, and is
   reported in the cycle after that.

Age matrix
   ``rq_older[i][j]`` (and ``wq_older``) is set when entry ``i`` was admitted
   before entry ``j``. Bits of free entries are meaningless.

Write drain and the chain
^^^^^^^^^^^^^^^^^^^^^^^^^

A read that waits on a write can only proceed once the write drains, and a
write that waits on a read can only proceed in read mode. The line-order model
shows that a drain rule without the fix below hangs on the sequence read R1, write W2, read
R2 of one line. W2 waits for R1 and R2 waits for W2. W2, as the predecessor of
a waiting read, starts a drain, and R1 is not eligible in a drain, so neither
ever issues. The same happens when W2 passes the write age cap.

The fixed rule of the scheduling section is implemented with these flags.

.. list-table::
   :header-rows: 1

   * - flag
     - set when
     - use in the scheduler
   * - ``wq_waits_on_read``
     - the WQ entry waits on a read, directly or through a chain of WQ entries
     - the entry neither starts nor sustains a drain and does not count toward the watermarks
   * - ``wq_promote``
     - a read is the entry's direct successor
     - drain cause and the read's priority
   * - ``rq_pred_wq``
     - the read waits on a WQ entry
     - not counted as a waiting read
   * - ``rq_promote``
     - a WQ entry is the read's direct successor, so every write behind it in the chain waits on it
     - the promoted read's priority
   * - ``rq_waiters``, ``wq_waiters``
     - one bit per port with a read or write waiting on the entry through its chain, gathered one link per cycle
     - ports whose ACT token the entry's miss may take

``wq_waits_on_read`` is set at insert from the predecessor's own flag and is
then recomputed every cycle from the predecessor, so it clears one chain link
per cycle after the read issues. It can stay set a few cycles too long, which
only delays a drain, and it is never clear while a read is ahead in the chain.
With the fixed rule the head of every chain is either a read, which is eligible
in read mode, or a WQ entry that counts toward the drain. So some entry can
always issue in the mode the rule selects, and the drain ends once its cause
has issued.

Models
^^^^^^

Two Murphi models in ``dv/murphi`` check these rules at the smallest sizes
where requests collide. ``make model`` generates, compiles (``cc -O2
-mcx16``) and runs both and fails on any error or on a run longer than five
minutes. ``make -f dv/murphi/model.mk model-hazards`` flips each rejected rule
back in and passes only if the model finds the expected error.

``vt_line_protocol.m`` is the message-level protocol of one line shared by two
AXI ports (one read and one write outstanding each) and the patrol scrubber.
It has admission, the chain, an ordered column-command channel to a DRAM with
an ECC state, an ordered read return, unordered responses, merges, drops and
scrub write-back. A response or read return that its receiver does not expect
is an error. It checks that every read and every merge sees the latest write
admitted before it that was not dropped, that column commands reach the DRAM
in admission order, that every access gets exactly one response, and that
every run completes (no deadlock, and from every state a completed run is
reachable).

``vt_txq_pipeline.m`` is the queue cycle by cycle: one insert per cycle with
the tail CAM, one column command per cycle, RMW returns and retirements in
the insert cycle, the predecessor pointer, row-hit bits against a bank that
the queue's own ACTs and other traffic's PREs open and close, RD freeing and
WDB read-out freeing, and the scheduler's read / write-drain mode with the
watermarks, the write age cap, the no-eligible-read cause and the chain cause.
The mode works from the scheduler's write count, which is registered a cycle
before it is used and corrected only for a WR issued in that cycle. A new
write or a chain change therefore reaches the count a cycle late, and a write
retired after its RMW read is counted for one cycle too long. The column pick
is any eligible entry (so it covers every priority order the scheduler may
use) and issues whenever one is eligible. It checks data,
admission order, nothing lost or finished twice, that every predecessor
pointer names a live entry still in its chain, one tail per line, that the
row-hit bits match the bank, and progress: queued work never goes more than
three cycles without a column command, a merge, a retirement or a read-out,
and the empty queue is reachable from every state.

.. list-table::
   :header-rows: 1

   * - model
     - size
     - states
     - run time (8 threads)
     - result
   * - ``vt_line_protocol``
     - 4 accesses per run, 2-byte line, command and return FIFOs of 2, one ECC fault per run
     - 3,639,815
     - 381 s
     - no error
   * - ``vt_txq_pipeline``
     - RQ 2, WQ 2, 4 accesses per run, RMW latency 2, write latency 2, one foreign PRE per run, watermarks 2 / 1
     - 418,262
     - 536 s
     - no error

The scheduler's late write count raised the pipeline model's states from
296,454 and brought no error, so no new test came of it. Both runs of the
table shared the machine with other work at a load average near 40 on its
eight cores, and needed ``MODEL_TIMEOUT`` raised above its default of 300 s. On a quieter machine the line-protocol model had
taken 49 s and the pipeline model, before the late count, 84 s. The pipeline
model with the late count used 154 s of CPU time in an earlier run, so
neither model was cut.

The sizes themselves leave out the following. Both models hold one line, so
other lines appear only as a PRE of the bank and a line never shares a bank
with a conflicting row in the queue. Timing rules are abstracted to "the row
is open". The latency-class bank reservation and ACT-token holds are not
modeled, and neither is read promotion (it changes priority only, and the
model's pick already takes any order). In the pipeline model a write
admission in a merge cycle is refused, and the deferred release of a retired
entry is not modeled. Same-cycle merges and admissions and the release
deferral are covered by the unit testbench instead.

Counterexamples
^^^^^^^^^^^^^^^

Each rejected rule below was run in the models, and each has a directed test
in ``dv/tests/unit/vt_txq``.

.. list-table::
   :header-rows: 1

   * - rule tried
     - what the model found
     - test
   * - an RMW entry releases its successor at its RMW read
     - two partial writes of one line both read the old line before either WR, so the second WR loses the first one's bytes (merge took stale data); a read admitted after a partial write issues before its WR (column command out of admission order)
     - ``partial_waits_for_previous_wr``, ``scrub_write_back_orders_later_write``
   * - drain started by a WQ entry that waits on a read
     - R1, W2, R2 on one line: drain starts for W2, R1 is not eligible, nothing issues again (5 cycles); the same with W2 past the write age cap
     - ``drain_waits_on_read``
   * - the CAM matches a tail that leaves in the insert cycle
     - R2 is inserted in the cycle R1's RD issues and keeps a pointer to the freed entry (3 cycles)
     - ``issue_and_insert_same_cycle``, ``retire_and_insert_same_cycle``
   * - row hit on insert from the bank's registered state
     - R2 is inserted in the cycle of the ACT for R1 and is marked as a miss of an open row (2 cycles); the PRE case is the mirror
     - ``row_command_and_insert_same_cycle``

Unit testbench
^^^^^^^^^^^^^^

``make -C dv/tests/unit/vt_txq`` runs ``vt_txq`` (RQ 8, WQ 4, two ranks) in
cocotb on Verilator with ``vt_txq_chk`` bound and assertions on. The
testbench plays admission, the scheduler, the banks, the read return and a
DRAM that executes column commands in issue order. Expected values come from a
Python model of the rules in this section, which is written from this text and
not from the RTL. Every cycle it checks every queued entry's blocked and
row-hit bits and its waits-on-read flag against the model. It checks that
the waiting ports of an entry are ports that wait on it, each one named at
the latest one cycle per chain link after its entry's insert. It also checks every
WR line against the model's line, every read's DRAM data at its RD, and every
commit. Besides the directed tests above, ``same_line_many_sources`` runs 2,500
cycles of random reads, full and partial writes and scrubs from three ports and
the scrubber on four lines in two banks, with random ECC outcomes, PREs and
PREabs, and checks that every access finishes within 400 cycles.

Two more tests place the hazards of the design review in one cycle.
``txq_insert_same_cycle_pre_act`` inserts a read or a full write in the cycle
an ACT, PRE, PREab, refresh, RFMab, MRW, power-down or self-refresh command
goes to the line's bank or rank (or to another one), and checks the row-hit
bit against the bank's next state and that the drain sees no RD or WR to a
closed bank and no extra ACT. ``txq_retire_insert_same_cycle`` inserts a read
or a write of line X in the cycle the entry at X's tail issues, retires or is
dropped, and checks that the new entry does not wait on the leaving one and
completes with the right data. Each asserts that every coincidence it aims
at was hit. All ten tests pass.
