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

- AXI4 slave, 512-bit data: 64 read and 32 write bursts outstanding, FIXED, INCR and WRAP bursts of 1 to 256 beats,
  every size from 1 to 64 bytes, per-ID ordering through a 64-line reorder buffer, posted writes through a 32-line
  write data buffer, read forwarding from queued full writes.
- Programmable address map with bank XOR hashing and DECERR above capacity.
- Two schedulers, one per pseudo-channel, with FR-FCFS selection, an age cap, open, closed and adaptive paging,
  read and write modes with watermarks, and read-modify-write for partial writes in ECC mode.
- A timing engine that rates every candidate for both slots of every cycle against all programmed DRAM timings
  (tRCD, tRP, tRAS, tRC, tRRD, tRREFD, tFAW, tCCD, tWTR, tRTW, tWR, tRTP, RL, WL, tRFC, tRFCSB, tXP, tXS, tCKE, tMRD),
  all run-time registers in CK.
- All-bank and per-bank refresh with postponement and pull-in, a TEMP-driven rate table, power-down, self-refresh
  and a catastrophic-temperature shutdown that drains, closes all pages and reports.
- Two (72,64) SECDED codewords per 128-bit word on the DM pins, error logs, device parity logging and an interrupt.
- Init sequencer for device reset, CKE, precharge and mode registers.

Build parameters are `NUM_BANKS` (8, 16, 32), `QUEUE_DEPTH` (16 to 64), `ROW_WIDTH` (12 to 15) and `AXI_ID_WIDTH`
(1 to 16), all in one `thb_cfg_t` value. The specification is `doc/interface.rst`, the architecture
`doc/architecture.rst` and the review of the architecture `doc/design_review.rst`. Software sees the registers
through `include/thb_regs.h`.

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab`, `make test` and `make mutants`. `.ci/run` calls it.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and on every parameter end |
| `make elab` | reads the whole design in synthesis and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | the unit benches and the top-level tests of `dv/tests.txt`, in parallel, with a summary line |
| `make model` | the Murphi models of the per-line ordering protocol and the selection pipeline (outside CI) |
| `make formal` | SymbiYosys proofs at 4 banks and 8-entry queues (outside CI) |
| `make coverage` | line and branch coverage of the RTL in Verilator over the tests and unit benches (outside CI, about 12 minutes) |
| `make mutants` | the 30 drawn mutants of `dv/mutants/table.tsv`, each run against its test on a copy of the RTL |
| `make synth` | full-size synthesis for ASAP7 at the slow corner and 425 MHz (outside CI) |

The tool commands and versions are kept in `tools/`, described in `tools/README.rst`.

## Measured results

The figures below are from the reference timing set of `doc/interface.rst` at the default parameters.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| streaming page-hit reads, both pseudo-channels, per-bank refresh | 90.8% data-bus utilization | at least 90% | `make test` (`test_target_streaming`) |
| the same with all-bank refresh | 98.3% | reported only | `make test` (`test_target_streaming`) |
| random single-atom reads, adaptive paging | 0.396 ACT per CK (99% of 0.4) | at least 0.38 | `make test` (`test_target_random_read`) |
| ACTs later than the earliest legal slot, tFAW-bound and tRRD-bound patterns | 0 | 0 | `make test` (`test_target_act_earliest`) |
| idle read latency, open row, AR handshake to first R beat | 16 cycles | at most 18 | `make test` (`test_target_idle_latency`) |
| the same to a closed bank | 22 cycles | reported only | `make test` (`test_target_idle_latency`) |
| worst setup slack, slow corner, 2,353 ps, unbuffered netlist | -301 ps (52 endpoints) | 0 | `make synth` |
| slack with the synthesis estimate of layout (wires, clock tree, buffers) | +13 ps | 0 | `make synth` |
| cells, area, registers | 238,971 cells, 38,447 um2, 37,057 registers, 29 register-file macros | | `make synth` |
| RTL line and branch coverage, Verilator, merged over builds and instances | 99.0% of lines, 97.7% of branches | 90% | `make coverage` |
| mutants killed | 18 of 30 | 28 | `make mutants` |

Place and route, equivalence of the netlist and gate-level simulation have not been run, and the project has no
place-and-route target yet.

## Known issues

Each line is a failing check, a missed target, a weakness found by a probe or a step not yet run, with its reason.

- Static timing of the synthesized netlist fails by up to 301 ps on 52 endpoints (`make synth`). The worst paths are
  the reorder buffer's read-out pick (from the read-line index into the pick register), the PRE pick of the
  pseudo-channel 0 scheduler, and the earliest-PRE counter of the timing engine. The synthesis estimate of layout
  meets the clock by 13 ps, so the margin is thin either way.
- Place and route, equivalence of the routed netlist, hold timing at the fast corner and a gate-level simulation
  from unknown state have not been run.
- Write bandwidth on a stream of full-line writes is about 45% of the column bus, because each pseudo-channel has
  two staging lines and a line holds its staging line until its data has been sent.
- Reads run at the full rate only up to RL of about 54 slots, because the read tag FIFO holds 32 commands per
  pseudo-channel.
- The age-cap bank block is approximate. Any aged request blocks younger requests in its bank, but a younger aged
  request can still hit before an older aged one unless the older one is the oldest aged request of its queue.
- Twelve of the 30 mutants survive (`dv/mutants/survivors.txt` gives the reason for each). Seven of them extend a
  loop past the end of an array or feed only an assertion and are equivalent by reasoning, but no equivalence proof
  was run. Four need new tests for the age cap, the PRE and column pair in the scheduler, the fairness of the
  pseudo-channel turn and the oldest-first order. One (m33) is killed by `test_target_act_earliest` but survives its
  own test. `make mutants` passes while only these listed rows survive.
- The bounded proofs of `make formal` are shallow: the timing engine to depth 6, the scheduler to depth 9 and the
  front end to depth 12, and none of them closes by induction. The front end proof covers only the at-most-once half
  of "every accepted request returns exactly once". Its bounded-response task (`bound`, not a default task) fails on
  legal interleaving of IDs, because its bound was not taken from the specification. The refresh-debt proof failed
  at steps 24, 34 and 35 on earlier forms of the refresh manager, each fixed since. With the current RTL and REF_EN
  held, it found no failure through step 34, and the depth of 40 was not reached in this session. `make formal`
  is not in CI, because the jobs take 10 to 20 minutes each.
- A refresh pulled in on an idle pseudo-channel keeps its banks blocked until it issues, and the next pull-in starts
  as soon as the previous REF issues. A request that arrives meanwhile can wait up to about 2 x tRFC (205 to 305
  cycles were seen for a lone write after init, against 18 without refresh). `test_lone_write_latency` therefore runs
  with refresh off. A started pull-in should be dropped when the pseudo-channel stops being idle.
- The top-level tests for the four cases that the Murphi models found (DR-15 to DR-18 in `doc/design_review.rst`)
  are not written yet. The models cover the cases, and the random and ordering tests pass through them without a
  directed check.
- Line and branch coverage (`make coverage`) is not part of CI, because it takes about 12 minutes. It does not yet
  reach the power-state abort paths and a shutdown during init, and the test-plan cover points are compiled in but not
  reported.
