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
| `make pnr` | synthesis, a gate-level run, place and route of the whole design at both corners, the report check, the equivalence of the routed netlist and the reset check from X (outside CI, about 50 minutes with 6 jobs) |

The tool commands and versions are kept in `tools/`, described in `tools/README.rst`.

