Oxlip-DMC interface specification
=================================

Oxlip-DMC is a DDR5 RDIMM controller for one lockstep 80-bit channel of x8
devices in two ranks of 32 banks (8 bank groups of 4). Every 64-byte line is
one eight-beat burst on the channel, so a controller cycle of 640 data bits
carries exactly one line. The controller runs on one clock, ``clk``, at
600 MHz. One controller cycle is four DRAM clocks (nCK), and every timing
parameter below is counted in nCK. Reset is synchronous and active low
(``rst_n``). APB is synchronous to ``clk``.

This document is the contract for the ports and registers. It is written so
that the controller can be verified from it without reading the RTL.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - controller clock, 600 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axi_aw*``
     - in/out
     - id 8, addr 40, len 8, size 3, burst 2, lock, cache 4, prot 3, qos 4, valid, ready
     - AXI4 write address channel
   * - ``s_axi_w*``
     - in/out
     - data 512, strb 64, last, valid, ready
     - AXI4 write data channel
   * - ``s_axi_b*``
     - in/out
     - id 8, resp 2, valid, ready
     - AXI4 write response channel
   * - ``s_axi_ar*``
     - in/out
     - as AW
     - AXI4 read address channel
   * - ``s_axi_r*``
     - in/out
     - id 8, data 512, resp 2, last, valid, ready
     - AXI4 read data channel
   * - ``psel``, ``penable``, ``pwrite``, ``paddr`` (12), ``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3)
     - in
     -
     - APB4 request
   * - ``prdata`` (32), ``pready``, ``pslverr``
     - out
     -
     - APB4 response
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of enabled interrupt status bits
   * - ``phy_cmd0_*``
     - out
     - valid, cmd 4, rank 1, bank 5, row 16, col 7, ap, phase 2
     - PHY command slot 0 (row commands)
   * - ``phy_cmd1_*``
     - out
     - as slot 0
     - PHY command slot 1 (column commands)
   * - ``phy_wr_valid``, ``phy_wr_data``
     - out
     - 1, 640
     - write data of one line
   * - ``phy_rd_valid``, ``phy_rd_data``
     - in
     - 1, 640
     - read data of one line
   * - ``phy_init_done``
     - in
     - 1
     - PHY initialization and training complete

While ``rst_n`` is low every valid output is low. The controller issues no
command until ``phy_init_done`` is high, and its refresh timers start in the
cycle it rises. ``phy_init_done`` must stay high once raised.

Address map
-----------

AXI addresses are byte addresses. Bits 5:0 select a byte in the line and
bits 34:6 form the 29-bit line address ``L``. An address with any of bits
39:35 set lies at or above 32 GiB and is answered with DECERR.

The map is fixed. With ``row = L[28:13]``:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - column
     - ``L[6:0]``
   * - rank
     - ``L[7] ^ row[0]``
   * - bank group
     - ``L[10:8] ^ row[3:1]``
   * - bank in group
     - ``L[12:11] ^ row[5:4]``
   * - row
     - ``L[28:13]``

The 5-bit PHY bank field is ``{bank group, bank in group}``. Consecutive lines
share one row, so a 4 KB burst is 64 row hits in one bank.

The requester of a request is the 3-bit field ``ID[lsb+2:lsb]`` of its AXI
ID, where ``lsb`` is ``HOST_CFG.REQ_ID_LSB`` (0 to 5). Scrub requests use
requester 0.

Data layout
-----------

A line crosses the PHY as 640 bits in eight beats of 80 bits. Beat ``b``
(0 to 7) is ``data[80b+79:80b]``, and device ``d`` (0 to 9) drives byte
``data[80b+8d+7:80b+8d]`` of each beat. Byte ``k`` of the AXI line (bits
``8k+7:8k`` of ``wdata`` and ``rdata``) is carried by beat ``k/8`` on device
``k mod 8``. Devices 8 and 9 carry check symbols. The code and the place of
each check symbol are given under `Error correction`_.

PHY command slots
-----------------

Each cycle carries up to two commands. Slot 0 carries ACT, PRE, REFab, REFsb,
RFM and DRFM, and slot 1 carries RD and WR. A command in a slot that is valid
in controller cycle ``c`` takes place at DRAM clock ``4c + phase``. Commands
are sent in the order of their DRAM clock, and the PHY owns their encoding.

.. list-table::
   :header-rows: 1

   * - cmd
     - code
     - fields used
     - meaning
   * - NOP
     - 0
     -
     - never driven with valid
   * - ACT
     - 1
     - rank, bank, row
     - open row in bank
   * - RD
     - 2
     - rank, bank, col, ap
     - read one line from the open row, auto-precharge if ap
   * - WR
     - 3
     - rank, bank, col, ap
     - write one line to the open row, auto-precharge if ap
   * - PRE
     - 4
     - rank, bank
     - close the bank
   * - REFab
     - 5
     - rank
     - all-bank refresh
   * - REFsb
     - 6
     - rank, bank[1:0]
     - same-bank refresh of bank ``bank[1:0]`` in every bank group (a bank set)
   * - RFM
     - 7
     - rank, bank[1:0]
     - same-bank refresh management of a bank set
   * - DRFM
     - 8
     - rank, bank, row
     - directed refresh of the two rows adjacent to ``row`` in the bank

Every command occupies the command bus for two nCK, so any two commands,
in either slot and in any cycles, start at least 2 nCK apart. In particular
the two slots of one cycle differ in phase by at least 2, and a command at
phase 3 leaves only phases 1 to 3 of the next cycle.

Write data for a WR issued in cycle ``c`` is driven with ``phy_wr_valid`` in
cycle ``c + 4`` (``WRDATA_DELAY``), exactly once per WR. The PHY places it
on the bus CWL after the WR command.

Read data for a RD issued in cycle ``c`` must be returned with
``phy_rd_valid`` in cycle ``c + HOST_CFG.RD_LATENCY``. Returns come in RD
order. A valid in any other cycle is a PHY protocol error (the word is
dropped, an error record is written and ``IRQ_PHY_ERR`` is set), and a RD
whose cycle passes without a valid returns poisoned (SLVERR, record,
``IRQ_PHY_ERR``). ``RD_LATENCY`` must be at least ``ceil((CL + 4) / 4)``.

DRAM timing rules
-----------------

The controller never issues a command that breaks a rule below. Times are
DRAM clocks of the commands. A burst occupies the data bus for 4 nCK, from
CL after its RD or CWL after its WR.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - scope
     - minimum separation
   * - ACT
     - RD, WR
     - same bank
     - tRCD
   * - ACT
     - PRE (explicit or auto)
     - same bank
     - tRAS
   * - ACT
     - ACT
     - same bank
     - tRC
   * - PRE (explicit or auto)
     - ACT, REFab, REFsb, RFM, DRFM
     - same bank
     - tRP
   * - RD
     - PRE (explicit or auto)
     - same bank
     - tRTP
   * - WR
     - PRE (explicit or auto)
     - same bank
     - CWL + 4 + tWR
   * - ACT
     - ACT
     - same rank, same bank group
     - tRRD_L
   * - ACT
     - ACT
     - same rank, other bank group
     - tRRD_S
   * - ACT
     - fifth ACT
     - same rank
     - tFAW after the first of the previous four
   * - RD
     - RD
     - same rank, same bank group
     - tCCD_L
   * - RD
     - RD
     - same rank, other bank group
     - tCCD_S
   * - WR
     - WR
     - same rank, same bank group
     - tCCD_L
   * - WR
     - WR
     - same rank, other bank group
     - tCCD_S
   * - WR
     - RD
     - same rank, same bank group
     - CWL + 4 + tWTR_L
   * - WR
     - RD
     - same rank, other bank group
     - CWL + 4 + tWTR_S
   * - RD
     - WR
     - any rank
     - tRTW
   * - burst
     - burst
     - data bus, other rank
     - end of the first to start of the second at least tRANK
   * - burst
     - burst
     - data bus, same rank
     - no overlap
   * - REFab
     - any command
     - same rank
     - tRFC
   * - REFsb
     - ACT, REFsb, REFab, RFM, DRFM
     - banks of the set, and any REFsb or REFab of the rank
     - tRFCsb
   * - RFM
     - ACT, REFsb, REFab, RFM, DRFM
     - banks of the set
     - tRFM
   * - DRFM
     - ACT, REFsb, REFab, RFM, DRFM
     - same bank
     - tDRFM
   * - any
     - any
     - command bus
     - 2

An auto-precharge takes place at the later of the column command's own PRE
bound (tRTP after a RD, CWL + 4 + tWR after a WR) and tRAS after the ACT.
ACT is issued only to a closed bank, RD and WR only to an open bank, PRE only
to an open bank, and REFab, REFsb, RFM and DRFM only when every bank they
cover is closed.

The default set, loaded at reset, is DDR5-4800 for 16 Gb x8 devices:

.. list-table::
   :header-rows: 1

   * - parameter
     - nCK
     - parameter
     - nCK
   * - CL
     - 40
     - CWL
     - 38
   * - tRCD
     - 39
     - tRP
     - 39
   * - tRAS
     - 77
     - tRC
     - 116
   * - tRRD_S
     - 8
     - tRRD_L
     - 12
   * - tCCD_S
     - 8
     - tCCD_L
     - 12
   * - tFAW
     - 32
     - tRTP
     - 18
   * - tWTR_S
     - 6
     - tWTR_L
     - 24
   * - tWR
     - 72
     - tRTW
     - 8
   * - tRANK
     - 2
     - tRFC (tRFC1)
     - 708
   * - tRFCsb
     - 312
     - tRFM
     - 312
   * - tDRFM
     - 576
     - tREFI
     - 9360

Refresh
-------

Each rank owes one refresh per tREFI, counted from the rise of
``phy_init_done``. In all-bank mode (``CTRL.REF_SAME_BANK`` = 0) one REFab
pays one owed refresh. In same-bank mode one owed refresh is paid by four
REFsb, one to each bank set, issued in set order 0 to 3. A rank owes at most
``REF_CFG.POSTPONE`` + 1 refreshes at any time, so no refresh is postponed
more than ``POSTPONE`` intervals. This holds during write drains, timing
commits and any traffic.

Ordering contract
-----------------

A read line is ordered at the AR handshake of its burst, every line of the
burst at once. A write line is ordered in the cycle its W beat is accepted.

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - read of a line after a write to it ordered in an earlier cycle
     - returns the data of the last such write, or is poisoned (SLVERR)
   * - read and write to one line ordered in the same cycle
     - the read returns either the old or the new data; the order is free
   * - two writes to one line
     - the line holds the later one, byte by byte for the bytes each strobes
   * - write whose merge read is uncorrectable and whose strobes are not all set
     - dropped; the line keeps its old contents; the burst gets BRESP SLVERR
   * - reads with one ARID
     - R beats return in AR order
   * - reads with different ARIDs
     - R beats may interleave; the order is free
   * - writes
     - B responses return in AW order
   * - scrub write-back and a host write to one line
     - the host write is never overwritten by older data

Bursts
------

Only ``AxSIZE`` = 6 (64 bytes) is served, with INCR bursts of 1 to 256 beats
that do not cross a 4 KB boundary and WRAP bursts of 2, 4, 8 or 16 beats.
Every beat is one line. A write beat with ``WSTRB`` all ones replaces the
line, and a partial one replaces the strobed bytes only. A write burst gets
its B response once every line is in the write queue and every partial line
of it has merged. Exclusive accesses (``AxLOCK`` = 1) are served as normal
accesses with OKAY; there is no exclusive monitor. ``AxCACHE``, ``AxPROT``
and ``AxQOS`` are ignored.

Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - FIXED burst, ``AxSIZE`` other than 6, or INCR burst crossing 4 KB
     - SLVERR on every R beat or on the B response, no memory access, record, ``IRQ_AXI_SLVERR``
   * - line at or above 32 GiB
     - DECERR, no memory access, record, ``IRQ_AXI_DECERR``
   * - corrected read
     - data returned with OKAY, record, ``IRQ_CORRECTED``
   * - uncorrectable read
     - RRESP SLVERR, record, ``IRQ_UNCORR_READ``
   * - uncorrectable merge read
     - write dropped unless its strobes have become full, BRESP SLVERR for every burst with bytes in it, record, ``IRQ_MERGE_FAIL``
   * - read-data valid outside its due cycle
     - word dropped, record, ``IRQ_PHY_ERR``
   * - no read-data valid in the due cycle
     - that read poisoned, record, ``IRQ_PHY_ERR``
   * - record FIFO full
     - record dropped, overflow flag set, drop counted, ``IRQ_REC_OVERFLOW``
   * - unmapped APB address
     - PSLVERR, write ignored, read data 0

SLVERR checks take precedence over DECERR. On a failed write burst every W
beat is accepted and dropped and one B response carries the error. On a
failed read burst ``len + 1`` R beats return with data 0 and the error.

Error correction
----------------

Written by the ECC designers: field polynomial, code generator, symbol order
of each codeword, syndrome convention, correction limits and line check.

Registers
---------

Registers are 32 bits wide at word offsets in a 4 KB APB window. Accesses
take no wait state. An access to an offset not listed below, or not word
aligned, gets PSLVERR. Fields not listed read as 0 and ignore writes.
``pstrb`` is honoured on RW registers. Access types are RW (read and
write), RO (read only, writes ignored), W1C (write one to clear) and WO
(write only, reads 0).

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (bits: name, reset)
   * - 0x000
     - ID
     - RO
     - 31:0 ``0x4F584C31``
   * - 0x004
     - CTRL
     - RW
     - 0 REF_ENABLE 1, 1 REF_SAME_BANK 0, 2 RFM_ENABLE 1, 3 DRFM_ENABLE 1, 4 SAMPLER_ENABLE 1, 5 BL_ENABLE 1, 6 PATROL_ENABLE 0, 7 DEMAND_ENABLE 1, 8 AUTO_MARK_ENABLE 1
   * - 0x008
     - STATUS
     - RO
     - 0 HOST_IDLE, 1 DRAIN_MODE, 2 COMMIT_BUSY, 3 SEED_A_ZERO, 4 SEED_B_ZERO, 5 REC_OVERFLOW, 15:8 BLACKLIST, 19:16 OWED_R0, 23:20 OWED_R1
   * - 0x00C
     - COMMIT
     - RW
     - 0 COMMIT: write 1 to apply the shadow timing set; reads 1 until applied
   * - 0x010
     - INT_STATUS
     - W1C
     - 10:0 one bit per interrupt source (table below)
   * - 0x014
     - INT_ENABLE
     - RW
     - 10:0 enable per source, reset ``0x7FF``
   * - 0x020
     - HOST_CFG
     - RW
     - 2:0 REQ_ID_LSB 0, 14:8 ROB_CAP 16, 21:16 RD_LATENCY 16
   * - 0x024
     - SCHED_WM
     - RW
     - 5:0 WQ_HIGH 24, 13:8 WQ_LOW 8, 27:16 WR_AGE_LIMIT 512 (cycles)
   * - 0x028
     - BLACKLIST
     - RW
     - 7:0 BL_THRESHOLD 16 (column grants), 31:16 BL_INTERVAL 4096 (cycles)
   * - 0x030
     - REF_CFG
     - RW
     - 3:0 POSTPONE 4
   * - 0x034
     - RAA_CFG
     - RW
     - 7:0 RAAIMT 64, 25:16 RAAMMT 192
   * - 0x038
     - DRFM_CFG
     - RW
     - 11:0 DRFM_THRESHOLD 512, 31:16 FRT_WINDOW 4 (tREFI intervals)
   * - 0x03C
     - SAMPLER_PROB
     - RW
     - 15:0 PROB 64 (an ACT is sampled with probability PROB / 65536)
   * - 0x040
     - SEED_A
     - RW
     - 31:0 seed of sampler LFSR A, reset ``0x00000001``; a write loads the LFSR
   * - 0x044
     - SEED_B
     - RW
     - 31:0 seed of sampler LFSR B, reset ``0x00000001``; a write loads the LFSR
   * - 0x050
     - PATROL_INTERVAL
     - RW
     - 23:0 cycles between patrol lines, reset 4096
   * - 0x054
     - BUCKET_CFG
     - RW
     - 7:0 BUCKET_THRESHOLD 16
   * - 0x058
     - BUCKET_LEAK
     - RW
     - 23:0 cycles per leak step, reset 65536
   * - 0x05C
     - MARK
     - RW
     - write: 0 SET, 1 CLEAR, 4 RANK, 11:8 DEVICE; read: 0 R0_VALID, 7:4 R0_DEVICE, 8 R1_VALID, 15:12 R1_DEVICE
   * - 0x060
     - REC_STATUS
     - RO
     - 0 VALID (FIFO not empty), 1 OVERFLOW, 31:16 DROP_COUNT
   * - 0x064
     - REC_INFO
     - RO
     - 3:0 KIND, 4 RANK, 25:16 DEVICE_MASK of the oldest record
   * - 0x068
     - REC_ADDR_LO
     - RO
     - 31:0 address bits 31:0 of the oldest record
   * - 0x06C
     - REC_ADDR_HI
     - RO
     - 7:0 address bits 39:32 of the oldest record
   * - 0x070
     - REC_POP
     - WO
     - any write removes the oldest record and clears OVERFLOW
   * - 0x080
     - CNT_CORRECTED
     - RO
     - 15:0 corrected lines
   * - 0x084
     - CNT_UNCORR
     - RO
     - 15:0 uncorrectable lines (read, merge and scrub)
   * - 0x088
     - CNT_AXI_ERR
     - RO
     - 15:0 AXI bursts answered SLVERR or DECERR for a request error
   * - 0x08C
     - CNT_PHY_ERR
     - RO
     - 15:0 stray and missing read-data valids
   * - 0x090
     - CNT_DEMAND_DROP
     - RO
     - 15:0 demand scrub requests dropped
   * - 0x094
     - CNT_SCRUB_WRITE
     - RO
     - 15:0 scrub write-backs
   * - 0x098
     - CNT_REFAB
     - RO
     - 15:0 REFab issued
   * - 0x09C
     - CNT_REFSB
     - RO
     - 15:0 REFsb issued
   * - 0x0A0
     - CNT_RFM
     - RO
     - 15:0 RFM issued
   * - 0x0A4
     - CNT_DRFM
     - RO
     - 15:0 DRFM issued
   * - 0x0A8
     - CNT_DRAIN
     - RO
     - 15:0 write drains started
   * - 0x0AC
     - CNT_BLACKLIST
     - RO
     - 15:0 requesters blacklisted
   * - 0x0B0
     - CNT_CLEAR
     - WO
     - any write clears every counter above
   * - 0x0B4
     - PATROL_LINE
     - RO
     - 28:0 next line of the patrol scrub
   * - 0x100 to 0x12C
     - T_* (shadow)
     - RW
     - shadow timing set, table below
   * - 0x140 to 0x16C
     - A_* (active)
     - RO
     - active timing set, same layout at offset + 0x40

Counters saturate at their maximum. Timing registers, in nCK:

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - fields (bits: name)
   * - 0x100
     - T_CAS
     - 7:0 CL, 15:8 CWL
   * - 0x104
     - T_RCD_RP
     - 7:0 tRCD, 15:8 tRP
   * - 0x108
     - T_RAS_RC
     - 7:0 tRAS, 15:8 tRC
   * - 0x10C
     - T_RRD
     - 7:0 tRRD_S, 15:8 tRRD_L
   * - 0x110
     - T_CCD
     - 7:0 tCCD_S, 15:8 tCCD_L
   * - 0x114
     - T_FAW
     - 7:0 tFAW
   * - 0x118
     - T_WTR
     - 7:0 tWTR_S, 15:8 tWTR_L
   * - 0x11C
     - T_RTP_WR
     - 7:0 tRTP, 15:8 tWR
   * - 0x120
     - T_TURN
     - 7:0 tRTW, 15:8 tRANK
   * - 0x124
     - T_RFC
     - 11:0 tRFC, 27:16 tRFCsb
   * - 0x128
     - T_RFM
     - 11:0 tRFM, 27:16 tDRFM
   * - 0x12C
     - T_REFI
     - 15:0 tREFI

Reset values are the default set given under `DRAM timing rules`_. Writing
COMMIT makes the scheduler stop new activations, finish the column commands
already chosen, precharge every bank and wait until every timing counter has
expired. The shadow set then becomes active in one cycle and scheduling
resumes. Queued requests are kept, and maintenance that turns urgent during
the update still issues.

Interrupt sources (bit of INT_STATUS and INT_ENABLE):

.. list-table::
   :header-rows: 1

   * - bit
     - source
   * - 0
     - IRQ_AXI_SLVERR
   * - 1
     - IRQ_AXI_DECERR
   * - 2
     - IRQ_UNCORR_READ
   * - 3
     - IRQ_MERGE_FAIL
   * - 4
     - IRQ_SCRUB_FAIL
   * - 5
     - IRQ_PHY_ERR
   * - 6
     - IRQ_SECOND_DEV
   * - 7
     - IRQ_REC_OVERFLOW
   * - 8
     - IRQ_DEV_MARKED
   * - 9
     - IRQ_SEED_ZERO
   * - 10
     - IRQ_CORRECTED

An interrupt status bit is set in the cycle after its event and stays set
until software writes one to it. ``irq`` is high while any bit of
INT_STATUS AND INT_ENABLE is set.

Error records have the kinds of the ``ev_kind_e`` codes: 1 AXI_SLVERR,
2 AXI_DECERR, 3 CORRECTED, 4 UNCORR_READ, 5 UNCORR_MERGE, 6 UNCORR_SCRUB,
7 PHY_STRAY, 8 PHY_LOST, 9 SECOND_DEV, 10 DEV_MARKED. The record FIFO holds
16 records. Its address is the AXI byte address of the line (the burst start
address for AXI errors, 0 for PHY_STRAY).
