vetiver-dmc interface specification
===================================

vetiver-dmc takes line-sized work from eight AXI4 ports, queues it per DDR5
subchannel, schedules it against every DRAM timing rule and hands decoded
commands to the PHY through a command-slot interface. This document is what
the ports and registers show. It is written so that the testbench can be
built from it without reading RTL, and where it and the RTL disagree this
document decides which one is fixed.

.. contents::
   :local:
   :depth: 1

Builds and clocks
-----------------

One RTL source serves both builds. The core ``vt_dmc`` is parameterized and
two top modules give each build its flat ports.

.. list-table::
   :header-rows: 1

   * - parameter
     - ``vt_dmc_large``
     - ``vt_dmc_small``
   * - AXI4 ports (``NUM_PORTS``)
     - 8
     - 2
   * - subchannels (``NUM_SUBCH``)
     - 2
     - 1
   * - ranks per subchannel (``NUM_RANKS``)
     - 2
     - 1
   * - banks per rank (8 bank groups of 4)
     - 32
     - 32
   * - read / write queue entries per subchannel
     - 64 / 32
     - 32 / 16
   * - reorder-buffer lines per port
     - 64
     - 32
   * - outstanding AXI reads / writes per port
     - 32 / 16
     - 32 / 16
   * - capacity
     - 32 GiB
     - 8 GiB

``clk`` is the 400 MHz controller clock. Every AXI port, queue, the
scheduler and the command-slot interface run on it. One ``clk`` cycle is
eight DRAM clocks (tCK = 0.3125 ns at DDR5-6400), called phases 0 to 7, and a
command's time is ``8 * cycle + phase`` in tCK. ``pclk`` is the APB clock and
is asynchronous to ``clk``. Only the APB bridge runs on ``pclk``.
``pclk`` runs at most at the ``clk`` frequency (400 MHz) and may stop between
APB accesses.

Resets
------

``rst_n`` resets the ``clk`` domain and ``presetn`` the ``pclk`` domain. Both
are active low and may be asserted asynchronously. Each passes through a
two-stage reset synchronizer and is then used as a synchronous reset, so the
logic leaves reset on the second rising edge of its clock after the input is
released. An input must be held low for at least four cycles of its clock.

``clk`` domain reset alone
   Every queue, tracker and register returns to its reset value and the
   controller returns to the uninitialized state. ``AWREADY``, ``WREADY`` and
   ``ARREADY`` of every port are low during reset and stay low until software
   sets ``CTRL.TRAFFIC_EN`` again after a new init sequence. ``BVALID`` and
   ``RVALID`` are low. Transactions in flight are dropped without responses,
   so the AXI masters must be reset together with this domain.
   ``dram_reset_n`` is driven low with the domain reset and stays low until
   the init sequence releases it, so the DRAM and PHY restart with the
   controller and memory contents are lost. An APB access that starts during
   this reset is held with ``PREADY`` low and completes, on the reset
   register values, once the domain is out of reset. An APB write that
   starts during this reset is applied once the domain is out of reset. The
   PHY discards the read data of every RD and MRR driven before the reset, so
   no line arrives on ``phy<k>_rd_valid`` without a command outstanding.

``pclk`` domain reset alone
   The bridge drops the access in flight. The ``clk`` side either completes
   that access or never sees it, and both sides of the handshake return to
   idle. Traffic, registers and the DRAM are not affected.

First cycle after a reset
   In the first ``clk`` cycle after the ``clk`` domain leaves reset every
   AXI ``READY`` is low, because traffic is disabled. An APB access in the
   first ``pclk`` cycle after either reset completes normally.

Top-level ports
---------------

All ports are flat. Port ``n`` of the large build uses the prefix
``s<n>_axi_`` (``s0_axi_`` to ``s7_axi_``), the small build ``s0_axi_`` and
``s1_axi_``. Subchannel ``k`` uses ``phy<k>_`` (``phy0_`` and, in the large
build only, ``phy1_``). Every signal is sampled and driven on the rising edge
of its clock.

.. list-table:: Clocks, resets, APB and interrupt
   :header-rows: 1

   * - port
     - dir
     - width
     - clock
     - meaning
   * - ``clk``
     - in
     - 1
     -
     - controller clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - async
     - ``clk`` domain reset, active low
   * - ``pclk``
     - in
     - 1
     -
     - APB clock
   * - ``presetn``
     - in
     - 1
     - async
     - ``pclk`` domain reset, active low
   * - ``paddr``
     - in
     - 16
     - pclk
     - byte address, bits 1:0 ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - pclk
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - pclk
     - write data
   * - ``pstrb``
     - in
     - 4
     - pclk
     - write strobes (a register byte is written only with its strobe set)
   * - ``pprot``
     - in
     - 3
     - pclk
     - ignored
   * - ``pready``
     - out
     - 1
     - pclk
     - low while the ``clk`` side handles the access
   * - ``prdata``
     - out
     - 32
     - pclk
     - read data
   * - ``pslverr``
     - out
     - 1
     - pclk
     - set for an address outside the register map
   * - ``irq``
     - out
     - 1
     - clk
     - level interrupt, ``INT_STATUS & INT_ENABLE`` not zero

.. list-table:: AXI4 slave port ``s<n>_axi_`` (one set per port)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``awid`` / ``arid``
     - in
     - 8
     - transaction ID
   * - ``awaddr`` / ``araddr``
     - in
     - 40
     - byte address
   * - ``awlen`` / ``arlen``
     - in
     - 8
     - beats minus one
   * - ``awsize`` / ``arsize``
     - in
     - 3
     - bytes per beat, 1 to 32
   * - ``awburst`` / ``arburst``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``awlock`` / ``arlock``
     - in
     - 1
     - exclusive access (see below)
   * - ``awcache``, ``arcache``, ``awprot``, ``arprot``, ``awqos``, ``arqos``
     - in
     - 4, 4, 3, 3, 4, 4
     - ignored
   * - ``awvalid``, ``awready``, ``arvalid``, ``arready``
     - in, out
     - 1
     - address handshakes
   * - ``wdata``
     - in
     - 256
     - write data
   * - ``wstrb``
     - in
     - 32
     - write strobes
   * - ``wlast``, ``wvalid``, ``wready``
     - in, in, out
     - 1
     - write data handshake
   * - ``bid``, ``bresp``, ``bvalid``, ``bready``
     - out, out, out, in
     - 8, 2, 1, 1
     - write response
   * - ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``
     - out, out, out, out, out, in
     - 8, 256, 2, 1, 1, 1
     - read data

.. list-table:: DRAM and PHY, ``clk`` domain
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``dram_reset_n``
     - out
     - 1
     - DRAM reset, low from ``clk`` domain reset until the init sequence starts
   * - ``phy_ready``
     - in
     - 1
     - PHY trained and ready; the init sequence waits for it
   * - ``phy<k>_row_valid``
     - out
     - 1
     - row command this cycle
   * - ``phy<k>_row_cmd``
     - out
     - 4
     - row command type (table below)
   * - ``phy<k>_row_rank``
     - out
     - 1
     - rank
   * - ``phy<k>_row_bg``
     - out
     - 3
     - bank group
   * - ``phy<k>_row_bank``
     - out
     - 2
     - bank within the group
   * - ``phy<k>_row_addr``
     - out
     - 16
     - row for ACT; ``{MA[7:0], OP[7:0]}`` for MRW; zero otherwise
   * - ``phy<k>_row_phase``
     - out
     - 3
     - DRAM-clock phase of the command
   * - ``phy<k>_col_valid``
     - out
     - 1
     - column command this cycle
   * - ``phy<k>_col_cmd``
     - out
     - 2
     - column command type (table below)
   * - ``phy<k>_col_rank``, ``phy<k>_col_bg``, ``phy<k>_col_bank``
     - out
     - 1, 3, 2
     - rank, bank group, bank
   * - ``phy<k>_col_addr``
     - out
     - 8
     - line within the row (bits 5:0) for RD and WR; MA for MRR
   * - ``phy<k>_col_phase``
     - out
     - 3
     - DRAM-clock phase of the command
   * - ``phy<k>_wr_valid``
     - out
     - 1
     - write data of one whole burst
   * - ``phy<k>_wr_data``
     - out
     - 512
     - data, line byte ``i`` on bits ``8i+7:8i``
   * - ``phy<k>_wr_ecc``
     - out
     - 128
     - ECC lanes (see ECC)
   * - ``phy<k>_rd_valid``
     - in
     - 1
     - read data of one whole burst
   * - ``phy<k>_rd_data``
     - in
     - 512
     - data, as for write
   * - ``phy<k>_rd_ecc``
     - in
     - 128
     - ECC lanes
   * - ``phy<k>_alert_n``
     - in
     - 1
     - ALERT_n, already synchronized to ``clk``

AXI behavior
------------

Each port accepts up to 32 read and 16 write transactions outstanding and
holds ``ARREADY`` or ``AWREADY`` low beyond that. Write data follows the
order of the write addresses (AXI4 has no WID). ``WREADY`` may be high before
the matching ``AW`` handshake.

Bursts
   INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 or 16 beats and
   FIXED bursts of 1 to 16 beats are served, at every size from 1 to 32 bytes
   and from any start address. The port splits a burst into 64-byte line
   requests in address order (for WRAP, in the order the beats visit the
   lines). A FIXED burst becomes one line access per beat. An INCR burst that
   crosses a 4 KB boundary breaks the AXI rule but is still served in address
   order. A beat's bytes sit on the ``wdata`` / ``rdata`` lanes given by its
   address, as AXI4 requires for narrow and unaligned transfers. A read
   WRAP burst that wraps inside one line (two 32-byte beats from offset 32,
   say) is served as two reads of that line, so the beats of one line read
   never wrap. The beats of a write burst that visit one line twice are
   merged into one staged line. This happens in a WRAP write over more than
   one line that starts inside a line, and that line is sent after the
   burst's other lines. For example, a WRAP write of four 32-byte beats from
   offset 0x60 of a 128-byte region sends line 0 and then line 1 (its upper
   half from the first beat, its lower half from the last).

Write lines
   Strobes outside a beat's own bytes are ignored, and so is ``WLAST`` (the
   beat count comes from ``AWLEN``). A line whose 64 strobes are all set is a
   full write. A line with some
   strobes set is a partial write and costs a read-modify-write. A line with
   no strobe set touches no memory and completes at once with OKAY, unless
   its address gets DECERR, which is checked first. A partial write
   takes a read burst and a write burst, so partial writes move at most half
   a line per cycle per subchannel. Bus turnarounds between the bursts keep a
   sustained stream below that peak.

Exclusive access
   Exclusive access is not supported. A transfer with ``AxLOCK`` set is
   served as a normal access and answered with OKAY, never EXOKAY, so the
   master sees every exclusive sequence fail.

Order and interleaving
   R data of one ID returns in AR order and B responses of one ID in AW
   order. R data of different IDs may interleave, at line granularity (every
   beat of one line of a burst goes out before another ID's beats). B
   responses are returned in AW order across all IDs of a port. A port
   admits its read lines into each subchannel in AR order and its write
   lines in AW order. There is no order between the read and write channels
   of a port, or between ports.

Commit points
   A full line is committed when it is admitted into a subchannel's write
   queue. A partial line is committed when its corrected read data has been
   merged with the new bytes. B is returned once every line of the burst is
   committed. A read admitted after a write's commit sees that write.

Responses
   .. list-table::
      :header-rows: 1

      * - response
        - read (``RRESP``, per beat)
        - write (``BRESP``, per burst)
      * - OKAY
        - data clean or corrected
        - every line committed
      * - SLVERR
        - the beat's line was uncorrectable
        - a partial line's read was uncorrectable; that line's write is
          dropped and memory keeps its old contents
      * - DECERR
        - the beat's line is at or above the capacity, or past the top of
          the 40-bit address space; no DRAM access
        - a line of the burst is at or above the capacity; that line is not
          written
      * - EXOKAY
        - never
        - never

   A write burst with both a DECERR line and an SLVERR line gets DECERR.
   Lines of a burst other than the failing ones are written or read normally.
   The data of a DECERR or SLVERR beat is undefined.

Address map
-----------

A byte address is decoded into subchannel, rank, bank group, bank, row,
column line and byte offset. The subchannel bit sits just above the line
offset and the bank-group bits above it, so a sequential stream alternates
subchannels and bank groups and stays in open rows.

.. list-table::
   :header-rows: 1

   * - field
     - large build
     - small build
   * - byte in line
     - 5:0
     - 5:0
   * - subchannel
     - 6
     - (none)
   * - bank group (before hashing)
     - 9:7
     - 8:6
   * - column line (``col``, 64 lines per row)
     - 15:10
     - 14:9
   * - bank (before hashing)
     - 17:16
     - 16:15
   * - rank
     - 18
     - (none)
   * - row
     - 34:19
     - 32:17
   * - must be zero
     - 39:35
     - 39:33

With ``CTRL.HASH_EN`` set, the bank group sent to the DRAM is the address
bank group XOR ``row[2:0]`` and the bank is the address bank XOR ``row[4:3]``.
The map stays a bijection. An address with a must-be-zero bit set, or at or
above ``CAPACITY.CAPACITY_MB`` MiB, gets DECERR with no DRAM access. The
capacity check is made per line.

Memory order
------------

Same line, same subchannel
   Memory order is the order of admission into the subchannel, across every
   port and the scrubber. Every read returns the data of the latest write to
   that line admitted before it, where a partial write's data is its bytes
   merged over the line as it stood when the partial write's read was made.
   Column commands to one line issue in admission order. The detailed rules
   and the line-order model are in the section below.

Same ID, same port
   As in the AXI section. Lines of one burst are admitted in address order
   within each subchannel. Across subchannels their admission order is free.

Different lines, banks or ports
   The order is free. The scheduler reorders freely within the rules of the
   scheduling section.

A read and a write of the same line from one port that are both outstanding
are ordered only by their admission order, which the master cannot see. A
master that needs the write first must wait for B.

.. include:: line_order.rst

Command-slot interface
----------------------

Per subchannel and ``clk`` cycle the controller drives at most one row
command and one column command, each with a rank, bank group, bank and phase.

.. list-table::
   :header-rows: 1

   * - slot
     - code
     - command
     - tCK on the CA bus
     - fields used
   * - row
     - 0
     - ACT
     - 2
     - rank, bg, bank, addr (row)
   * - row
     - 1
     - PRE (one bank)
     - 1
     - rank, bg, bank
   * - row
     - 2
     - PREab
     - 1
     - rank
   * - row
     - 3
     - REFab
     - 1
     - rank
   * - row
     - 4
     - REFsb
     - 1
     - rank, bank (bank index 0 to 3 in every group)
   * - row
     - 5
     - RFMab
     - 1
     - rank
   * - row
     - 6
     - MRW
     - 2
     - rank, addr ``{MA, OP}``
   * - row
     - 7, 8
     - PDE, PDX
     - 1
     - rank
   * - row
     - 9, 10
     - SRE, SRX
     - 1
     - rank
   * - column
     - 0
     - RD
     - 2
     - rank, bg, bank, addr (line)
   * - column
     - 1
     - WR
     - 2
     - rank, bg, bank, addr (line)
   * - column
     - 2
     - MRR
     - 2
     - rank, addr (MA)

The row and column commands of one cycle never overlap on the CA bus, and a
two-tCK command at phase 7 also occupies phase 0 of the next cycle, which no
command of that cycle may use.

Write data
   For a WR driven in cycle ``c`` the whole line and its ECC lanes are on
   ``phy<k>_wr_data`` and ``phy<k>_wr_ecc`` with ``phy<k>_wr_valid`` in cycle
   ``c + PHY_CFG.WRLAT``. ``WRLAT`` is at least 3. The PHY model checks the
   alignment.

Read data
   Lines return with ``phy<k>_rd_valid`` in the order their RD and MRR
   commands were driven, no earlier than ``PHY_CFG.RDLAT`` cycles after the
   command. MRR data is in ``rd_data[7:0]`` and its ECC lanes are ignored.
   The controller can take a line every cycle.

ALERT_n
   ``phy<k>_alert_n`` arrives synchronized and ``PHY_CFG.ALERT_LAT`` cycles
   after the device drove it. One ALERT_n serves both ranks of a subchannel.

ECC
---

Each subchannel burst is 16 beats of 32 data and 8 ECC bits. Beat ``b``
carries line bytes ``4b`` to ``4b+3`` and ECC lane byte
``wr_ecc[8b+7:8b]``. Codeword ``k`` (``k`` from 0 to 7) covers the 64 data bits
of beats ``2k`` and ``2k+1`` (line bits ``64k+63:64k``) and its 8 check bits
travel in the ECC byte of beat ``2k``. The ECC byte of every odd beat is
written as zero and ignored on read.

The code is the Hsiao (72,64) SEC-DED code. Check bit ``j`` is the XOR of the
data bits ``i`` whose column ``h(i)`` has bit ``j`` set. Columns are taken in
this order: for ``i`` from 0 to 55, ``h(i)`` is the ``i``-th 3-of-8 bit set in
increasing numeric value (``0x07``, ``0x0B``, ``0x0D``, ``0x0E``, ``0x13``,
...); for ``i`` from 56 to 63, ``h(i)`` is the ``(i-56)``-th 5-of-8 set in
increasing numeric value (``0x1F``, ``0x2F``, ``0x37``, ``0x3B``, ``0x3D``,
``0x3E``, ``0x4F``, ``0x57``). Check bit ``j`` itself has column ``1 << j``.
The syndrome of a codeword is the received check bits XOR the check bits
computed from the received data.

.. list-table::
   :header-rows: 1

   * - syndrome
     - status
   * - zero
     - clean
   * - equal to a data or check column
     - corrected (the bit is flipped)
   * - any other nonzero value
     - uncorrectable

A line's status is the worst status of its eight codewords, and its
syndrome (64 bits) holds codeword ``k``'s syndrome in bits ``8k+7:8k``.
Corrected lines return OKAY and count in ``ECC_CE_COUNT``. Uncorrectable lines
return SLVERR and count in ``ECC_UE_COUNT``. The first line of each class
since the last ``ECC_CLEAR`` has its address and syndrome logged and raises
the interrupt bit. Clearing ``INT_STATUS`` alone does not log or raise the
interrupt for later lines.

Every line read from the DRAM is graded, whether it was read for a port, for
a partial write or for the patrol scrubber, and counts once in the log of its
subchannel. A partial write over a corrected line merges its bytes over the
corrected data, so the line is repaired by the write. A partial write over an
uncorrectable line is dropped, memory keeps its old contents and B carries
SLVERR.

Patrol scrub
------------

Each subchannel has its own patrol scrubber. It reads every line of the
subchannel below ``CAPACITY`` in increasing address order and writes back
the lines it finds with a single-bit error. Line ``n`` of subchannel ``k`` is
the line at byte address ``(n * S + k) * 64``, where ``S`` is the number of
subchannels of the build. The scrubber runs while ``CTRL.SCRUB_EN`` is set,
``CTRL.TIMING_SAFE`` is clear and the init sequence has completed.

The scrubber offers one line at a time to admission, which enters it into
the write queue as a read-modify-write entry. A line is offered
``SCRUB_INTERVAL`` cycles after the previous line was admitted (or after the
scrubber started to run), and never in the cycle right after an admission, so
``SCRUB_INTERVAL`` values 0, 1 and 2 all give at most one line every two
cycles. A new ``SCRUB_INTERVAL`` takes effect at the next admission. The
line is admitted in a cycle in which no port is eligible for admission and
the write queue has room for it. A line that has been offered for
``SCRUB_INTERVAL`` cycles (at least 1) without being admitted is overdue, and
is then admitted ahead of every port as soon as the write queue has room for
it. From half its interval on, ports that hold write-queue entries leave it
that room (Admission).

Scrub bound
   A line is admitted at most ``SCRUB_INTERVAL + WR_AGE_CAP + 320 +
   PHY_CFG.WRLAT`` cycles after it is first offered, 5,444 cycles at the
   reset values. The terms are ``SCRUB_INTERVAL`` until the line is overdue,
   ``WR_AGE_CAP + 320`` until the WR of every entry already in the write queue
   (Issue bound under Admission and scheduling), ``WRLAT - 2`` until that
   entry's data is read out and the entry is freed, and two cycles for the
   release to reach the arbiter's free count (it is reported one cycle after
   the entry is freed and counted from the next). Once the line is overdue,
   no port that holds write-queue entries is admitted into the write queue,
   because such a port is eligible only when the line has room, and the
   overdue line then takes the cycle. Every other port can add only one
   entry before it holds some, so when the older entries have left, the
   queue holds at most ``P`` entries (the number of ports) and has the
   room. Like the issue bound, this bound assumes ``LAT_EN`` clear and no
   alert, and is derived, not proved.

The next line is offered ``SCRUB_INTERVAL`` cycles after an admission, and at
least two, so a pass over ``N`` lines is admitted within
``N (max(SCRUB_INTERVAL, 2) + SCRUB_INTERVAL + WR_AGE_CAP + 320 + WRLAT)`` cycles,
plus the stops at the limit of outstanding reads below, each at most
``WR_AGE_CAP + 320`` cycles (the time the oldest scrub entry takes to leave
the write queue), and the return of the last reads.
At most a quarter of the write queue (8 entries in the large build, 4 in the
small) holds scrubs whose read has not yet returned, and the scrubber stops
while that many are out. Scrub entries
do not count against any port's ``WQ_CAP``.

A scrub is an entry of memory order like any other (see memory order). Its
read sees every write of the line admitted before it, and its write-back
goes before every write of the line admitted after it. A read admitted after
the scrub returns the data as the scrub left it. The outcome depends on the
grade of the scrub read:

.. list-table::
   :header-rows: 1

   * - scrub read
     - memory
     - log and interrupt
   * - clean
     - not written
     - nothing
   * - corrected
     - the whole line is written back with the corrected data and fresh
       check bits
     - counts in ``ECC_CE_COUNT``, first-line log and ``ECC_CE``
   * - uncorrectable
     - not written
     - counts in ``ECC_UE_COUNT``, first-line log and ``ECC_UE``

A scrub never produces an AXI response and never changes the data or the
response of a port's request. A queued scrub counts as traffic for its rank,
so it wakes the rank from power-down or self-refresh and restarts the idle
count. Its row commands are scheduled like those of a port write, but its
ACTs belong to no port. They need no ACT token and are left out of
``QOS_ACT_COUNT`` and of the ACT governor's counts and attribution, unless a
waiting read has promoted the scrub, in which case its ACT is debited to a
port waiting on it (token buckets in Admission and scheduling).

``SCRUB_ADDR<k>`` holds the next line the scrubber of subchannel ``k`` will
enter, and moves on when that line is admitted. After the last line below the
capacity has been admitted, the scrubber waits until the reads of all its
scrubs have returned, then increments ``SCRUB_PASS<k>`` and starts again at
line 0. If ``CAPACITY`` is lowered to or below ``SCRUB_ADDR<k>``, the current
pass ends the same way. For example, in the small build with ``CAPACITY`` 1
(16384 lines), ``SCRUB_ADDR0`` steps from 0 to 16383 and then reads 0 again
once ``SCRUB_PASS0`` has been incremented.

Clearing ``SCRUB_EN`` or setting ``TIMING_SAFE`` stops the scrubber from
entering lines in the next cycle. Scrubs already admitted complete as above.
``SCRUB_ADDR<k>`` and ``SCRUB_PASS<k>`` keep their values, and when the
scrubber runs again it goes on from ``SCRUB_ADDR<k>`` with a fresh interval.
The scrubber has no slots in the timing-safe schedule, so it stays off in
that mode. A ``clk`` reset returns ``SCRUB_ADDR0`` to 0, ``SCRUB_ADDR1`` to
its line 0 (1, the line at byte 64) and both ``SCRUB_PASS<k>`` to 0.

Timing values
-------------

Every constraint is kept at tCK resolution between commands of one rank
(and one bank where the rule says so), measured from command to command. A
value in a register is in tCK unless it says cycles. The reference documents
give the PRAC-related values (PRAC: Per-Row Activation Counters in DDR5
DRAM, sections 1 and 2): tRP 36 ns, tRC 52 ns, tRAS 16 ns, tRTP 5 ns,
tWR 10 ns, tRFM about 195 or 350 ns and the ABO window of about 180 ns. Every
other value below is a test setting for DDR5-6400, not a speed-bin claim.

.. list-table::
   :header-rows: 1

   * - register
     - rule (from first command to second)
     - reset (tCK)
     - source
   * - ``T_RCD``
     - ACT to RD or WR, same bank
     - 52 (16 ns)
     - test setting
   * - ``T_RP``
     - PRE to ACT, same bank; PRE of any bank or PREab to REFab, RFMab, MRW,
       SRE and PDE of the rank; PRE of a bank with index ``i`` or PREab to a
       REFsb of index ``i``; PREab to any ACT of the rank
     - 116 (36 ns)
     - reference
   * - ``T_RAS``
     - ACT to PRE, same bank
     - 52 (16 ns)
     - reference
   * - ``T_RC``
     - ACT to ACT, same bank
     - 167 (52 ns)
     - reference
   * - ``T_RTP``
     - RD to PRE, same bank
     - 16 (5 ns)
     - reference
   * - ``T_WRP``
     - WR to PRE, same bank (CWL 50 + BL/2 8 + tWR 32)
     - 90
     - tWR reference, rest test setting
   * - ``T_RRD_S`` / ``T_RRD_L``
     - ACT to ACT, other / same bank group, same rank
     - 8 / 16
     - test setting
   * - ``T_FAW``
     - at most four ACTs per rank in any window of this length
     - 32
     - test setting
   * - ``T_CCD_S_RD`` / ``T_CCD_L_RD``
     - RD to RD, other / same bank group, same rank
     - 8 / 16
     - test setting
   * - ``T_CCD_S_WR`` / ``T_CCD_L_WR``
     - WR to WR, other / same bank group, same rank
     - 8 / 32
     - test setting
   * - ``T_WTR_S`` / ``T_WTR_L``
     - WR to RD, other / same bank group, same rank
     - 66 / 90
     - test setting
   * - ``T_RTW``
     - RD to WR, any bank of the subchannel
     - 16
     - test setting
   * - ``T_RANK``
     - column command to a column command of the other rank
     - 12
     - test setting
   * - ``T_RFC``
     - REFab to any command of the rank
     - 512 (160 ns)
     - test setting
   * - ``T_RFCSB``
     - REFsb to ACT of a refreshed bank, and to the next REFsb of the rank
     - 416 (130 ns)
     - test setting
   * - ``T_RFM``
     - RFMab to any command of the rank
     - 1120 (350 ns)
     - reference
   * - ``T_XP``
     - PDX to any command of the rank
     - 24
     - test setting
   * - ``T_XS``
     - SRX to any command of the rank
     - 544
     - test setting
   * - ``T_MRW``
     - MRW to MRW or MRR of the rank
     - 16
     - test setting
   * - ``T_MRD``
     - MRW to any other command of the rank
     - 45
     - test setting
   * - ``T_PD``
     - PDE to PDX
     - 24
     - test setting
   * - ``T_CSR``
     - SRE to SRX
     - 48
     - test setting
   * - ``T_REFI``
     - REFab interval, in ``clk`` cycles
     - 780 (1.95 us)
     - test setting
   * - ``T_REFISB``
     - REFsb interval (one bank index), in ``clk`` cycles
     - 195
     - test setting

"Any command of the rank" includes PDE, PDX, SRE, SRX and a second command
of the same kind. MRR is driven with bank group and bank zero and counts as a
read to bank group 0 for ``T_CCD_*_RD``, ``T_RTW``, ``T_WTR_*`` and
``T_RANK``. PREab waits for ``T_RAS``, ``T_RTP`` and ``T_WRP`` of every bank
of the rank.

The timing registers are independent, and no value is required to be larger
than another. ``T_RAS`` may be below ``T_RCD``, as with a slower DDR5-6400
bin (tRCD 17.5 ns, 56 tCK) and the reference tRAS of 16 ns (52 tCK). A PRE
can then be legal before the column command of the entry that opened the
row, so a row can be closed before its opener's column command. The
scheduler keeps it open only as follows. No queue entry precharges a
bank in the cycle after its ACT, and a miss older than its age cap that is
neither latency-class nor promoted does not precharge a bank while an entry
older than its age cap hits the open row and can issue its column command
in the current bus mode.

Further rules the device model checks:

- ACT goes only to a closed bank, RD and WR only to an open bank, PRE to any
  bank. REFab, RFMab, SRE and MRW need every bank of the rank closed. REFsb
  needs bank index ``bank`` closed in every group.
- No command goes to a rank in power-down other than PDX, and none to a rank
  in self-refresh other than SRX.
- The same-cycle pair: a column command never shares a cycle with a PRE to
  its bank or with a rank-level row command (PREab, REFab, REFsb, RFMab,
  MRW, PDE, PDX, SRE, SRX) to its rank.

Refresh, ABO and power rules
----------------------------

Refresh
   Each rank has a refresh timer and a debt. Both start, with the debt at
   zero, when the init sequence completes (``STATUS.INIT_DONE``). In REFab
   mode the debt rises by one every ``T_REFI`` cycles and each REFab pays one.
   In REFsb mode (``CTRL.REFSB_MODE``) the debt rises by one every
   ``T_REFISB`` cycles and each REFsb pays one, in sets that cover each of
   the four bank indices once (REFsb order, below). The debt is always
   counted in refreshes of the rank's own mode, which follows
   ``CTRL.REFSB_MODE`` as described under refresh mode change below.

   A rank with no queued entry takes a refresh as soon as one is due, and
   pulls refreshes in while the debt is above ``-REF_CFG.PULLIN``. A rank in
   power-down leaves it for any refresh it wants, a pulled-in one included.

   The ranks of a subchannel share one refresh request to the scheduler. In
   the cycle a refresh of this request is issued, the request drops, and a
   refresh that the other rank wants is requested from the next cycle, with
   its claim where it makes one. A REFab that the alert back-off
   requests itself (ALERT_n and ABO) leaves this request as it is. This is a
   rule of the request only. When the refresh reaches the row slot depends on
   the scheduler's pick, and no bound from request to slot is given here.

   While entries for the rank are queued, its refreshes are postponed to two
   levels that sit below the critical level ``C`` (defined below) by what one
   ABO recovery can add to the debt. Let ``H`` be the least ``k`` from 1 to 7
   for which ``k`` refresh intervals are at least one recovery ``R`` (as
   defined under ALERT_n and ABO, with every rank of the subchannel counted),
   and 7 if none is. ``H`` is taken with ``T_REFI`` in REFab mode and with
   ``T_REFISB`` in REFsb mode. The levels, never below one owed refresh, are:

   .. list-table::
      :header-rows: 1

      * - level
        - debt
        - REFab, reset values
        - REFsb, reset values
      * - soft
        - ``C - H - 2`` (REFsb), ``C - H`` (REFab)
        - 6
        - 2
      * - urgent
        - ``C - H``
        - 6
        - 4

   With the reset values ``H`` is 1 in REFab mode and 2 in REFsb mode. With
   four RFMs per alert it is 4 in REFsb mode, so the levels are 1 and 2. From
   the soft level a refresh is requested whatever waits, after the
   latency-class hold (below), and from the urgent level at once.
   Such a refresh blocks new ACTs to the rank and closes its banks, except a
   REFsb below the urgent level, which closes only the banks of its own bank
   index like a catch-up REFsb (below). Each refresh pays one, so under
   steady traffic the rank takes one refresh per interval, and its debt
   moves between the soft level and one below it. A recovery that starts
   below the urgent level spans at most ``H`` ticks, so it ends below ``C``
   and no critical refresh falls into it. For example, in REFsb mode with
   the reset values the debt under traffic stays at 1 or 2, and a recovery
   of 355 cycles can add 2, which leaves it below 6.

   In REFab mode the two levels are the same. A REFab closes the whole rank
   at any level, so a lower level makes no refresh cheaper. Under traffic
   every REFab is therefore urgent and does not wait for latency-class reads,
   and the latency-class hold applies to REFab only while the rank has no
   queued entry.

   The postponed refreshes are paid once the rank has no queued entry. A rank
   that is closed while its entries wait, for example right after an urgent
   REFab, does not take the rest of its debt ahead of them. The one refresh
   owed at SRX is one exception. It is requested at once, entries queued or
   not, because the rank leaves self-refresh with its banks closed. The debt
   owed at a change of refresh mode is the other (see refresh mode change).

   In REFsb mode every rank that an alert served owes catch-up REFsb from the
   alert until its debt is back at zero, and ACTs resume after the RFMs
   without waiting for them. A catch-up REFsb is requested as urgent but
   claims no rank. The scheduler blocks new ACTs to the rank only from when
   the REFsb's own timing comes within its look-ahead until the REFsb is
   issued, and it closes only the banks of the REFsb's bank index with
   single-bank PRE, so ACTs go to the other banks while a REFsb is in
   progress. Below the urgent level each catch-up REFsb takes the
   latency-class hold like any other refresh.

   The debt never exceeds ``REF_CFG.POSTPONE``, whatever the spacing of the
   alerts. A rank is critical when its debt is at least ``C``, which is
   ``REF_CFG.POSTPONE - 1`` in REFab mode and ``REF_CFG.POSTPONE - 2`` in
   REFsb mode, and never below one. Alerts can hold a critical refresh off
   only for a bounded time (the ALERT_n rules below say how), and the
   longest such wait is an alert seen while the rank is being closed for
   that refresh: the close, the 180 ns window to the first RFM and that RFM's
   ``T_RFM``. The bound therefore needs ``T_WRP + T_RP + T_RFM`` in cycles,
   plus 72 cycles for the window and 12 for pick and output latency, to be
   shorter than one interval in REFab mode and two intervals in REFsb mode.
   With ``REF_CFG.POSTPONE`` below 3 the REFsb critical level is the limit
   itself, so one REFsb interval must cover the wait. With the reset values
   the wait is 251 cycles, against 780 and 390. A timing commit holds
   refreshes for its own bound, so a commit that meets an alert is not
   covered by this condition.

Latency-class hold
   The scheduler shows every bank reservation of a latency-class read
   (under admission and scheduling) to the refresh manager, per bank
   (``lat_bank``), together with a flag for each bank whose holder of the
   previous cycle has gone (``lat_left``). A refresh below the urgent level
   waits once for the reads that held a reservation when the refresh was
   first wanted. In that cycle we note the reserved banks of the rank. A
   noted bank is released when its holder goes, whether another read takes
   the reservation or not. A REFsb does not start while a noted bank of its
   bank index is left, and a REFab does not start while any noted bank of
   the rank is left. Reads that take a reservation later never hold the
   refresh. The next refresh notes the holders again. The hold is kept in
   registers, so a refresh below the urgent level is requested one cycle
   after it is first wanted at the earliest.

   The following refreshes never wait for a holder: urgent and critical
   refreshes, the refresh owed at SRX, and refreshes inside a recovery. After
   a recovery the refreshes below the urgent level take the hold as usual,
   the catch-up REFsb and the refreshes owed at a refresh mode change
   included.

   A refresh that stops being wanted before it starts (a pull-in when
   entries arrive, for example) notes the holders again when it is next
   wanted. The urgent level bounds the wait in every case. For example, with
   the reset values in REFsb mode, a REFsb of index 1 wanted while a
   latency-class read holds bank 5 (bank group 1, index 1) and a younger
   latency-class read of bank 5 waits behind it waits until the first read
   has gone, and not for the second. It never waits past a debt of 4.

   For the latency-class target (under Targets) the refresh side counts one
   refresh that had already been wanted when the read was queued, with its
   close and its ``T_RFC`` or ``T_RFCSB``, in both modes. A refresh wanted
   later below the urgent level waits for the read.

REFsb order
   A set of REFsb covers each of the four bank indices of the rank exactly
   once, in any order. The set ends with its fourth REFsb, and a REFab
   starts a new one. Within a set the rank takes the lowest index left that
   has no noted bank, or the lowest index left if every index left has one.
   The index is fixed while the refresh is requested. With no latency-class
   read the walk is 0, 1, 2, 3. With a latency-class read that stays on index
   2, each set goes 0, 1, 3 from the soft level, and index 2 follows once the
   debt reaches the urgent level.

Refresh mode change
   Every rank follows a change of ``CTRL.REFSB_MODE`` on its own, starting
   one cycle after the write. A rank that owes refreshes first pays them in
   its old mode, and its timer keeps running with the old interval meanwhile.
   Until the debt is paid, the soft level is one owed refresh, so each
   refresh it owes is requested whether entries for the rank are queued or
   not. Each one still waits once for the latency-class holders
   (latency-class hold), a REFsb below the urgent level closes only its bank
   index, and the urgent level of the old mode forces it as usual. A
   latency-class read therefore meets at most one of the owed refreshes, as
   it would without the change. The rank switches in the first cycle that
   begins with its debt at or below zero, which is the first cycle of the
   change if it owes nothing. At the switch its timer restarts with the new
   interval (``T_REFI`` or ``T_REFISB``) and its credit is restated in the
   new mode: n REFab of credit become 4n REFsb, and m REFsb of credit become
   floor(m / 4) REFab. A tick of the old timer in the switch cycle is
   dropped. The debt therefore never exceeds ``REF_CFG.POSTPONE`` across a
   change, whatever was owed. If ``REFSB_MODE`` returns to the rank's mode
   before its switch, the rank keeps that mode and its timer, and its debt
   follows the usual levels again.

   For example, a rank under traffic in REFab mode at the reset values owes
   6 REFab when ``REFSB_MODE`` is set. With no latency-class read waiting it
   takes six REFab back to back and then starts REFsb mode with no debt, so
   its first REFsb is due ``T_REFISB`` later and urgent after four
   intervals. Restating the debt at once would have made it 24 REFsb against
   a limit of 8. An idle rank at -3 REFab switches at once to -12 REFsb, and
   a rank at -3 REFsb switches to REFab with no credit.

   A refresh of the old kind that the scheduler picked before the switch and
   issued after it pays what it covers: four REFsb for a REFab, and nothing
   in REFab mode for a REFsb. Alerts around a change are served as usual, the
   RFMs first. Inside a recovery only a critical refresh goes, and the debt
   left is paid after ACTs resume, still in the old mode and by the rules
   above. In REFsb mode these REFsb are the catch-up REFsb of the recovery
   (refresh), so a change written inside a recovery costs a latency-class
   read no more than the recovery itself. A rank in self-refresh at the
   change keeps its old mode until SRX, takes the one refresh owed at SRX in
   that mode and then switches.

ALERT_n and ABO
   When ``alert_n`` is seen low, every ACT and every refresh start of the
   subchannel is blocked from the next pick on. If ``alert_n`` is first low
   at the controller input in cycle ``a``, ACTs already past the pick may
   still be driven up to cycle ``a + 4`` and none is driven from ``a + 5``
   until recovery ends. With the device asserting ALERT_n in cycle ``d``,
   ``a = d + ALERT_LAT``, so the window ``W`` in which ACTs can reach the
   device after the alert is ``8 * (ALERT_LAT + 5)`` tCK. Column commands to open
   rows may continue for ``ABO_DRAIN`` cycles, cut short so that closing and
   tRP fit the window (below). Every rank that is not in self-refresh is then
   precharged and receives ``CTRL.RFM_COUNT`` RFMab (1, 2 or 4), ranks
   interleaved. A rank in power-down is woken with PDX first. The first RFM
   of every rank starts within 180 ns of the alert at the device. Ranks
   still owed their first RFM go first, in the order in which the refresh
   or RFM running on each ends, so an idle rank never waits for another
   rank's ``T_RFC``. A refresh
   already running when the alert is seen finishes first, so the window
   needs ``T_RFC`` plus ``ALERT_LAT``, one cycle for a refresh picked as the
   alert is registered and the command output latency to fit in 180 ns.
   ACTs stay blocked until the last RFM's ``T_RFM`` has elapsed and
   ``alert_n`` has been seen high since the last RFM. A low seen once
   ``alert_n`` has been seen high after the last RFM is a new alert, even
   while that RFM's ``T_RFM`` still runs, and a low between the RFMs of one
   recovery is not. If
   ``alert_n`` stays low ``ABO_STUCK`` cycles after the last RFM, every RFM
   is repeated and ``STATUS.ALERT_STUCK`` is set until the ACT block lifts.

   Column commands may be driven in the alert cycle and ``ABO_DRAIN - 1``
   more cycles, in all at most
   ``n = 72 - ALERT_LAT - ceil(T_WRP / 8) - ceil(T_RP / 8) - 5`` cycles, so
   none is driven after cycle ``a + max(min(ABO_DRAIN, n), 1) - 1``. The
   window is counted at the slot outputs. With ``ABO_DRAIN`` 0 the one
   column command already in the slot register when the alert is seen is
   still driven in cycle ``a``, and none after it. The scheduler picks a column command
   three cycles before it is driven, so the last pick for the window is in
   cycle ``a + min(ABO_DRAIN, n) - 4`` and the close is picked from the
   cycle after, but not before cycle ``a``. A column command that was
   picked before the alert is seen and would be driven after the window is
   dropped at the issue stage and stays queued. The cap leaves the rest of
   the 72 cycles (180 ns) after the device's alert to the alert latency, the last write's ``T_WRP``,
   the PREab's ``T_RP`` and five cycles for the picks of the close and of
   the RFM, so the first RFM of a rank that drains for the whole cap still
   starts inside the window. For example, with ``ALERT_LAT`` 2, ``T_WRP`` 96
   and ``T_RP`` 120, ``n`` is 38, and with ``ABO_DRAIN`` 0xFFFF the last
   column command is driven by ``a + 37``.

   The device decides which RFMabs answer its alert, and it can use an RFM
   that is still running when it drives ALERT_n low. An RFMab driven in
   cycle ``c`` at phase ``p`` counts toward the alert that the device drives
   in cycle ``d`` when ``8 * c + p + T_RFM > 8 * d``, that is when its
   ``T_RFM`` has not ended before cycle ``d`` starts. Every RFMab driven in
   cycle ``d`` or later meets this too. The slot outputs carry each command
   in the cycle and phase in which it reaches the device, with no further
   output latency, so the controller times ``T_RFM`` exactly as the device
   does. Seeing the alert in cycle ``a = d + ALERT_LAT``, it counts an RFMab
   driven in cycle ``c <= a`` when ``c + ceil((p + T_RFM) / 8) > a -
   ALERT_LAT``, which is the same set. The rule holds in both modes and for
   every RFMab, whether a recovery, a timing-safe window or a cadence RFM
   sent it. A rank receives ``RFM_COUNT`` less its counted RFMabs as further
   RFMab (none when as many count), and ACTs stay blocked until every
   counted ``T_RFM`` has elapsed. ``T_RFM`` must be at least
   ``8 * ALERT_LAT`` tCK, so that at most two RFMabs of a rank driven before
   cycle ``a`` can count.

   For example, take ``ALERT_LAT`` 2, ``T_RFM`` 1120 and two RFMs per alert,
   with a window RFMab driven to rank 0 in cycle 100 at phase 0. Its
   ``T_RFM`` ends with cycle 239. An alert seen in cycle 241 was driven in
   cycle 239, so the RFMab counts and rank 0 gets one more RFMab, although
   it has been free for two cycles. An alert seen in cycle 242 was driven in
   cycle 240, after the ``T_RFM``, and rank 0 gets two.

   A rank with a counted RFMab has its first RFM. Ranks still owed their
   first RFM go ahead of its next one, which could not start anyway while
   the counted ``T_RFM`` runs. For example, an alert that comes between an
   RFM window's RFMab to rank 0 and its RFMab to rank 1 sends the
   recovery's first RFM to rank 1. When counted RFMabs make up the whole
   recovery, nothing is drained, ACTs wait for ``alert_n`` to be seen high
   after the alert, and ``ABO_STUCK`` is counted from the alert. An RFMab
   that a timing-safe RFM window issues to a rank after the alert, in the
   drain or later, is one of the recovery's RFMs as well. A low seen after
   the last of them is therefore a new alert, even when the window issued it.

   No refresh starts on a rank between an alert and that rank's first RFM.
   During a recovery only critical refreshes go. After its first RFM, a
   critical rank takes one REFab ahead of its next RFM, and again while it
   stays critical, and a rank that is critical when the RFMs complete is
   refreshed before ACTs resume. Owed refreshes below the critical level are
   paid after ACTs resume, in REFsb mode as catch-up as described under
   refresh. A refresh inside a recovery is a REFab in both modes, because the
   ranks are closed anyway and a REFab pays four REFsb in one ``T_RFC``. In
   REFsb mode it starts a new REFsb set.

   Alerts that follow each other closely need one more rule. When a new
   alert is seen after the RFMs of the previous one and before ACTs resume,
   a critical rank that is running no refresh and has no counted RFMab
   takes one REFab before its first RFM. That REFab goes ahead of every other rank's
   refresh. A refresh issued in the cycle the alert is seen counts as
   running.
   If the rank is idle, its banks are already closed and the RFM starts
   inside the window as long as ``ALERT_LAT + 6 + ceil(T_RFC / 8)`` is at
   most 72 cycles (72 with the reset values). Without this rule, alerts
   raised as each ``T_RFM`` ends would keep the rank in RFMs and its debt
   would grow without limit. A rank whose last RFM counts for the new alert
   already has its first RFM, so its critical REFab goes ahead of its next
   RFM, or before ACTs resume when ``CTRL.RFM_COUNT``
   gives one RFM.

   Two ranks that both take such a REFab are served side by side. Both
   REFabs are requested from the cycle after the alert is seen, the issue
   of one leaves the other's request in place, and the first RFMs go in the
   order in which the REFabs end, so neither RFM waits for the other rank's
   ``T_RFC``. The second rank's first RFM still starts at least one cycle
   after the first rank's. It meets the window when its REFab issues within
   ``72 - ALERT_LAT - ceil(T_RFC / 8)`` cycles of the alert at the
   controller input, which is 6 cycles with the reset values. The idle-rank
   condition above has no slack there, so the first REFab must then issue
   within 5 cycles.

   In timing-safe mode the critical REFabs of a recovery go as in normal
   operation (taken first, ahead of a rank's next RFM, or before ACTs
   resume) whenever no window has a command ready. They do not wait for the
   next REF window, which could come after the 180 ns window has passed.
   Outside a recovery the windows own the refresh request (see the
   timing-safe windows). An alert seen after ACTs have resumed is a fresh
   alert, so a critical rank then takes its first RFM before its REFab.

   For the latency-class target, one ABO recovery lasts
   ``R = 72 + N * (ceil(T_RFM / 8) + 1) + ranks - 1`` cycles, where ``N`` is
   the RFM count and ``ranks`` the number of ranks of the subchannel that
   are not in self-refresh. This is the window to the first RFM, then each
   rank's ``N`` RFMs back to back with one cycle of phase slack each, with
   the ranks one cycle apart. With the reset values (two RFMs) ``R`` is 354
   cycles in the small build and 355 in the large build, and with four RFMs
   636 and 637.

Power-down and self-refresh
   A rank with no queued entry for ``PD_IDLE`` cycles enters power-down (PDE)
   when ``CTRL.PD_EN`` is set, and leaves (PDX) when an entry for it arrives,
   a refresh falls due or a table run claims it. A rank idle for ``SR_IDLE``
   cycles with ``CTRL.SR_EN`` enters self-refresh after it is precharged, its
   debt is paid and ``alert_n`` has been seen high for longer than
   ``ALERT_LAT`` since its last precharge. It leaves self-refresh (SRX) when
   an entry for it arrives or a table run claims it. PDE and SRE wait until no
   refresh is pending, pull-ins included, and neither is entered while a table
   run claims the rank. At SRX the debt is set to one and the timer restarts,
   so exactly one refresh follows SRX and ``T_XS``.

   An alert seen during the self-refresh entry aborts it, and so does a new
   queued entry for the rank or a table claim on it. An SRE that the scheduler
   picked before the alert was seen is still driven, at most two cycles after
   the cycle in which ``alert_n`` is first seen low. That rank is then in
   self-refresh and the recovery skips it, as it skips every rank in
   self-refresh.

Timing commit
   Timing registers are written to a shadow copy. Setting
   ``TIMING_COMMIT.COMMIT`` blocks ACTs on every rank, lets issued commands
   finish, closes every bank, applies the whole set and reopens traffic. It
   completes within ``T_RAS + T_WRP + T_RP + T_RFC`` tCK plus 64 cycles,
   counted from the completion of the APB write and taking the larger of
   the old and new value of each timing.

   From the write until the set is applied, no refresh, table command, PDE,
   SRE or SRX starts, and a rank leaves power-down only to close its banks or
   for an alert. The set is applied only after every rank-level command
   already issued has run its time under the larger of its old and new value.
   A refresh that falls due waits at most the commit bound, which is shorter
   than one refresh interval (161 cycles with the reset values against a
   ``T_REFISB`` of 195 cycles), so the debt rises by at most one. An alert
   during a commit is served at once and the set is applied after the last
   RFM's ``T_RFM``, so such a commit can take one ABO recovery longer than
   the bound.

   A commit that changes ``T_REFI`` or ``T_REFISB`` keeps the refresh timer's
   count. The next tick comes when the count reaches the new interval, at
   once if it is already past it.

Registers
---------

Registers are 32 bits wide. Reserved bits read as zero and ignore writes.
W1S fields read as zero. A write to an RO register is ignored without
``PSLVERR``. Fields of absent subchannels and ranks read as zero. An event
in the cycle of an ``INT_STATUS`` write-one-to-clear stays set, and an ECC
event in the cycle of an ``ECC_CLEAR`` counts as the first one after the
clear. An access to an address not listed here returns
``PSLVERR``, and so does an access to the QoS block or ``THROTTLE_RATE`` of a
port or the ECC log of a subchannel that the build does not have (ports 2 to
7 and subchannel 1 in the small build). Offsets are
also in ``sw/vt_dmc_regs.h``.

.. list-table:: Control and status
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
     - reset
   * - 0x0000
     - ``ID``
     - RO
     - ``0x56540100``
     - ``0x56540100``
   * - 0x0004
     - ``BUILD``
     - RO
     - [3:0] ports, [5:4] subchannels, [7:6] ranks, [15:8] RQ depth,
       [23:16] WQ depth, [31:24] reorder lines
     - build
   * - 0x0008
     - ``CTRL``
     - RW
     - [0] ``TRAFFIC_EN``, [1] ``HASH_EN``, [3:2] ``PAGE_POLICY`` (0 open,
       1 closed, 2 adaptive), [4] ``REFSB_MODE``, [5] ``TIMING_SAFE``,
       [6] ``PD_EN``, [7] ``SR_EN``, [8] ``SCRUB_EN``, [9] ``LAT_EN``,
       [14:12] ``LAT_PORT`` (a port the build does not have gives no port the
       latency class, and the ``LAT_RESERVE`` RQ entries are still kept free
       while ``LAT_EN`` is set), [17:16] ``RFM_COUNT`` (0: 1, 1: 2, 2 and 3: 4)
     - ``0x00010002``
   * - 0x000C
     - ``INIT_CTRL``
     - RW
     - [0] ``START`` (write 1 starts the init sequence, reads 1 while it
       runs), [8] ``ZQ_EN``
     - 0
   * - 0x0010
     - ``STATUS``
     - RO
     - [0] ``INIT_DONE``, [1] ``INIT_BUSY``, [2] ``PHY_READY``,
       [3] ``DRAM_RESET_N``, [4] ``COMMIT_BUSY``, [5] ``TRAFFIC_ON``,
       [9:8] ``ABO_ACTIVE`` per subchannel, [11:10] ``ALERT_STUCK`` per
       subchannel, [15:12] ``PD`` per subchannel and rank (bit ``2k+r``),
       [19:16] ``SR`` likewise
     - 0
   * - 0x0014
     - ``INT_STATUS``
     - W1C
     - [0] ``ECC_CE``, [1] ``ECC_UE``, [2] ``ABO``, [3] ``ALERT_STUCK``,
       [4] ``INIT_DONE``, [5] ``COMMIT_DONE``
     - 0
   * - 0x0018
     - ``INT_ENABLE``
     - RW
     - bits as ``INT_STATUS``
     - 0
   * - 0x001C
     - ``CAPACITY``
     - RW
     - [19:0] ``CAPACITY_MB``; larger values act as the build capacity
     - 32768 (large), 8192 (small)
   * - 0x0020
     - ``TIMING_COMMIT``
     - RW
     - [0] ``COMMIT`` (write 1 starts, reads 1 until applied)
     - 0
   * - 0x0024
     - ``PHY_CFG``
     - RW
     - [3:0] ``WRLAT`` cycles (3 to 15), [12:8] ``RDLAT`` cycles,
       [19:16] ``ALERT_LAT`` cycles
     - ``0x00020804``

Timing registers 0x0100 to 0x016C hold one value each in bits [11:0] (bits
[15:0] for ``T_REFI`` and ``T_REFISB``), in the order of the timing table:
``T_RCD`` 0x0100, ``T_RP`` 0x0104, ``T_RAS`` 0x0108, ``T_RC`` 0x010C,
``T_RTP`` 0x0110, ``T_WRP`` 0x0114, ``T_RRD_S`` 0x0118, ``T_RRD_L`` 0x011C,
``T_FAW`` 0x0120, ``T_CCD_S_RD`` 0x0124, ``T_CCD_L_RD`` 0x0128,
``T_CCD_S_WR`` 0x012C, ``T_CCD_L_WR`` 0x0130, ``T_WTR_S`` 0x0134,
``T_WTR_L`` 0x0138, ``T_RTW`` 0x013C, ``T_RANK`` 0x0140, ``T_RFC`` 0x0144,
``T_RFCSB`` 0x0148, ``T_RFM`` 0x014C, ``T_XP`` 0x0150, ``T_XS`` 0x0154,
``T_MRW`` 0x0158, ``T_MRD`` 0x015C, ``T_PD`` 0x0160, ``T_CSR`` 0x0164,
``T_REFI`` 0x0168, ``T_REFISB`` 0x016C. They are RW, read back the shadow
copy and take effect at the next commit. Reset values are in the timing
table.

.. list-table:: Policy
   :header-rows: 1

   * - offset
     - name
     - fields
     - reset
   * - 0x0200
     - ``REF_CFG``
     - [3:0] ``POSTPONE``, [7:4] ``PULLIN``
     - ``0x88``
   * - 0x0204
     - ``ABO_DRAIN``
     - [15:0] cycles
     - 8
   * - 0x0208
     - ``ABO_STUCK``
     - [15:0] cycles
     - 4096
   * - 0x020C
     - ``PD_IDLE``
     - [15:0] cycles
     - 64
   * - 0x0210
     - ``SR_IDLE``
     - [15:0] cycles
     - 8192
   * - 0x0214
     - ``ADAPT_IDLE``
     - [15:0] cycles a row stays open with no queued hit (adaptive policy)
     - 32
   * - 0x0218
     - ``AGE_CAP``
     - [15:0] cycles after which an entry outranks row hits
     - 512
   * - 0x021C
     - ``WR_AGE_CAP``
     - [15:0] cycles after which a WQ entry starts a drain
     - 1024
   * - 0x0220
     - ``WATERMARK``
     - [5:0] ``HIGH``, [13:8] ``LOW`` (WQ entries)
     - 24 / 8 (large), 12 / 4 (small)
   * - 0x0224
     - ``SCHED_CFG``
     - [4:0] ``RANK_SWITCH`` (column commands before a rank switch),
       [11:8] ``LAT_RESERVE`` (RQ entries reserved for the latency class)
     - ``0x410``
   * - 0x0228
     - ``EPOCH``
     - [23:0] cycles per ACT-accounting epoch
     - 4096
   * - 0x022C
     - ``ZQ_INTERVAL``
     - [23:0] cycles between runs of the ZQ table
     - 262144
   * - 0x0230
     - ``SCRUB_INTERVAL``
     - [23:0] cycles between patrol-scrub lines
     - 4096
   * - 0x0234
     - ``CADENCE``
     - [15:0] cycles between cadence RFMs in timing-safe mode
     - 1560
   * - 0x0238
     - ``SAFE_ACT_CAP``
     - [7:0] ACTs per port and bank per cadence period in timing-safe mode
     - 8
   * - 0x023C
     - ``THROTTLE``
     - [15:0] ``FLOOR``, the lowest throttled ACT rate in ACTs per cycle,
       unsigned 0.16; [19:16] ``STEP``, the shift of one throttle step;
       [24] ``EN``
     - ``0x01020480``
   * - 0x0274
     - ``ROW_TURN``
     - [7:0] column commands the opener's hits may still take once another
       port waits for a turn at the bank, 0 for no turns (bank turns below)
     - 0

.. list-table:: Patrol-scrub status
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
     - reset
   * - 0x0260
     - ``SCRUB_ADDR0``
     - RO
     - [31:0] byte address bits 37:6 of the next line the scrubber of
       subchannel 0 enters
     - 0
   * - 0x0264
     - ``SCRUB_ADDR1``
     - RO
     - the same for subchannel 1 (its lines have address bit 6 set)
     - 1 (large build), 0 (small build)
   * - 0x0268
     - ``SCRUB_PASS0``
     - RO
     - [31:0] completed passes of subchannel 0, saturating
     - 0
   * - 0x026C
     - ``SCRUB_PASS1``
     - RO
     - the same for subchannel 1
     - 0

The timing-safe registers (0x0240 to 0x0258 and the slot table at 0x1400)
are listed under timing-safe mode.

The QoS fields (the per-port block below, ``CTRL.LAT_EN``, ``CTRL.LAT_PORT``
and ``SCHED_CFG.LAT_RESERVE``) may be written under traffic. A write is in
force in admission from the second ``clk`` cycle after the register file
takes it, which is before its APB access completes. What it does to a
deficit, a bucket level, a port above its cap and queued latency-class
entries is given under Writes under traffic in Admission and scheduling.

.. list-table:: Per-port QoS, port ``n`` at ``0x0400 + 0x20 * n``
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
     - reset
   * - +0x00
     - ``QOS_QUANTUM``
     - RW
     - [15:0] bytes added to the port's deficit per round
     - 256
   * - +0x04
     - ``QOS_BYTE_RATE``
     - RW
     - [15:0] bytes per cycle, unsigned 8.8 fixed point
     - ``0x2000`` (32)
   * - +0x08
     - ``QOS_BYTE_BURST``
     - RW
     - [15:0] bucket depth in bytes
     - 4096
   * - +0x0C
     - ``QOS_ACT_RATE``
     - RW
     - [15:0] ACTs per cycle, unsigned 0.16 fixed point
     - ``0xFFFF``
   * - +0x10
     - ``QOS_ACT_BURST``
     - RW
     - [7:0] bucket depth in ACTs
     - 32
   * - +0x14
     - ``QOS_QCAP``
     - RW
     - [6:0] ``RQ_CAP``, [13:8] ``WQ_CAP`` (entries of each subchannel queue)
     - the whole queue, ``0x2040`` (large), ``0x1020`` (small)
   * - +0x18
     - ``QOS_ACT_COUNT``
     - RO
     - [31:0] ACTs issued for this port, saturating
     - 0
   * - +0x1C
     - ``QOS_ABO_COST``
     - RO
     - [31:0] cycles of ABO recovery attributed to this port
     - 0

.. list-table:: ECC log, subchannel ``k`` at ``0x0800 + 0x40 * k``
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
     - reset
   * - +0x00
     - ``ECC_CE_COUNT``
     - RO
     - [31:0] corrected lines, saturating
     - 0
   * - +0x04
     - ``ECC_UE_COUNT``
     - RO
     - [31:0] uncorrectable lines, saturating
     - 0
   * - +0x08
     - ``ECC_CE_ADDR``
     - RO
     - [27:0] first corrected line as ``{rank, bg, bank, row, col}`` (bank
       group and bank as sent to the DRAM), [31] valid
     - 0
   * - +0x0C, +0x10
     - ``ECC_CE_SYND_LO``, ``ECC_CE_SYND_HI``
     - RO
     - syndrome bits 31:0 and 63:32 of that line
     - 0
   * - +0x14
     - ``ECC_UE_ADDR``
     - RO
     - as ``ECC_CE_ADDR``, for the first uncorrectable line
     - 0
   * - +0x18, +0x1C
     - ``ECC_UE_SYND_LO``, ``ECC_UE_SYND_HI``
     - RO
     - its syndrome
     - 0
   * - +0x20
     - ``ECC_CLEAR``
     - W1S
     - [0] clears the counts and both first-line logs
     - 0

.. list-table:: ACT governor
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
     - reset
   * - 0x0900
     - ``ACTGOV_SEL``
     - RW
     - [2:0] port, [3] subchannel, [9:4] bank as ``{rank, bg, bank}``
     - 0
   * - 0x0904
     - ``ACTGOV_COUNT``
     - RO
     - [15:0] ACTs of the selected port to the selected bank in this epoch,
       [31:16] the port's hot-bank maximum in this epoch
     - 0
   * - 0x0908
     - ``ABO_MAX_RANK``
     - RO
     - worst ACTs per rank between an alert at the device and the first RFM:
       [7:0] subchannel 0 rank 0, [15:8] rank 1, [23:16] subchannel 1
       rank 0, [31:24] rank 1
     - 0
   * - 0x090C
     - ``ABO_MAX_BANK``
     - RO
     - the same, per bank, laid out as ``ABO_MAX_RANK``
     - 0
   * - 0x0910
     - ``ABO_MAX_CLEAR``
     - W1S
     - [0] clears both maxima
     - 0
   * - 0x0914
     - ``ABO_COUNT``
     - RO
     - [15:0] alerts on subchannel 0, [31:16] on subchannel 1, each
       saturating
     - 0
   * - 0x0920 + 4 * n
     - ``THROTTLE_RATE``
     - RO
     - [15:0] ACT rate in force of port ``n``, unsigned 0.16
     - ``0xFFFF``

Init and ZQ tables
   The init table has 32 entries at ``0x1000 + 8 * n`` and the ZQ table 16
   entries at ``0x1100 + 8 * n``. Each entry is two RW words, reset 0.

   .. list-table::
      :header-rows: 1

      * - word
        - fields
      * - +0x0
        - [1:0] ``CMD`` (0 MRW, 1 MRR, 2 wait, 3 end), [5:4] ``RANK_MASK``
          (bit per rank; both subchannels), [15:8] ``MA``, [23:16] ``OP``
      * - +0x4
        - [23:0] ``WAIT`` cycles after the command before the next entry

   Writing ``INIT_CTRL.START`` while ``STATUS.PHY_READY`` is set releases
   ``dram_reset_n`` and runs the init table from entry 0 until an end entry
   or the last entry. ``START`` written while ``PHY_READY`` is low or while
   the sequence runs is ignored. The commands of one entry go subchannel by
   subchannel, lower rank first, each after its rank is claimed and closed.
   ``WAIT`` counts from the last command of the entry. An MRR entry waits for
   its data before the next command. ``STATUS.INIT_DONE`` and ``INT_STATUS.INIT_DONE`` are
   then set. With ``INIT_CTRL.ZQ_EN`` and ``INIT_DONE`` set, the ZQ table
   runs every ``ZQ_INTERVAL`` cycles. The first run falls due
   ``ZQ_INTERVAL`` cycles after both are set, and each later run
   ``ZQ_INTERVAL`` cycles after the previous run started. A run that is due
   starts once no other run is in progress (while the timing-safe mode is
   not off, also only in a REF window, as that mode describes). Its
   commands wait for their ranks' claims, the close of those ranks and any
   refresh that the refresh owner issues to them meanwhile, so the first
   commands of two runs can be closer together than ``ZQ_INTERVAL``. A
   table command is issued to every rank in its mask, in both subchannels.

   Claims are made per subchannel and rank, and every claim of a run is held
   to the end of the run. An MRW or MRR entry first claims the ranks of its
   mask that are in power-down or self-refresh. The claim wakes them (PDX or
   SRX), and a claimed rank enters neither state again until the run ends.
   Once none of the entry's ranks rests, the other ranks are claimed as well,
   so the entry's busy ranks are not held while its resting ranks wake (a rank
   that an earlier entry of the run claimed is still held). For example, with
   rank 0 of subchannel 0 busy and the other three ranks in self-refresh, an
   MRW to both ranks claims the three resting ranks, and rank 0 of subchannel
   0 is claimed only after the last of them has left self-refresh.

``STATUS.TRAFFIC_ON`` follows ``CTRL.TRAFFIC_EN``. ``CAPACITY`` reads back the
value written. MRR lines are not ECC-checked and never reach the ECC log.

``MRR_DATA`` (0x1200, RO)
   [7:0] data of the latest MRR, [12:8] table entry, [13] rank,
   [14] subchannel, [15] 1 for the ZQ table, [31] valid. Reset 0.

Admission and scheduling
------------------------

.. include:: qos.rst

Admission takes at most one request per subchannel per cycle. The
latency-class port (``CTRL.LAT_PORT`` with ``CTRL.LAT_EN``) has strict
priority within its byte-rate bucket. The other ports share by weighted
deficit round-robin with byte quanta (``QOS_QUANTUM``). Byte tokens are
debited at admission, ACT tokens when the scheduler issues an ACT for that
port's entry. An ACT token is reserved from the scheduler's pick on, so a
port never issues an ACT without one (token buckets above). A port with no
ACT token has its row misses held back in the scheduler while its row hits
still go. A miss that another port's entry waits on in its line's chain may
take its ACT on that port's token instead (token buckets above). Each port
may hold at most
``RQ_CAP`` and ``WQ_CAP`` entries of each subchannel queue, and
``LAT_RESERVE`` RQ entries are kept free for the latency-class port.

The scheduler issues FR-FCFS within the following rules: row hits before
misses, oldest first within a class, an entry older than ``AGE_CAP``
outranks row hits, and latency-class reads outrank every other entry. The
bus is in read mode or write-drain mode. A read is eligible when it waits
on no same-line entry and either hits the open row or can take its ACT,
which needs an ACT token due (Token buckets in the QoS rules) for its port
or for a port waiting on it, and no maintenance owner blocking ACTs on its
rank. A drain starts at the ``HIGH``
watermark, when no read is eligible, when a WQ entry is older than
``WR_AGE_CAP``, or when a WQ entry is the chain predecessor of a waiting
read.

The watermarks count only the WQ entries whose WR a drain can issue. An
entry is left out, and neither starts nor sustains a drain, while it waits
on a read (directly or through its chain), while its read-modify-write read
is still to return and merge, or while it misses and cannot take an ACT
because neither its port nor a port waiting on it has an ACT token due, a
maintenance owner blocks ACTs on its rank, or a same-line write
ahead of it is still queued. The read a WQ entry waits on is promoted. A
partial write or scrub whose read-modify-write read has not issued is not
counted either, but it starts and sustains a drain when it is older than
``WR_AGE_CAP`` or promoted, so that its read goes ahead of read hits.

A write miss that is neither promoted nor older than ``WR_AGE_CAP`` is also
left out while the row rules below hold it back for a read that cannot issue
in a drain. That is the case while ordinary reads (neither latency-class nor
promoted) hit the open row of its bank, no RQ entry is older than
``AGE_CAP`` and the bank is not being closed for a bank turn. It is also the
case while its bank is closed and owned by an aged read and the bank's last
row command was not a WQ entry's PRE. For example, in the small build 14
write misses to banks whose open rows are hit by queued reads start no
drain. The reads issue in read mode, and the writes are counted once no
queued read hits those rows.

A drain started at ``HIGH`` issues exactly ``HIGH - LOW`` writes and then
returns to read mode, unless another of the drain rules above keeps it
going. Writes admitted during the drain do not lengthen it. It ends earlier
when no more than ``LOW`` counted writes are left, for example because the
port of the remaining writes has run out of ACT tokens or because new reads
hit the open rows of their banks. With no new write arriving, ``LOW`` writes
stay queued. For example, the large build at reset drains from 24 queued
writes to 8 with 16 WRs, and it also returns to read mode after 16 WRs while
ports keep the write queue full.

Writes admitted as fast as a drain issues them would start each drain right
after the last, before the first RD after a drain has passed ``T_WTR_L``.
So after a drain, while an eligible read is older than ``AGE_CAP``, the
``HIGH`` watermark starts no drain until a read has issued its RD in read
mode or no read is eligible. The other drain rules still apply.

A row miss that is not urgent (not older than its age cap, not latency-class
and not promoted) does not precharge a bank while a queued entry hits the
bank's open row. In a drain while an RQ entry older than ``AGE_CAP`` waits,
a WQ entry that misses counts only the hits that can issue in the drain,
which are WQ entries and latency-class or promoted reads. The other read
hits cannot issue until the drain ends. If they kept the row open, the
drain's writes to that bank would wait for ``WR_AGE_CAP`` with the bus held
in the drain, and the aged read would wait with them. For example, when a
drain's writes miss in a bank whose open row only ordinary reads hit and an
aged read waits elsewhere, the writes close the row and issue, and the reads
open it again in read mode. Without an aged read the hits keep their row.

The oldest aged read of a bank (older than ``AGE_CAP``, ordered by admission)
owns that bank. Once it is a row miss, younger reads to the bank get no
column command and no ACT, and its PRE goes as soon as tRTP or tWR allow,
followed by its ACT and RD. An aged miss does not close a row that an older
aged read still hits, so older aged reads of the bank go first. Latency-class
and promoted entries keep their priority over the owner, and writes in a
drain keep the drain's rules. The one exception is the ACT. A write that is
neither promoted nor older than ``WR_AGE_CAP`` does not open a closed bank
whose owner misses, so a drain cannot open another row between the owner's
PRE and its ACT. A bank whose last row command was the PRE of a WQ entry is
exempt, because the owner cannot open it before the drain ends. A read whose
port has no ACT token owns no bank, so a throttled port never stops another
port's hits.

A WQ entry that is the chain predecessor of a waiting read takes that read's
priority. Its ACT still needs a token of its own port or of a port waiting
on it, like any other miss. Promotion does not exempt it from the hold,
because a throttled port could then escape its ACT limit by reading back its
own held writes.

Each bank has at most one latency-class reservation. It is held by the
oldest latency-class read queued for the bank (in admission order) while
that read's own port has an ACT token, and the read keeps it while it waits
on a same-line predecessor. The reservation passes to the next latency-class
read of the bank once the holder's RD is on the command slots. A pick that
the issue stage drops leaves the reservation where it was. Only the holder
may PRE or ACT a reserved bank. A holder that misses closes the open row and
opens its own, which is the row of its whole chain, so its predecessors then
issue as row hits and its RD follows them. Every other entry, younger
latency-class reads and their chains included, gets no PRE or ACT on the
bank until the reservation has passed on. Row hits of other entries to the
open row still go while the holder hits it too, but once the holder misses
no other entry gets a column command on the bank, so the holder's PRE
follows the last column command by ``T_RTP`` or ``T_WRP``. For
example, take latency-class reads A and B to rows 10 and 11 of one bank,
each queued behind another port's write of its own line, with B's write the
older one. A holds the bank, opens row 10, and its write and then A issue.
Only then does B close row 10 and open row 11 for its write and its RD.

A latency-class read that hits the open row keeps the row while it waits on
a same-line predecessor, so its RD follows the predecessor's column command
with the row still open. An ordinary (not urgent) refresh does not start on
a bank that holds an open row a latency-class read hits. A read that a WQ
entry waits on is promoted to the latency class's rank in the pick and may go
during a drain. Promotion is inherited along a line's chain: the
predecessor of a latency-class read or of a promoted entry is promoted too,
one link per cycle. So a latency-class read never waits behind
an ordinary entry of its own line.

A write waits while a latency-class read of its rank hits and can issue,
because each write would push the read's ``T_WTR_*`` out again. A promoted
write to a reserved bank whose holder waits on its chain at the open row is
exempt. Such a write also takes the holder's age in the pick, so reads
younger than the holder get no column command while it is ready.

No queued entry precharges a bank without a reservation while a
latency-class or promoted entry that hits its open row can issue. Without
this rule an urgent miss to another row of the bank can close the row
between the promoted entry's ACT and its column command, again and again.

Within the row-hit class the pick prefers the rank of the last column
command and switches rank only when that rank has no eligible hit or after
``RANK_SWITCH`` column commands.

Bank turns between ports
   Age order alone does not protect one port from another at a shared bank.
   When port 0 keeps reads to two rows of one bank queued, its hits to the
   open row go first, then its older misses to the other row, and another
   port's miss to that bank waits until it is older than ``AGE_CAP``. So each
   bank remembers the port of its last ACT (the opener), and a miss of another
   port can wait for a turn at the bank.

   A miss waits for a turn only if, apart from the turn, it could take its ACT
   now. It must be a read in read mode, a write in a drain or the read of a
   partial write, with no pending same-line predecessor, on a rank that no
   maintenance owner has claimed, at a bank that no latency-class read
   reserves, and its port must have an ACT token. A port waits at one bank at
   a time, the lowest-numbered bank where it qualifies, because one token pays
   for one ACT. A scrub's ACT has no port, so no turn waits at a bank a scrub
   opened until its next ACT.

   While a turn waits and the opener also has a miss queued at the bank (the
   hammer case), the opener's hits to the open row get at most ``ROW_TURN``
   more column commands. Then no ordinary column command goes to the bank and
   any ready miss may close it, even though hits are still queued. A port that
   only sends hits to its open row keeps it. The opener gets no ACT at the
   bank until a waiting port has had its ACT. When several ports wait, the
   next one after the opener in port order takes the bank (after port 7 comes
   port 0), and since the port that takes the ACT becomes the opener, the
   waiting ports follow in round-robin order. For example, with port 5 the
   opener and ports 0, 2 and 6 waiting, the ACTs go to ports 6, 0 and 2, and
   port 5's own miss comes last. A port that does not wait at the bank is not
   held back, and if it takes the ACT it becomes the opener.

   A turn lapses when the bank has been closed for ``ceil(T_RP / 8) + 4``
   cycles (19 at reset) without the turn's ACT, for example because the
   four-ACT window holds it back. No turn then waits at that bank until its
   next ACT, and the bank opens in age order again.

   Latency-class reads, promoted entries and entries older than their age cap
   are never held back by a turn, so the aged owner and the latency-class
   reservation work as above. A bank is not closed for a turn while an entry
   older than its age cap hits the open row. Writes in a drain follow the
   drain rules, and a turn only decides which port's write takes the ACT.
   Turns are off while ``CTRL.TIMING_SAFE`` is set, because the slots already
   separate the ports.

   The hits are counted on the column slot from the third cycle after the
   waiting miss is queued, and the count runs until the next ACT at the bank.
   A turn that a maintenance claim, a drain or a lost ACT token interrupts
   therefore closes the bank as soon as it waits again. The close is decided
   three picks ahead, so when the opener has enough hits queued at least
   ``ROW_TURN - 3`` of them issue.
   Every value of ``ROW_TURN`` is legal. A value of 0 turns the rule off, and
   1 and 2 act as 3. A write to ``ROW_TURN`` applies from the next cycle, also
   to a turn that already waits. No status register shows the turns.

   ``ROW_TURN`` resets to 0 because no value we measured helps the hammer use
   case on every seed. The table gives the lowest share of ports 1 to 7 (their
   bandwidth under the hammer against the same streams with port 0 sending
   row hits) in the large build, measured with ``make test`` on
   ``top/large/top_abo::hammering_tenant_deep_attacker`` and its seeds 1 to 3
   with the reset value set to each figure. The target is 85%. In the row for
   0 the base case was measured with the rule in place, and the seeds on the
   scheduler before turns were added, which ``ROW_TURN`` 0 leaves unchanged.
   Turns raise the share of the base case at 8 but lower it on every seed,
   and we have not yet found where the seeds lose it.

   .. list-table:: Lowest victim share against ``ROW_TURN``
      :header-rows: 1

      * - ``ROW_TURN``
        - base case
        - seed 1
        - seed 2
        - seed 3
      * - 0 (no turns)
        - 76.1%
        - 69.3%
        - 75.0%
        - 65.1%
      * - 4
        - 65.1%
        - 42.6%
        - 49.3%
        - 58.7%
      * - 8
        - 78.6%
        - 51.1%
        - 68.4%
        - 54.1%

   .. list-table:: Outcome of the turn rule
      :header-rows: 1

      * - case at a bank opened by port A
        - outcome
      * - port B misses, A has hits and a miss queued
        - at most ``ROW_TURN`` more hits of A, then B's ACT, then A's miss
      * - port B misses, A has only hits queued
        - A keeps the row (B waits for the hits to end or for ``AGE_CAP``)
      * - A's miss is older than B's, no hits queued
        - B's ACT first, A's ACT next
      * - ports B, C and D miss
        - ACTs in port order after A, A's own miss last
      * - B's write in read mode below ``HIGH``
        - no turn
      * - B's read waits on A's read of the same line
        - no turn, A's read and then B's read issue in order
      * - B has no ACT token
        - no turn
      * - B misses at several banks
        - B waits at one bank at a time
      * - B misses at every bank, the other ports send only hits
        - no row is cut, B's misses issue once older than ``AGE_CAP``
      * - B's ACT does not follow within the lapse
        - turn lapses, bank opens in age order
      * - A's miss is latency-class, promoted or aged, or A's write is aged
        - A's entry goes first as without turns
      * - ``CTRL.TIMING_SAFE`` set
        - no turns

Issue bound
   With the reset settings (``LAT_EN`` clear) and no alert, an RQ entry issues
   its RD at most ``AGE_CAP + 320`` cycles (832) after its insert, plus one
   bank cycle (24 cycles) for each older aged RQ entry to the same bank.
   Once the entry is older than ``AGE_CAP`` it outranks row hits, and once
   the older aged reads of its bank have gone it owns the bank. Younger
   hits to its bank are then held back, so only older aged entries,
   promoted writes, drain writes and maintenance go first. The remaining
   time is the close of the open row after its last column command
   (``ceil(T_WRP / 8)``, 12 cycles), ``T_RP`` and ``T_RCD`` (15 and 7),
   three pick stages for each of PRE, ACT and RD
   (9), one write drain in front of each of the three commands (each at most
   ``HIGH - LOW`` writes plus the ``T_WTR_L`` and ``T_RTW`` turnarounds, 30
   cycles, so 90), and up to two REFab with their close (91 each, 182). That
   is 315 cycles, rounded up to 320. The drain term holds because a drain
   from ``HIGH`` ends after ``HIGH - LOW`` writes however fast writes are
   admitted, because while the entry is aged the next drain from ``HIGH``
   waits for a read's RD in read mode, where the entry outranks the other
   reads, and because, once the entry is aged, a drain's writes do not wait
   on read hits that cannot issue in the drain. Writes that cannot be issued
   are not counted toward the watermarks, so they cannot hold a drain. A WQ
   entry is written at most ``WR_AGE_CAP + 320`` cycles (1344) after its
   insert, because a drain starts at the latest when
   it passes ``WR_AGE_CAP`` and the same terms follow. Bank turns leave both
   bounds as they are. A turn never holds back an entry older than its age
   cap, a bank is not closed for a turn while such an entry hits its row, and
   a turn's ACT takes the place of an ACT the opener would otherwise have
   had. The bound is derived, not proved.

   Seen at the ports and the command slots, with the port's other requests
   to that subchannel already issued (its previous RD, or its previous WR,
   on the command slot), the starvation bounds add up as follows. The port
   front end (split, decode and FIFO) takes 6 cycles, admission takes the
   cycles of the admission bound (Starvation bound above, 58 in the large
   build and 10 in the small build for a port at quantum 64 with the others
   at reset, one more with the patrol scrubber running), and the insert one more. So an AR handshake is followed by its
   RD within 6 + 58 + 1 + 832 = 897 cycles in the large build and 849 in the
   small build. A full write is answered with B at admission, within
   6 + 58 + 1 = 65 and 17 cycles of its last W beat (the last cycle for the
   B response), and its WR follows within 1344 cycles of B. A port whose
   earlier requests are still queued is admitted as soon as the queue has
   room beyond the reserve, which the bound does not cover.

Reservation progress
   Only the holder's chain keeps a reserved bank's row: the holder's own hit
   while it waits on its predecessors, and the hits of those predecessors.
   Hits of other latency-class reads and of promoted entries never hold back
   the holder's PRE. For example, with row 5 of a bank open and latency-class
   reads to row 5 arriving every other cycle, a holder for row 9 closes the
   row after the hits already picked and opens row 9.

   While a bank keeps the same holder, a command of the holder's chain
   reaches the command slots within 64 counted cycles of the previous one,
   or of the cycle in which the holder took the bank. The chain's commands
   are the holder's own PRE and ACT and the column commands of the entries
   of the holder's line. A cycle is not counted while a maintenance owner
   blocks ACTs on the holder's rank (ABO recovery, refresh, catch-up REFsb,
   table or power), while a rank-wide timer of that rank runs (``T_RFC``,
   ``T_RFCSB`` or ``T_RFM``), while no RDQ credit is free, or in timing-safe
   mode. So a refresh or a recovery in the chain's way adds its own length
   to the bound.

   With the reset timing values a step of the chain waits for at most one
   row or turnaround rule, the longest being ``T_RP`` (15 cycles), with the
   close of the open row (12), ``T_WTR_L`` (12) and an RMW read's data at
   ``RDLAT`` plus its merge below it. Three pick stages (3), one ``T_FAW``
   window (4) and the switch into a drain with ``T_RTW`` (3) come on top,
   and so does one column command for each older latency-class read that
   the pick takes first (32, the reads one port can have outstanding). That
   is 57 cycles, rounded up to 64. The bound is derived, not proved, and an
   assertion checks it in every simulation of the scheduler.

Latency-class budget
   The 120 cycles of the latency-class target (Targets) count, in both
   refresh modes, one refresh that was already claimed when the read was
   queued, with its close and its ``T_RFC`` (REFab) or ``T_RFCSB`` (REFsb).
   A refresh below the urgent level that comes later waits for the holder
   (Refresh), so it is not in the budget. The ABO recovery is the ``R`` term
   of the target. The budget holds across a change of ``CTRL.REFSB_MODE``
   written at any time, inside a recovery included, because the refreshes
   owed at the change take the latency-class hold like any other refresh
   below the urgent level (refresh mode change).

Maintenance claims
   An owner's ACT block raised in cycle ``c`` stops ACTs on the slots from
   ``c + 1``. A refresh requested without a claim is never given a PREab
   and waits for its banks to be closed. The only such request is a
   catch-up REFsb, which is urgent and is handled as described under
   refresh. The ABO claim closes its ranks from the cycle after the drain's
   last column pick, so the PREab is driven after the window's last column
   command (ALERT_n and ABO).

Timing-safe mode
   While the mode is on, neither this arbiter nor the FR-FCFS pick is used.
   Admission and scheduling then follow the fixed-service schedule described
   under timing-safe mode.

ACT governor
   Per subchannel the governor counts ACTs per port and bank in an epoch and
   keeps a running hot-bank maximum per port, updated on each ACT. An ACT
   counts in the epoch that holds the cycle two cycles after it is driven,
   and the counters saturate at 0xFFFF. The maximum of the previous complete
   epoch is kept too. An ACT driven in cycle ``t`` is in the maxima from
   cycle ``t + 4`` on. Epochs run back to back from the end of the
   ``clk``-domain reset, each ``EPOCH`` cycles long. A write of ``EPOCH``
   applies to the epoch in progress, which ends at once if it has already run
   that long.

   Attribution. Each alert seen on a subchannel (each ``ABO_COUNT`` step) is
   one ABO. Its recovery time runs from the cycle ``a`` in which ``alert_n``
   is first seen low to the cycle before the ACT gate opens, which is cycle
   ``a`` plus every following cycle with ``STATUS.ABO_ACTIVE`` set. A new
   alert seen during a recovery (after the RFMs, with ``alert_n`` high in
   between) ends the previous ABO's time in the cycle before it and starts
   its own. The time is added to ``QOS_ABO_COST`` of every port charged for
   the ABO, within two cycles after it ends. A port is charged when its
   hot-bank count on that subchannel is at least half of the highest count
   of any port there and is not zero. A port's count is the larger of its
   running and its previous epoch's maximum, taken in cycle ``a + 1``, so an
   alert just after an epoch boundary is charged to the port that built the
   hot row and not to ports that only started the new epoch. For example,
   with counts 40 (port 0, previous epoch), 21 and 19 (ports 1 and 2,
   current epoch), ports 0 and 1 are charged. Costs saturate at
   2\ :sup:`32` - 1 and are attributed whatever ``THROTTLE`` holds.

   Throttling. Every port has a throttled ACT rate, 0xFFFF after reset. The
   rate in force, which fills the port's ACT bucket and reads in
   ``THROTTLE_RATE``, is the smaller of the throttled rate and
   ``QOS_ACT_RATE``, so throttling never raises a rate. Each ABO charged to
   the port sets the throttled rate to the rate in force shifted right by
   ``THROTTLE.STEP``, but not below ``THROTTLE.FLOOR``. Two ABOs charged in
   one cycle (one per subchannel) shift it twice. Each epoch that ends with no
   ABO charged to the port since the previous epoch end shifts the throttled
   rate left by ``STEP``, up to 0xFFFF, so the rate in force climbs back to
   ``QOS_ACT_RATE``. A throttled rate of 0, which ``FLOOR`` 0 allows, is
   shifted as if it were 1 (with ``STEP`` 15 it climbs 0, 0x8000, 0xFFFF).
   The rate in force changes at most eight cycles after the alert is seen, and an ABO whose change lands in the last cycle of an epoch
   counts in that epoch. With ``THROTTLE.EN`` clear or ``CTRL.TIMING_SAFE``
   set every throttled rate returns to 0xFFFF, so the rate in force is
   ``QOS_ACT_RATE``.

   The reset values meet the hammering use case. A port alternating two rows
   of one bank activates once per ``T_RC`` (0.048 ACT per cycle), and with
   alert threshold 32 it raises an alert every 64 ACTs. Three charged ABOs
   take it from 0xFFFF through 0x3FFF and 0x0FFF to the floor 0x0480 (0.0176
   ACT per cycle), where an alert comes every 3641 cycles (9.1 us) or later.
   The floor sits below the 0.024 ACT per cycle that a recovery of 0.45 to
   0.76 us would allow, because with two RFMs on each of two ranks a
   recovery stalls the subchannel for about 350 cycles (0.88 us), and a port
   with few reads in flight loses nearly all of its bandwidth on that
   subchannel for the whole stall. The reset ``EPOCH`` of 4096 cycles is
   longer than the alert period at the floor, so every epoch of a hammering
   port holds a charged ABO and its rate stays at the floor. Software that
   shortens ``EPOCH`` below that period, or lowers ``FLOOR`` until the period
   exceeds ``EPOCH``, lets the rate step back up between alerts.

   Measured Max. ``ABO_MAX_RANK`` and ``ABO_MAX_BANK`` hold, per subchannel
   and rank, the worst number of ACTs driven to the rank, and to any one of
   its banks, from cycle ``a - ALERT_LAT`` (the cycle the device drove
   ``ALERT_n``) up to the rank's first RFMab of the recovery, over every
   alert since the last ``ABO_MAX_CLEAR``. A rank that gets no RFMab (it is
   in self-refresh) is not updated. The figures saturate at 255 and are
   updated within 18 cycles after the rank's first RFMab. A clear removes the
   windows whose figures were updated before it, so a window whose first
   RFMab came up to 18 cycles before the clear can still count after it.
   Because no ACT is
   driven from ``a + 5`` until the RFMs complete, every ACT counted lies in
   the window ``W`` of the ALERT_n rule, and the figures are bounded by

   .. math::

      \mathrm{rank} \le \min\left(\left\lceil \frac{W}{T_{RRD\_S}} \right\rceil,
      4 \left\lceil \frac{W}{T_{FAW}} \right\rceil\right), \qquad
      \mathrm{bank} \le \left\lceil \frac{W}{T_{RC}} \right\rceil

   With the reset values (``ALERT_LAT`` 2, ``W`` = 56 tCK, ``T_RRD_S`` 8,
   ``T_FAW`` 32, ``T_RC`` 167) the bounds are 7 ACTs per rank and 1 per bank.

Timing-safe mode
----------------

In timing-safe mode the service a port gets depends only on time, on that
port's own requests and on other ports' requests to the lines it shares with
them. Each subchannel runs a fixed-service schedule: demand
traffic goes in a frame of slots that software lays out in a slot table, and
refresh and cadence RFMs go in maintenance windows at fixed times. A slot
belongs to one port. If that port has nothing to send, the slot stays idle
and no other port may use it. Admission, queue space and read return are
split by port in the same way, so a tenant that hammers cannot move another
tenant's latency by a cycle. The timer below is what everything is measured
against.

Mode timer
   ``tau`` counts ``clk`` cycles from the first cycle in which
   ``SAFE_STATUS.STATE`` reads on (``tau = 0``). Subchannel 1 runs its frame
   and windows on ``tau - 1``, one cycle behind subchannel 0, so its read
   data never reaches a port in the same cycle as a line from subchannel 0.
   All times below are cycles in which a command is driven on the
   command-slot interface of subchannel 0.

Registers
~~~~~~~~~

The mode's registers are RW unless marked, and software may change them only
while ``SAFE_STATUS.STATE`` is off. ``CADENCE`` (0x0234) is the period of the
RFM windows and ``SAFE_ACT_CAP`` (0x0238) the ACT cap described below.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
     - reset
   * - 0x0240
     - ``SAFE_FRAME``
     - RW
     - [7:0] ``SLOT_LEN``, the slot length ``L`` in cycles (2 to 255),
       [23:16] ``FRAME_SLOTS`` (1 to 128; 0 and larger values act as 128)
     - ``0x00110005``
   * - 0x0244
     - ``SAFE_LEAD``
     - RW
     - [7:0] ``LEAD``, cycles from a window's start to its claim
     - 40
   * - 0x0248
     - ``SAFE_REF_WIN``
     - RW
     - [15:0] ``OFFSET`` of the first REF window, [31:16] ``LENGTH`` of
       every REF window, both in cycles
     - ``0x00800040``
   * - 0x024C
     - ``SAFE_RFM_WIN``
     - RW
     - [15:0] ``OFFSET`` of the first RFM window, [31:16] ``LENGTH``
     - ``0x01900160``
   * - 0x0250
     - ``SAFE_STATUS``
     - RO
     - [1:0] ``STATE`` (0 off, 1 entering, 2 on, 3 leaving),
       [5:4] ``CONFIG_ERR`` per subchannel, sticky
     - 0
   * - 0x0254
     - ``SAFE_ENTRY``
     - RO
     - [23:0] cycles the last entry took from leaving off to on, saturating
     - 0
   * - 0x0258
     - ``SAFE_CLEAR``
     - W1S
     - [0] clears ``CONFIG_ERR``
     - 0
   * - 0x1400 + 4 * s
     - ``SAFE_SLOT[s]``
     - RW
     - slot ``s`` (0 to 127): [2:0] ``OWNER`` port, [5:4] ``DIR`` (0 idle,
       1 read, 2 write, 3 idle), [10:8] ``BG``, [12] ``RANK``
     - 0

An owner outside the build, or rank 1 in a build with one rank, makes the
slot idle. 0x025C is reserved and returns ``PSLVERR``.

Entry and exit
~~~~~~~~~~~~~~

Software enters the mode by setting ``CTRL.TIMING_SAFE`` once
``STATUS.INIT_DONE`` is set, and leaves it by clearing the bit. The mode
moves through four states.

.. list-table::
   :header-rows: 1

   * - state
     - entered when
     - what runs
   * - off
     - reset, or leaving completes
     - normal admission and FR-FCFS scheduling
   * - entering
     - ``TIMING_SAFE`` is set while off
     - admission stopped, the queues drain under normal scheduling with
       refresh running and ACT-token holds kept, pull-ins off, and once a
       subchannel's queues are empty its slot engine closes every open row
   * - on
     - the queues are empty, every bank is closed, every rank's refresh debt
       is zero or below, no alert recovery runs, no rank is in power-down or
       self-refresh, and ``ceil(T_RFC / 8) + 16`` cycles have passed since
       the last refresh
     - the fixed-service schedule
   * - leaving
     - ``TIMING_SAFE`` is cleared while on
     - admission stopped, the frame and the windows go on until the queues
       are empty or ``FRAME_SLOTS`` slots in a row have started without
       choosing a request, no slot has a command left to drive, no window
       is open, pending or due, and the last slot read has returned
   * - off
     - leaving completes
     - normal scheduling, which also serves any request still queued, and
       refresh with postpone and pull-in again

The drain leaves rows open under the open and adaptive page policies. Entry
closes them with one PRE per open bank, at most one per cycle, and a PRE
that is not legal yet is tried again in a later cycle. The first slots
therefore find every bank closed. A slot that has not chosen its request
when leaving completes is dropped, so no slot command is driven once
``STATE`` reads off.

These PREs never hold up maintenance. A rank in power-down keeps its open
rows until its PDX has been driven, a rank that a refresh, table run, power
or alert owner is closing is left to that owner's PREab, and a maintenance
command that is ready goes ahead of the next PRE. For example, a rank that
entered power-down with rows open is woken at once when ``TIMING_SAFE`` is
set, and its refreshes and the close of its rows follow as for an awake rank.

Clearing ``TIMING_SAFE`` while entering returns to off at once. Setting it
again while leaving has no effect until off is reached. Because no refresh
is postponed while the mode is on and the first REF window comes within one
``T_REFI`` of entry (rules for the windows), the debt never rises above one. Entry is
not a timing commit, because a commit blocks ACTs before the queues are
empty and would never finish.

The entry drain is bounded by the slowest port's ACT rate. A port ``p`` with
``QOS_ACT_RATE`` ``r_p`` (ACTs per cycle) and ``E_p`` queued entries over all
subchannels needs at most ``E_p / r_p`` cycles of ACT tokens, and every entry
needs at most one ACT. Without alerts the entry takes at most

``D = max(max_p ceil(E_p / r_p), Q * ceil((T_RCD + T_WRP + T_RP) / 8)) * 9 / 8 + (POSTPONE + 2) * NUM_RANKS * ceil(T_RFC / 8) + 256``

cycles, where ``Q`` is the RQ plus WQ depth of one subchannel and the factor
9/8 covers refresh during the drain. Each alert adds one recovery. For
example, a port throttled to 0.024 ACT per cycle (``QOS_ACT_RATE``
``0x0625``) with 32 reads and 16 writes queued in each of two subchannels
gives ``ceil(96 / 0.024) = 4000``, so ``D = 4500 + 10 * 2 * 64 + 256 =
6036`` cycles with the reset timing values. ``SAFE_ENTRY`` holds the
measured figure.

Slots
~~~~~

The frame is the slot table's first ``FRAME_SLOTS`` entries, repeated. Slot
``j`` of the mode uses entry ``j mod FRAME_SLOTS`` and starts ``L`` cycles
after slot ``j - 1``. The first slot starts at ``tau = 8``. A slot that falls
due while a window is open starts when the window closes and keeps its own
table entry, and the frame carries on with the next entry. In a slot that
starts in cycle ``t`` the owner's chosen request gets:

.. list-table::
   :header-rows: 1

   * - command
     - cycle
     - phase
   * - ACT
     - ``t``
     - 0
   * - RD or WR
     - ``t + C``, with ``C = ceil(T_RCD / 8)``
     - 2
   * - PRE
     - ``t + P``, with ``P = C + ceil((T_WRP + 2) / 8)``, or ``t + P + 1``
       when another slot starts in cycle ``t + P``
     - 0

The interface has no RD or WR with auto-precharge, so the slot engine issues
a plain RD or WR and a PRE at a fixed time. That needs no change to the
command-slot interface or to the device model's rules, and one PRE offset for
both directions keeps the PREs of two slots out of one cycle. Row commands go
at phase 0 and column commands at phase 2, so the two commands of one cycle
never meet on the CA bus.

The candidates of a slot are the owner's entries in this subchannel and the
heads of the line chains on which an entry of the owner waits (Lines shared
between ports). The chosen request is the oldest candidate that
matches the slot's rank and bank group, is not waiting on a predecessor of
the same line, and is not to a bank on which the owner has reached its ACT
cap. An entry of the owner takes part if it is queued in cycle ``t - 3``. An
owner that holds no ACT token in cycle ``t - 3`` has no candidate in the
slot, exactly as if every bank were capped. Its token is reserved from that
cycle on through the same path as for a pick in normal operation, and the
ACT is debited to the owner, whatever port the chosen entry belongs to. A
read slot takes reads and the reads of read-modify-write entries (partial
writes), and when the owner has both waiting they take turns, starting with
a read. A write slot takes writes whose data is complete, so the merged write
of a partial write goes in a later write slot. If no entry qualifies, the
slot is idle. Row hits play no part: every slot opens and closes its own
row.

Nothing limits the addresses a port may send in the mode, and with
``HASH_EN`` any address can land in any bank group. A request whose rank and
bank group no slot of its port names is never chosen while the mode is on.
It keeps its entry in the port's share of the queue. When the mode is left,
the frame goes on until ``FRAME_SLOTS`` slots in a row have started without
choosing a request, and the request is served by normal scheduling after
off. A write of this kind has its B response at admission as usual, but its
data reaches the DRAM only after exit. For example, with the example table
below, a write of port 0 to bank group 1 waits in the WQ until ``STATE``
reads off.

A slot command that is not legal at its fixed cycle and phase is not driven,
and ``CONFIG_ERR`` of the subchannel is set. An ACT to a bank whose row is
still open is one such command. When the ACT is not driven the slot's RD or
WR and PRE are not driven either and the request stays queued. While an
alert blocks ACTs on the rank, slot commands are dropped in the same way
without ``CONFIG_ERR``. The block counts in the cycle before the command's
fixed cycle, because an ACT block raised in cycle ``c`` stops slot ACTs from
``c + 1``. A slot whose ACT falls in the first cycle after the block has
lifted is therefore dropped, also without ``CONFIG_ERR``. After a
configuration error the mode's claims no longer hold, and software should
leave the mode and correct the table.

Rules for the table
   With ``C`` and ``P`` as above, and with each rule applied across the end
   of the frame as well, software must keep to these rules. The timing
   checker still checks every command, so a breach shows as
   ``CONFIG_ERR``, never as a timing violation.

   * ``8 * L`` is at least ``T_RRD_S``, ``T_CCD_S_RD``, ``T_CCD_S_WR``,
     ``T_FAW / 4``, and ``T_RANK`` when the table names both ranks.
   * ``P + 2 <= 16 * L`` (at most 16 slots in flight).
   * Two slots that name the same rank and bank group start at least
     ``P + 1 + ceil(T_RP / 8)`` cycles apart.
   * A read slot starts at least ``ceil(T_WTR_S / 8)`` cycles after the last
     write slot of the same rank, and a write slot at least
     ``ceil(T_RTW / 8)`` cycles after the last read slot. Idle slots fill
     these gaps, so a frame with its reads and writes in two runs pays each
     turnaround once.

   With the reset values ``C = 7`` and ``P = 19``, so one bank group may
   come back after 35 cycles, and the read-to-write and write-to-read gaps
   are 2 and 9 cycles. For example, with ``L = 5`` and two ports on one
   rank, slots 0 to 7 read bank groups 0 to 7, slots 8 to 15 write bank
   groups 0 to 7, slot 16 is idle, and the owner alternates between ports 0
   and 1. The idle slot gives the 10 cycles the write-to-read turnaround
   needs at the end of the frame, and each bank group comes back after 9
   slots (45 cycles).

   Note that ``CTRL.REFSB_MODE`` must be clear while the mode is on, because
   the REF windows issue REFab.

Lines shared between ports
~~~~~~~~~~~~~~~~~~~~~~~~~~

Entries of one line keep their admission order whatever their ports
(Line order in the queues), so an entry of port ``p`` can wait on a head
that belongs to another port. The slots of ``p`` serve such a head. The
head of every chain in which an entry of ``p`` waits is a candidate in the
slots of ``p`` under the rules for the owner's own entries, so it must suit
the slot's direction, its ACT goes on the token of ``p`` and counts toward
the ACT cap of ``p``. The head's own port still serves it in its own slots,
and it goes in whichever slot takes it first. The ports waiting on an entry
are gathered back along its chain one link per cycle, so a head takes part
in a slot of ``p`` if an entry of ``p`` that waits ``k`` links behind it is
queued in cycle ``t - 3 - k``. A chain of one port's entries alone is
served only in that port's slots.

For example, port 1 has ``QOS_ACT_BURST`` 0 and ``QOS_ACT_RATE`` 0 and reads
line ``X``, and port 0 then writes ``X`` and reads it. Once port 0's write
is queued, port 1's read goes in the next read slot of port 0 that names the
rank and bank group of ``X``, and its ACT is debited to port 0. Port 0's
write follows in one of its write slots and its read in a later read slot.
Port 1's requests to lines that no entry of port 0 waits on stay queued
until port 1 has tokens again, so an empty ACT bucket holds its own port's
requests and no others.

Ports that share no line never move each other's commands by a cycle.
On a shared line the slots of each port can take the other's heads, so
queue order between the ports matters there, and every slot command
still goes at its fixed cycle. A head of a kind for which ``p`` has no
slot at that rank and bank group waits for a slot of its own port, and
so does everything behind it. For example, when port 0 owns only read
slots at a bank group, a write of port 1 that port 0's read waits on
there needs a token of port 1.

Windows
~~~~~~~

REF window ``n`` opens at ``tau = SAFE_REF_WIN.OFFSET + n * T_REFI`` and RFM
window ``n`` at ``tau = SAFE_RFM_WIN.OFFSET + n * CADENCE``, for ``n`` from
0. A window open from cycle ``W`` stays open until ``W + LENGTH``. No slot
starts while a window is open, and slots that started before ``W`` finish
their RD or WR and PRE. At ``W + LEAD`` the window claims every rank (no ACT,
close every bank) and then issues its commands through the maintenance path:
a REF window one REFab to each rank, lower rank first, and an RFM window
``CTRL.RFM_COUNT`` RFMab to each rank, with the ranks interleaved. A window
that falls due while the other kind is open opens when that one closes and
sets ``CONFIG_ERR``. If its commands are not all issued by ``W + LENGTH``
the window stays open until they are, and ``CONFIG_ERR`` is set too.

Postpone and pull-in are off while the mode is on. The refresh debt keeps
counting and each REFab pays one as usual. During an ABO recovery a critical
rank also takes its REFab outside the windows, as ALERT_n and ABO describes. While ``STATE`` is not off, a ZQ
table run that falls due waits until every subchannel has a REF window open
with its REFab issued, and then runs in that window. The window stays open
until the run ends, so the run must fit in ``LENGTH`` to avoid
``CONFIG_ERR``. Entry waits for a run already under way. No other MRW or MRR
is issued while the mode is on.

Rules for the windows
   * ``LEAD >= P + 1 + ceil(T_RP / 8)``, so the last slot's PRE and tRP
     are over before the claim.
   * A REF window's ``LENGTH >= LEAD + 16 + ceil(T_RFC / 8)`` plus its ZQ
     run. An RFM window's ``LENGTH >= LEAD + 16 + N * ceil(T_RFM / 8) +
     2 * NUM_RANKS``, with ``N`` the RFMs per rank.
   * ``CADENCE`` is a whole multiple of ``T_REFI``, and each RFM window
     lies between two REF windows, so no two windows ever overlap.
   * ``SAFE_REF_WIN.OFFSET`` plus the REF window's ``LENGTH`` is at most
     ``T_REFI``, so the first REF window pays the tick that can follow entry
     before the next one comes. With a later first window a rank's timer
     can tick twice before its first REFab in the mode, and with
     ``POSTPONE`` 1 the debt would reach two.

   With the reset values a REF window is 128 cycles every 780 and an RFM
   window (two RFMs per rank, two ranks) 400 cycles every 1560, from
   ``tau = 352``. Windows then take 42% of the time.

Around the scheduler
~~~~~~~~~~~~~~~~~~~~

Admission
   Port ``p`` is admitted only in cycles with ``tau mod NUM_PORTS = p``, at
   most one request per subchannel, its read and its write alternating when
   both wait. Each port has ``RQ_DEPTH / NUM_PORTS`` RQ entries and
   ``WQ_DEPTH / NUM_PORTS`` WQ entries of each subchannel to itself (8 and 4
   in the large build, 16 and 8 in the small one), and the free space of the
   shared queue, the deficit round-robin, the latency class and
   ``LAT_RESERVE`` play no part. The byte bucket and the ACT bucket still
   apply, because each depends on the port alone. The ACT bucket fills at
   ``QOS_ACT_RATE``, since attribution throttling is off in the mode, and a
   port without a token has its slots left idle (see slots).

ACT cap
   Each port may issue at most ``SAFE_ACT_CAP`` ACTs to each bank in each
   cadence period, counted from the opening of one RFM window to the next
   (and from ``tau = 0`` to the first). A slot ACT counts for the slot's
   owner, also when it serves another port's head, and the slots of a
   capped port choose no entry to that bank. Attribution throttling is off
   in the mode.

Power, scrub and ZQ
   Power-down and self-refresh are off while ``STATE`` is not off, whatever
   ``CTRL.PD_EN`` and ``CTRL.SR_EN`` say, and a rank in power-down is woken
   during entry. The patrol scrubber's requests are not admitted while
   ``STATE`` is not off, so the scrub walk pauses and goes on after exit.

Alerts
~~~~~~

ALERT_n is honored in the mode exactly as in normal operation, and the
recovery stalls every port. A window RFMab counts toward an alert by the
rule under ALERT_n and ABO, like any other RFMab. Without it an alert raised
during a cadence RFM could not get its first RFM within 180 ns, because the
rank takes no command until the running RFM ends.

The cap is sized so that the mode raises no alert. A port that spreads its
capped ACTs over the rows not yet mitigated drives the highest row count to
about ``(A / R) * H(N)``, where ``A`` is the total of the caps of every port
that owns slots on the bank, ``R`` the RFMs each rank gets per cadence window,
``N`` the rows per bank and ``H`` the harmonic number. Software must keep
``(A / R) * H(N)`` below the device's alert threshold. For example, with
``N = 65536`` (``H(N)`` about 11.7), a total of 8 ACTs per bank per period
and 4 RFMs per window reach about 23, which stays below a threshold of 32.

What the mode claims
~~~~~~~~~~~~~~~~~~~~

While ``STATE`` is on, no alert is raised and ``CONFIG_ERR`` is clear, the
cycles in which a port's AXI channels move depend only on ``tau``, the
registers and that port's own AXI traffic and ready signals. The mode makes
no claim for ports that access the same line, because memory order on a line
couples their timing, and none for the time spent entering or leaving.

Verification compares a victim port's read latency, counted in cycles from
the AR handshake to the handshake of the first R beat with ``RREADY`` held
high, in bins of 8 cycles (bin ``b`` holds latencies from ``8b`` to
``8b + 7``). The fraction of reads in every bin must differ by at most 0.02
between runs with the attacker idle and hammering, with the same victim
stimulus and the same ``tau`` at which it starts.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - measured by
   * - hammering tenant: ports 1 to 7 keep their share
     - at least 85% of the bandwidth with port 0 sending row hits
     - ``make test`` (``top_abo::hammering_tenant``)
   * - ABO reaction
     - first RFM within 180 ns of the alert, no ACT until the RFMs complete
     - device model check in every ``make test`` run
   * - measured Max
     - ``ABO_MAX_RANK`` and ``ABO_MAX_BANK`` within the bound of the ACT
       governor paragraph
     - ``make test`` (``top_abo::max_with_one_rfm``, ``max_with_two_rfms``,
       ``max_with_four_rfms``)
   * - timing-safe mode
     - victim latency histogram within 2% in every bin
     - ``make test`` (timing-safe top-level cases)
   * - row-hit bus utilization
     - at least 90% per subchannel, refresh excluded
     - ``make test`` (throughput test)
   * - latency-class worst read
     - at most ``120 + R`` cycles from the AR handshake to the last R beat,
       under full mixed load, with ``R`` the recovery of the ALERT_n rules
       and up to two one-line latency-class reads outstanding, while the ACT
       governor has not throttled the latency-class port
     - ``make test`` (``top_latency::worst_read_under_mixed_load_refab`` and
       ``top_latency::worst_read_under_mixed_load_refsb``)
   * - partial-write stream
     - at least 95% of the line rate of the same lines written as a full-line
       read followed by a full-line write of each line, same build and
       settings
     - ``make test`` (``top_review::dr16_partial_write_stream``)
   * - starvation
     - admission and issue within the starvation and issue bounds of
       admission and scheduling
     - ``make test`` (``top_qos::starvation_bound_at_minimum_weight``)
   * - controller clock
     - 400 MHz at the ASAP7 slow corner
     - ``make synth`` (small build)
