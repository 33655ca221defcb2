# Taupe-HBMC

This is release 1.0 of the controller. The repository also holds the controller's first companion block, the
lane repair and training sequencer, which is under development (see below).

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
  queued request and never to a bank inside its tRFCSB, and an urgent one holds back the ACTs of its pseudo-channel
  until it has issued. A pull-in or a
  self-refresh entry that has not issued gives way to an arriving request. A TEMP-driven rate table, power-down,
  self-refresh and a catastrophic-temperature shutdown that drains, closes all pages and reports. Power-down is
  left early enough that tXP has passed when a debt becomes positive, and the refresh counters stay clear through
  tXS after self-refresh.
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
| `make lint` | Verilator `-Wall` and slang on the default build and on every parameter end of both blocks, and a check that every SystemVerilog file is left unchanged by Verible's formatter with its default options |
| `make elab` | reads the whole controller in synthesis and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | the unit benches and the top-level tests of `dv/tests.txt`, each top-level run from a random register state drawn from its seed, and the lane sequencer tests of `dv/lane/tests.txt` (`make lane-test`) |
| `make coverage` | line and branch coverage of the controller RTL in Verilator over the default and low-end builds, and the test plan's cover points |
| `make formal` | SymbiYosys proofs of the controller at 4 banks and 8-entry queues, and of the lane sequencer's scan port and arm key, with a time limit per task |
| `make mutants` | the 33 drawn mutants of `dv/mutants/table.tsv`, each run against its test on a copy of the RTL, and the equivalence proofs of the rows that no test can catch |
| `make coverage-high` | the same coverage on the high-end build (outside CI) |
| `make model` | the Murphi models of the per-line ordering protocol and the selection pipeline (outside CI) |
| `make synth` | full-size synthesis for ASAP7 at the slow corner and 425 MHz (outside CI) |
| `make pnr` | synthesis, a gate-level run, place and route of the whole controller at both corners, the report check, the equivalence of the routed netlist and the reset check from X (outside CI, 26 minutes with 6 jobs) |
| `make lane-test-channels`, `make lane-coverage`, `make lane-mutants`, `make lane-synth`, `make lane-pnr` | the lane sequencer's flows at 3 to 7 channels, coverage, mutants, synthesis and layout (outside CI, see the lane sequencer's known issues) |

The tool commands and versions are kept in `tools/`, described in `tools/README.rst`. The order, limits and
per-target times of a CI run are given in `doc/verification.rst`.

## Measured results

The figures below are from the reference timing set of `doc/interface.rst` at the default parameters. The
`make test` figures come from the `make test` of one `.ci/run` with 8 jobs on a clean clone of revision a2817d9,
whose RTL is that of this revision. The `make pnr` and `make synth`
figures come from one `make pnr` with 6 jobs, started from a clean build folder, on the RTL of revision 6dbb2a5,
which is the RTL of this revision.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| streaming page-hit reads, both pseudo-channels, per-bank refresh | 99.6% data-bus utilization | at least 90% | `make test` (`test_target_streaming`) |
| the same with all-bank refresh (no REF falls in the window, see known issues) | 100% | reported only | `make test` (`test_target_streaming`) |
| the same at RL 57, the largest RL served at the full rate | 99.0% | at least 90% | `make test` (`test_read_rl_range`) |
| random single-atom reads, adaptive paging | 0.395 ACT per CK | at least 0.38 | `make test` (`test_target_random_read`) |
| ACTs later than the earliest legal slot, tFAW-bound and tRRD-bound patterns | 0 | 0 | `make test` (`test_target_act_earliest`) |
| the same for reads whose AR handshakes are 1 to 3 cycles apart, both pseudo-channels | 0 | 0 | `make test` (`test_act_back_to_back`) |
| idle read latency, open row, AR handshake to first R beat | 16 cycles | at most 18 | `make test` (`test_target_idle_latency`) |
| the same to a closed bank | 22 cycles | reported only | `make test` (`test_target_idle_latency`) |
| full-line write streaming, both pseudo-channels, per-bank refresh, non-ECC and ECC | 96.7% and 96.7% | at least 90% | `make test` (`test_write_streaming`, `test_write_streaming_ecc`) |
| the same with all-bank refresh, window after the debt can reach its limit | 89.7% | reported only | `make test` (`test_write_streaming`) |
| two reads to one write, reset watermarks, per-bank refresh | 75.6% | reported only | `make test` (`test_mixed_stream`) |
| age cap bound L and response-time bound, stress with reads to lines that a pending read holds, 8 seeds over the parameter ends | 0 requests late | 0 | `make test` (`test_review_stress`) |
| refresh debt with a per-bank round at the largest legal tRFCSB, 8, 16 and 32 banks | at most 1 against a POSTPONE of 1 | at most POSTPONE | `make test` (`test_dr31_refsb_round`) |
| worst setup slack, slow corner, 2,353 ps, unbuffered netlist | -63 ps (6 endpoints, TNS -163 ps), in the refresh unit's close-time sum and the path from the maintenance candidate into the scheduler's column pick | 0 | `make pnr` (synthesis step) |
| slack with the synthesis estimate of layout (wires, clock tree, buffers) | -32 ps | 235 ps (10% of the period) | `make pnr` (synthesis step) |
| cells, area, registers | 376,368 cells, 58,763 um2, 59,901 registers, 29 register-file macros | | `make pnr` (synthesis step) |
| paths from an input port to an output port | 0 | 0 | `make pnr` (synthesis step) |
| layout of the whole controller: cells, area, utilization | 423,737 cells, 63,010 um2, 53.4% | | `make pnr` |
| setup WNS at the slow (WC) and fast (BC) corners, 2,353 ps | +412.2 ps and +1,023.8 ps, TNS 0 | 0 | `make pnr` |
| hold WNS at WC and BC | +28.6 ps and +13.4 ps, TNS 0 | 0 | `make pnr` |
| hold buffers inserted by layout | 2,824 (1,580 at the clock tree, 1,244 at global route) | | `make pnr` |
| router DRC violations, unrouted nets, slew, capacitance and fanout violations | 0, 0, 0, 0 and 0 | 0 | `make pnr` |
| routed netlist against the RTL, equivalence checker | equal | equal | `make pnr` |
| `test_smoke_rw` on the synthesized netlist, control outputs known after reset from X (synthesized and routed), a netlist with its resets cut caught | passed, passed, passed, caught | pass | `make pnr` |
| RTL line and branch coverage, merged over the default and low-end builds, revision 63f9d46 | 99.9% of lines (1,067 of 1,068), 96.6% of branches (1,234 of 1,278) | 90% | `make coverage` |
| the same, high-end build | 99.9% of lines (839 of 840), 96.1% of branches (969 of 1,008) | 90% | `make coverage-high` |
| test-plan cover points, revision 63f9d46 | 241 of 242 hit, 1 waived | every point hit or waived | `make coverage` |
| formal proofs of the controller | timing rules and tFAW by k-induction (k = 1), refresh debt and per-bank round by k-induction (k = 16, reference timings with tRFCSB free), at most once, own ID and order of the front end by k-induction (k = 1) at 8-entry buffers, scheduler bounded at 9 cycles, AXI response time bounded at 28, and a cover task for each harness | every task passes | `make formal` |
| mutants, revision 63f9d46 | 25 of 33 killed by their tests, 7 proved equivalent, 1 waived (deliberate test bugs on copies of the RTL) | at most two waived | `make mutants` |
| `make -k ci JOBS=2`, held to two cores of a loaded 8-core machine, revision b3a08d4 | 108 minutes (per target in `doc/verification.rst`, Whole run) | half an hour | `make ci` |

## Lane repair and training sequencer

The lane sequencer (`thb_lane_top`, file list `rtl/thb_lane.f`) is a block of its own that shares only the RAM and
synchronizer wrappers and the APB conventions with the controller. One instance serves one HBM2 stack of up to eight
channels through the stack's IEEE 1500 wrapper serial port and one test and training port per channel on the PHY.
It finds broken lanes by an interconnect test in both directions, repairs them by soft repair onto the spare lanes
and tests again, runs an armed hard repair as a separate command, and trains the per-lane read and write delays by
sweeps, keeping the taps in force when a sweep is aborted or times out. Every opcode, the WIR layout and the length
of each data register are registers that software loads. The specification is `doc/lane_interface.rst`, the
architecture `doc/lane_architecture.rst`, the review of the plan `doc/lane_design_review.rst` and the test plan
`doc/lane_verification.rst`. Software sees the registers through `include/thb_lane_regs.h`. Build parameters are
`NUM_CHANNELS` (1 to 8), `MAX_WDR_BITS` (192 to 2,048), `TAP_WIDTH` (4 to 8) and `LANE_MAP`.

The block is under development. Its RTL is complete and runs in CI through `make lint`, `make test` and
`make formal`, while its coverage, mutants and layout are not closed yet.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| lane tests, channels 1, 2 and 8 and the parameter ends | 41 of 41 runs pass | every run passes | `make lane-test` |
| WRCK cycles of each command against the step timing of the specification | within 1.5% (8-channel flow 97,761 against 97,801) | within 5% | `make lane-test` |
| longest at-speed check with a refresh let in | 216 cycles, T_check 96 plus tRFC 120 | T_check plus the refresh | `make lane-test` |
| scan port rules and exact shift length, proved on the scan engine | k-induction, k = 12 | pass | `make formal` (`lane_scan_prove`) |
| no hard repair without the arm key of the write before the command | k-induction, depth 5 | pass | `make formal` (`lane_arm_prove`) |
| synthesis, revision b79f01e: cells, area, registers, setup slack with an ideal clock and with the layout estimate | 32,543 cells, 9,446 um2, 6,247 registers, 16 register-file macros, +245 ps and +40 ps | 0 | `make lane-synth` |

## Known issues

Each line is a failing check, a missed target, a weakness found by a probe or a step not yet run, with its reason.

Controller:

- Static timing at 425 MHz is not met by the unbuffered netlist (`make pnr`, synthesis step): the worst setup slack
  is -63 ps on 6 endpoints, in the refresh unit's sum of the close time (three adds and two compares of timing
  registers in one cycle) and the path from the maintenance candidate into the scheduler's column pick, and the
  layout estimate is -32 ps against a goal of +235 ps. The routed layout meets the clock with +412 ps at the slow
  corner. Two rounds of fixes were made in
  earlier revisions, where the best figures were 0 failing endpoints and an estimate of +220 ps, and static slack
  moves by 70 to 100 ps between synthesis runs of nearly the same RTL.
- Formal (`make formal`): the scheduler proof is bounded at 9 cycles. Its k-induction with the queue invariants
  (`sched_prove`, k = 4) did not decide within 600 s with bitwuzla, 25 minutes with yices, or 16 minutes at k = 3,
  so it runs outside CI, and the scheduler harness does not check bank ownership by the oldest aged request. The
  refresh proof with every timing register free (`refresh_prove_free`, k = 23) did not decide within its 1,200 s
  limit (base case at step 16 of 23), so the default refresh proof holds the reference timings with tRFCSB free,
  and other timing sets rest on simulation. The timing proof holds the timing registers from reset, so a change of
  them is checked only in simulation. The front-end proof covers runs of up to eight read and three write bursts of
  one or two beats with zero data, and its response-time task covers one burst of each direction at depth 28. The
  7 cycles that the read response bound allows for younger beats already queued are argued, not proved.
- A per-bank refresh goes to the free bank used most recently, not least recently as first planned, because a
  sequential stream opens next the bank it used least recently. `doc/architecture.rst` states the rule.
- The per-bank round keeps a bank inside its tRFCSB out of the REFSB pick, which needs the register rule
  tRFCSB + 2 <= (NUM_BANKS - 1) x the shortest refresh interval. The registers do not enforce the rule.
- The all-bank streaming figures of reads and writes hold no REF, because the refreshes pulled in after init cover
  the window. `test_write_streaming` also reports a later window that holds four REFs per pseudo-channel (89.7%).
- The 2:1 read and write mix reaches 75.6% (`make test`, `test_mixed_stream`), held back by the read and write
  turnarounds of the scheduler. It is a reported figure.
- The write staging holds twelve lines per pseudo-channel (about 14,000 flops), and each scheduler keeps a
  QUEUE_DEPTH x QUEUE_DEPTH order matrix. The registered legality of the timing engine added about 4,000 flops.
- `test_review_stress` bounds each read's entry cycle by the reorder-buffer limits of the specification, so a real
  age-cap miss shorter than the width of that interval (up to 439 cycles on one seed) cannot be seen from the ports.
  It takes a write's entry cycle as 1 cycle after its W handshake while the write queue has room, because the
  specification gives no upper limit on it.
- The fairness and order checks of the testbench read the candidate and legality signals between units, because
  "offered" is not visible at the ports. In the gate-level run the offer monitor gets empty nets, so the fairness
  check does nothing there. The packer assertion `a_act_ahead_of_pre` checks slot 0 only.
- The write term of the age-cap bound L for twelve staging holders is derived in the specification by an argument
  on the selection rules, and no proof covers it.
- `test_pre_ref_one_cycle` makes a single cycle with a PRE and a REF, so that cover point rests on one event.
- Mutant m34 is waived (APB setup decode, equivalent only under the protocol). The rows proved equivalent are
  proved at the default parameters, and assertions are not part of those proofs.
- Three register rules of the refresh manager are not enforced by the registers, and software must keep them
  (`doc/interface.rst`, Refresh and Power-down and self-refresh): the self-refresh rule max(E - 1, 4) + U at most
  POSTPONE times the shortest interval, which with the reference timing set in per-bank mode at an interval of
  103 slots needs a POSTPONE of 2 or more, and U + L below the shortest interval where the TEMP interval can change
  in power-down. No test sets a TEMP change in power-down against the second rule.
- The coverage of revision 63f9d46 leaves 1 line and 44 branches unreached, against 0 lines and 34 branches on
  release 1.0 (`make coverage`). The 34 have their reasons in `doc/verification.rst`, and the line and the ten further branches, in RTL
  changed since, have no test or reason yet. Its test list does not yet hold the
  tests of refresh stops and power-state exits.
- One cover point is waived: two refreshes in one cycle, which the refresh manager never offers. 34 RTL branches are
  not reached, each with its reason in `doc/verification.rst`. One of them, the saturation of the self-refresh
  idle count, needs 39 ms of idle time and is proved by the refresh proof instead.
- `make -k ci JOBS=2`, held to two cores of a loaded 8-core machine, took 108 minutes on revision b3a08d4 and
  misses the half-hour aim of CI. The run was made before the lane sequencer's tests and proofs joined CI (see
  `doc/verification.rst`, Whole run), and no run on an idle 2-core machine has been made. The simulator builds
  every top-level run on its own, which is the largest share of `make test`.

Lane sequencer:

- `make lane-pnr` does not close: the router leaves 1,025 spacing faults at the M4 pin edges of the register-file
  macros, so the routed slack, the routed equivalence and the routed reset check have not been run. The synthesized
  netlist is equal to the RTL, and `lane_command_after_reset` and the reset check from X pass on it.
- Lane coverage (`make lane-coverage`) has not been measured, because its Verilator build did not finish within
  the time it was given, and the testbench has not been run in Verilator since its PHY handshake assertions moved
  into a module per channel. It is not part of `make coverage`.
- Lane mutants (`make lane-mutants`): 30 rows are drawn and 6 were run. m01 and m03 survive (a test that reads
  LANE_RESULT after a flow and a flow with TRAIN_CFG.ONCE are missing), and m05 and m06 keep the testbench running
  until its time limit. They are not part of `make mutants`.
- The rule that no hard-repair WIR or program scan happens outside an armed hard repair, a HARD_READ step or a flow
  is checked in simulation only. A raw scan may load any opcode, the hard-repair one included, without the key, as
  the specification allows.
- EYE_MIN stays set when the repair-once option later repairs the lane, and TRAIN_CFG.ONCE has no test.
- The specification leaves open whether a group that fails its re-test also sets UNREPAIRABLE, whether the results
  of a step cut short by a watchdog are written, whether CHAN_MASK bits of absent channels are writable, and the
  range of MIN_EYE.
