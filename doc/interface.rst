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
   register values, once the domain is out of reset.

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
   merged into one staged line.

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
since the last clear has its address and syndrome logged and raises the
interrupt bit.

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
   ``T_REFISB`` cycles and each REFsb pays one, the bank index walking 0, 1,
   2, 3. When ``CTRL.REFSB_MODE`` changes, every rank's timer restarts with
   the new interval and its debt is restated in the new mode in the same
   cycle, as four REFsb per REFab or one REFab per four REFsb rounded up. A
   refresh of the old kind picked before the change pays what it covers, and
   a REFab restarts the REFsb bank walk at index 0.

   A rank with no queued entry pulls refreshes in while the debt is above
   ``-REF_CFG.PULLIN``. A rank in power-down leaves it for any refresh it
   wants, a pulled-in one included. While traffic for the rank waits, a due
   refresh is postponed. A refresh becomes urgent, blocking new ACTs to the
   rank and closing its banks, when the debt reaches
   ``REF_CFG.POSTPONE - U``, where ``U`` is 1 in REFab mode and 4 in REFsb
   mode, and never below one owed refresh.

   In REFsb mode the urgent level covers one full ABO recovery and its
   catch-up. Every rank that an alert served owes catch-up REFsb from the
   alert until its debt is back at zero, and ACTs resume after the RFMs
   without waiting for them. A catch-up REFsb is requested as urgent but
   claims no rank. The scheduler blocks new ACTs to the rank only from when
   the REFsb's own timing comes within its look-ahead until the REFsb is
   issued, and it closes only the banks of the REFsb's bank index with
   single-bank PRE, so ACTs go to the other banks while a REFsb is in
   progress. A catch-up REFsb waits while a latency-class read holds a bank
   of its index (the bank reservation under admission and scheduling) and
   the debt is below ``REF_CFG.POSTPONE``. Once its index has been free of
   such reads after the RFMs, reads that arrive later no longer hold it.

   The debt never exceeds ``REF_CFG.POSTPONE``. This holds only while one ABO
   recovery with its catch-up refreshes is shorter than ``U`` intervals,
   which is the condition ``T_RFM * RFM count * ranks + 180 ns < U *
   interval``. With the reset values (4 RFMs of 350 ns on two interleaved
   ranks, 1.58 us, against 1.95 us) it holds in both modes. In REFsb mode it
   also needs the next alert to come after the previous catch-up has been
   paid.

ALERT_n and ABO
   When ``alert_n`` is seen low, every ACT and every refresh start of the
   subchannel is blocked from the next pick on. If ``alert_n`` is first low
   at the controller input in cycle ``a``, ACTs already past the pick may
   still be driven up to cycle ``a + 4`` and none is driven from ``a + 5``
   until recovery ends. With the device asserting ALERT_n in cycle ``d``,
   ``a = d + ALERT_LAT``, so the window ``W`` in which ACTs can reach the
   device after the alert is ``8 * (ALERT_LAT + 5)`` tCK. Column commands to open
   rows may continue for ``ABO_DRAIN`` cycles, cut short so that closing and
   tRP fit the window. Every rank that is not in self-refresh is then
   precharged and receives ``CTRL.RFM_COUNT`` RFMab (1, 2 or 4), ranks
   interleaved. A rank in power-down is woken with PDX first. The first RFM
   of every rank starts within 180 ns of the alert at the device. A refresh
   already running when the alert is seen finishes first, so the window
   needs ``T_RFC`` plus ``ALERT_LAT``, one cycle for a refresh picked as the
   alert is registered and the command output latency to fit in 180 ns. No
   refresh starts between an alert and the first RFM of every rank. ACTs stay
   blocked until the last RFM's ``T_RFM`` has elapsed and ``alert_n`` has been
   seen high since the last RFM. A low seen after that is a new alert, and a
   low between the RFMs of one recovery is not. If ``alert_n`` stays low
   ``ABO_STUCK`` cycles after the last RFM, every RFM is repeated and
   ``STATUS.ALERT_STUCK`` is set until the ACT block lifts. In REFab mode a
   refresh that is due when the RFMs complete is issued before ACTs resume.
   In REFsb mode the owed REFsb are paid as catch-up after ACTs resume, as
   described under refresh. During recovery only owed refreshes go, never
   pull-ins. Column commands may go in
   the alert cycle and ``ABO_DRAIN - 1`` more cycles, at most
   ``72 - ALERT_LAT - ceil(T_WRP / 8) - ceil(T_RP / 8) - 5`` cycles.

Power-down and self-refresh
   A rank with no queued entry for ``PD_IDLE`` cycles enters power-down
   (PDE) when ``CTRL.PD_EN`` is set, and leaves (PDX) when an entry for it
   arrives or a refresh falls due. A rank idle for ``SR_IDLE`` cycles with
   ``CTRL.SR_EN`` enters self-refresh after it is precharged, its debt is
   paid and ``alert_n`` has been seen high for longer than ``ALERT_LAT``
   since its last precharge. PDE and SRE wait until no refresh is pending,
   pull-ins included. At SRX the debt is set to one and the timer restarts,
   so exactly one refresh follows SRX and ``T_XS``.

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
       [14:12] ``LAT_PORT``, [17:16] ``RFM_COUNT`` (0: 1, 1: 2, 2 and 3: 4)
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
     - half of each queue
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
   then set. With ``INIT_CTRL.ZQ_EN`` set and ``INIT_DONE`` set, the ZQ table
   runs every ``ZQ_INTERVAL`` cycles, with its ranks claimed from their first
   command to the end of the run. A table command is
   issued to every rank in its mask, in both subchannels.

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
still go. Each port may hold at most
``RQ_CAP`` and ``WQ_CAP`` entries of each subchannel queue, and
``LAT_RESERVE`` RQ entries are kept free for the latency-class port.

The scheduler issues FR-FCFS within the following rules: row hits before
misses, oldest first within a class, an entry older than ``AGE_CAP``
outranks row hits, and latency-class reads outrank every other entry. The
bus is in read mode or write-drain mode. A drain starts at the ``HIGH``
watermark, when no read is eligible, when a WQ entry is older than
``WR_AGE_CAP``, or when a WQ entry is the chain predecessor of a waiting
read. A WQ entry that waits on a read, directly or through its chain, neither
starts nor sustains a drain and is not counted toward the watermarks, and the
read it waits on is promoted.

A WQ entry that is the chain predecessor of a waiting read takes that read's
priority. It is exempt from its own port's ACT-token hold only while the
waiting read's port has an ACT token, and its ACT is then debited to the
waiting read's port. Without this a throttled port could escape its ACT
limit by reading back its own held writes. A write promoted after the
scheduler's stage 1 took its ACT under its own port's hold is debited to its
own port.

A queued latency-class read reserves its bank: no other entry may PRE or ACT
that bank until the read issues. The reservation applies only while the read
is not waiting on a predecessor and the latency-class port has an ACT token
for it, so the entries of the read's own chain and promoted writes may use
the bank. An ordinary (not urgent) refresh does not start on a bank that
holds an open row a latency-class read hits. A read that a WQ entry waits on
is promoted to the latency class's rank in the pick and may go during a
drain.

Within the row-hit class the pick prefers the rank of the last column
command and switches rank only when that rank has no eligible hit or after
``RANK_SWITCH`` column commands.

Maintenance claims
   An owner's ACT block raised in cycle ``c`` stops ACTs on the slots from
   ``c + 1``. A refresh requested without a claim (a postponed one) is never
   given a PREab and waits for its banks to be closed. The ABO claim closes
   its ranks only after the drain window ends. An urgent REFsb request
   without a claim is a catch-up REFsb and is handled as described under
   refresh.

Timing-safe mode
   The refresh and cadence-RFM schedule depends only on time: postpone and
   pull-in are off and REFs and cadence RFMs go in fixed, non-overlapping
   slots with the ACT block a fixed close time ahead of each. Fixed
   maintenance slots alone do not hide a tenant's demand traffic (its ACTs
   still turn a victim's row hits into misses, and ports still share the
   slots, tFAW and the bus turnarounds), so in this mode demand traffic also
   follows a time-driven schedule: closed-page policy, and fixed per-port
   admission, row and column slots spaced by the full bank cycle. Timing-safe
   mode is not built yet.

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
   ``QOS_ACT_RATE``. The rate in force changes at most eight cycles after the
   alert is seen, and an ABO whose change lands in the last cycle of an epoch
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
   updated within 18 cycles after the rank's first RFMab. A window that
   closes in the cycle of a clear counts after the clear. Because no ACT is
   driven from ``a + 5`` until the RFMs complete, every ACT counted lies in
   the window ``W`` of the ALERT_n rule, and the figures are bounded by

   .. math::

      \mathrm{rank} \le \min\left(\left\lceil \frac{W}{T_{RRD\_S}} \right\rceil,
      4 \left\lceil \frac{W}{T_{FAW}} \right\rceil\right), \qquad
      \mathrm{bank} \le \left\lceil \frac{W}{T_{RC}} \right\rceil

   With the reset values (``ALERT_LAT`` 2, ``W`` = 56 tCK, ``T_RRD_S`` 8,
   ``T_FAW`` 32, ``T_RC`` 167) the bounds are 7 ACTs per rank and 1 per bank.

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
     - ``make test`` (not built yet)
   * - row-hit bus utilization
     - at least 90% per subchannel, refresh excluded
     - ``make test`` (throughput test)
   * - latency-class worst read
     - at most 120 cycles plus one ABO recovery, under full mixed load
     - ``make test`` (not built yet)
   * - controller clock
     - 400 MHz at the ASAP7 slow corner
     - ``make synth`` (small build)
