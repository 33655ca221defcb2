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
       pseudo-channel, or to the bank of the previous REFSB, and no refresh
       sequence is busy on a bank inside its tRFCSB
   * - the self-refresh idle count holds at its top while the channel stays idle
     - refresh
     - ``idle_count_holds_at_top``, an immediate assertion at the end of
       ``thb_refresh_power`` that the harness and the simulator both read. No
       simulation reaches its condition, which takes 16,777,215 idle cycles
   * - every accepted request returns exactly once, to its own ID (at most once)
     - fe
     - a table of open bursts in AR and AW order: each R beat and B belongs to an
       open burst of its ID, RLAST marks its last beat, B follows AW order and the
       last W beat, and no ROB or WDB slot is given out twice. Proved by
       k-induction with the invariants listed under `Front end invariants`_
   * - every accepted request returns (no loss)
     - fe
     - the response time given under Responses in the interface specification,
       as a limit on the age of each open burst
   * - per-line order and exclusive ownership in the scheduler
     - sched
     - a table of requests by ROB and WDB slot, with their entry order: each
       column command belongs to a live request, issues each atom once, keeps line
       order and the consecutive columns of a line, and each forward and staging
       load takes a write that owns its slot. ``bank_queued`` names exactly the
       banks of the requests that have not issued their last column command.

The timing table monitor is one module, ``dv/sva/thb_timing_monitor.sv``. The
formal harness reads its immediate assertions (``FORMAL`` defined) and the
simulation reads its concurrent ones. It also checks that the engine's bank
state, open rows and power state follow the table.

The timing proof is unbounded. The invariants that close its induction are
kept in ``dv/sva/thb_timing_invariants.sv``, which holds its own copy of the
monitor for the ages and ties the state of the engine to them:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - invariant
     - statement
   * - bank, pseudo-channel and channel waits (``rc`` to ``entry_wait``)
     - each remaining wait of the engine equals the programmed value less the
       age of the last command of its rule, floored at zero, and the largest
       such value where one counter serves several rules (tRRD and tRREFD,
       tCCD and tWTR, tCCD and tRTW, tRTP and write recovery, tCKE, tXP and
       tXS, read data and write recovery before PDE and SRE). The tRP wait
       counts from the age of the last precharge, which is negative while an
       auto-precharge is still pending. The tMRD wait also holds the reset wait
       of 4 slots, 2 slots less in each cycle after reset.
   * - ok bits (``bank_ok``, ``pc_ok``, ``channel_ok``)
     - each registered ok bit of a slot equals the compare of its wait with the
       slot (with the outlook of 5 slots for the last bit)
   * - tFAW ring (``faw``)
     - the four entries of the ring, from its oldest, hold the tFAW wait of the
       last four ACTs of the pseudo-channel, from the oldest
   * - open bank (``open``)
     - an open bank has its last precharge at least tRP old
   * - row bus (``row_busy``)
     - the row slot is busy exactly when the last ACT was in slot 1 of the last
       cycle
   * - derived delays (``first_stage``, ``second_stage``)
     - one cycle after reset the first stage of the delay registers holds the
       registers and their sums, and a cycle later every derived wait follows
       from the first stage
   * - counters (``counters``)
     - the reset and settle counters of the invariants agree

Harnesses and modes
-------------------

=======================  ================================================  ===========  =====
task                     unit and harness                                  mode         depth
=======================  ================================================  ===========  =====
``timing_prove``         ``thb_timing``, two row and two column            k-induction  1
                         candidates of free commands, a packer that
                         places the picks that the engine allows
``refresh_prove``        ``thb_refresh``, free tRFCSB up to its register   k-induction  16
                         rule, free TEMP, idle flags, bank state and
                         queued banks, free scheduler ACTs that the
                         ACT hold stops, maintenance grants within the
                         urgency bound, REFSBs at tRREFD from the last
                         ACT or REFSB and at tRFCSB from the last
                         REFSB to their bank
``refresh_prove_free``   as ``refresh_prove``, with every timing register  k-induction  23
                         free within the register rules
``refresh_debt_bmc``     as ``refresh_prove`` with one register set,       bounded      110
                         the debt limits and the round only
``sched_bmc``            ``thb_sched`` of PC0, free requests on two rows   bounded      9
                         and two columns, free issue
``sched_prove``          as ``sched_bmc``, with the induction step         k-induction  4
``fe_prove``             ``thb_axi_fe`` with 8-entry buffers, an AXI       k-induction  1
                         master within the port rules, up to eight read
                         and three write bursts, a free back end
``fe_bmc``               as ``fe_prove``, with 4-entry buffers             bounded      12
``fe_bound``             ``thb_axi_fe`` with 8-entry buffers, one read     bounded      28
                         and one write burst, the master and the back
                         end fair, lines within D = 3 cycles
``fe_bound_order``       as ``fe_bound``, with two single-beat reads and   bounded      30
                         one write
=======================  ================================================  ===========  =====

Depths count cycles from the reset cycle, and for a k-induction the depth is
k. ``fe_bmc``, ``refresh_prove_free``, ``refresh_debt_bmc``, ``sched_prove``
and ``fe_bound_order`` are not default tasks (see `Limitations`_). ``fe_bmc``
checks the same assertions as ``fe_prove`` for 12 cycles only and is kept for
a quick look at a change. The time limit of a task is 1500 s for ``fe_prove``,
900 s in the timing job, 1,200 s for ``refresh_prove_free`` and 600 s in the
others. ``refresh_cover`` writes its traces as witness files only, because
writing them as VCD took longer than the search itself on a loaded machine.
``fe_prove`` needs about 7 minutes of one core, and its limit leaves room for
a loaded machine. The bounded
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
     - 2 slots where used (2 or 3 in ``refresh_prove_free``)
   * - tFAW, tRFC, tXS
     - 2 to 8 slots
     - 2 slots where used (2 or 3 in ``refresh_prove_free``)
   * - tRFCSB
     - 2 to 8 slots
     - 2 to 94 slots, so tRFCSB + 2 up to 3 times the interval floor of 32
       (2 to 1023 slots under the same rule in ``refresh_prove_free``)
   * - TREFI
     - not used
     - 32 slots in all-bank mode, 128 in per-bank mode (any value that keeps
       every interval at or above the floor in ``refresh_prove_free``)
   * - TEMP_RATE
     - not used
     - 0.25, 0.5 or 1 per code, so intervals of 32, 64 and 128 slots (any
       value per code, held, in ``refresh_prove_free``)
   * - POSTPONE, PULL_IN
     - not used
     - 1 or 2, 0 or 1 (1 to 8, 0 to 15 in ``refresh_prove_free``)
   * - PD_IDLE, SR_IDLE
     - not used
     - 0 to 3

The timing harness holds every register from an arbitrary value. The refresh
harness holds the locked registers and REF_EN and leaves TEMP and the live
registers free in every cycle, except that ``refresh_prove_free`` also holds
``TEMP_RATE``. It keeps both interval rules of the interface specification
through a held interval floor: every interval that the TEMP table gives is at
or above the floor, U is below it and, in per-bank mode, tRFCSB + 2 is at most
NUM_BANKS - 1 = 3 times it. ``SR_EN`` and ``SR_REQ`` stay 0 unless the
self-refresh rule holds, max(E - 1, 4) + U at most ``POSTPONE`` times the
floor. The floor stands for the shortest interval. The debt depends on the intervals only
through their lower bound, so any table whose intervals lie above the floor is
covered, and TEMP still moves the unit between them in every cycle.

The narrowing keeps the relation that the DR-31 case needs: tRFCSB can reach
its limit, which at 4 banks is three intervals, so a REFSB wait of tRFCSB can
span the next two ticks at a round boundary. The b, c, b case needs three
banks, so 4 banks hold it. The other timings set only U, the close wait and the
spacing of REFSBs, and the harness derives the grant bounds from whatever
values it draws, so the 2 or 3 slots leave out long close waits and a U close
to the interval. Those rest on the same derivation at larger values, and on
the simulation, which runs ``a_debt_limit`` at the full register values. The front end and scheduler harnesses hold all
registers from an arbitrary value that meets the register rules.

The front end harness is built with the buffer sizes of the package replaced
by the define ``THB_FORMAL_SIZE``. The AR and AW queues, the ROB and the WDB
have 8 entries in ``fe_prove`` and ``fe_bound``, and 4 entries in ``fe_bmc`` and
``fe_cover``, so that a cover trace of 12 cycles can fill the ROB and the AR
queue behind it. The
forward buffer keeps its 4 entries. The master uses IDs of 2 bits and bursts of
one or two beats, and the back end behind the front end is a free responder
that stands for the schedulers, the command path and the DRAM.

Depths
------

The timing proof is a k-induction at k = 1. Every state that the induction
step starts from meets the invariants, so the step has to show only that one
cycle of free commands keeps them and that no command it places breaks a rule
of the table. The invariants fix every wait and ok bit that the engine's
counters give, the tFAW ring and the delay registers, which together hold all
that the engine keeps of past commands, so the step closes in one cycle. The proof therefore holds in every cycle after reset and covers every
rule, the 14-slot chain of a WRA, its auto-precharge and tRP included, and any
number of tFAW windows. It replaces the bounded run of 7 cycles, which missed
that chain and a second tFAW window. A bounded run of 10 cycles, which would
have held both, had passed only 9 cycles after 37 minutes.

The induction step was closed in three rounds. The first counterexample
started from an open bank with an auto-precharge still pending, whose PREA
then gave a tRP wait that the table did not have. This gave the ``open``
invariant. The second started from a settle counter past its limit. The third
round passed in the SMT solver bitwuzla, while yices had not decided the
step at k = 2 within the 900 s limit.

The engine selects each counter's option a cycle after the issue, from
registered hits. The harness drives the engine through its ports only, so the
timing tasks cover the registered hits and the late select of every counter.

The refresh proof is a k-induction at k = 16 cycles (23 in
``refresh_prove_free``). The debt of a unit rises
only at the tick of its interval counter, which restarts the counter, so an
urgent unit has counted in its counter the slots since it became urgent. The
harness checks that this count stays within U (31 to 37 slots at formal size)
while the unit is urgent, which with U below the shortest interval gives the upper
limit. It also checks that a unit refreshes early only above ``-PULL_IN``,
that the maintenance candidate belongs to the unit that owns it, that a
close waits at most tCCD / 2 + 2 cycles and that the target of a busy per-bank
unit is still owed in its round, in the mode of the register. A window of 16
cycles holds the U slots after a tick, and the invariants below carry the
rest, so the proof covers every refresh round, not only the first. At k = 12
the induction step fails on ``check_urgent_in_time``.

A REFSB wait of tRFCSB spans several intervals, which no window of 23 cycles
holds, so the harness keeps a history of each bank: the cycles since its last
REFSB and the ticks of its pseudo-channel since then. For a bank inside its
tRFCSB it checks that the debt is at most ``POSTPONE`` minus the REFSBs from
that bank's own on plus those ticks, that the ticks after the first are spaced
by at least the interval floor, and that every bank done in the round, and the
bank of the last REFSB, was refreshed after any owed bank. If every owed bank
were inside its tRFCSB, REFSBs to all four banks would have issued within it,
which with the register rule leaves the debt below ``POSTPONE``. The harness
also checks that the unit's own tRFCSB counters follow the history, that a busy
per-bank unit never targets a bank inside its tRFCSB and that no bank is inside
it when the debts restart at the self-refresh exit. An SRE is granted only
when no bank is inside its tRFCSB, as the command timing table requires, and it
is granted at the latest ceil(E / 2) cycles after the last PRE, PREA, REF or
REFSB, so that a debt that rises while the SRE waits is covered by the rule.

The harness also stands for the scheduler ACTs of each pseudo-channel, as a
free request in every cycle that issues unless the unit's ACT hold is high. A
REFSB is granted only when no ACT of its pseudo-channel issues in its cycle or
the ceil((tRREFD + 1) / 2) - 1 cycles before, and it is granted at the latest
once that spacing holds and its own bank allows it: ceil(tRP / 2) cycles after
the unit's PRE, or ceil((Y + tRP) / 2) cycles after the request when the target
was found closed. ACTs in every cycle, which the harness allows, starve a
REFSB with tRREFD of 2 slots as ACTs every 6 slots starve one of 7. The
harness checks the wait counter of each unit and the two loaded waits against
these times, and that a candidate of the power manager is the command of the
manager's present state, to the same pseudo-channel, so that a stale REFSB or
PREA of the power manager cannot start the induction. No unit is busy while
the manager is in the SRE, self-refresh or SRX state, because units start
only while the manager allows them and an SRE waits for every unit to finish.
With the hold forced low, the induction step fails on the urgency check and a
bounded run of 40 cycles reaches a debt past ``POSTPONE`` at step 34. With the
hold the task passes, so the U bound covers it.

The bounded proofs state the derivation of their depth in their ``.sby`` file.
The scheduler harness has no device timing, because issue is a free input, so
its depth of 9 cycles is set by the selection pipeline: two requests to one
line pass through insertion, the ready, pick and candidate stages and the two
column commands of the first, and the second is then woken.

The front end proof ``fe_prove`` is a k-induction at k = 1 with 8-entry
buffers. Its induction step assumes the assertions and the invariants of the
next section in one cycle and proves them in the next, so the at-most-once,
own-ID and order checks hold in every cycle of every run of up to eight read
and three write bursts, not only in a window. The cap on bursts bounds the
harness table, and eight reads of up to two beats fill the ROB and keep bursts
waiting in the AR queue behind it. ``fe_bmc`` runs the same checks with 4-entry
buffers for 12 cycles, which hold two two-beat reads that fill the ROB and four
bursts that then fill the AR queue. ``fe_bound`` checks the response time as the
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

Front end invariants
--------------------

The harness gives each read beat a tag, its burst's place in the AR order and
its beat number, when the splitter allocates its ROB slot. The tag follows the
beat to the RAM read stage and the R queue. The invariants tie the tags and the
harness table to the state of the unit. The induction step needs every one of
them. Each was added to exclude the unreachable start state of an induction
counterexample (a count past the burst cap, ``live`` set with ``live_early``
clear, a beat counter past the burst length, age order bits that form a cycle,
a forward entry taken while none was free, a waiting forwarded slot without
its entry, and an unused ROB state code).

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - bit
     - invariant
   * - 0
     - the counts of the table lie within the caps, no burst is accepted before
       the port is live, returned beats stay within the burst length and the
       answered writes are the oldest ones
   * - 1, 2
     - the AR head register holds the oldest burst that is not fully split, at a
       beat within its length, and the AR FIFO holds the bursts after it, with
       their IDs and lengths, its pointers matching its count
   * - 3
     - every live ROB slot, the RAM read stage and every R queue entry hold an
       unreturned beat of a split burst, with the burst's ID and RLAST
   * - 4
     - no beat is held in two places
   * - 5
     - every beat of an open burst is returned, held in exactly one place or not
       yet split
   * - 6
     - within one ID, R queue entries are older than the read stage, which is
       older than every ROB slot
   * - 7, 14
     - in the ROB, ``hold`` is set exactly on a slot with an older live slot of
       its ID, ``tail`` exactly on the youngest, ``next`` names the following
       beat of the ID, and the age order bits follow the tags
   * - 8
     - the registered pick names a ready slot without a hold, the R credit
       matches the R queue and the read stage, and the R queue pointers match
       its count
   * - 9
     - a slot that the back end owes a line, or that the line request register
       names, is waiting and not forwarded
   * - 10, 15
     - a forward entry in copy or flight names a waiting forwarded slot and a
       used WDB slot, a full entry feeds a ready slot or the read stage, every
       forwarded slot has its entry, an entry is in flight exactly while its
       copy data is due, and the forward ready flags never promise more entries
       than are free
   * - 11
     - the outstanding write count equals the bursts accepted and not answered,
       the AW head holds the oldest burst whose W beats are not all taken, at the
       harness's beat, and the AW FIFO holds the bursts after it
   * - 12
     - the B queue holds the IDs of the bursts whose last W beat has left the
       request register, in AW order
   * - 13
     - the WDB count matches its used slots, a slot that the back end holds is
       used and not pending release, and the request register's slot is used and
       not yet held by the back end

The invariants that concern one unit alone are also concurrent assertions at
the end of that unit, and run in every top-level test:

=============================  ======================  ============================================
assertion                      unit                    meaning
=============================  ======================  ============================================
``pointers_match_count``       ``thb_fe_fifo``         pointers within the depth and apart by the
                                                       count
``queue_behind_head``          ``thb_fe_burst_queue``  the FIFO is empty while the head is
``beat_within_burst``          ``thb_fe_rd``,          the beat counter lies within the head
                               ``thb_fe_wr``           burst, and is zero without one
``held_slot_used``             ``thb_fe_wdb``          a slot held for a copy is used, and so is
                                                       a slot in a late release
                                                       (``late_release_of_used_slot``)
``known_slot_state``           ``thb_fe_rob``          no slot is in the unused state code
``order_transitive``           ``thb_fe_rob``          the age order of the live slots is total
``hold_while_older_of_id``     ``thb_fe_rob``          the hold, tail (``tail_is_youngest_of_id``)
                                                       and next (``next_is_following_beat``)
                                                       fields follow the age order of each ID
``forward_slot_has_entry``     ``thb_fe_rob``          forwarded slots and forward entries name
                                                       each other (``forward_entry_has_slot``)
``forward_ready_within_free``  ``thb_fe_rob``          the ready flags promise only free entries
``r_queue_within_credit``      ``thb_fe_rob``          the R queue and the read stage never hold
                                                       more than three beats
=============================  ======================  ============================================

The invariants that relate the harness table to the unit need the unit's
internal state, which the ports do not show, so they are checked in the
harness only (its ``invariants_hold`` assertion) and not in the top-level
tests. The port-level properties of ``dv/sva/thb_props.sv`` stand for them in
simulation.

Scheduler invariants
--------------------

The scheduler harness keeps its request table by ROB and WDB slot, with the
entry order of the requests, a read ahead of a write of the same cycle. Line
order, the predecessor of a forwarded read and the older requests of an issued
line are read from that order. The bounded tasks order requests by an 8-bit
entry cycle, which cannot wrap within their depth. ``sched_prove`` is built
with the define ``SCHED_INVARIANTS``, which replaces the entry cycle by an order
matrix over the 16 slots, set when a request is accepted, so that the order
holds however long a request waits.

For the induction step the harness also checks the following invariants in
every cycle, reading the scheduler's state through hierarchical names. They
are built with ``SCHED_INVARIANTS`` only. Built with the invariants,
``sched_bmc`` had not passed step 5 of its 9 after 4 minutes, and with the
order matrix alone it reached its limit of 600 s in step 8, so the bounded
tasks keep the entry cycle.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - state
     - invariant
   * - entry order
     - a total order over the live requests: antisymmetric and transitive
   * - request table
     - a live request has atoms left, its rows and columns are in the harness
       range, a write's left atoms, full mask and merge mask agree with its
       atoms and ``ECC_EN``, and a write that holds a staging register has it
       in MERGE or READY, with no WR issued while it merges
   * - staging registers
     - a register in MERGE or READY belongs to a live staged write, and a
       register in READY has no RMW read left
   * - queue valid bits
     - a request is live in the table exactly when one live entry of its queue
       holds its slot, and no two live entries hold one slot
   * - queue entries
     - bank, row, column, atoms and full mask agree with the table, and the
       left atoms and RMW atoms agree once the issue report of the previous
       cycle is applied; a write is staged in the queue exactly when the table
       has it staged or the load is on ``stg_load``, with the same register
   * - order matrices
     - each queue's age matrix and the read-write matrix of ``thb_sched_cross``
       agree with the entry order over live entries
   * - chain pointers
     - an entry that does not wait has no older live request to its line; one
       that waits points at a live entry of its line with no live request of
       the line between them, or at the entry completing in this cycle when no
       older request is left; the tail bit is set exactly on the youngest live
       request of each line; a staged write does not wait
   * - counters
     - each queue count equals its number of valid entries, and the queue is
       ready only below full
   * - column candidate
     - its fields agree with its command; it belongs to a live entry with the
       same slot, bank, row, column and staging register; a first command shows
       the next atom of the table and has no older live request to its line; a
       second command is the one the harness expects, with one atom left and no
       older live request to its line
   * - issue report
     - a completing entry is valid

Every invariant about the scheduler's own state is also a concurrent
assertion at the end of the module that holds the state, and runs in every
simulation: ``order_transitive``, ``slot_per_entry`` and
``entry_atoms_consistent`` in ``thb_sched_queue``, ``column_fields_consistent``
in ``thb_sched_pick`` and ``counts_are_occupancy`` in ``thb_sched``. The
invariants against the harness table stay in the harness as immediate
assertions. With ``slot_q`` of a queue entry written as zero on a copy of the
RTL, ``test_random`` fails on ``slot_per_entry``.

The induction does not close within the time limit. With the harness as it
was before these invariants, the induction step of ``sched_prove`` at k = 8
fails at once, from a table that disagrees with the queues. With the
invariants, the step at k = 4 failed twice from states that the reset cannot
reach, and each gave an invariant: a write not yet staged with a WR already
issued (2 minutes), and a second column command whose line had an older live
request (6 minutes). With both added, the task did not decide within 600 s
(bitwuzla) or 1,500 s (yices) on a machine under a load average of 30 to 40:
the base case stopped at step 3 and the induction step at step 2. At k = 3
with yices, the base case stopped at step 2 and the induction step at step 1
for 16 minutes. The scheduler is therefore proved for the 9 cycles of
``sched_bmc`` only. The base case at k = 4 passed the invariants for the first
3 cycles in each of these runs.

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

The invariants of the timing proof are bound into every ``thb_timing`` from
``dv/sva/thb_timing_invariants.sv``, which ``dv/tb.f`` and the file list of the
timing unit bench both read, so they run in the unit bench and in every
top-level test, as ``a_rc`` to ``a_row_busy``, ``a_open``, ``a_first_stage``,
``a_second_stage`` and ``a_counters``. The timing registers can change in
simulation while the controller is disabled, and a wait that started under the
old value then no longer follows the new one. A wait invariant is therefore
checked while the registers are steady and have either not changed since
reset or not changed for 1,025 cycles, by which time every age has saturated.
The ok-bit, row-bus and counter invariants are checked in every cycle. The
copy of the monitor in the bound module is given the open row of the addressed
bank as the row of a column command, because the engine never sees that row,
so the open-row rule is checked only by ``u_timing_monitor``.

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
``refresh_prove``  PASS      225 s            proof by k-induction (k = 16), see
                                              below
``refresh_cover``  PASS      71 s             every case, the last at step 19
``sched_bmc``      PASS      264 s   169 s    depth 9
``sched_cover``    PASS      243 s   187 s    every case
``timing_prove``   PASS      337 s            proof by k-induction (k = 1)
``timing_cover``   PASS      243 s            every case, the last at step 7
``fe_prove``       PASS      722 s            proof by k-induction, 8-entry buffers
``fe_bound``       PASS      138 s   147 s    depth 28
``fe_cover``       PASS      92 s    108 s    every case, the last at step 11
=================  ========  ======  =======  ==============================================

The ``fe_prove`` row comes from a run of that task alone with SymbiYosys, as
``formal/run.sh`` starts it, with one other task running, on the 8-core machine
under a load average of about 30. It is not from a ``make formal`` run. The
task took 722 s and 419 s of processor time, nearly all of it in the induction
step. In the same conditions ``fe_cover`` passed in 170 s (103 s of processor
time), reaching every case by step 11, and ``fe_bound`` passed in 313 s (158 s
of processor time). The three default front end tasks so take about 11
minutes of one core. The checks of ``fe_bmc`` with 8-entry buffers,
run in the ``abc bmc3`` engine under that load, passed the first 12 cycles in
579 s and had not decided the thirteenth after 12 more minutes, which is why
the bounded check kept 4-entry buffers before the induction closed.

The front end rows come from a later run of the front end tasks alone, four
at once with ``fe_bound_order``, on the same machine under a load average of
15 to 30. ``fe_bound_order`` passed in 376 s. In an earlier run of the three
default front end tasks under a load average of 40 to 80 they took 197 s,
213 s and 132 s.

The two refresh rows come from a run of those two tasks alone, one at a time,
with SymbiYosys as ``formal/run.sh`` starts it, on the final harness and the
RTL with the tRFCSB rule of the round, on the same machine under a load
average of about 33. They are not from a ``make formal`` run, and the
``2 cores`` column has no figure for them. ``refresh_prove`` took 225 s
and 208 s of processor time, and ``refresh_cover`` took 71 s and 52 s of
processor time, reaching the last case at step 19. The default refresh tasks
so take about 4.5 minutes of one core.

The induction step closed after two invariants were added to the harness. Its
counterexample started from a state with the power manager waiting to issue
an SRE while a per-bank unit was still busy with a REFSB, which cannot be
reached because an SRE is offered only once every unit is idle and no unit
starts while it waits. It ended in self-refresh with a bank inside its
tRFCSB, which fails ``check_history_clear``. ``check_owner`` now also requires that no unit is
busy from the SRE state to the SRX and that a candidate of the power manager
is the command of the manager's present state. Run alone, the induction step
then passed at k = 20 in 401 s (108 s of processor time) and at k = 16 in
106 s (81 s), and failed at k = 12 on ``check_urgent_in_time``. The base case
passed at k = 20 in 494 s (309 s) and at k = 16 in 86 s (66 s), so the task
runs at k = 16. Before that, the induction step had failed on three states
that the harness now excludes: an all-bank state with banks marked inside
their tRFCSB, a unit whose registered per-bank mode differed from the
register (both ``check_history_clear`` and ``check_target_owed``), and the
bank of the last REFSB outside a round that had already begun
(``check_target_owed``).

The scheduler tasks were run again alone, as ``formal/run.sh`` runs them for
``make formal`` (SymbiYosys, one job each, two at once), after the invariants
were added, on the same machine under a load average of 30 to 37.
``sched_bmc`` passed at depth 9 in 399 s (222 s of processor time) and
``sched_cover`` reached every case in 378 s (209 s), so the two default
scheduler tasks take about 7 minutes of one core. ``sched_prove`` did not
decide, as described under `Scheduler invariants`_.


The assertions that carry these invariants in the RTL were run in
``test_power_states``, ``test_temp_change_postponed``,
``test_dr01_refresh_under_hits``, ``test_refresh_enable``,
``test_target_streaming``, ``test_write_streaming``,
``test_dr23_refsb_own_bank``, ``test_dr28_refresh_before_aged``,
``test_dr29_write_stall_after_refsb``, ``test_dr30_refsb_behind_acts`` and
``test_dr31_refsb_round`` (seed 1 each) through ``dv/run_tests.sh`` as ``make
test`` calls it. No assertion fired. The first ten passed. That run of
``test_dr31_refsb_round`` was of its earlier form, which required the b, c, b
pattern that the RTL no longer makes, and failed on that check alone. Its
revised form passes (see the verification manual).

``refresh_prove_free`` was not run on the final harness. On the RTL before the
tRFCSB rule of the round, ``refresh_debt_bmc`` (one register set with tRFCSB at
its limit of 94 slots) reached step 27 of 110 in 70 s without a failure, short
of the b, c, b case, which needs a full round of four REFSBs and six debt ticks
before it, about 100 cycles at the shortest interval. ``refresh_prove`` covers
that case at every depth, because its induction holds from any state that
meets the invariants.

The two timing rows come from a later run of those two tasks alone, one at a
time, with SymbiYosys and its time limit on the same machine under a load
average of 27 to 31. They took 198 s and 225 s of processor time, so the
default timing tasks take about 7 minutes of one core. Run two at once under
the same load, they took 472 s and 484 s. The ``2 cores`` column
has no timing figures yet, because ``make formal JOBS=2`` has not been run
since. Before the invariants, the bounded run of 7 cycles passed in 533 s on 2
cores, a bounded run of 10 cycles passed only its first 9 cycles in 37
minutes, and the induction step at k = 10 had not decided after 48 minutes.

With a planted fault on a copy of the RTL, a column command legal without
tRCD (``bank_rcd_ok`` left out of the column legality in ``thb_timing``),
``timing_prove`` fails on the tRCD rule of the monitor (``check_trcd``), and a
bounded run of the same copy from reset reaches it at step 4.

``fe_bound`` with two bursts of each direction and a depth of 36 reached step
13 within its 600 s in the ``abc bmc3`` engine, and ``abc pdr`` had not
decided by then either, so the task holds one burst of each direction. With
the planted fault of an urgent refresh that waits one debt too long (``debt > limit`` for ``debt >= limit`` in
``thb_refresh_pc``, on a copy of the RTL), the induction step of
``refresh_prove`` fails on ``check_urgent_in_time`` in under a minute.

With the planted fault of a ROB slot that never waits for an older beat of its
ID (``hold`` cleared at allocation in ``thb_fe_rob``, on a copy of the RTL), the
induction step of ``fe_prove`` fails in under a minute and the engine of
``fe_bmc`` finds a counterexample within its 12 cycles. On the checks without
the invariants, at 8 entries, ``abc pdr`` had not decided after 20 minutes.

The unit assertions added for the induction were run in the top-level tests
``test_smoke_rw``, ``test_bursts``, ``test_ordering_same_id``,
``test_ordering_mixed_ids``, ``test_errors`` and ``test_random`` (seed 1 each)
through ``dv/run_tests.sh`` as ``make test`` calls it, and all six passed.

In simulation, the bind module was run in every test of ``make test``, and
planted faults on copies of the RTL fired ``a_trcd`` (tRCD shortened by two
slots), ``a_tfaw`` (the tFAW ring always ready), ``a_debt_limit`` (the same
urgency fault) and ``a_r_to_own_burst`` with ``a_nothing_lost`` (RID bit 0
inverted).

Limitations
-----------

The refresh proof in CI (``refresh_prove``) holds the timings at the reference
set and leaves tRFCSB, the limits within their reference range and the TEMP
codes free. ``refresh_prove_free``, with every timing register free within
the rules, was run once on the release harness alone and did not decide within
its 1,200 s limit (the base case had reached step 16 of 23), so the debt limit
and the round at other timings rest on simulation.

The refresh proof draws the timings that set U and the close wait from 2 or 3
slots and holds ``TEMP_RATE``, so a fault that shows only with longer close
waits, with U close to the interval or with the TEMP table rewritten while
refresh runs is left to simulation, where ``a_debt_limit`` runs at the full
register values. tRFCSB, TREFI, the TEMP codes and the limits are free within
their rules. The history invariants of the harness (the debt against the
REFSBs and ticks since each bank's REFSB, the spacing of those ticks and the
order of the round) refer to harness state and the interval floor, so they run
in the proof only, as does the tie of a busy unit's registered mode to the
locked register. The RTL carries the invariants on its own state as
assertions, which run in every top-level test: the tRFCSB counters
(``per_bank_start_after_rfcsb``, ``target_outside_rfcsb`` and ``recent_flag``),
the round (``target_owed`` and ``round_never_full`` in ``thb_refresh_pc``), the
power candidate (``power_candidate_current`` in ``thb_refresh``) and the idle
units around self-refresh (``no_refresh_in_self_refresh`` in
``thb_refresh_power``).

The timing proof covers registers up to 4 slots (8 for tFAW, tRFC, tRFCSB and
tXS), 4 banks and the candidates of two row and two column sources, with the
registers held from reset. Simulation covers the rest, and a change of the
registers while the controller is disabled is checked only there.

The scheduler proof is bounded and shallow and does not close by induction.
The scheduler harness does not check the ownership of a bank by its oldest
aged request (see Age cap in the interface specification), because ages and
the age cap are left free.
The front end proof ``fe_prove`` holds for runs of at most eight read and three
write bursts, each of one or two beats, with IDs of 2 bits. A fault that shows
only after more bursts than that in one run, with longer bursts or with more
IDs is left to simulation. The proof checks at most once, to the own ID and in
order. That every burst is answered at all is checked only by ``fe_bound``,
for one burst of each direction, and by ``a_nothing_lost`` in simulation. The
back end of the harness returns data of zero, so the data path of the ROB, the
forward buffer and the WDB is not checked by the proof. ``fe_cover`` reaches
its cases with 4-entry buffers, so the full 8-entry ROB and AR queue are not
shown reachable by a cover trace.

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
