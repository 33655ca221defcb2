Taupe-HBMC formal verification
==============================

The formal proofs run in SymbiYosys on four harnesses in ``formal/``, one per
unit, each built at 4 banks per pseudo-channel and 8-entry queues. A harness
drives its unit from free inputs, constrains them with the rules of the unit's
interface, follows the unit with a model written from the interface
specification and compares the two with immediate assertions, which is the
form that the formal front end reads. Every property is also written as a
concurrent assertion, and the simulator runs those in every top-level test.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - property
     - harness
     - checked against
   * - no command violates a programmed timing
     - timing
     - the command timing table, one age per rule, in ``thb_timing_monitor``
   * - no more than four ACTs fall in any tFAW window
     - timing
     - the ages of the last four ACTs of each pseudo-channel, in ``thb_timing_monitor``
   * - refresh is never postponed past its credit limit
     - refresh
     - ``-PULL_IN <= debt <= POSTPONE`` on the debt of each pseudo-channel
   * - in per-bank mode every bank is refreshed once in each round
     - refresh
     - no REFSB goes to a bank already refreshed in the round of its
       pseudo-channel, or to the bank of the previous REFSB
   * - every accepted request returns exactly once, to its own ID (at most once)
     - fe
     - a table of open bursts in AR and AW order: each R beat and B belongs to an
       open burst of its ID, RLAST marks its last beat, B follows AW order and the
       last W beat, and no ROB or WDB slot is given out twice
   * - every accepted request returns (no loss)
     - fe
     - the response time given under Responses in the interface specification,
       as a limit on the age of each open burst
   * - per-line order and exclusive ownership in the scheduler
     - sched
     - a table of requests by ROB and WDB slot: each column command belongs to a
       live request, issues each atom once, keeps line order and the consecutive
       columns of a line, and each forward and staging load takes a write that owns
       its slot. ``bank_queued`` names exactly the banks of the requests that have
       not issued their last column command.

The timing table monitor is one module, ``dv/sva/thb_timing_monitor.sv``. The
formal harness reads its immediate assertions (``FORMAL`` defined) and the
simulation reads its concurrent ones. It also checks that the engine's bank
state, open rows and power state follow the table.

Harnesses and modes
-------------------

=======================  ================================================  ===========  =====
task                     unit and harness                                  mode         depth
=======================  ================================================  ===========  =====
``timing_bmc``           ``thb_timing``, two row and two column            bounded      7
                         candidates of free commands, a packer that
                         places the picks that the engine allows
``timing_deep``          as ``timing_bmc``                                 bounded      10
``timing_prove``         as ``timing_bmc``, with the induction step        k-induction  10
``refresh_prove``        ``thb_refresh``, free TEMP, idle flags, bank      k-induction  20
                         state and queued banks, free scheduler ACTs
                         that the ACT hold stops, maintenance grants
                         within the urgency bound and REFSBs at tRREFD
                         from the last ACT
``sched_bmc``            ``thb_sched`` of PC0, free requests on two rows   bounded      9
                         and two columns, free issue
``fe_bmc``               ``thb_axi_fe`` with 4-entry buffers, an AXI       bounded      12
                         master within the port rules, up to eight read
                         and three write bursts, a free back end
``fe_bound``             ``thb_axi_fe`` with 8-entry buffers, one read     bounded      28
                         and one write burst, the master and the back
                         end fair, lines within D = 3 cycles
``fe_bound_order``       as ``fe_bound``, with two single-beat reads and   bounded      30
                         one write
=======================  ================================================  ===========  =====

Depths count cycles from the reset cycle. ``timing_deep``, ``timing_prove`` and
``fe_bound_order`` are not default tasks (see `Limitations`_). The time limit
of a task is 900 s in the timing job, 300 s in the refresh job and 600 s in the
others, so the default tasks take at most 45 minutes on 2 cores. The bounded
front end tasks run in the ``abc bmc3`` engine, which reaches these depths
several times faster than the SMT engine.

Each job also has a cover task that reaches the interesting cases (a fifth ACT
that waits for tFAW, an urgent refresh in each mode, an ACT request stopped
by the ACT hold of an urgent REFSB, a forwarded read, a two-beat burst, the
last of eight read bursts, a burst whose two lines go to
both pseudo-channels, a full ROB, a full AR queue while the ROB is full, and a
read of the line and ID of a write after its B).

Narrowing at formal size
------------------------

The timing registers are narrowed so that every timing window fits in a short
trace. The narrowing is also stated in each ``.sby`` file.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - registers
     - timing harness
     - refresh harness
   * - RL, WL, tRCD, tRP, tRAS, tRC, tRRD, tCCD, tWTR, tRTW, tWR, tRTP, tRREFD,
       tXP, tCKE, tMRD
     - 2 to 4 slots
     - 2 slots where used
   * - tFAW, tRFC, tRFCSB, tXS
     - 2 to 8 slots
     - 2 slots where used
   * - TREFI
     - not used
     - 32 slots in all-bank mode, 128 in per-bank mode
   * - TEMP_RATE
     - not used
     - 0.25, 0.5 or 1 per code, so intervals of 32, 64 and 128 slots
   * - POSTPONE, PULL_IN
     - not used
     - 1 or 2, 0 or 1
   * - PD_IDLE, SR_IDLE
     - not used
     - 0 to 3

The timing harness holds every register from an arbitrary value. The refresh
harness holds the locked registers and REF_EN and leaves TEMP and the live
registers free in every cycle, and it keeps the register rule that U stays
below the shortest interval. The front end and scheduler harnesses hold all
registers from an arbitrary value that meets the register rules.

The front end harness is built with the buffer sizes of the package replaced
by the define ``THB_FORMAL_SIZE``. The AR and AW queues, the ROB and the WDB
have 4 entries in ``fe_bmc`` and ``fe_cover``, so that a trace of 12 cycles can
fill the ROB and the AR queue behind it, and 8 entries in ``fe_bound``. The
forward buffer keeps its 4 entries. The master uses IDs of 2 bits and bursts of
one or two beats, and the back end behind the front end is a free responder
that stands for the schedulers, the command path and the DRAM.

Depths
------

The depth that the timing table needs is 10 cycles, which ``timing_deep``
runs, and ``timing_prove`` extends it to a k-induction at k = 10. Neither
finishes within the time limit, so the default task ``timing_bmc`` stops at 7
cycles. After the two cycles in which the engine loads its delays, that leaves
10 slots of commands, one tFAW window and every rule of up to 8 slots. The
longest rule in the table at formal size is a WRA followed by its
auto-precharge and then tRP, at most WL + 2 + tWR + tRP = 14 slots (7 cycles).
The engine derives its delays from the registers in two registered stages, so
a window of 7 + 2 cycles and one more for the check covers every state in which
a past command can still matter. A window of 10 cycles also spans two tFAW
windows of 8 slots, so the bounded run holds every timing window at formal
size. For the induction, the states that a window does not forget (open banks,
open rows and the power state) are checked against the table in every cycle,
and so is the range of every age, so that the step can assume them. The
engine's counters and ok bits are not yet tied to the table as invariants, and
without them the induction step does not close.

The engine selects each counter's option a cycle after the issue, from
registered hits. The harness drives the engine through its ports only, so the
timing tasks cover the registered hits and the late select of every counter.

The refresh proof is a k-induction at k = 20 cycles. The debt of a unit rises
only at the tick of its interval counter, which restarts the counter, so an
urgent unit has counted in its counter the slots since it became urgent. The
harness checks that this count stays within U (31 slots at formal size) while
the unit is urgent, which with U below the shortest interval gives the upper
limit. It also checks that a unit refreshes early only above ``-PULL_IN``,
that the maintenance candidate belongs to the unit that owns it, that a
close waits at most tCCD / 2 + 2 cycles and that the target of a busy per-bank
unit is still owed in its round. With these invariants a window of 20
cycles, which holds a tick and the U slots after it, closes the induction, and
the proof covers every refresh round, not only the first.

The harness also stands for the scheduler ACTs of each pseudo-channel, as a
free request in every cycle that issues unless the unit's ACT hold is high. A
REFSB is granted only when no ACT of its pseudo-channel issues in its cycle or
the ceil((tRREFD + 1) / 2) - 1 cycles before, and it is granted at the latest
once that spacing holds and its own bank allows it: ceil(tRP / 2) cycles after
the unit's PRE, or ceil((Y + tRP) / 2) cycles after the request when the target
was found closed. ACTs in every cycle, which the harness allows, starve a
REFSB with tRREFD of 2 slots as ACTs every 6 slots starve one of 7. The
harness checks the wait counter of each unit and the two loaded waits against
these times, and that a candidate of the power manager is a power command or a
PREA, so that a stale REFSB of the power manager cannot start the induction.
With the hold forced low, the induction step fails on the urgency check and a
bounded run of 40 cycles reaches a debt past ``POSTPONE`` at step 34. With the
hold the task passes, so the U bound covers it.

The bounded proofs state the derivation of their depth in their ``.sby`` file.
The scheduler harness has no device timing, because issue is a free input, so
its depth of 9 cycles is set by the selection pipeline: two requests to one
line pass through insertion, the ready, pick and candidate stages and the two
column commands of the first, and the second is then woken.

The front end depth of 12 cycles holds two two-beat reads that fill the
4-entry ROB and four bursts that then fill the AR queue, with the address
register live from cycle 3. It also holds a two-beat read from its AR
handshake to its last R beat, a two-beat write and its B, and a read of the
same line and ID after that B. ``fe_bound`` checks the response time as the
age of each open burst against the limit of the interface specification, with
D = 3, so 13 + 3 + 4n cycles for a read and 6 + 4n for a write. The master
never holds RREADY or BREADY low for two cycles while a response is offered,
and the back end takes a request at the latest in the cycle after it is
offered and returns each line within 3 cycles of taking it. Its depth of 28
cycles holds the limit of a two-beat read whose AR handshake is in cycle 3,
the earliest one (24 cycles), and that of a two-beat write. With a limit cut
to 1 + 3 + 4n cycles on a copy of the harness, the task fails at step 12.
``fe_bound_order`` holds two single-beat reads, so that the line of the
younger one can return first, and its depth of 30 cycles holds the limit of
the second read when the AR handshakes are in cycles 3 and 4.

Simulation
----------

``dv/sva/thb_props.sv`` holds the concurrent form of every property. It is
bound into ``thb_top`` from ``dv/tb.f``, so it runs in every top-level test at
the full build size.

=============================  ===================================================================
assertion                      meaning
=============================  ===================================================================
``a_state`` to ``a_txs``       one assertion per rule of the command timing table, in the
                               monitor instance ``u_timing_monitor``
``a_tfaw``                     no ACT has four ACTs of its pseudo-channel within tFAW before it
``a_bank_state``               the engine's bank state follows the table, and so do its open
                               rows (``a_bank_row``) and power state (``a_power``)
``a_ages``                     every age of the table lies in its range
``a_debt_limit``               the debt of each pseudo-channel is at most POSTPONE, and at least
                               ``-PULL_IN`` (``a_pull_in_limit``), from init done, or from a
                               setting of REF_EN with no debt, while REF_EN stays set and until
                               the shutdown stops all commands
``a_r_to_own_burst``           every R beat belongs to an open burst of its ID
``a_r_last_on_last_beat``      RLAST marks the last beat of its burst
``a_b_to_open_burst``          every B belongs to an open write burst
``a_b_in_aw_order``            every B carries the ID of the oldest open write burst
``a_b_after_last_w``           the W beats of that burst have all been taken
``a_nothing_lost``             no burst stays open for more than 20,000 cycles
=============================  ===================================================================

The ages of the simulation monitor are 12 bits wide, so every register value
fits below the saturation value. In simulation the back end and the ready
signals of the testbench are not bounded as the response-time rule requires,
so ``a_nothing_lost`` uses a fixed limit of 20,000 cycles and detects a lost
response rather than checking the response time.

Running
-------

``make formal`` runs ``formal/run.sh``, which runs the default tasks of every
job, as many at once as ``nproc`` gives (``FORMAL_JOBS`` overrides it). A task
passes only when SymbiYosys reports PASS. The tasks with the longest time limit
start first. A failed, undecided, errored or timed-out task fails the target.
Each task prints its status, mode, depth and run time.

Results
-------

The table gives one run of ``make formal`` on a machine of 8 cores that also
ran a coverage build and a synthesis run (load average 10 to 20). The whole run
took about 13 minutes. The column "2 cores" gives a later run of
``make formal JOBS=2`` held to 2 cores of the same machine, on the split
scheduler and the retimed timing engine, under a load average of 15 to 60.
Every task passed and the whole run took 919 s.

=================  ========  ======  =======  ==============================================
task               result    time    2 cores  reached
=================  ========  ======  =======  ==============================================
``refresh_prove``  PASS      40 s    15 s     proof by k-induction
``refresh_cover``  PASS      36 s    12 s     both urgent cases
``sched_bmc``      PASS      264 s   169 s    depth 9
``sched_cover``    PASS      243 s   187 s    every case
``timing_bmc``     PASS      482 s   533 s    depth 7
``timing_cover``   PASS      523 s   571 s    every case
``fe_bmc``         PASS      124 s   69 s     depth 12
``fe_bound``       PASS      138 s   147 s    depth 28
``fe_cover``       PASS      92 s    108 s    every case, the last at step 11
=================  ========  ======  =======  ==============================================

The front end rows come from a later run of the front end tasks alone, four
at once with ``fe_bound_order``, on the same machine under a load average of
15 to 30. ``fe_bound_order`` passed in 376 s. In an earlier run of the three
default front end tasks under a load average of 40 to 80 they took 197 s,
213 s and 132 s.

The two refresh rows come from a later run of those two tasks alone, after the
REFSB choice and the round check were added.

In an earlier run under a heavier load, ``timing_deep`` (then the default
timing task) reached step 7 of 10 within its 600 s.

The timing tasks were run again on their own, with SymbiYosys and without the
time limit, on the engine as it now stands and on the same machine under a load
average of 25 to 65. ``timing_bmc`` passed at depth 7 in 287 s (110 s of
processor time), and ``timing_cover`` reached every case in 478 s.
``timing_deep`` passed the first 9 of its 10 cycles in 37 minutes and had not
decided the tenth after 25 more minutes, so the table is proved bounded at 9
cycles. Nine cycles leave 14 slots of commands after the two load cycles, which
hold every rule of up to 12 slots, but not the 14-slot WRA to ACT chain or a
second full tFAW window. The base case of ``timing_prove`` passed 8 cycles in 23
minutes, and its induction step had not decided after 48 minutes.

The induction step of ``timing_prove``, run on its own under that load,
had not decided after 18 minutes. ``fe_bound`` with two bursts of each
direction and a depth of 36 reached step 13 within its 600 s in the ``abc
bmc3`` engine, and ``abc pdr`` had not decided by then either, so the task
holds one burst of each direction. With the planted fault of an urgent refresh that
waits one debt too long (``debt > limit`` for ``debt >= limit`` in
``thb_refresh_pc``, on a copy of the RTL), ``refresh_prove`` fails.

In simulation, the bind module was run in every test of ``make test``, and
planted faults on copies of the RTL fired ``a_trcd`` (tRCD shortened by two
slots), ``a_tfaw`` (the tFAW ring always ready), ``a_debt_limit`` (the same
urgency fault) and ``a_r_to_own_burst`` with ``a_nothing_lost`` (RID bit 0
inverted).

Limitations
-----------

The refresh proof holds one timing set (every timing of 2 slots) and one
interval per mode, so a fault that shows only with longer timings or intervals
is left to simulation, where ``a_debt_limit`` runs at the full register
values. The timing proof covers registers up to 4 slots (8 for tFAW, tRFC,
tRFCSB and tXS), and simulation covers the rest.

The induction step of the timing proof (``timing_prove``) and the 10-cycle
bounded run (``timing_deep``) do not finish within the time limit, so in CI the
timing table is proved for the first 7 cycles only, which misses the longest
rule at formal size (the 14-slot WRA to ACT chain) and a second tFAW window.
The scheduler and front end proofs are bounded and shallow, and neither closes
by induction. ``fe_bmc`` accepts at most eight read and three write bursts in a
run, each of one or two beats, with 4-entry front end buffers, and it follows
them for 12 cycles.

The response-time task ``fe_bound`` checks one read and one write burst of up
to two beats, with 8-entry buffers, whose limits fall within its 28 cycles. A
burst accepted late in a run, whose limit falls past the depth, is not
checked. Only ``fe_bound_order``, which is not run in CI, has a younger read
whose line can go ahead of an older one, and then one younger beat, not the
three that the 7 further cycles of the read limit allow for. On a copy of the
harness it also passed with the limit 6 + 3 + 4n, so at formal size the proofs
do not show that those 7 cycles are needed. They rest on the argument given
under Responses in the interface specification. In simulation ``a_nothing_lost`` detects a response that never comes,
with a fixed limit, and the ROB assertions ``send_oldest_ready`` and
``bypass_oldest_ready`` check the oldest-first order on which the read limit
rests.

Lane sequencer
--------------

The lane repair and training sequencer has two jobs in ``formal/lane/``, both
at the smallest build (one channel, the test lane map, a 192-bit scan buffer,
4-bit taps). Each harness wraps its unit in a probe that brings out the state
that its invariants read. The units carry concurrent assertions that the formal
front end does not read, so the harness and the monitor are read first with a
box of the probe's ports, and the probe and its unit are then read in the
box's place without their own assertions.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - property
     - task
     - checked against
   * - the 1500 controls and WSI change only in the cycle in which WRCK falls,
       and WRSTN only there or in its first rise after reset
     - ``lane_scan_prove``
     - the port, cycle by cycle, in ``thb_lane_port_monitor``
   * - WRCK runs without a pause, H cycles a half, from the falling edge that
       starts an op to the one that ends its gap
     - ``lane_scan_prove``
     - the cycles since the last WRCK edge against ``WRCK_HALF``
   * - WRSTN falls only at the falling edge that starts a RESET op, and is high
       again at the falling edge after the op's done
     - ``lane_scan_prove``
     - the RESET requests accepted by the engine
   * - an op has exactly its length in WRCK cycles with ShiftWR high, one with
       CaptureWR if it captures, one with UpdateWR if it updates (every WIR op),
       and four with WRSTN low if it is a RESET
     - ``lane_scan_prove``
     - the request accepted, counted at the rising edges up to the op's done
   * - a HARD_REPAIR command reaches flow control only when the APB write
       before its CMD write was the arm key, and ``STATUS.ARMED`` follows that
       rule
     - ``lane_arm_prove``
     - the APB writes seen at the port, in ``thb_lane_arm_monitor``

=====================  ==============================================  ===========  =====
task                   unit and harness                                mode         depth
=====================  ==============================================  ===========  =====
``lane_scan_prove``    ``thb_lane_scan``, free ops of every kind, one  k-induction  12
                       at a time as flow control makes them, free
                       WRCK start, registers held
``lane_arm_prove``     ``thb_lane_regs``, a free APB master within     k-induction  5
                       the protocol, status, done and result inputs
                       free in every cycle
=====================  ==============================================  ===========  =====

The scan harness takes ``WRCK_HALF`` of 4 or 5, WIR lengths of 1 to 4 bits,
WDR lengths of 1 to 6 bits and WAIT ops of 1 to 3 WRCK cycles. It states the
engine's op cycle, counter, queued op, divider and done flag against the
monitor's view as invariants, and with them a window of 2H + 2 = 12 cycles
closes the induction step. On copies of the engine with the WDR counter loaded
one too high, or with WRSTN taken low for a WAIT instead of a RESET, the task
fails in the base case at step 10.

The arm harness ties ``STATUS.ARMED`` to the last APB write by its own
assertion, so the step needs only the CMD write and the command after it, and
k = 3 would close it. The depth of 5 lets the base case hold a whole APB write
after reset. Both tasks have a time limit of 120 s.

Simulation runs the same monitors. ``dv/sva/thb_lane_bind.sv`` binds
``thb_lane_port_monitor`` into ``thb_lane_scan`` and ``thb_lane_arm_monitor``
into ``thb_lane_top`` in every lane test, at the build size of the test. The
arm monitor also checks the rule on scan ops in simulation: no WIR op loads
the hard-repair opcode outside a HARD_REPAIR command, a HARD_READ step or a
flow, and no update scan runs under that opcode outside a HARD_REPAIR command
that was armed. A raw scan may load any opcode, so it is outside the rule, and
the rule is checked only while the hard-repair opcode differs on the WIR's bits
from every other opcode register.

=============================  ===================================================================
assertion                      meaning
=============================  ===================================================================
``port_controls_on_fall``      SelectWIR, CaptureWR, ShiftWR, UpdateWR and WSI change only as
                               WRCK falls
``port_wrstn_on_fall``         WRSTN changes only as WRCK falls, or rises once after reset
``port_wrstn_reset_only``      WRSTN falls only to start a RESET op, and rises at its end
``port_wrck_no_pause``         WRCK has an edge at least every H cycles within an op
``port_wrck_half``             every half period of WRCK within an op lasts exactly H cycles
``port_shift_count``           the shift, capture, update and reset cycles of an op match it
``arm_command``                HARD_REPAIR starts only right after the arm key
``arm_hard_wir``               the hard-repair opcode is loaded only where the rule allows it
``arm_program``                an update scan under that opcode only in an armed hard repair
=============================  ===================================================================

Results
~~~~~~~

``lane_scan_prove`` passed in 3 s, run alone under a load average of about 40
on the 8-core machine (``sby`` on the task, as ``make formal`` runs it).

``lane_arm_prove`` fails, and is listed as a known issue. The register file
arms on any APB write of the key whose address bits 11:2 select ``ARM``, so a
write of the key to 0x01A, which is answered with ``PSLVERR`` and must have no
effect, sets ``STATUS.ARMED`` and lets the next ``HARD_REPAIR`` run. The base
case finds it at step 4. With the master held to aligned addresses, on a copy
of the harness, the task passes.

The rule on scan ops spans flow control, the repair engine and the scan
engine. It was not proved: a run of the whole sequencer at formal size did not
finish elaborating within 120 s, and property-directed reachability on the
scan engine alone, without the invariants above, did not finish within 400 s.
Only simulation checks it.
