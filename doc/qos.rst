Admission
~~~~~~~~~

Admission runs one arbiter per subchannel. Every cycle it looks at the
read and write FIFO heads that each port holds for that subchannel and at the
subchannel's scrub request, grants at most one of them, and registers the
granted request (with its data and strobes for a write) onto the queue's
admit bus in the next cycle. The grant is the requester's ``ready``, so a
full write is committed in the cycle its ``wr_ready`` is high.

A request is eligible when all of the following hold:

* its port has at least one line (64 bytes) of byte tokens,
* its port holds fewer than ``RQ_CAP`` (read) or ``WQ_CAP`` (write) entries
  of this subchannel's queue,
* the queue has a free entry after the insert that is under way in this
  cycle, and for a read from any port other than the latency-class port,
  more than ``LAT_RESERVE`` free RQ entries (only while ``LAT_EN`` is set),
* if the port already holds an entry of this queue, ``P - 1`` more free
  entries on top of that, where ``P`` is the number of ports of the build,
* for a write from a port that already holds WQ entries (the latency-class
  port included) once the scrub of the subchannel has waited
  ``ceil(SCRUB_INTERVAL / 2)`` cycles (at least one), ``P`` more free entries
  instead, which is the room the scrub needs.

The rule for a port that already holds entries keeps one entry of every
queue for each port that holds none of it. A port (other than the latency-class port) whose request finds its
own count at zero is therefore never turned away for lack of room, however
full the other ports keep the queue. The latency-class port is exempt
because it has ``LAT_RESERVE``. The scrubber leaves ``P`` entries free,
one more than a port, because scrubs can fill the write queue while every
port holds none of it.

The reserve works because every entry leaves its queue once it has issued.
The misses of a port without ACT tokens do not leave, and they count against
that port alone. They can fill a queue up to the reserve, and every other
port is then admitted one entry at a time. That entry never waits for the
held port's tokens, even on a line the two ports share (Token buckets), so it
issues and the port is admitted again.

``QOS_QCAP`` resets to the whole queue (``RQ_CAP`` 64 and ``WQ_CAP`` 32 in the
large build, 32 and 16 in the small build). A port working alone should get
the depth it needs for full throughput, which is up to the queue size less the
reserve (31 of 32 RQ entries and 15 of 16 WQ entries in the small build), and
the reserve already keeps one busy port from starving the others. Smaller caps
are for software that wants to partition the queues between tenants.

Among the eligible requesters the latency-class port always wins, unless an
overdue scrub takes the cycle (see below). The other ports share the
remaining cycles by deficit round-robin. A port's turn adds
``QOS_QUANTUM`` bytes to its deficit and lasts while the deficit covers
another line and the port stays eligible. Each grant costs 64 bytes. A port
that is not eligible when its turn ends loses its deficit, and one that stops
for lack of deficit keeps the remainder (less than 64 bytes) for its next
turn. When a turn ends, the next turn goes to the next eligible port in
increasing port order, wrapping from the highest port to port 0.

A port held back only for lack of queue room counts as not eligible, like an
idle one. While both queues stay full, so that each grant waits for a
release, the port whose turn it is often has no request that the freed entry
can take, and its turn ends after one line or none. The shares then follow
which ports' requests the released entries can take, mostly closer to an
even split than the quanta. The quanta set the shares only while the queues
have room for the requests of the port whose turn it is. With every port
backlogged and both queues full, each port's share of admitted bytes should
lie within 2 points of its quantum's share. The current turns miss that
figure (66.6% and 33.4% against 75% and 25% on the small build), and the
README lists it as a known issue.

The scrubber is granted in every cycle in which it has a request, no port is
eligible and the write queue has room beyond ``P`` reserved entries.
A cycle in which ports are eligible but none is granted, because the port
whose turn comes next lacks the deficit for a line (a quantum below 64
bytes), is not given to the scrubber.

Under steady port traffic there are no such idle cycles, so a scrub that has
waited ``SCRUB_INTERVAL`` cycles (at least one) becomes overdue. An overdue
scrub is granted ahead of every port, the latency-class port included, in
the first cycle in which the write queue has room beyond the ``P`` reserved
entries. From half its interval on, ports that already hold WQ entries stop
at that room, so a full queue rests one entry short of it and the overdue
scrub goes with the next release. A holder's write is then only eligible
when the scrub also has room, so once the scrub is overdue no holder gets in
ahead of it. The ports lose one cycle to it, and the next overdue scrub can
be granted no sooner than ``SCRUB_INTERVAL + 1`` cycles later. For example,
in the small build with ``SCRUB_INTERVAL`` 16 and both ports saturating the
queues, a scrub offered in cycle 100 is granted in cycle 116 if the write
queue then has three free entries besides any insert under way, and
otherwise in the first cycle after it that has them. The overdue flag is a
register in the arbiter, set at the end of the scrub's ``SCRUB_INTERVAL``-th
cycle of waiting, and so is the flag for half the interval. The ports'
``ready`` sees only these flags and the free count, so a scrub request
withdrawn in the cycle it would go (``SCRUB_EN`` cleared) still takes the
cycle, and nothing is admitted in it. The bound on the scrub's wait is given
under Patrol scrub.

The room is kept ahead of the overdue point because otherwise the queue has
to drain by two entries before the scrub goes, and in that time a port that
holds no WQ entry can still write while the holders wait. With row-hit
streams in the small build at ``SCRUB_INTERVAL`` 2 that moved the ports'
shares 3.5 points toward the lighter port. It is not kept for the whole
wait, because with scrubs offered back to back the extra entry would hand a
larger part of the freed entries to ports that hold none, and the ports
with the largest quanta would fall short of their share.

Within one port the read and the write head compete for the same grant.
When both are eligible they alternate, so a port streaming reads and writes
into one subchannel gets them admitted in turn. When only one is eligible it
goes.

Per-port occupancy is counted from the grants and from the queue's release
reports (``rq_release`` and ``wq_release`` with the port number). A release
flagged as a scrub counts against no port. Scrubs always enter the WQ.

The grant reaches the requester's ``ready`` in the cycle it is made, so the
arbiter takes everything except the valid bits and the timing-safe turn from
registers. Each port's queue room, its room under the reserves, whether its turn
or class lets it be granted and its place in the turn order are worked out one
cycle ahead, from the arbiter's next state and the configuration being loaded,
and held in flops, so the valid bits meet only flops on their way to
``ready``. A write of ``CTRL.LAT_EN``, ``CTRL.LAT_PORT``, ``LAT_RESERVE``,
``QOS_QUANTUM``, ``QOS_QCAP`` or ``SCRUB_INTERVAL`` reaches admission at the edge
at which those flops load (Writes under traffic below), and after reset they
hold the terms of the registers' reset values. The queue's free
counts are rebuilt in the arbiter from the previous cycle's ``rq_free`` and
``wq_free``, insert and reported release. This relies on the counts being
registered and counting every insert and every reported release before the
current cycle (Line order in the queues, entry allocation). The queue reports
a release one cycle after it frees the entry, so the free counts and the
per-port counts both lag by that cycle, which only holds admission back.

Token buckets
~~~~~~~~~~~~~

Each port has a byte bucket and an ACT bucket, both shared by all
subchannels. A bucket gains its rate every cycle, is capped at its burst and
starts empty after reset.

.. list-table::
   :header-rows: 1

   * - bucket
     - rate
     - burst
     - debited by
     - effect when below one unit
   * - byte
     - ``QOS_BYTE_RATE`` bytes per cycle (8.8)
     - ``QOS_BYTE_BURST`` bytes
     - 64 bytes per admitted line
     - the port is not eligible for admission
   * - ACT
     - the port's ``THROTTLE_RATE`` ACTs per cycle (0.16)
     - ``QOS_ACT_BURST`` ACTs
     - one per ACT the schedulers issue for the port
     - ``act_hold`` for the port is asserted

The ACT rate in force is ``QOS_ACT_RATE`` unless the ACT governor has
throttled the port (see the ACT governor paragraph of the specification).

Lines shared between ports need one exception to debiting the entry's own
port. Every entry waits for the entry admitted before it on its line (Line
order in the queues), so a port without tokens would otherwise hold the
entries of every other port behind its own misses. A miss may therefore
take its ACT on the token of its own port or of any port with a read or
write waiting on it in its line's chain. The ACT is debited to its own port
if that port was allowed in the cycle in which stage 1 took the ACT, and
otherwise to the lowest-numbered waiting port that was. A scrub's ACT is
free unless a waiting read has promoted the scrub, and then only the
waiting ports can pay.

For example, port 1 with an empty ACT bucket reads line X, and port 0 then
writes X. Port 1's read takes its ACT on port 0's token, and port 0's write
follows it as a row hit. The waiting port pays for a row that its own entry
needs anyway. A chain made only of port 1's entries gets no ACT this way,
so an empty bucket holds the misses of its own port and nothing else.

Timing-safe mode keeps the same rule through its slots. A slot of port 0
may take the head of a chain in which an entry of port 0 waits, whatever
port the head belongs to, and its ACT is debited to port 0 (Lines shared
between ports, in the timing-safe section of the specification). In the
example, port 1's read goes in a read slot of port 0.

Byte eligibility is decided from the level at the start of the cycle, so a
port with one line of tokens can be admitted into every subchannel in the
same cycle. The level then goes below zero by at most 64 bytes per extra
subchannel, and the port waits until it is paid back. Over any window of *T*
cycles a port is admitted at most ``(BYTE_BURST + 64 (S - 1) + BYTE_RATE * T)
/ 64`` lines, where *S* is the number of subchannels. ``QOS_BYTE_BURST`` must
be at least 64, or the port is never admitted. The level saturates at minus
65,536 bytes, so a long run of such debits cannot wrap it.

ACT tokens are exact: a port never has more ACTs issued than its bucket has
earned, so over any window of *T* cycles it gets at most
``ACT_BURST + rate * T`` ACTs, counting the ACTs of other ports' entries
debited to it.
The bucket is debited when an ACT is issued, which is three cycles after the
scheduler's stage 1 decided that the entry may take one. To cover that gap,
each scheduler's ``act_hold`` is taken, in the same cycle, from the whole
tokens in the bucket less every ACT of the port that may already be past
stage 1:

* the ACTs issued for the port in this cycle (not yet in the level),
* per subchannel, one ACT if the pick register holds a queued ACT and the
  port was allowed two cycles ago,
* per subchannel, one ACT if the port was allowed in the previous cycle (the
  pick under way may be one of its ACTs).

With *R* the tokens left after those, subchannel *k* is allowed the port when
``R >= S``, or when ``R = 1`` and it is subchannel *k*'s turn. Every port has
its own turn, which moves to the next subchannel after each cycle in which
the subchannel holding it is allowed the port, whether or not that
subchannel has an ACT of the port to pick. For example, a throttled port with
one token and a waiting row miss in the small build is allowed every other
cycle until the ACT is picked, and is then held until the next token
arrives. In the large build with ``QOS_ACT_BURST`` 1 and row misses waiting
only on subchannel 0, a token that finds the turn at subchannel 1 is allowed
there first and reserved for one cycle, and in the cycle after that it is
allowed to subchannel 0. An
ACT that is dropped after the pick gives its reservation back when its report
would have come. The bucket level can still go below zero only if software
lowers ``QOS_ACT_BURST`` under the level, and it saturates at minus 256 ACTs.

A single waiting token thus allows a subchannel in one cycle out of up to
3\ *S*, and a subchannel that cannot use that cycle passes the turn on. A
write miss can take its ACT only in drain mode, and a drain needs two cycles
to start once its writes are counted. So each scheduler also gets
``act_token``, which is asserted for a port whose ACT bucket holds a whole
token or will hold one within four cycles at its rate, provided its
``QOS_ACT_BURST`` is at least 1. It is the same on every subchannel and
takes no account of the turn or of reservations. The schedulers use
``act_token`` instead of ``act_hold`` to decide whether a row miss is work
for a drain and whether a read miss is eligible (Admission and scheduling in
the specification), so a subchannel with write misses of the port is already
in drain mode when the turn brings it the token. For example, in the large
build with ``QOS_ACT_BURST`` 1 and ``QOS_ACT_RATE`` 0x0625, a port with read
misses always waiting on subchannel 0 and write misses on subchannel 1 gets
its tokens on the two subchannels in turn.

``QOS_ACT_COUNT`` counts every ACT reported for the port, saturating at
2\ :sup:`32` - 1.

Starvation bound
~~~~~~~~~~~~~~~~

The admission bound is counted in cycles on one subchannel and direction,
from the first cycle in which a request of a port *n* (not the latency-class
port) is eligible to the cycle in which it is granted, while it stays
eligible. By the reserve rule above, a request whose port holds no entry of
that queue stays eligible as long as it has byte tokens and is within its
cap, so for the oldest request of a port the bound covers its whole wait for
admission. The bound is given for a port whose own quantum is at least 64
bytes, and the other ports' quanta may take any value, 0 included. A port
below 64 bytes needs several of its turns for one line, and one at 0 is not
admitted at all. A wait that spans a write of the configuration is counted
from the write (Writes under traffic).

While port *n* is eligible, some port is granted in every cycle. Every other
port gets at most one turn before port *n*, the one under way included, and
a turn starts with a deficit below 64 bytes plus the quantum, so the other
ports take at most

.. math::

   D_n = \sum_{m \ne n,\ m \ne \mathrm{lat}} \left\lfloor \frac{Q_m + 63}{64} \right\rfloor

grants. A turn whose deficit and quantum together do not cover a line ends
without a grant and still takes its cycle. Only a port with a quantum below
64 bytes has such turns, and at most one per round. A port at 1 to 63 bytes
therefore takes one cycle per turn whether it is granted or not, which
``D_n`` already counts, and a port at quantum 0 takes one cycle and never a
grant. The other ports' turns take at most

.. math::

   C_n = \sum_{m \ne n,\ m \ne \mathrm{lat}} \max\left(1, \left\lfloor \frac{Q_m + 63}{64} \right\rfloor\right)

cycles, which is ``D_n`` plus one for each other port at quantum 0. Port *n*
may also be granted its other direction first, because its read and write
alternate. When its quantum is 128 bytes or more both fit in one turn. With
a quantum below 128 the request waits for the next turn, and the other
ports can take ``C_n`` cycles again. The cycles without a grant of the
request, not counting latency-class grants, are therefore at most

.. math::

   E_n = C_n + 1 \quad (Q_n \ge 128), \qquad E_n = 2 C_n + 1 \quad (64 \le Q_n < 128)

For example, in the large build with ``LAT_EN`` clear, port 3 at quantum 0
and the other quanta at 256, port 5 has ``D_5`` = 24 and ``C_5`` = 25, so
``E_5`` = 26.

The latency-class port is limited only by its byte bucket. With burst *B*
bytes and rate *r* bytes per cycle, it can spend at most
``B + 64 (S - 1) + r (W + 1)`` bytes during a wait of *W* cycles, where *S* is
the number of subchannels, so it takes at most ``L = (B + 64 (S - 1) + r (W +
1)) / 64`` of them. Overdue scrubs come at least ``I + 1`` cycles apart, where
*I* is ``SCRUB_INTERVAL`` (at least 1), so they take at most
``K = (W + I) / (I + 1)`` of the cycles. A request therefore waits at most
``W_n = E_n + L + K`` cycles, which solved for ``W_n`` gives

.. math::

   W_n = \left\lfloor \frac{(I + 1)\,(64 E_n + B + 64 (S - 1) + r) + 64 I}
                             {64 I - r (I + 1)} \right\rfloor

and it is granted in the next cycle. With ``LAT_EN`` clear, *B* and *r* are
zero and the sums in ``D_n`` and ``C_n`` run over every other port. The
bound holds only while the denominator is positive. With a latency rate of
64 bytes per cycle or more, or one that leaves the other ports no cycle
beside the overdue scrubs, there is no bound.

.. list-table:: Admission bound in cycles, grant cycle included, scrubber running at ``SCRUB_INTERVAL`` 4096
   :header-rows: 1

   * - configuration
     - large build (8 ports, S = 2)
     - small build (2 ports, S = 1)
   * - reset values (``LAT_EN`` clear, quanta 256)
     - 31 (``D_n`` = 28, ``E_n`` = 29)
     - 7 (``D_n`` = 4, ``E_n`` = 5)
   * - port *n* at quantum 64, the others at reset
     - 59 (``E_n`` = 57)
     - 11 (``E_n`` = 9)
   * - reset quanta and buckets, ``LAT_EN`` set
     - 184 (``E_n`` = 25)
     - 134 (``E_n`` = 1)

At the reset ``SCRUB_INTERVAL`` every such wait holds at most one overdue
scrub. With the scrubber off (``CTRL.SCRUB_EN`` clear, its reset value) *K*
is zero and the bounds are ``E_n + L + 1``: 30, 58 and 182 cycles in the
large build, 6, 10 and 132 in the small build.

The admission checker counts, per port and direction, the cycles that an
eligible request of a port at 64 bytes or more waits and the latency-class
and overdue scrub grants among them, whatever the other quanta are, and
starts the counts again in the cycle a write is in force. It asserts the
cycles without either against ``E_n``, the bucket
inequality for the latency port, the spacing of the overdue scrubs and the
closed form ``W_n``, each as a one-expression property for the formal proof,
and ``W_n`` again as a concurrent property. It also asserts, with ``LAT_EN``
clear and the reserve in place, that a request whose port holds no entry of
its queue and has tokens and cap room is eligible.

Writes under traffic
~~~~~~~~~~~~~~~~~~~~

Software may write every QoS field while traffic runs: ``QOS_QUANTUM``,
``QOS_BYTE_RATE``, ``QOS_BYTE_BURST``, ``QOS_ACT_RATE``, ``QOS_ACT_BURST``,
``QOS_QCAP``, ``CTRL.LAT_EN``, ``CTRL.LAT_PORT``, ``LAT_RESERVE`` and
``SCRUB_INTERVAL``. A write never drops, repeats or withdraws a request. A
request granted in some cycle is admitted once, with the class and the
values in force in that cycle, and every other request stays at its port
until a later grant.

If the register file takes a write in ``clk`` cycle *w*, admission works
with the new value from cycle *w* + 2 on. The byte bucket fills at a new
rate and is capped at a new burst from its update at the end of cycle
*w* + 1, the ACT governor loads a new ``QOS_ACT_RATE`` into the rate in
force at that edge, and the arbiters load their copies of the other fields
at the same edge. The APB bridge raises ``PREADY`` only after the register
file's acknowledge has passed two ``pclk`` synchronizer stages, so a write
is in force before its APB access completes. Cycle *w* + 2, from which the
rules below count, therefore comes no later than the first ``clk`` cycle
after the access completes, and every bound below also holds when counted
from that cycle.

.. list-table::
   :header-rows: 1

   * - field written
     - state in flight at cycle *w* + 2
   * - ``QOS_QUANTUM``
     - The port's deficit is cut to less than the new quantum, or to less
       than one line (64 bytes) if the new quantum is smaller. A raised
       quantum adds to the deficit from the port's next turn.
   * - ``QOS_BYTE_RATE``, ``QOS_BYTE_BURST``
     - A level above the new burst is cut to the burst. A raised burst adds
       no tokens, and a level below zero is paid back at the new rate.
   * - ``QOS_ACT_RATE``, ``QOS_ACT_BURST``
     - As for the byte bucket. ACTs already past the scheduler's pick (at
       most three per subchannel) are still debited, so the level can go
       below zero after a lowered burst. In a window of *T* cycles that starts
       with the write the port gets at most ``max(ACT_BURST, 3 S) + rate * T``
       ACTs.
   * - ``QOS_QCAP``
     - A port that holds more entries of a queue than its new cap keeps
       them. They are scheduled and released as usual, and the port is
       admitted into that queue again once it holds fewer entries than the
       cap. A cap of zero keeps the port out of the queue until it is raised.
   * - ``LAT_RESERVE``
     - Applies to the next grant. Entries already queued stay.
   * - ``CTRL.LAT_EN``, ``CTRL.LAT_PORT``
     - The new latency-class port has strict priority, and a port that lost
       the class takes its turns in the round-robin again. Queued entries keep
       the class they were admitted with (see below).
   * - ``SCRUB_INTERVAL``
     - A waiting scrub that has waited the new interval, or half of it, is
       overdue, or past its halfway mark, from cycle *w* + 2. A scrub that is
       overdue or past its halfway mark stays so. When lines are offered is
       given under Patrol scrub.

For example, port 3 at quantum 512 is current with 448 bytes of deficit,
seven more lines of its turn. Software writes 128 to its ``QOS_QUANTUM``.
From cycle *w* + 2 the port has 127 bytes, takes one more line and passes
the turn on with 63 bytes, which it keeps for its next turn.

A latency-class read keeps its class in the queue until it issues, whatever
``LAT_EN`` and ``LAT_PORT`` do after its admission. It goes ahead of every
other entry in the pick, and its line's predecessors are promoted as before.
Its bank reservation, and the hold of an ordinary refresh on a bank whose
open row it hits, apply only while ``LAT_EN`` is set, so clearing ``LAT_EN``
ends them in cycle *w* + 2. The condition on the ACT token of a read that
misses (Admission and scheduling) is on the read's own port, so moving
``LAT_PORT`` leaves the reservations of reads already queued as they were.
Without that rule, a queued read of the former latency-class port would hold
its bank reserved on the new port's token while its own port waits for one.

The latency-class port may hold entries of a queue that the reserve of one
entry per port keeps free for the others. After ``LAT_EN`` clears, a port
that holds none of a queue can therefore find it full and waits for a free
entry like any port. A port that holds entries of a queue is admitted into
it only while that leaves an entry for every other port that holds none, so
the reserve comes back as entries leave. It is in place again at the latest
when every entry that was in the queue at cycle *w* + 2 has left. Every
entry that leaves brings the free count one closer to the number of ports
that hold none, except the last entry of each port, and every queue has at
least ``2 P - 1`` entries. Each of those entries leaves within the issue
bound.

The starvation bound holds with the new values for a wait counted from
cycle *w* + 2, also for a request that was already waiting then. For
example, in the large build with every quantum at 256 and ``LAT_EN`` clear,
a request of port 5 that has waited 20 cycles when port 2's quantum drops
to 64 is granted within ``W_5`` of the new values (27 cycles with the
scrubber off, ``E_5`` = 26) counted from cycle *w* + 2. A quantum of zero,
a byte burst below 64 bytes or a cap of zero stops the port's admission for
as long as it is in force, but no write stops another port. A port held at
quantum 0 still takes one cycle per round, which ``C_n`` counts in the other
ports' bounds.
