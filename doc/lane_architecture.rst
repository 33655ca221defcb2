Lane repair and training sequencer architecture
===============================================

The sequencer is built from eight units around one package, ``thb_lane_pkg``,
which holds the configuration struct, the enums, every struct that crosses a
unit boundary and the lane map. Flow control takes commands from the registers
and starts one step at a time on one of three engines (interconnect test,
repair, training). The engines ask the scan engine for one scan op at a time and
load the scan buffer before each op. The lane results unit keeps every lane's
results and taps in force in one RAM and updates them in walks of one lane a
cycle. Nothing of the controller is instantiated. The sequencer shares with it
only the RAM wrapper ``thb_ram_1r1w`` with its macro models, the synchronizer
wrapper ``thb_sync`` and the APB conventions.

::

   APB --> registers --> flow control --+--> interconnect test --+
              ^  ^          |    ^      |                        +--> scan engine --> 1500 port
              |  |          |    |      +--> repair -------------+        ^  |
              |  |          |    |      |                        |        |  v
              |  +----------+    |      +--> training -----------+     scan buffer
              |                  |              |     |
              +---- lane results (RAM walker) <-+     +--> PHY test and training ports

Units
-----

=====================  =====================  ================================================================
unit                   module                 contents
=====================  =====================  ================================================================
registers              thb_lane_regs          APB slave, configuration and opcode registers, command decode,
                                              arm key, locks, status, error causes, result windows, interrupt
flow control           thb_lane_flow          commands, channel loop, step order, abort, RAM initialization,
                                              scan request and walk request multiplexers, error collection
scan engine            thb_lane_scan          WRCK divider, op sequencer, WIR shift register, WSO
                                              synchronizer and sample point, 1500 output flops
scan buffer            thb_lane_scan_buffer   MAX_WDR_BITS flops, shift with a one-hot insert point, parallel
                                              loads, software window
interconnect test      thb_lane_ict           patterns, PHY drive and sample handshakes and watchdog, compare
                                              through the lane map, fail vectors of the channel in work
repair                 thb_lane_repair        per-group state of every channel, classification, soft and hard
                                              repair scans, remap codes, soft-code rescan
training               thb_lane_train         sweep sequencer, delay broadcasts, PHY check handshake and
                                              watchdog, sticky scans, pass vector, ``training_active``
lane results           thb_lane_results       lane results RAM and its walker: initialization, record, eye
                                              update, centre rule, restore, window read
synchronizer wrapper   thb_sync               flop chain for one asynchronous input
RAM wrapper            thb_ram_1r1w           1R1W RAM with a registered read, macros past 4,096 bits
=====================  =====================  ================================================================

Interfaces
----------

Every step is started by a ``thb_lane_step_req_t`` pulse with its channel and
ends with a ``thb_lane_step_rsp_t`` pulse carrying the error causes it found.
Only one engine is active at a time, so flow control forwards the scan request
of the active one to the scan engine (``thb_lane_scan_req_t``, valid and ready)
and broadcasts the op's done pulse. An engine loads the scan buffer in the cycle
before its request. The three load ports of the buffer are one-hot, which an
assertion checks. The scan engine accepts the next request as soon as the
previous op has reported done, even while that op's last cycle is still on the
port, and keeps it in flops of its own until its first falling edge, so the op
in progress never sees the settings of the next.

The lane results unit takes one ``thb_lane_walk_req_t`` at a time from flow
control, which multiplexes the requests of the engines, its own initialization
and the register window. A walk visits every lane of one channel in lane order
and ends with a done pulse. Per-lane tap writes and training failures leave the
walker as strobes, which the training unit turns into PHY delay writes and a
failure vector. A read of the lane window bypasses the walker. It reads the RAM
in the cycle that ends the APB write, which is safe because the window can be
selected only while no command runs.

The engines see the channel in work through flat lane-order vectors (fail bits,
pass bits, codes in force). The lane map is a constant, so every lookup of a
boundary, sticky or PHY bit is wiring, and the pattern and compare logic is one
gate deep per lane.

Storage
-------

The lane results RAM holds one 63-bit entry (``thb_lane_result_t``) per lane and
channel, at address channel x LANE_SLOTS + lane. For MAP_HBM2 that is 2,048
entries with eight channels and 256 with one, above the wrapper's flop limit in
both cases, so it is built from 128x64 register file macros. MAP_TEST needs 16
entries per channel and stays in flops up to four channels. The RAM has no
reset. The initialization walk after ``rst_n`` writes the entry of every lane of
the map before any other walk or window read can reach it, and the entries
above the map's lanes are never read.

Everything else is flops: the scan buffer (MAX_WDR_BITS bits and a one-hot
insert mask of the same length), the fail vectors of the channel in work (two
times 192 bits), the group state of every channel (8 x 18 groups of 17 bits),
the codes in force that drive the remap ports (8 x 18 x 4 bits) and the
registers.

Timing at 425 MHz
-----------------

The scan buffer shifts at most once per WRCK cycle, at least eight ``clk``
cycles apart, and its insert point is a one-hot mask decoded at the start of an
op, so no per-bit compare with the length is made in the shift cycle. The WIR
value is built in the cycle of the request and shifted from its own 32-bit
register.

The walker is a three-stage pipeline: RAM read, update, RAM write. The update
stage holds the eye arithmetic, an 8-bit subtract and a 9-bit compare, and the
pass bit of the lane, selected from a registered lane-order vector by the walk
counter (a 192-to-1 multiplexer). The write of lane l happens two cycles after
its read, while lane l + 2 is read, so the wrapper's same-address rule holds.

Group classification counts failing lanes over at most ten lanes per group and
is registered before it is used. Pattern generation and compares are one gate
per lane plus an OR tree of 192 bits, which is registered. The watchdogs are
24-bit down counters.

Departures from the plan
------------------------

* The plan leaves open which lanes a broadcast delay changes. Write training
  covers the lanes with a sticky bit and read training the lanes that carry
  data from the device, so command lanes are never moved by a sweep.
* ``HARD_READ`` also clears the channel's soft codes in the device. A flow can
  then classify every group from the hard codes alone, because a soft code left
  by an earlier flow would otherwise hide which physical lane failed.
* Every step ends with a bypass load, so no step leaves the device pins under a
  boundary instruction.
* The taps in force of every lane are seeded from the PHY's ``reset_tap`` by a
  walk after reset, because the RAM has no reset.
* A wrapper reset rescans the soft codes of every channel, not only those of
  the channel mask, because WRSTN clears the soft codes of the whole stack. An
  abort waits for the rescan to end for the same reason.
* ``training_active`` covers both sweeps of a training step, so traffic does not
  return to the channel between the read and the write sweep.
* The top takes the four fields of the configuration struct as plain
  parameters and builds the struct, so that a command line can set them. The
  units take the struct.
