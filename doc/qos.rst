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
  more than ``LAT_RESERVE`` free RQ entries (only while ``LAT_EN`` is set).

Among the eligible requesters the latency-class port always wins. The other
ports share the remaining cycles by deficit round-robin. A port's turn adds
``QOS_QUANTUM`` bytes to its deficit and lasts while the deficit covers
another line and the port stays eligible. Each grant costs 64 bytes. A port
that is not eligible when its turn ends loses its deficit, and one that stops
for lack of deficit keeps the remainder (less than 64 bytes) for its next
turn. When a turn ends, the next turn goes to the next eligible port in
increasing port order, wrapping from the highest port to port 0. The scrubber
is granted only in a cycle in which no port is.

Within one port the read and the write head compete for the same grant.
When both are eligible they alternate, so a port streaming reads and writes
into one subchannel gets them admitted in turn. When only one is eligible it
goes.

Per-port occupancy is counted from the grants and from the queue's release
reports (``rq_release`` and ``wq_release`` with the port number). A release
flagged as a scrub counts against no port. Scrubs always enter the WQ.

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
``ACT_BURST + rate * T`` ACTs, counting the promoted writes debited to it.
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
``R >= S``, or when ``R = 1`` and it is subchannel *k*'s turn. The turn moves
to the next subchannel every cycle. For example, a throttled port with one
token and a waiting row miss in the small build is allowed every other cycle
until the ACT is picked, and is then held until the next token arrives. An
ACT that is dropped after the pick gives its reservation back when its report
would have come. The bucket level can still go below zero only if software
lowers ``QOS_ACT_BURST`` under the level, and it saturates at minus 256 ACTs.

``QOS_ACT_COUNT`` counts every ACT reported for the port, saturating at
2\ :sup:`32` - 1.

Starvation bound
~~~~~~~~~~~~~~~~

The bound is counted in admission grants on one subchannel. We count the
grants to other requesters between the cycle in which a request of a
non-latency port *n* becomes eligible and the cycle in which port *n* is
granted, while port *n* stays eligible. It assumes every quantum is at least
64 bytes, so that each switch of the round-robin grants a line, and that the
configuration does not change during the wait.

The round-robin part comes from the turns of the other ports. Each of them
gets at most one turn before port *n*, including the port whose turn is under
way. A turn starts with a deficit below 64 bytes plus the quantum, so

.. math::

   D_n = \sum_{m \ne n,\ m \ne \mathrm{lat}} \left\lfloor \frac{Q_m + 63}{64} \right\rfloor

The latency-class port is limited only by its byte bucket. With burst *B*
bytes and rate *r* bytes per cycle (*r* below 64), every cycle of the wait
grants someone, so the wait lasts ``D + L + 1`` cycles and the latency port
can spend at most ``B + 64 (S - 1) + r (D + L + 1)`` bytes in it. Solving
for its grant count gives

.. math::

   L = \left\lfloor \frac{B + 64 (S - 1) + r (D_n + 1)}{64 - r} \right\rfloor

and the bound is ``D_n + L`` grants. With ``LAT_EN`` clear, ``L`` is zero and
the sum runs over every other port. With a latency rate of 64 bytes per cycle
or more there is no bound: the latency port can take every cycle.

.. list-table::
   :header-rows: 1

   * - configuration
     - large build (8 ports, S = 2)
     - small build (2 ports, S = 1)
   * - reset values (``LAT_EN`` clear, quanta 256)
     - 28
     - 4
   * - reset quanta and buckets, ``LAT_EN`` set
     - 24 + 155 = 179
     - 0 + 129 = 129

The scrubber is never granted while port *n* is eligible, so it adds nothing.
Port *n*'s own grants of the other direction (its write while its read waits)
are not counted. The read and the write alternate, so at most one of them
passes the other per turn.

The check is in the admission checker. Per port it counts the other grants
and the latency-class grants while the port waits, asserts the round-robin
part against ``D_n`` and the latency part against the bucket inequality (both
as one-expression properties for a formal proof), and asserts the closed
form in simulation.
