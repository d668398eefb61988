# Oxlip-DMC

Oxlip-DMC is a DDR5 RDIMM memory controller in SystemVerilog. It drives one
lockstep 80-bit channel of x8 devices in two ranks of 32 banks, behind an AXI4
slave with 512-bit data and one beat per 64-byte line, APB4 registers and a
level interrupt, and in front of a command-slot PHY interface. It runs at
600 MHz, a quarter of the DDR5-4800 DRAM clock, and targets ASAP7.

The controller is built for hash-table probe traffic, where nearly every read
opens a new row. Its scheduler keeps random probes from being starved by a
streamer, its Reed-Solomon chipkill survives a dead x8 device plus one more
symbol error, and it manages row hammer with RFM and directed refresh fed by
a frequent-row table and a checked random sampler.

## Block diagram

```
             AXI4 slave (512-bit, 8-bit ID)                   APB4      irq
                        |                                       |        ^
   +--------------------v--------------------+            +-----v--------+--+
   | oxl_host                                |            | oxl_regs         |
   |  AR queues 8 x 16, round-robin split    |            |  config, shadow  |
   |  reorder buffer 64 x 512 (RAM)          |            |  timing, commit, |
   |  write queue 32 x 512 (RAM), merges,    |            |  interrupts      |
   |  forwarding, hazards, read return FIFO  |            +--------+---------+
   +---+---------------^------------+--------+                     | cfg
       | line requests |            | write lines                  v
   +---v-----+         |       +----v---------+            (every unit)
   | oxl_map |         |       | oxl_ecc enc  |----> phy_wr_data (640)
   +---+-----+         |       +--------------+
       | descriptors   | decoded lines
   +---v----------+    |       +--------------+
   | oxl_sched    |    +-------| oxl_ecc dec  |<---- phy_rd_data (640)
   |  pool 128,   |            | RS(20,16) x4 |
   |  bank queues,|            +------+-------+
   |  arbitration |                   | line status (via host)
   +---+------^---+            +------v-------+
       |      | maintenance    | oxl_scrub    |  records, buckets,
       |   +--+----------+     |  patrol and  |  marking, patrol and
       |   | oxl_refresh |     |  demand scrub|  demand scrub
       |   | REF, RAA,   |     +--------------+
       |   | table, DRFM |
       |   +--^----------+
       | finalists | issued commands
   +---v----------+-+
   | oxl_timing     |----> two PHY command slots (row, column)
   +----------------+
```

## Features

- AXI4 slave: INCR bursts of 1 to 256 beats and WRAP bursts of 2 to 16
  beats of 64 bytes, per-ID read order with interleaving across IDs, write
  responses in AW order, SLVERR for FIXED bursts, other sizes and 4 KB
  crossings, DECERR at or above 32 GiB.
- Host queues: a read burst queue of 16 per requester (the interconnect keeps
  at most 16 read bursts of one requester outstanding), split round-robin
  across the eight requesters with a per-requester reorder-buffer cap, a
  64-line reorder buffer, a 32-line write queue with coalescing, partial-write
  merge reads, write-to-read forwarding and the hazard rules of the ordering
  contract. Reads are ordered when they get their tag, so no W beat waits
  for a read burst.
- Scheduler: a 128-entry descriptor pool with per-bank read and write
  queues, read mode and write drains bounded by WR count and read age,
  closed-page policy with auto-precharge and row-hit limits, a registered
  arbitration tree that hands per-rank finalists to the issue stage,
  requester blacklisting, maintenance arbitration, and a scheduling enable.
- Timing: every DDR5 constraint of the specification at DRAM-clock
  resolution on two command slots per cycle, with per-bank state.
- Reset recovery with the DRAM initialized: every bank is precharged, every
  rank waits the longest maintenance time, owed refreshes start at the limit,
  and the write-data pipeline finishes every WR issued before the reset.
- Refresh: all-bank or same-bank refresh with bounded postponement, RAA
  counters with RFM, and a row-hammer bound for any traffic: a 16-entry
  overcounting frequent-row table per bank in register-file macros, windows
  counted in refreshes, a DRFM pending register per bank that blocks the
  bank's ACTs until its DRFM, saturation posts, and a Gold sampler of two
  32-bit LFSRs as extra protection.
- ECC: RS(20,16) over GF(2^8), four codewords per line, a syndrome-zero fast
  path, two-error correction or a marked device plus one error, and a line
  check that poisons anything else.
- Scrub: error records, counters, per-device leaky buckets with automatic
  device marking, patrol and demand scrub with corrected write-back.
- Registers: APB4 with a shadowed timing set applied at idle, interrupt
  status and enable. `sw/oxl_regs.h` is the C register header.

The port, register and ordering contract is in `doc/interface.rst`. The
design-review findings and their covering tests are in
`doc/design_review.rst`.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It takes about 15 minutes on 8 cores and runs three targets:

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the RTL, with and without the bound checkers |
| `make test` | the ECC unit testbench with target 4, the refresh unit testbench, and the top-level suite of `dv/tests/tests.txt` with assertions on and random initial state |
| `make elab` | Yosys elaboration of the whole design, failing on latches, loops, undriven or multiply driven nets |

Other targets, not run in CI: `make model` (the Murphi ordering models,
with rumur from Debian), `make formal` (SymbiYosys proofs at one rank of two
banks) and `make synth` (synthesis and timing on ASAP7 with the OpenROAD
flow in `$FLOW_HOME`, see `syn/`). `make ecc-target4` and `make
refresh-test` run parts of `make test` on their own.

Tools used: Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
the PyPI packages galois and reedsolo (installed by `.ci/run`).

## Measured results

Every figure below was measured on main by the make target named with it,
at the default DDR5-4800 timing set, on seed 1.

| target | requirement | measured | make target (test) |
| --- | --- | --- | --- |
| 1. uniform random reads over both ranks | 90% of the activation bound set by tFAW and tRRD_S | 59.8% of the bound with all-bank refresh, 63.2% with same-bank refresh; the data-bus ceiling 4/(4+tRANK) is 66.7% | `make test` (perf_target1, perf_target1_refsb) |
| 2. one streamer and seven random requesters | no random requester's mean latency above 2.0 times its latency alone | 1.29 times (46.6 cycles alone, from ARVALID) | `make test` (perf_target2) |
| 3. RFM and DRFM cost under uniform traffic | under 4% of target 1's throughput | 0.02% (17 DRFM and no RFM in the measured window) | `make test` (perf_target3) |
| 4. 1,000,000 lines with random three-device corruption | fewer than 10 silently miscorrected | 0 with no device marked, 0 with a marked device | `make ecc-target4` (also in `make test`) |

Target 1 cannot be met at the default set by any scheduler. One rank gives
at most one burst per tCCD_S (8 nCK), so every burst must switch rank, and
every switch costs the rank turnaround, which leaves 4/(4+tRANK) of the bound
on the data bus. The figure is reported against both the target and that
ceiling, so the scheduler's own loss stays visible. Most of the remaining
loss comes from all-bank refresh, which takes both ranks out together for
tRFC once per tREFI.

Other runs:

| run | result | target |
| --- | --- | --- |
| ordering models | both models pass (message model 459,441 states in 14 s, pipeline model 1,003,521 states in 109 s); 12 of 14 deliberately weakened copies are caught | `make model` |
| timing unit at one rank of two banks | 20 rule assertions proved unbounded (abc pdr), 251 s | `make formal` |
| scheduler at one rank of two banks | blacklisted requester served within 16 cycles and no request lost or duplicated, bounded at depth 32 (one request) and 17 (three requests) | `make formal` |
| synthesis and timing at 1,667 ps | not measured: the flat ABC mapping of about 424,000 generic gates did not finish within 80 minutes | `make synth` |

The formal harnesses, their fixed small timing set and their limits are in
`doc/verification.rst`.

### Frequent-row table sizing

The table keeps every row at or below the victim limit T for any traffic,
and its size only decides when it saturates. A bank takes at most
A = floor((tREFI - tRFC) / tRC) ACTs per refresh interval: 74 in normal mode
at the default set, and 37 in same-bank mode at tREFI2 = 4,680 nCK with
tRFCsb = 312 nCK. A window of F refreshes of the bank spans at most F + 5
intervals at the reset POSTPONE of 4, so it holds at most W = (F + 5) x A
ACTs, and with 16 entries the spillover count stays at or below floor(W / 17).
The post level P = floor(T / (2 x (R / F + 2))) must therefore exceed that,
which gives the lowest T without saturation below. A lower T still holds the
bound, but the bank then posts a DRFM for every ACT of an untracked row, and
the table would need about W / (P - 1) - 1 entries not to.

| mode (R) | F | W | lowest P | lowest T without saturation |
| --- | --- | --- | --- | --- |
| normal (8,192) | 16 | 1,554 | 92 | 94,576 |
| normal (8,192) | 64 (reset) | 5,106 | 301 | 78,260 |
| normal (8,192) | 256 | 19,314 | 1,137 | 77,316 |
| normal (8,192) | 8,192 | 606,578 | 35,682 | 214,092 |
| same-bank (16,384) | 64 | 2,553 | 151 | 77,916 |
| same-bank (16,384) | 256 | 9,657 | 569 | 75,108 |
| same-bank (16,384) | 16,384 | 606,393 | 35,671 | 214,026 |

For example, T = 32,768 in normal mode at F = 64 gives P = 126 and needs
about 40 entries, and T = 16,384 gives P = 63 and needs about 82. Such limits
are supported with saturation posts, which are counted in CNT_FRT_SAT and
raise IRQ_FRT_SAT. The reset value of POST_LEVEL, 504, is T = 131,072 at
F = 64 in normal mode.

## Known issues

Each line is a test that fails, a target that is missed, a feature not yet
built or a weakness found by a test, a model or by reasoning. The failing
tests stay in the suite and are listed in `dv/tests/known_issues.txt` (and,
for the refresh unit testbench, in `dv/refresh/refresh.mk`), so they are
reported but do not fail `make test`.

- Target 1 is missed (perf_target1, perf_target1_refsb): the 90% target lies
  above the 66.7% data-bus ceiling at the default set, as explained above.
- Row-hammer accounting is not met (hammer_double_sided, hammer_many_sided,
  and unit_hammer of the refresh unit testbench). A DRFM is posted when one
  aggressor's table count reaches the threshold, so a victim between two
  aggressors reaches about twice the threshold first (1,021 at threshold 512,
  and 404 at 284 with sixteen rows). Window clears also forget counts. Meeting
  the accounting needs a change of the architecture (posting at a fraction of
  the threshold per neighbour, and a window tied to the refresh of the
  victims), which has not been reviewed yet.
- Synthesis and timing have not been measured (`make synth` did not finish).
  The issue stage of oxl_timing is estimated at 1.5 to 1.9 ns against the
  1,667 ps cycle, and only one ECC correction lane has been timed alone
  (606 ps of slack before placement).
- `make model` fails on purpose: two weakened copies of the pipeline model
  (the beat-in-flight term and the compare-cycle drop of WR eligibility) are
  not caught, because every write in the model goes to one line and no merge
  fill delays a beat. No top-level test catches the same fault either.
- A W beat whose line lies in an untagged read burst range is held, so a
  steady stream of read bursts to the same lines can delay writes without a
  bound.
- The host's PHY and merge event queue takes up to three events a cycle and
  sends one, so it can drop events under sustained PHY faults, and no counter
  shows such a drop. A DRFM post that finds the per-rank queue full is
  dropped and not counted either.
- A second device that fails completely only ever gives poisoned lines, and
  buckets rise only on corrected lines, so it raises SECOND_DEV only if it
  first gives correctable errors.
- The sampler's fixed reset seed keeps the low Gold bits at zero for a while,
  so the first ACTs after reset or a zero seed are sampled far above the
  programmed rate.
- A hostile requester with back-to-back row misses to one bank reaches about
  one ACT per 63 cycles against the tRC bound of 29, which is measured and not
  yet explained.
- The scheduler proofs are bounded, and the timing proof runs at a small
  fixed timing set at one bank group, so the _S rules and the rank
  turnaround are proved only in simulation.
- Coverage, mutation testing and place and route have not been run.
- The unloaded read latency (about 33 cycles in the plan) has not been
  measured on its own.

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | the RTL (`oxl.f`) and bound checkers (`chk/`, `oxl_chk.f`) |
| `dv/` | the top-level testbench (`tb/`), the DRAM-and-PHY model (`model/`), tests (`tests/`), the ECC and refresh unit testbenches |
| `doc/` | interface specification and design-review record |
| `model/` | Murphi models of the ordering rules |
| `syn/` | elaboration script and OpenROAD flow setup |
| `scripts/` | test runner, table and vector generators, LFSR and field checks |
| `sw/` | C register header |
