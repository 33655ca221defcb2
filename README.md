# Taupe-HBMC

Taupe-HBMC is a memory controller for one HBM2 channel in pseudo-channel mode. It serves the 128-bit channel as two
64-bit pseudo-channels with 32-byte atoms at burst length 4, behind an AXI4 slave port of 512 bits and an APB register
port, and ends at a command-level PHY interface with two row and two column command slots per controller cycle. The
reference flow is ASAP7 with the controller clock at 425 MHz and HBM CK at 850 MHz.

```
            +-----------+   line requests   +--------------+  candidates  +-----------+
 AXI4 ----->| front end |------------------>|  scheduler   |------------->| command & |---> PHY commands,
 512 bit    | map, WDB, |<--- read lines ---| PC0 and PC1  |<-- issued ---| data path |     write data
            | ROB, B    |                   +--------------+              |  (slots)  |<--- read data, parity,
            +-----------+                          ^   ^                  +-----------+     TEMP, CATTRIP
                 ^   ^                             |   |  legal per slot      ^    ^
                 |   +-------- ECC encode/decode --+---+----------------------+    |
 APB --> registers and init sequencer --> refresh and power manager --> timing engine
```

## Features

- AXI4 slave, 512-bit data: at least 64 read and 32 write bursts outstanding, FIXED, INCR and WRAP bursts of 1 to
  256 beats, every size from 1 to 64 bytes, per-ID ordering through a 64-line reorder buffer, posted writes through
  a 32-line write data buffer, read forwarding from queued full writes.
- Programmable address map with bank XOR hashing and DECERR above capacity.
- Two schedulers, one per pseudo-channel, with FR-FCFS selection in entry order over both queues, an exact age cap
  in which the oldest aged request of a bank owns it until it has issued, open, closed and adaptive paging, read and
  write modes with watermarks, and read-modify-write for partial writes in ECC mode.
- Twelve write staging lines per pseudo-channel, so that full-line writes stream at one WR per cycle on each
  pseudo-channel for WL up to 12.
- A timing engine that rates every candidate for both slots of every cycle against all programmed DRAM timings
  (tRCD, tRP, tRAS, tRC, tRRD, tRREFD, tFAW, tCCD, tWTR, tRTW, tWR, tRTP, RL, WL, tRFC, tRFCSB, tXP, tXS, tCKE, tMRD),
  all run-time registers in CK, and a packer whose bus turns keep the two pseudo-channels within one command.
- All-bank and per-bank refresh with postponement and pull-in, where a pull-in that has not issued gives way to an
  arriving request, a TEMP-driven rate table, power-down, self-refresh and a catastrophic-temperature shutdown that
  drains, closes all pages and reports.
- Two (72,64) SECDED codewords per 128-bit word on the DM pins, error logs, device parity logging and an interrupt.
- Init sequencer for device reset, CKE, precharge and mode registers.

Build parameters are `NUM_BANKS` (8, 16, 32), `QUEUE_DEPTH` (16 to 64), `ROW_WIDTH` (12 to 15) and `AXI_ID_WIDTH`
(1 to 16), all in one `thb_cfg_t` value. The specification is `doc/interface.rst`, the architecture
`doc/architecture.rst`, the review of the architecture `doc/design_review.rst`, the test plan and its flows
`doc/verification.rst` and the proofs `doc/formal.rst`. Software sees the registers through `include/thb_regs.h`.

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and
`make mutants`, each in parallel over the machine's cores. `.ci/run` calls it.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and on every parameter end |
| `make elab` | reads the whole design in synthesis and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | the unit benches and the top-level tests of `dv/tests.txt`, each top-level run from a random register state drawn from its seed, with a summary line |
| `make coverage` | line and branch coverage of the RTL in Verilator over the default and low-end builds, and the test plan's cover points |
| `make formal` | SymbiYosys proofs at 4 banks and 8-entry queues, with a time limit per task |
| `make mutants` | the 30 drawn mutants of `dv/mutants/table.tsv`, each run against its test on a copy of the RTL, and the equivalence proofs of the rows that no test can catch |
| `make model` | the Murphi models of the per-line ordering protocol and the selection pipeline (outside CI) |
| `make synth` | full-size synthesis for ASAP7 at the slow corner and 425 MHz (outside CI) |
| `make pnr` | synthesis, a gate-level run, place and route of the whole design at both corners, the report check and the equivalence of the routed netlist (outside CI, over an hour) |

The tool commands and versions are kept in `tools/`, described in `tools/README.rst`.

## Measured results

The figures below are from the reference timing set of `doc/interface.rst` at the default parameters.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| streaming page-hit reads, both pseudo-channels, per-bank refresh | 97.3% data-bus utilization | at least 90% | `make test` (`test_target_streaming`) |
| the same with all-bank refresh (no REF falls in the window, see known issues) | 100% | reported only | `make test` (`test_target_streaming`) |
| the same at RL 57, the largest RL served at the full rate | 98.2% | at least 90% | `make test` (`test_read_rl_range`) |
| random single-atom reads, adaptive paging | 0.395 ACT per CK | at least 0.38 | `make test` (`test_target_random_read`) |
| ACTs later than the earliest legal slot, tFAW-bound and tRRD-bound patterns | 0 | 0 | `make test` (`test_target_act_earliest`) |
| idle read latency, open row, AR handshake to first R beat | 16 cycles | at most 18 | `make test` (`test_target_idle_latency`) |
| the same to a closed bank | 22 cycles | reported only | `make test` (`test_target_idle_latency`) |
| full-line write streaming, both pseudo-channels, per-bank refresh, non-ECC and ECC | 55.7% and 55.3% | reported only | `make test` (`test_write_streaming`, `test_write_streaming_ecc`) |
| the same with all-bank refresh, window after the debt can reach its limit | 94.9% | reported only | `make test` (`test_write_streaming`) |
| two reads to one write, reset watermarks, per-bank refresh | 75.3% | reported only | `make test` (`test_mixed_stream`) |
| worst setup slack, slow corner, 2,353 ps, unbuffered netlist | -350 ps (2,441 endpoints, TNS -248,838 ps) | 0 | `make synth` |
| slack with the synthesis estimate of layout (wires, clock tree, buffers) | -42 ps | 235 ps (10% of the period) | `make synth` |
| cells, area, registers | 353,395 cells, 54,811 um2, 53,236 registers, 29 register-file macros | | `make synth` |
| RTL line and branch coverage, Verilator, merged over the default and low-end builds | 99.3% of lines (913 of 919), 94.3% of branches (1,054 of 1,118) | 90% | `make coverage` |
| test-plan cover points | 235 of 242 hit, 7 waived | every point hit or waived | `make coverage` |
| formal proofs | 8 of 8 default tasks pass: refresh debt by k-induction (k = 20), timing table bounded at 7 cycles, scheduler at 9, front end at 12, and a cover task for each harness | every task passes | `make formal` |
| mutants | 23 of 30 killed by their tests, 6 proved equivalent, 1 waived (deliberate test bugs on copies of the RTL) | at most two waived | `make mutants` |
| layout of the whole design, default parameters: cells, area, utilization | 340,885 cells, 47,650 um2, 61.4% | | `make pnr` |
| setup WNS at the slow (WC) and fast (BC) corners, 2,353 ps | +53.6 ps and +233.4 ps | 0 | `make pnr` |
| hold WNS at WC and BC | +3.2 ps and -112.7 ps (59 endpoints, TNS -3,323 ps) | 0 | `make pnr` |
| router DRC violations, unrouted nets | 0 and 0 | 0 | `make pnr` |
| routed netlist against the RTL, equivalence checker | equal | equal | `make pnr` |
| `test_smoke_rw` on the synthesized netlist, control outputs known after reset from X (synthesized and routed) | passed, passed | pass | `make pnr` |

The layout figures were taken on the RTL before the exact age cap, the write staging and the timing fixes of the
scheduler, reorder buffer and refresh manager were merged, and from a `make pnr` that was resumed at the clock tree
step after a change of the clock-tree hook.

## Known issues

Each line is a failing check, a missed target, a weakness found by a probe or a step not yet run, with its reason.

- Static timing at 425 MHz is not met (`make synth`): the worst setup slack is -350 ps on 2,441 endpoints, most of
  them in the timing engine (the bank counters, fed from the scheduler candidates through the legality, the packer
  and the issue), and the estimate of layout misses by 42 ps against a goal of 235 ps to spare. A run on the commit
  before the last staging change gave -100 ps on 289 endpoints. Two rounds of RTL fixes were made (the
  reorder buffer's read-out pick, the earliest-PRE counter, the PRE pick and the power-state decode are off the
  critical list). The best figure seen was -23 ps on 26 endpoints before the twelve-line write staging grew the
  netlist, and synthesis results move by 50 to 100 ps between runs of nearly the same RTL. Synthesis turns spare time
  into area, so the 10% margin in the estimate needs the margin in the constraints as well as in the RTL.
- Hold at the fast corner fails in layout by up to 113 ps on 59 endpoints (`make pnr`). The worst path is the
  combinational APB read path from `apb_req` to `apb_rsp`, which answers in the access phase without a wait state.
  Hold repair stopped at its buffer limit in full rows, after adding about 75,700 buffers. Two attempts were made.
- The layout, its equivalence proof and the gate-level runs were made on the RTL before the merges of this revision
  (exact age cap, write staging, timing fixes), from a `make pnr` resumed at the clock tree step, and have not been
  run on the landed RTL. The equivalence of the synthesized netlist ran out of its 60-minute budget, while the routed
  netlist was proved. The reference treats an x of the RTL (a read past the end of an array) as don't-care.
- Full-line write streaming with per-bank refresh reaches only 55% of the data bus, and the 2:1 read and write mix
  75% (`make test`), because a REFSB of the bank that the stream opens next holds every staged write of its
  pseudo-channel and the write data buffer fills. With all-bank refresh the same stream reaches 95%.
- The all-bank streaming figures of reads and writes hold no REF: the refreshes pulled in after init cover the
  window of 4 tREFI. `test_write_streaming` also reports a later window that contains refreshes (95%).
- The write staging holds twelve lines per pseudo-channel (about 14,000 flops), because a write may open or close a
  row only once it holds a staging line. Letting unstaged writes precharge and activate would allow fewer.
- Each scheduler keeps a QUEUE_DEPTH x QUEUE_DEPTH order matrix for the exact age cap and the oldest-first pick,
  which took a scheduler from about 6,900 to 9,300 um2.
- Formal (`make formal`): the timing table is bounded at 7 cycles in CI, because the 10-cycle run that spans the
  longest rule at formal size (task `deep`) reached only step 7 in 6 minutes, and its induction (`prove`) did not
  decide. The scheduler (depth 9) and front end (depth 12) proofs are bounded and shallow, and the front-end harness
  allows at most three bursts of one or two beats per direction. The refresh-debt proof closes by induction, but for
  one formal-size set of timings only. The no-loss half of exactly-once (`fe_bound`, the response time of the
  interface specification) does not finish within the limit, so in CI it is checked only by the simulation assertion
  `a_nothing_lost`, which detects a loss but not a slow response.
- The fairness and order checks of the testbench read the candidate and legality signals between units, because
  "offered" is not visible at the ports.
- An SRE that is already in the maintenance candidate register is not withdrawn by an arriving request, so the request
  then waits for the SRX, tCKE and tXS. The specification leaves this case open.
- Mutant m34 is waived (APB setup decode, equivalent only under the protocol). The six rows proved equivalent are
  proved at the default parameters, and assertions are not part of those proofs.
- Coverage leaves out the high-end build, whose C++ compile alone took over 15 minutes, so that end runs in
  `make lint` and `make test` only. Seven cover points are waived (`dv/coverage/cover_waivers.txt`): two refreshes
  in one cycle, which the refresh manager never offers, two that only the high-end build reached (a PRE and a REF in
  one cycle, and an ACT, a PRE and a column command in one cycle), a write-data parity report on pseudo-channel 0
  and TEMP codes 5 to 7. Coverage also does not reach an init with no MR_EN bit and an unaligned APB address.
- `make ci` takes about 30 minutes (lint 4, test 5, coverage 5, formal 12 and mutants 4 minutes) on 8 cores. On 2 cores the coverage builds and the formal tasks take it well past
  half an hour.
- A review of this revision's changes, made from the documents, found eight faults that are open
  (`doc/design_review.rst`, DR-19 to DR-26). Three are possible deadlocks: twelve staged writes to one row while an
  unstaged write hits the open row (DR-19), an aged owner whose PRE waits on blocked hits (DR-20), and a mode hold
  that waits for a batch of writes that never comes (DR-21). None of them has been checked against the RTL or
  covered by a test yet, and the random tests have not shown them. The others are a response-time bound that a
  stream of younger IDs breaks (DR-22), a per-bank term missing from the age-cap bound (DR-23), a pull-in PREA that
  can close the row of a new read (DR-24) and a PRE that can break the ACT turn bound (DR-25).
