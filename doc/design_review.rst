Oxlip-DMC design review
=======================

Before any RTL was written, the architecture was reviewed against the
requirements by reviewers who had no part in it. They worked concrete cases
through the plan (requests that meet on one line, full queues, errors and
mode changes in mid-operation) and recomputed its budgets. Every fault they
could show is listed below with the fix that the architecture now carries.

Each row names the test or run that covers it. A row's test is named, not
claimed passing: whether it passes today is kept in the known-issues list
(``dv/tests/known_issues.txt``), and the ordering models are run by
``make model``.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 34 15

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - covering test
   * - R1
     - With one device marked, a second dead device or three corrupted
       devices miscorrect to the marked device plus one stray symbol per
       codeword, so about 2.4 x 10^-5 of such lines pass silently and
       target 4 fails.
     - critical
     - In marked mode the line check accepts extra corrections only if they
       all lie in one other device, the same one in all four codewords. The
       silent rate drops to about 3 x 10^-8, and target 4 is measured with
       and without a marked device.
     - ``ecc_target4_marked``
   * - R2
     - Uniform random reads at the default timing set give one burst per
       tCCD_S in each rank, so every burst switches rank and the data bus
       carries at most 4/(4 + t) of the activation bound (67% at a 2 nCK
       rank turnaround).
     - critical
     - None is possible in the controller, because the line format fixes an
       eight-beat burst on the lockstep pair. Target 1 stands, its miss is a
       known issue, and results give throughput against both the target and
       the 4/(4 + t) ceiling.
     - ``perf_target1`` (known issue)
   * - R3
     - One requester streams 4 KB read bursts while seven issue single-line
       reads. The splitter hands every freed reorder-buffer slot to the
       streamer, and a random read waits up to 192 cycles for a tag, about
       3.9 times its latency alone.
     - high
     - A 16-entry AR burst table is split round-robin across requesters, and
       each requester may hold only a programmed number of reorder-buffer
       slots. Target 2 latency is measured from ARVALID.
     - ``splitter_fairness``
   * - R4
     - A tree that picks one winner per slot from two-cycle-old readiness
       often picks the rank that has just issued. The issue check rejects it,
       and about a third of both slots go empty.
     - high
     - The tree delivers per-rank finalists, plus a row-slot runner-up from
       another bank group, and the issue stage takes the best legal one with
       fresh rank state.
     - ``perf_target1``, ``perf_target1_refsb``
   * - R5
     - A row-hit RD without auto-precharge issues and is still at its bank
       head in the next snapshot. Once tCCD_L has passed it issues again, so
       its tag gets two words, or the next entry is dequeued unissued and its
       ID hangs.
     - high
     - A bank is masked from the tree from the cycle its candidate becomes a
       finalist until the issue or reject of that finalist returns.
     - ``rowhit_no_duplicate``
   * - R6
     - A partial write waits for its merge and a read of the line waits to
       forward from it. A second write coalesces first, and the read returns
       its bytes. Alternatively the second write's write-after-read compare
       waits on the forwarded read, which never issues, or the slot's WR
       issues before the forward copy and the read copies a reused slot.
     - high
     - Each slot counts its waiting forwards. While the count is not zero, W
       beats to the line are held, the WR is not eligible, and the slot is
       neither freed nor cancelled. Waiting reads take the merge's status,
       and forwarded reads are left out of the write-after-read compare.
     - ``forward_merge_pending``, ``make model`` (both models)
   * - R7
     - A partial write waits for its merge, and a full-line write to the line
       coalesces and gets OKAY. The merge is uncorrectable, the slot is
       dropped, and an acknowledged write is lost. Software rewriting a
       poisoned line under a patrol scrub slot loses its repair the same way.
     - high
     - If the strobes are full when the merge resolves, the merge result is
       ignored and the slot is written. Otherwise every burst with bytes in
       the slot gets SLVERR, and each of them still holds its response.
     - ``merge_uncorr_full``, ``merge_uncorr_partial``, ``make model`` (both
       models)
   * - R8
     - A slot's WR is chosen in one cycle and issues in the next. A W beat
       compared in the issue cycle coalesces into the slot, but the data
       fetch reads the RAM before the beat lands, and the write is lost
       after OKAY.
     - high
     - A slot is locked once its WR is chosen, and a W beat to its line is
       held until the WR issues or is rejected. A slot with a coalescing
       beat between compare and RAM write is not eligible for WR.
     - ``wr_lock_coalesce``, ``make model`` (pipeline model, which
       catches a missing lock but not a missing in-flight term, a listed
       known issue)
   * - R9
     - Under continuous load the PHY raises one stray read-data valid. The
       word pairs with the head tag and every later read is one line off,
       with OKAY. A lost valid shifts the other way and hangs the last read.
     - high
     - The read latency is programmed, and each return FIFO entry holds its
       due cycle. A valid outside the head's due cycle is dropped and
       recorded, and a missing valid poisons that read.
     - ``phy_stray_valid``, ``phy_lost_valid``
   * - R10
     - An AR of four lines is accepted in cycle 0. Lines 1 to 3 have no tag
       yet, so a write to line 3 in cycle 1 misses the write-after-read
       compare, and the read of line 3 later returns the newer data.
     - medium
     - A W beat whose line lies in the untagged range of an accepted burst is
       held until those lines have tags. Reads stay ordered at the AR
       handshake.
     - ``war_untagged_burst``, ``make model`` (pipeline model)
   * - R11
     - The write-queue RAM sees W beats and merge fills on its write port and
       WR fetches and forward copies on its read port, and the reorder
       buffer sees read returns and forward copies on its write port. The
       fixed-time accesses cannot wait.
     - medium
     - Fixed-time accesses win their port, while forward copies and W beats
       wait with their slot pinned. The register-file macros have one read
       port, one write port and a bit write mask, so a merge needs no
       read-modify-write.
     - ``ram_port_conflict``
   * - R12
     - All-bank refresh takes each rank out for 295 ns of every 3.9 us, about
       7.6% of its time, on top of the target 1 ceiling.
     - note
     - Stated in the budget. Same-bank refresh is available, and target 1
       results name the refresh mode used.
     - ``perf_target1``, ``perf_target1_refsb``

Findings of the ordering models
-------------------------------

The ordering models were written from the architecture before the host RTL.
The cases below were found by them and are fixed in the interface
specification (section "Ordering model"), which also gives each scenario.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 34 15

   * - id
     - failing case
     - severity
     - fix
     - covering test
   * - M1
     - An AR covering the line is accepted, and a scrub request for the line
       takes a slot in the same cycle that the splitter tags the read. Neither
       compare sees the other. A host write then coalesces into the scrub
       slot, its WR overtakes the RD, and the read returns the newer data.
     - medium
     - A scrub request is held while its line lies in the untagged range of
       an accepted burst, exactly like a W beat.
     - ``scrub_untagged_burst``, ``make model`` (pipeline model)
   * - M2
     - A read forwards from a slot whose WR is already chosen, and the WR
       issues while the forward copy still waits for the read port. If the
       slot were freed at the WR broadcast, the copy would read a reused
       slot.
     - medium
     - A slot whose WR issues with a non-zero forward count leaves the
       compares at once but is freed only when its last forward has copied.
     - ``forward_during_wr_issue``, ``make model`` (both models)
