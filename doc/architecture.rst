Taupe-HBMC architecture
=======================

The controller is built from seven units and a RAM wrapper around one
package, ``thb_pkg``, which holds the configuration struct, the command enums
and every struct that crosses a unit boundary. A line request travels from the
AXI front end to the scheduler of its pseudo-channel, which offers command
candidates. The timing
engine rates every candidate for both slots of the cycle, the command path
places the legal ones into the PHY slots, and read data comes back through the
command path and the ECC decoder into the front end's reorder buffer.

::

              line requests             candidates
   AXI4 --> front end -------> scheduler ---------> command path --> PHY
            (map, WDB, ROB)    PC0, PC1    <------- (slots, staging,
               ^                 ^   ^      issued   capture)   <-- read data
               |                 |   |                 ^   ^
               +---- read lines -+---+-- ECC encode/decode +
                                 |                         |
   APB --> registers, init --> refresh and power --> timing engine

Units
-----

==========================  ==============  ===================================================================
unit                        module          contents
==========================  ==============  ===================================================================
AXI4 front end              thb_axi_fe      AR queue (64 bursts), AW queue (32 bursts), address map, burst
                                            splitting, write data buffer (WDB), reorder buffer (ROB), forward
                                            buffer, B queue, error responses
transaction scheduler       thb_sched       one per pseudo-channel with read and write queues, per-line chain,
                                            forwarding decision, FR-FCFS selection with an age cap, page
                                            policy, read and write modes, RMW sequencing, candidates
timing engine               thb_timing      bank state, timing counters, tFAW windows, power state, legality
                                            of every candidate in each slot
refresh and power manager   thb_refresh     refresh timers and debt, TEMP rate, refresh blocking, power-down,
                                            self-refresh, CATTRIP shutdown
command and data path       thb_cmd_path    slot packing, PHY outputs, write staging and placement at WL,
                                            read capture, line assembly
ECC and parity              thb_ecc         SECDED encoders and decoders, poison, error counters and logs
register file and init      thb_regs        APB slave, registers, interrupt, init sequence
RAM wrapper                 thb_ram_1r1w    every RAM of the design, 1R1W with a registered read
==========================  ==============  ===================================================================

Time base and issue
-------------------

A slot is one HBM CK, and a cycle of ``clk`` holds slot 0 and slot 1. Every
counter in the design counts slots and advances by 2 a cycle. Commands that the
command path places in cycle n are registered and appear on ``phy_req`` in
cycle n + 1. All timing is relative, so the units reason in issue cycles, and
the device sees the same spacing one cycle later.

Because every timing register is at least 2, a command in slot 0 can affect
slot 1 of the same cycle only by forbidding it. This relation depends on the
command types, pseudo-channels and banks of the two commands alone, so it is a
fixed table and needs no counter arithmetic within a cycle.

Front end
---------

The AR and AW channels are registered and the address is decoded in one stage.
Bursts wait in the AR queue (64 entries) and AW queue (32 entries) of flops
until they complete, so the acceptance limits do not depend on burst length.
A splitter per direction turns the oldest burst into one line request a cycle
with an atom mask. A read takes a ROB slot when it is split, and splitting
pauses while the ROB is full. A W beat takes a WDB slot, and W stalls while the
WDB is full. A write line request enters its scheduler once its beat is in the
WDB. A beat with no strobes is completed at once and keeps no WDB slot.

The ROB holds 64 lines. Its data is stored per pseudo-channel in two RAMs so
that each capture path has its own write port. R beats of one ID leave in AR
order. Of the lines that are ready and next for their ID, the oldest in AR
order leaves first, whatever its ID. The age order is kept as one bit per pair
of slots, set when the younger slot is allocated, so the search reads flops
alone. The line is picked a cycle before its RAM read, and the pick is made
again in every cycle in which it is not sent, so a line that becomes ready
meanwhile and is older goes first. A line bypasses the ROB RAM into the R
register when R and the RAM read stage are empty, no stored line is ready and it
is the only arriving line that can go. B responses leave in AW order once the
last line request of the burst has entered a scheduler.

The forward buffer holds four lines. On a forward from a scheduler, the front
end copies the WDB line into a free entry and completes the ROB slot from it.
The forward is recorded against its WDB slot in the cycle of the pulse, before
the copy, so that a release of the slot cannot overtake it.
One entry is kept free for each pseudo-channel so that ``fwd_ready`` can be a
registered signal. A WDB slot is freed when the command path releases it and no
forward copy from it is pending.

Scheduler
---------

Each pseudo-channel has its own scheduler, ``thb_sched``, built from these
modules:

===================  ======================================================================
module               contents
===================  ======================================================================
thb_sched_insert     predecessor and forward decision, same-cycle order, queue counts and
                     ready signals
thb_sched_queues     read and write queue, cross order, registered per-bank summaries and
                     ``bank_queued``
thb_sched_queue      one queue: entries, age matrix, ready stage and the picks of each queue,
                     and the refresh hold of the write queue
thb_sched_cross      order between read and write entries
thb_sched_oldest     oldest-first grant over one request vector
thb_sched_mode       read and write modes, watermarks and the hold of the aged mode
thb_sched_stage      load of a staging register for the write that the write queue picks
thb_sched_pick       choice between the two queues, empty-queue bypass, column, ACT and
                     PRE candidate registers and the registered issue report
===================  ======================================================================

The candidate registers in ``thb_sched_pick`` drive ``act_cand``, ``pre_cand``
and ``col_cand`` through the output masks only, so the timing engine sees them
straight from flops.

Queues and chain
~~~~~~~~~~~~~~~~

Each pseudo-channel has a read queue and a write queue of QUEUE_DEPTH entries
in flops. An entry holds the bank, row, line column, atom mask, ROB or WDB
slot, state, age and its chain predecessor. On insertion the line is compared
with every entry of both queues, and the new entry links to the youngest
pending entry of the same line. It may not issue its first column command until
the predecessor has issued its last. An entry inserted in the same cycle as its
predecessor's last column command issues sees that issue and is released one
cycle later, because the queues apply every issue from a registered report. A read and a write
of one line that arrive in the same cycle are ordered read first, and the write
links behind the read. Same-line reads are chained too, which keeps one
predecessor per entry.

A read whose predecessor is a write that is full for every atom of the read is
forwarded when ``fwd_ready`` is high. The scheduler pulses ``fwd`` and the read
takes no queue entry. Otherwise the read is queued behind the write.

Selection
~~~~~~~~~

Selection is FR-FCFS in two registered stages, a ready stage and a pick stage,
in front of three candidate registers (column, ACT and PRE). The priority is:

#. In a bank that holds a request older than ``AGE_CAP`` cycles, the oldest
   request of the bank.
#. Column commands to open rows, oldest first.
#. The ACT and PRE that the oldest waiting requests need.

Age is kept as an order, not compared as a count. Each queue has an age matrix
over its entries, and a cross matrix of QUEUE_DEPTH x QUEUE_DEPTH flops records
for every read and write entry which of the two entered first. It is written
only at insertion, where a new read is marked younger than every write in the
queue and a new write younger than every read, the read of a same-cycle pair
included. A pick therefore takes one oldest request over both queues. An entry
wins when no requesting entry of its own queue is older (the age matrix) and no
requesting entry of the other queue is older (the cross matrix), so exactly one
entry wins and the two queues need no age compare after their picks.

The pick skips entries that already sit in a candidate register or issued in
the previous cycle. A candidate register loads the next pick at the edge that
ends the cycle in which its command issues, so a pseudo-channel can issue a
column command every cycle. A request inserted into an empty queue is loaded
straight into the candidate register, unless its line has a pending
predecessor.

The ACT and PRE picks count the same requests. A read counts in read mode, a
write in write mode once it holds a staging register, a write with RMW reads
due in either mode, and no request that the age cap blocks. The ACT pick takes
the oldest request that counts whose bank is closed, is not blocked for
refresh and has ``act_soon`` set. In write mode it also takes a write that
waits for a staging register, if no register holder waits for its bank, so
that the row is open by the time the write is loaded. An ACT offer is held
while only limits of the pseudo-channel or channel block it (tRRD, tRREFD,
tFAW, the row bus), also across a change of mode. It is replaced if its own
bank becomes blocked or open. An ACT therefore leaves in the first slot the
timing engine allows. The PRE candidate is a bank open to a row that no
request that counts hits and that the oldest waiting request that counts
needs. A write that waits for a staging register therefore never keeps a row
open against the writes that hold one, and younger hits never keep a row open
against the aged owner of the bank. In write mode a row opened for a waiting
write is closed only for a register holder of the bank, which also stops
further ACTs for the waiting writes, so a bank cannot alternate between ACT and
PRE. The PRE
candidate is never a bank with a column candidate or with a line half issued.

A line's column commands go out on consecutive column turns of the
pseudo-channel, atom 0 first, and only the last may carry auto-precharge. The
page policy decides auto-precharge. Open paging never sets it, closed paging
always does, and adaptive paging sets it when no queued request of the
pseudo-channel hits the same row.

Read and write modes
~~~~~~~~~~~~~~~~~~~~

Each pseudo-channel is in read mode or write mode.

==================================================================  ==========
condition                                                           mode
==================================================================  ==========
write queue at ``WR_HIGH`` or above                                 write
WDB count at ``WDB_HIGH`` or above and this PC holds writes         write
read queue empty and writes waiting                                 write
a write past the age cap                                            write
write queue at ``WR_LOW`` or below and reads waiting                read
a read past the age cap                                             read
no write can issue and reads waiting                                read
==================================================================  ==========

When aged reads and aged writes both wait, the mode follows the oldest aged
request whose chain predecessor has issued. The mode is then held until that
request and a batch of at least 4 column commands have issued, or until no
request of the held mode can issue, because a lone aged request would otherwise
hold a batch that never completes. RMW reads issue in either mode.

Age cap
~~~~~~~

Every entry counts its age from insertion, so the aged entries are always the
oldest ones, and a bank with an aged entry has an aged entry as its oldest. That
entry owns the bank. Every other request of the bank is blocked for ACT, PRE
and its first column command until the owner has issued its last column
command. Writes that hold a staging register and the second command of a line
already started are exempt.

The rule is evaluated from registered state in three steps:

==================  ===============================================================
step                contents
==================  ===============================================================
bank order          per entry, whether an older live entry of either queue shares its
                    bank (age or cross matrix and a bank compare), registered. A new
                    entry counts as not first until it has been compared.
aged banks          per bank, whether it holds an aged entry, registered
block               not first and in an aged bank, used by the ready stage
==================  ===============================================================

A pick also hands its winner's not-first mark to the candidate register, with
the mark cleared for a write that holds a staging register. A candidate whose
mark is set and whose bank becomes aged is masked at once and dropped, unless
it is the second column command of a started line. The mark can only go from
set to clear while the entry waits, so a stale mark costs a reload and never
lets a blocked command through. Staging skips blocked writes. A blocked request counts as unable
to issue in the mode conditions above, so it neither triggers nor keeps a mode,
and it is not taken as the target of a hold. A hold whose target comes to be
blocked, because an older request of its bank has become free to issue, is
given up, and the next hold goes to the oldest aged request that can issue,
which is always the owner of its bank. The owner's aged flag is set in cycle
E + ``AGE_CAP`` + 2, with E the cycle in which the owner entered, and the
bank's aged bit masks the candidates from the next cycle, so the last command
of a blocked request reaches ``phy_req`` no later than cycle E + ``AGE_CAP`` + 3.

Write staging
~~~~~~~~~~~~~

Each pseudo-channel has twelve staging registers in the command path. The
scheduler loads an idle one for the oldest write whose chain predecessor has
issued, whose bank has no older aged request and whose bank is not blocked for
a refresh (``ref_block``), and never loads the same register in two
consecutive cycles. Writes to a bank under refresh wait for the block to end.
The write queue then keeps the bank in a refresh hold until ``act_soon`` of
the bank rises (tRFCSB or tRFC after the refresh) or the bank is open. While
the hold lasts, its writes that are not aged go to the stage pick only when no
other write is ready for it. They cannot take the registers that the writes to
other banks wait for, and an aged write keeps the form of its latency bound. In ECC
mode the atoms that are not full are merge atoms. For each, an RMW read (a RD
tagged with the staging register) is offered. A WR is offered only when its
staging register is ready. Staging never waits for a write that cannot issue,
because holders are exempt from the age block.

A register is held from its load until the last write data of its line has
been sent. Over that time the line is read from the WDB, encoded, waits for
its WRs and waits WL for its data slots, which at the reference timings takes
more than ten cycles, so about six registers are busy while WRs issue every
cycle. A write precharges or opens a row only once it holds a register, so the
remaining registers set how early a page switch can start. With twelve, enough
lines are staged ahead of the WR in issue to hide tRP + tRCD of the reference
set behind the WRs of the open page.

Timing engine
-------------

The timing engine is the single authority on issue. It keeps the bank state
with the open row of every bank, per-bank earliest slots for ACT, PRE and column
commands, per pseudo-channel earliest ACT, RD and WR, the last four ACT slots
for tFAW and the refresh times, and per channel the row bus, the power state,
the power-state exits and tMRD. Its state changes only through the commands
that the command path reports as issued.

Legality is made fast by precomputation. Every counter forms, in each cycle,
its next wait and its legal-in-slot-0 and legal-in-slot-1 bits once for the
case that nothing reaches it and once for each command that can, and registers
the ok bits of every case together with the decoded issue of the cycle. The
registered issue selects the wait and the ok bits in the following cycle, so the
issue never passes through counter arithmetic. A candidate's legality is then a
bank select of multiplexed flop bits and an AND, and the open-row compare of a
column candidate runs beside the select.

The path from a candidate register into the timing engine is therefore the
candidate's legality, the packer, the issue multiplexer of the packer and the
issue decode. It ends at the registered issue of each counter, at the open flag
and open row of each bank, at the tFAW window of each pseudo-channel and at the
power state. The counter arithmetic lies between the engine's own registers.

A PRE is legal once both the tRAS counter and the column-to-PRE counter of its
bank allow it, and the earliest PRE is the later of the two. An RDA or WRA
precharges at the latest of these two and its own tRTP or write recovery, and
tRP runs from there. The later of the two waits plus tRP, and for each slot
whether the command's own wait comes last, are registered in every cycle, so
the tRP counter takes this option from flops when it selects it. Its ok bits
compare the two waits with the limit less tRP, which keeps the adder out of the
counter loop.

The delays derived from the timing registers are registered in two stages
(``thb_timing_delays``). The engine therefore refuses every command in the
first two cycles after reset, while these registers load. A change of a timing
register, which is allowed only while the controller is disabled, takes effect
two cycles after the APB write. A counter selects its option a cycle after the
issue and takes the option's delay at that time. The two values differ only
when a timing register changes next to a command, and the interface
specification leaves the timing of commands around such a change undefined.

The timing reference (``dv/sva/thb_timing_ref.sv``) keeps absolute earliest
slots for every rule and is simulation only. It is bound to every timing engine
by ``thb_timing_check``, which compares each counter and each answer with it.

Command and data path
---------------------

The packer places at most one row and one column command per slot, using only
the timing engine's answers. Refresh and power commands and init commands come
first, then the schedulers. On the row bus both scheduler ACTs go ahead of both
scheduler PREs, so a PRE never takes a slot from an allowed ACT and the turn
bound holds. The slot after an ACT on the row bus stays empty.
When the commands of both pseudo-channels want the same slot, the turn of the
bus decides. Each bus has a turn register, which passes to the other
pseudo-channel only when that pseudo-channel had an allowed command (an ACT on
the row bus) that lost to a placed one of the turn holder. A loser therefore
wins its next contest, and the pseudo-channels never drift apart by more than
one command while both keep offering.

Write data is placed at WL from the staging registers through a small queue of
scheduled sends per pseudo-channel, so no delay line of WL cycles of data is
needed. At most ceil((WL + 2) / 2) + 1 writes per pseudo-channel are in flight
between issue and data. Each atom of a staging register keeps 32 mask bits,
which hold the strobes until the atom is encoded and its check bits after
that, so a line takes 576 flops in either mode. The merge under the strobes
and the poison rule are both done before the encode. Each pseudo-channel
encodes one atom a cycle. A full atom is encoded from the WDB line as it
arrives, and any other atom is chosen one cycle ahead of its encode, which
keeps the search over the staging registers out of the encoder path.

The WDB read port returns one line a cycle, and at the full write rate both
pseudo-channels together need a line in every cycle. The port grants forward
copies and staging fills in turn when both wait, so each forward copy delays a
fill by one cycle. The fills of the staging registers are taken round robin,
and so are the WDB releases, one a cycle.

Read capture keeps a tag FIFO of 32 reads per pseudo-channel, pushed when a RD
issues and popped when its atom arrives, which sets the RL limit of full-rate
reads given in the interface specification. The count of the FIFO follows the
issue in the same cycle, but the tag itself is written one cycle later from a
register, because the issue is decided late in its cycle. Read data reaches the
FIFO two cycles after the issue at the earliest, so the tag is always there
before it. A captured atom goes
through the ECC decoder in one registered stage and is assembled into a line.
A line goes to the ROB, and an RMW atom is merged into its staging register
under the strobes.

Refresh and power manager
-------------------------

The manager keeps one interval counter and one debt per pseudo-channel and
reads the TEMP rate each cycle. It offers one maintenance candidate at a time
(PRE, PREA, REF, REFSB, PDE, PDX, SRE, SRX) and holds it until it issues. At
urgency it raises ``ref_block`` for the banks concerned, closes them and issues
the refresh. It also decides power-down and self-refresh entry from the idle
outputs of the front end, schedulers and command path, and runs the CATTRIP
shutdown.

A refresh sequence per pseudo-channel (``thb_refresh_pc``) starts at one of
three conditions: urgency, a positive debt with a free target or the scheduler
idle, or a pull-in while the scheduler is idle, a closed target is owed and the
debt is above ``-PULL_IN``. The scheduler's ``idle`` output stands for "holds
no request", and its ``bank_queued`` output marks the banks for which it holds
a line whose last column command has not issued. A bank is free when its
``bank_queued`` bit is low. In all-bank mode the target is free when no bank is
queued.

In per-bank mode the target is chosen among the banks still owed in the round,
closed free banks first and open free banks second, and within a group the
bank used most recently. At urgency with no owed bank free, the start falls
back to an owed closed bank and then to any owed bank. Each bank has a 4-bit
age that is cleared while the bank is queued and otherwise counts steps of 8
cycles up to 15. A tree of comparators over the owed free banks keeps the
smaller age, and the lower bank on a tie, and the result is registered as the
target when the sequence starts. When no owed bank is free, a due refresh waits
for one, within the postponement limit, rather than stall the requests of a
queued bank for tRFCSB.

This departs from the architecture (Taupe-HBMC architecture, section Refresh,
power states and shutdown), which takes the free bank used least recently. A
stream of sequential lines visits the banks in turn, so the free bank it used
least recently is the one it opens next, and a REFSB there stalls the stream
for tRFCSB. With the least recently used bank, full-line write streaming with
per-bank refresh reached 84% to 86% of the data bus and read streaming 97.0%
(``test_write_streaming`` and ``test_target_streaming`` of ``make test``),
against 96.7% and 99.6% with the most recently used bank. The two-to-one mix
of ``test_mixed_stream`` gave 78.3% and 76.2% in the same order.

While the debt is at or below zero, a sequence that has not yet issued its
refresh is dropped as soon as ``idle`` falls. The unit returns to its idle
state and clears ``ref_block`` in the next cycle, and the arbiter drops the
unit's REF or REFSB from the candidate register in the same cycle, as it does
when ``REF_EN`` is cleared. A pull-in starts only on closed banks, and it is
dropped before its settle wait of at least two cycles ends, so it never
reaches the PRE or PREA state. The drop reads the scheduler's idle flag and
the debt, both from flops, and feeds only the load of the candidate register.
Due and urgent sequences are never dropped. The round of per-bank refreshes is
cleared only while init is not done, so it runs on through self-refresh.

When ``REF_EN`` is cleared, every unit returns to its idle state and the
arbiter reloads the candidate register at the end of that cycle. A unit's
command still in the register would issue in that cycle and reach ``phy_req``
in the next, so the valid bit that goes to the timing engine is cleared while
a unit owns the candidate and ``REF_EN`` is 0. The gate takes ``REF_EN`` and
the owner straight from flops, so the candidate still reaches the timing
engine through a single gate. The other ways refresh stops leave no unit
command in the register. No unit is busy when an SRE issues. During the close
of a shutdown a unit starts only when it is urgent, which keeps the urgency
bound U. The urgency abandons the close, unless the last PREA issues in the
same cycle, and the unit then stops before it offers a command. No refresh
therefore follows the last PREA of a shutdown.

A REFSB to a bank that had its own REFSB less than tRFCSB earlier waits for
tRFCSB, which the urgency bound U does not contain, because its F term is
tRREFD in per-bank mode. The pick therefore leaves out the bank of the last
REFSB and every bank still inside its tRFCSB. Each bank has a 9-bit counter,
loaded with floor(tRFCSB/2) when its REFSB issues and counted down to zero,
and a flag flop that is set with the load and cleared in the cycle in which
the counter reaches zero. The flags enter the owed mask as a third input of
the AND that already takes the round and the last bank, so the pick tree and
its path to the target register keep their depth. When every owed bank is left
out, the unit does not start. The start condition gains one term, the OR of the
owed mask, which runs beside the existing OR of the free owed banks.

The plan excluded only the bank of the last REFSB. That covers two REFSBs in a
row to one bank but not a round that ends with REFSBs to b and c and starts
the next round with b. At urgency, the debt rises by one per interval, so the
second REFSB to b can follow the first by little more than one interval. With
tRFCSB close to the largest value of its field the REFSB then waits past the
next tick, and the debt passes ``POSTPONE``. A bank's tRFCSB can keep it out
only while REFSBs to every bank have issued within tRFCSB, and the debt cannot
then be urgent, because each REFSB lowered it by one and at most
NUM_BANKS - 1 ticks fit in that time under the register rule of the interface
specification (section Refresh). The counters and flags cost 10 flops per
bank and pseudo-channel (320 flops at 16 banks).

An urgent per-bank unit raises ``act_hold`` for its pseudo-channel once its
REFSB is offered and the target bank's own rules allow it, and the top level
clears the valid bit of that pseudo-channel's scheduler ACT candidate while the
flag is high. Without it, ACTs to other banks that tRRD and tFAW allow every 6
slots keep a REFSB that needs tRREFD = 7 slots out for good, and the debt
passes ``POSTPONE``. The unit does not see the timing engine, so a wait counter
stands for the bank's own rules. It is loaded with ceil(tRP/2) - 1 cycles when
the unit's PRE issues, and with ceil((Y + tRP)/2) - 1 cycles when the settle
wait ends on a closed target, since an RDA or WRA issued before the block may
still be waiting for its precharge. The hold can therefore start late, which
the urgency bound absorbs, but never before the bank allows the REFSB, since
the target is never inside its own tRFCSB. ``act_hold`` is a flop and clears
in the cycle after the REFSB issues. The scheduler keeps its ACT candidate
register while the hold is high, so the offer comes back unchanged. The only
new logic on the ACT path is one AND gate on the candidate's valid bit.

=============================  ====================================================
assertion                      rule
=============================  ====================================================
pull_in_only_when_idle         a sequence started at a debt of zero or less finds
                               the scheduler idle
due_under_load_on_idle_banks   a due sequence that is not urgent starts with the
                               scheduler busy only on free banks
per_bank_start_on_free_bank    a per-bank start with a free owed bank takes one
refresh_once_per_round         no REFSB goes to a bank already refreshed in the
                               round or to the bank of the previous REFSB
per_bank_start_after_rfcsb     a per-bank start never takes a bank inside its
                               tRFCSB
target_outside_rfcsb           the target of a busy per-bank unit stays outside
                               its tRFCSB
recent_flag                    each bank's tRFCSB flag is high exactly while its
                               counter is not zero
pull_in_closes_no_bank         a PRE or PREA of a sequence issues only at a
                               positive debt
withdrawn_pull_in_releases     a dropped sequence is idle with no block in the
                               next cycle
pull_in_gives_way              no PRE, PREA, REF or REFSB of a pull-in issues once
                               the scheduler has been busy for two cycles
act_hold_only_for_refsb        the ACT hold is high only while a per-bank unit
                               waits for its REFSB
act_hold_released              the ACT hold is low in the cycle after the REFSB
act_held_for_refresh           no scheduler ACT issues while its pseudo-channel's
                               hold is high (top level)
no_refresh_once_stopped        no REF or REFSB of a unit issues while the units
                               are stopped (``REF_EN`` at 0, init not done,
                               self-refresh or shutdown done)
debt_clear_through_xs          both debts and counters stay at zero, and no debt
                               rises, until tXS after an SRX has passed in both
                               slots
no_debt_due_in_power_down      no debt rises from zero between the PDE and the
                               end of tXP after the PDX, unless the interval
                               changed or refresh was off in that time or in the
                               cycle before
=============================  ====================================================

The power manager (``thb_refresh_power``) withdraws a power command that has
not issued as soon as its reason lapses, by lowering its request so that the
arbiter reloads the candidate register. This holds for the PDE, for the two
PREAs of a self-refresh close and for the SRE. A request that arrives while the
SRE waits for tRP or for the last refresh of the entry therefore never waits
for SRE, SRX, tCKE and tXS, unless the SRE issues in the cycle in which the
channel stops being idle or in the cycle before it.

A debt that rises while the SRE waits does not withdraw it. The flush ends in
the cycle c in which neither unit is busy and neither debt is positive, so the
last refresh issued in c - 1 at the latest. The SRE enters the candidate
register in c + 2 and issues in the first cycle from then that has a legal
slot, which is at most E slots after the last PREA, REF or REFSB (E as in the
register rule of the interface specification). It therefore issues by cycle
c + max(2, ceil(E/2) - 1), and the debts can rise for at most max(E - 1, 4)
slots. The register rule keeps them within ``POSTPONE`` over that time, and
leaves U for an urgent refresh when a request withdraws the SRE, since the unit
may start in the cycle after the withdrawal. An entry that went back to
refresh at each rise would never end in per-bank mode at short intervals,
where a rise comes sooner than tRFCSB after the last REFSB.

After the SRX the units stay clear in the state ``PW_SRX_HOLD`` for
floor(tXS/2) cycles, counted by a 9-bit counter that is loaded from a register
holding floor(tXS/2). The counters start in the first cycle in which tXS has
passed in both slots, whatever the SRX's slot. The timing engine holds every
command for tXS, and tXS can exceed the interval (306 slots against 103 in
per-bank mode at a rate of 2), so counting from the SRX would pass
``POSTPONE`` before a refresh could issue.

In power-down the counters keep running, and each unit wakes the power manager
ahead of a debt rise. The power manager registers the lead L = tCKE + tXP + 8.
Each unit registers a threshold, the interval less L or zero, and a flag for an
interval below L, so that its wake is one compare of the counter with a flop,
ANDed with the debt's zero flag, in every cycle. The wake replaces the debt
rise of the next cycle in the PDE and PDX decisions and also clears the
``PD_IDLE`` count. From the first wake cycle w the PDX is in the candidate
register in w + 2 and issues in one of its slots, unless a PDE issued in w
still holds it for tCKE, and the debt becomes positive no earlier than L - 1
slots after slot 0 of w. tXP has then passed when the debt becomes positive if
the guard of 8 slots is at least 6 - tCKE and at least 2, with 2 more for a
threshold that is one cycle late after a change of the interval. With an
interval below L a debt pulled in to -1 can become positive within L, so such a
unit stays awake at any debt and power-down is not entered. A PDX at the first
positive debt would leave no refresh possible for tXP, which some legal
settings make longer than the interval.

Register file and init sequencer
--------------------------------

The register file decodes the APB address in the setup phase, reads the
register in the first access cycle and answers in the second, with ``PREADY``,
``PRDATA`` and ``PSLVERR`` taken from flops. No input port therefore reaches an
output port through logic alone, and the wait state costs one cycle per
transfer. The register file drives the run-time configuration struct
``thb_rcfg_t``. The init sequencer offers its PREA and MRS
commands as ordinary candidates and waits for each to issue, so the timing
engine enforces their spacing.

Unit interfaces
---------------

Candidates and issue
~~~~~~~~~~~~~~~~~~~~

Every command source holds its candidate in a register. A candidate is a valid
bit, the command and its fields. A source keeps an offer stable until it
issues, unless its own unit gives a reason to withdraw it.

==============  =============  =====================================================
index           signal         source
==============  =============  =====================================================
row 0, 2        row_cand       ACT of the PC0 and PC1 scheduler (RC_ACT0, RC_ACT1)
row 1, 3        row_cand       PRE of the PC0 and PC1 scheduler (RC_PRE0, RC_PRE1)
row 4           row_cand       refresh and power manager (RC_MAINT)
row 5           row_cand       init sequencer (RC_INIT)
column 0, 1     col_cand       PC0 and PC1 scheduler (CC_PC0, CC_PC1)
column 2        col_cand       init sequencer (CC_INIT)
==============  =============  =====================================================

The timing engine answers combinationally from its flops and the candidate
fields.

===============================  ==========================================================================
signal                           meaning
===============================  ==========================================================================
row_ok[i][s], col_ok[j][s]       the candidate issued alone in slot s of this cycle obeys every rule, given
                                 every command issued in earlier cycles. Slot 1 assumes slot 0 is empty.
pair_cross[a][b]                 candidate a in slot 0 forbids candidate b in slot 1. Row candidates are
                                 indices 0 to 5 and column candidates 6 to 8.
pair_same[r][c]                  row candidate r and column candidate c cannot share a slot
bank_open[p][b], bank_row[p][b]  bank state after every command issued in earlier cycles, registered
act_soon[p][b]                   bank-level limits alone allow an ACT to the bank within two cycles
===============================  ==========================================================================

``act_soon`` covers the bank being closed, tRP, tRC, the refresh times and the
power state, and leaves out tRRD, tRREFD, tFAW and the row bus.

The command path picks at most one row and one column command per slot, each
legal in its slot, with no ``pair_cross`` between a slot 0 pick and a slot 1
pick on either bus and no ``pair_same`` within a slot. ``row_issue`` and
``col_issue`` are combinational in the same cycle, and ``issue_row`` and
``issue_col`` report the placed commands to the timing engine, with NOP in an
empty slot.

Front end and schedulers
~~~~~~~~~~~~~~~~~~~~~~~~

==================  ===============  ===================================================================
signal              direction        meaning
==================  ===============  ===================================================================
rd_req, wr_req      front end out    mapped line request (pc, hashed bank, row, line column, atom mask,
                                     ROB or WDB slot, and for writes the full mask)
rd_req_valid[p]     front end out    high only for p equal to the request's pc
rd_req_ready[p]     scheduler out    from registered state, never from the valid
fwd[p]              scheduler out    one-cycle pulse with ROB and WDB slots of a forwarded read
fwd_ready[p]        front end out    registered, a forward can be taken this cycle
wdb_count           front end out    occupied WDB slots, registered
idle                each unit out    nothing outstanding in the unit
==================  ===============  ===================================================================

The atom mask is never zero. The full mask marks atoms whose 32 strobes are
all set.

Staging, WDB port and capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================  =================  ==============================================================
signal                    direction          meaning
========================  =================  ==============================================================
stg_load[p]               scheduler out      one-cycle pulse that loads staging register ``stage`` from WDB slot
                                             ``wdb``, with the atoms to write and the merge atoms
stg_idle[p][k]            command path out   register k holds nothing. Low from the cycle after its load
                                             until its last write data has been sent and the release
                                             of its WDB slot has been taken.
stg_ready[p][k]           command path out   register k holds merged, encoded data. High until its last
                                             column command issues.
wdb_rd_valid, _slot       command path out   read request on the shared WDB port
wdb_rd_ready              front end out      request granted this cycle
wdb_rd_data_valid, _data  front end out      line data one cycle after the grant
wdb_release_valid, _slot  command path out   the line's last write data has been sent
rd_line[p]                command path out   assembled line with ROB slot, data and error flag
========================  =================  ==============================================================

An RMW read is a RD candidate with ``tag.rmw`` set and ``tag.stage`` naming the
staging register. WR and WRA candidates carry the stage, atom, last flag and
WDB slot in their tag. For a WR placed in slot s of cycle n, the data leaves at
absolute PHY slots T + WL and T + WL + 1 with T = 2(n + 1) + s.

ECC
~~~

Codeword k of an atom is ``data[64k +: 64]`` with ``check[8k +: 8]``.
``enc_check`` gives the check bits of ``enc_data`` combinationally, replaced by
the poison value for every codeword with ``enc_poison`` set. The decoder takes
``dec_in`` and returns ``dec_out`` with per-codeword CE and UE flags one cycle
later. ``rmw_err[p]`` pulses with the address when an RMW read finds an
uncorrectable codeword.

Refresh and power
~~~~~~~~~~~~~~~~~

While ``ref_block[p][b]`` is high, the scheduler offers no ACT and no first
column command of a new line to bank b. The maintenance candidate is held until
``maint_issue``, with two exceptions: a waiting refresh command gives way to an
urgent command of the other pseudo-channel, so that two urgent pseudo-channels
take turns, and a running refresh is dropped when refresh is disabled. Its
command is not valid from the first cycle in which ``REF_EN`` is 0.
``stat.shutdown`` tells the front end to refuse new requests.
Power-state decisions use the idle outputs of the front end, schedulers and
command path, and the REFSB choice uses ``bank_queued[p]`` of each scheduler
(``bank_queued[p][b]`` is high while the scheduler of pseudo-channel p holds a
line for bank b whose last column command has not issued).

Storage
-------

====================  ================================================  ===============================
store                 size                                              kind
====================  ================================================  ===============================
AR and AW queues      64 and 32 bursts                                  flops
WDB                   32 lines of 512 data and 64 strobe bits           1R1W RAM
ROB data              64 lines per pseudo-channel                       two 1R1W RAMs of 64 x 512
forward buffer        4 lines                                           flops
write staging         12 lines per pseudo-channel of 512 data and 64    flops
                      strobe or check bits
scheduler queues      2 x 2 x QUEUE_DEPTH entries                       flops with CAM compare
read and write order  QUEUE_DEPTH x QUEUE_DEPTH bits per PC             flops
====================  ================================================  ===============================

The RAM wrapper keeps arrays up to 4,096 bits in flops and maps larger arrays
to the ASAP7 1R1W register-file macros, tiled across width and depth.

Latency budget
--------------

The idle read latency limit is ceil(RL/2) + 10 cycles from the AR handshake to
the first R beat, for a read that hits an open row.

==============================================  ======
step                                            cycles
==============================================  ======
AR register and address decode                  1
ROB allocation and empty-queue insertion        1
packing and the PHY command register            1
read latency                                    ceil(RL/2)
capture of the first slot word                  1
second slot word                                1
ECC decode                                      1
ROB bypass into the R register                  1
spare for pipelining                            3
==============================================  ======

A read to a closed bank adds ceil(tRCD/2) cycles.

Throughput
----------

Peak data is one line a cycle, one atom per pseudo-channel. The front end
splits one line request a cycle on each path and returns one line a cycle from
the ROB. Each scheduler can issue one column command a cycle, and its selection
over up to 64 entries is split into the ready and pick stages. Any path that
does not meet 2.35 ns at the slow ASAP7 corner is pipelined, keeping the ACT
rule of `Selection`_.
