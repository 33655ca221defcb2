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
  pseudo-channel for WL up to 12. A write is staged only once its bank is free of refresh, so writes to a bank under
  refresh cannot hold every line.
- A timing engine that rates every candidate for both slots of every cycle against all programmed DRAM timings
  (tRCD, tRP, tRAS, tRC, tRRD, tRREFD, tFAW, tCCD, tWTR, tRTW, tWR, tRTP, RL, WL, tRFC, tRFCSB, tXP, tXS, tCKE, tMRD),
  all run-time registers in CK, from legality bits and counter next-states that are registered a cycle ahead and
  selected by the issue, and a packer whose bus turns keep the two pseudo-channels within one command.
- All-bank and per-bank refresh with postponement and pull-in. A per-bank refresh goes to a closed bank with no
  queued request, and an urgent one holds back the ACTs of its pseudo-channel until it has issued. A pull-in or a
  self-refresh entry that has not issued gives way to an arriving request. A TEMP-driven rate table, power-down,
  self-refresh and a catastrophic-temperature shutdown that drains, closes all pages and reports.
- Two (72,64) SECDED codewords per 128-bit word on the DM pins, error logs, device parity logging and an interrupt.
- Init sequencer for device reset, CKE, precharge and mode registers.
- APB register port that answers after one wait state, with PREADY, PRDATA and PSLVERR from flops, so that no input
  port reaches an output port without a register.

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
| `make formal` | SymbiYosys proofs at 4 banks and 8-entry queues (4-entry front-end buffers in two tasks), with a time limit per task |
| `make mutants` | the 30 drawn mutants of `dv/mutants/table.tsv`, each run against its test on a copy of the RTL, and the equivalence proofs of the rows that no test can catch |
| `make model` | the Murphi models of the per-line ordering protocol and the selection pipeline (outside CI) |
| `make synth` | full-size synthesis for ASAP7 at the slow corner and 425 MHz (outside CI) |
| `make pnr` | synthesis, a gate-level run, place and route of the whole design at both corners, the report check, the equivalence of the routed netlist and the reset check from X (outside CI, about 25 minutes with 8 jobs) |

The tool commands and versions are kept in `tools/`, described in `tools/README.rst`. The order, limits and
per-target times of a CI run are given in `doc/verification.rst`.

## Measured results

The figures below are from the reference timing set of `doc/interface.rst` at the default parameters. The `make test`
figures were taken on the landed RTL.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| streaming page-hit reads, both pseudo-channels, per-bank refresh | 99.6% data-bus utilization | at least 90% | `make test` (`test_target_streaming`) |
| the same with all-bank refresh (no REF falls in the window, see known issues) | 100% | reported only | `make test` (`test_target_streaming`) |
| the same at RL 57, the largest RL served at the full rate | 99.0% | at least 90% | `make test` (`test_read_rl_range`) |
| random single-atom reads, adaptive paging | 0.395 ACT per CK | at least 0.38 | `make test` (`test_target_random_read`) |
| ACTs later than the earliest legal slot, tFAW-bound and tRRD-bound patterns | 0 | 0 | `make test` (`test_target_act_earliest`) |
| idle read latency, open row, AR handshake to first R beat | 16 cycles | at most 18 | `make test` (`test_target_idle_latency`) |
| the same to a closed bank | 22 cycles | reported only | `make test` (`test_target_idle_latency`) |
| full-line write streaming, both pseudo-channels, per-bank refresh, non-ECC and ECC | 96.7% and 96.7% | at least 90% | `make test` (`test_write_streaming`, `test_write_streaming_ecc`) |
| the same with all-bank refresh, window after the debt can reach its limit | 89.7% | reported only | `make test` (`test_write_streaming`) |
| two reads to one write, reset watermarks, per-bank refresh | 75.9% | reported only | `make test` (`test_mixed_stream`) |
| worst setup slack, slow corner, 2,353 ps, unbuffered netlist | -124 ps (343 endpoints, TNS -23,687 ps) | 0 | `make synth` |
| the same in the timing engine, from the candidate registers through legality, packer and issue | +172 ps | 0 | `make synth` |
| slack with the synthesis estimate of layout (wires, clock tree, buffers) | +32 ps | 235 ps (10% of the period) | `make synth` |
| cells, area, registers | 373,591 cells, 58,370 um2, 59,545 registers, 29 register-file macros | | `make synth` |
| paths from an input port to an output port | 0 | 0 | `make synth` |
| RTL line and branch coverage, Verilator, merged over the default and low-end builds | 99.1% of lines (978 of 987), 94.4% of branches (1,119 of 1,186) | 90% | `make coverage` |
| test-plan cover points | 241 of 242 hit, 1 waived | every point hit or waived | `make coverage` |
| formal proofs | 9 of 9 default tasks pass: refresh debt and per-bank round by k-induction (k = 20), timing table bounded at 7 cycles, scheduler at 9, front end at 12, the AXI response time at 28, and a cover task for each harness | every task passes | `make formal` |
| mutants | 23 of 30 killed by their tests, 6 proved equivalent, 1 waived (deliberate test bugs on copies of the RTL) | at most two waived | `make mutants` |
| `make ci` wall time, 8 cores | 16.6 minutes (`.ci/run` on a clean clone, test 308 s, formal 153 s, mutants 178 s) | | `make ci` |
| `make ci JOBS=2` wall time, pinned to two cores (`taskset -c 0,1`), RTL before the scheduler split and the retimed engine, loaded machine | 71 minutes: lint 237 s, test 801 s, coverage 1,690 s, formal 1,113 s, mutants 394 s | at most 90 minutes | `make ci` |
| the same targets on two cores on the reworked RTL, run one by one, loaded machine | lint 281 s, test 660 s, coverage 604 s, formal 919 s (mutants 582 s on four cores) | | `make ci` |
| layout of the whole design, default parameters: cells, area, utilization | 424,975 cells, 62,827 um2, 53.6% | | `make pnr` |
| setup WNS at the slow (WC) and fast (BC) corners, 2,353 ps | +275.4 ps and +926.9 ps, TNS 0 | 0 | `make pnr` |
| hold WNS at WC and BC | +19.2 ps and +13.5 ps, TNS 0 | 0 | `make pnr` |
| hold buffers inserted by layout | 3,224 (1,682 at the clock tree, 1,542 at global route) | | `make pnr` |
| router DRC violations, unrouted nets | 0 and 0 | 0 | `make pnr` |
| routed netlist against the RTL, equivalence checker | equal | equal | `make pnr` |
| `test_smoke_rw` on the synthesized netlist, control outputs known after reset from X (synthesized and routed) | passed, passed | pass | `make pnr` |

The `make pnr` and `make synth` figures were taken on the landed RTL (revision 5d55afe for the layout, dbc1676 for
synthesis, both with the RTL of this revision), the layout from a clean start that took 24 minutes with 8 jobs. An
earlier run on the revision before the last refresh and staging changes gave the same verdicts (setup +420.9 ps at
WC, hold +11.8 ps at BC, 2,788 hold buffers).

## Known issues

Each line is a failing check, a missed target, a weakness found by a probe or a step not yet run, with its reason.

- Static timing at 425 MHz is not met on the landed RTL (`make synth`): the worst setup slack of the unbuffered
  netlist is -124 ps on 343 endpoints, in the reorder buffer's pick, the scheduler's write-queue chain pointers and the
  refresh unit's bank block, and the layout estimate meets the clock with 32 ps to spare against a goal of 235 ps.
  The timing engine, rebuilt from registered legality bits, has +172 ps. The best figures of this revision were
  0 failing endpoints, a worst slack of +27 ps and an estimate of +220 ps, on the RTL before the ACT hold of an
  urgent per-bank refresh and the staging rule in a bank's refresh wait were added. Two rounds of fixes were made,
  and static slack moves by 70 to 100 ps between synthesis runs of nearly the same RTL.
- Formal (`make formal`): the timing table is bounded at 7 cycles in CI; without a time limit it reached 9 of the
  10 cycles that the longest rule at formal size needs, in 37 minutes, and its induction step did not decide, so
  it is not proved by induction. The scheduler proof is bounded at depth 9. Two front-end tasks use 4-entry
  buffers in place of 8, because filling 8-entry queues does not finish within the limit. The response-time task
  (`fe_bound`) covers one burst of each direction at depth 28, and the task with a younger read
  (`fe_bound_order`, depth 30) runs outside CI. The 7 cycles that the read response bound of the specification
  allows for younger beats already queued are argued, not proved. The refresh-debt proof holds one formal-size set
  of timings.
- A per-bank refresh goes to the free bank used most recently, not least recently as first planned, because a
  sequential stream opens next the bank it used least recently. Least-recently-used order gave 84% to 86% write
  streaming, most-recently-used 96.7% (`make test`, `test_write_streaming`). `doc/architecture.rst` states the rule.
- The rule that the last refreshed bank sits out the first pick of a new round does not cover a round that picks
  b, c and then b again at its boundary. The second REFSB to b can then wait up to tRFCSB, which the urgency bound
  U does not contain. With the reference tRFCSB it stays within U. With tRFCSB near 600 slots the debt could pass
  POSTPONE. No test builds this case yet.
- The all-bank streaming figures of reads and writes hold no REF, because the refreshes pulled in after init cover
  the window. `test_write_streaming` also reports a later window that holds four REFs per pseudo-channel (89.7%).
- The 2:1 read and write mix reaches 75.9% (`make test`, `test_mixed_stream`), held back by the read and write
  turnarounds of the scheduler. It is a reported figure.
- The write staging holds twelve lines per pseudo-channel (about 14,000 flops), and each scheduler keeps a
  QUEUE_DEPTH x QUEUE_DEPTH order matrix. The registered legality of the timing engine added about 4,000 flops,
  about half of them ok bits that could come from compare bits shared by all banks.
- `test_review_stress` sends no read to a line that a pending read already holds, because the testbench's order
  monitor charges a forwarded read with the commands of a younger read of the same line. The stress test checks
  the response-time bound of every response, not the age-cap bound L.
- `test_review_stress` with seed 8 and QUEUE_DEPTH = 64 fails its age-cap check (`make test`: 28 requests past L,
  the worst by 196 cycles). The testbench takes a read's entry cycle as 2 cycles after its AR handshake, but under
  this load read lines wait for reorder-buffer slots. In a copy of the run that logged the scheduler's entry cycles,
  597 of 1,679 read lines entered later than that estimate, by up to 850 cycles, and with the logged entry cycles all
  3,259 requests met L, with 30 cycles to spare at worst. The specification (Selection order) gives the limits on a
  read's entry cycle. An estimate taken from the upper limit, from the AR and R handshakes alone, also met L on every
  request in that copy, and the testbench does not use it yet.
- The fairness and order checks of the testbench read the candidate and legality signals between units, because
  "offered" is not visible at the ports. In the gate-level run the offer monitor gets empty nets, so the fairness
  check does nothing there. The packer assertion `a_act_ahead_of_pre` checks slot 0 only.
- The write term of the age-cap bound L for twelve staging holders is derived in the specification by an argument
  on the selection rules. `test_dr26_staging_holders` meets it, and no proof covers it.
- `test_pre_ref_one_cycle` and `test_act_pre_col_one_cycle` report how many such cycles they made, and only
  `make coverage` fails when their cover points are missed. Since the refresh changes, `test_pre_ref_one_cycle`
  makes a single cycle with a PRE and a REF (11 before), so that cover point rests on one event.
- Mutant m34 is waived (APB setup decode, equivalent only under the protocol). The rows proved equivalent are
  proved at the default parameters, and assertions are not part of those proofs.
- `make ci JOBS=2` on two cores was measured whole at 71 minutes only on the RTL before the scheduler split and the
  retimed engine, with other work loading the machine. On the reworked RTL its targets were run one by one on two
  cores (about 41 minutes without mutants, which ran on four cores), and no whole two-core run of the landed RTL
  finished before it landed.
- Coverage leaves out the high-end build, whose C++ compile alone took over 15 minutes, so that end runs in
  `make lint` and `make test` only. One cover point is waived (`dv/coverage/cover_waivers.txt`): two refreshes in
  one cycle, which the refresh manager never offers. Nine RTL lines and 67 branches are not reached, and the
  cases they stand for have not been worked out.
