Taupe-HBMC design review
========================

Each row below, DR-35 excepted, is a case that failed on an earlier form of the
architecture, with the change that fixed it and the tests or runs that cover
it. Rows DR-11 to DR-14 settle cases that the architecture left open, and rows
DR-15 to DR-18 come from the Murphi models, whose counterexamples are described
in the interface specification, section Model checking. Rows DR-19 to DR-26
come from the review of the exact age cap, the twelve staging lines, the
withdrawn pull-ins, the bus turns and the response time, made after the RTL of
those changes was built. Each was built as a directed test and run, and the row
gives the outcome. Rows DR-27 to DR-30 come from a second review of the changed
rules, made on the documents alone, and were handled in the same way. Row DR-31
came from a review of the per-bank round against the register rules and was
handled in the same way, with a proof task added. Rows DR-32 to DR-37 come from
a review, on the documents alone, of the self-refresh entry that a debt rise no
longer withdraws, the counter hold through tXS, the power-down wake and the
refresh that stops with ``REF_EN`` and the shutdown close. Test names are
top-level tests of the testbench unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix or reason
     - covered by
   * - DR-1
     - Refresh falls due under a stream of page hits to the bank. Each RD moves
       the bank's earliest PRE to RD + tRTP (WR + WL + 2 + tWR for writes), so
       the PRE never becomes legal, the refresh never issues and the debt runs
       past its limit.
     - data loss
     - An urgent refresh also blocks new column commands to the banks
       concerned, and a line already started finishes. The time to close is
       then bounded, and the register rule on the refresh interval uses that
       bound.
     - ``test_dr01_refresh_under_hits`` (all-bank and per-bank), the
       refresh-debt proof
   * - DR-2
     - With ECC on and partial writes, write mode is entered, but RMW reads
       were only scheduled in read mode, so no write becomes eligible, the
       write queue never falls to the low watermark and the channel hangs. A
       lone partial write on an idle channel hangs the same way.
     - deadlock
     - RMW reads issue in either mode, and write mode ends when no write can
       issue and reads wait.
     - ``test_dr02_lone_partial_write``, ``test_dr02_narrow_write_burst``
       (32 beats of 8 bytes), ``test_dr02_strided_partial_writes`` (24
       writes with reads flowing)
   * - DR-3
     - A write passes the age cap in read mode and blocks its bank while no
       write-mode trigger holds. Reads to that bank fill the queue and the ROB,
       and AR stalls. An aged read in write mode fails the same way. Younger
       writes can also hold both staging registers while the aged write cannot
       get one.
     - deadlock
     - A request past the age cap forces the mode it needs. Staging goes to
       the oldest writes whose chain predecessor has issued, and holders are
       exempt from the age block.
     - ``test_dr03_aged_write``, ``test_dr03_aged_read``,
       ``test_dr03_staging_starvation``
   * - DR-4
     - Writes alternate pseudo-channels, so each write queue holds 16 of the
       WDB's 32 lines, below a high watermark of 24. Neither pseudo-channel
       drains while reads flow, and W stalls without limit.
     - deadlock
     - A WDB-wide high watermark forces write mode on every pseudo-channel that
       holds writes, and the per-channel watermarks are limited to 32.
     - ``test_dr04_wdb_watermark`` (32 or more sequential writes under a
       random read stream, B within a bound)
   * - DR-5
     - A refresh PRE and a hit RD to the same bank are both legal in slot 0 and
       are placed in one slot, breaking tRTP. A PREA against any RD or WR of
       the pseudo-channel fails the same way.
     - timing violation
     - The pair table covers a row and a column command in one slot and every
       slot 0 command against every slot 1 command on either bus. The
       scheduler offers no PRE to a bank it offers a column command to.
     - timing-engine unit test of every pair, ``test_dr05_pre_against_read``,
       the device checker in every test, the timing proof
   * - DR-6
     - The ACT candidate is the oldest request, held until it issues. While its
       bank is inside tRC or refresh, the whole pseudo-channel waits. Random
       reads reach about 80% of the activate limit, and an idle bank's ACT
       leaves up to 40 slots late.
     - target missed
     - The ACT pick takes the oldest request whose bank allows an ACT within
       the pipeline latency. The offer is held only while limits of the
       pseudo-channel or channel block it, and is replaced when its bank
       becomes blocked.
     - ``test_target_act_earliest``, ``test_target_random_read``
   * - DR-7
     - With the ready and pick stages behind the issue feedback, selection is a
       loop of three cycles. Each pseudo-channel issues 2 reads in 3 cycles
       (67% of the bus), ACTs are 6 slots apart instead of tRRD = 4, and the
       latency budget has no margin.
     - target missed
     - The pick skips entries in a candidate register or issued in the last
       cycle, the candidate register reloads in the issue cycle, and an
       empty-queue bypass loads the candidate register at insertion.
     - ``test_target_streaming``, ``test_dr07_act_spacing``,
       ``test_target_idle_latency``
   * - DR-8
     - Every beat takes a ROB slot and AR stalls when the ROB is full, so
       16-beat bursts allow only 4 outstanding reads instead of 64.
     - capability missed
     - An AR queue of 64 bursts and an AW queue of 32 bursts give the stated
       acceptance. The ROB stays at 64 lines.
     - ``test_dr08_outstanding_bursts`` (64 long reads and 32 writes accepted
       before the first response)
   * - DR-9
     - CATTRIP arrives in self-refresh with an accepted read or posted write
       pending. The channel stayed in self-refresh, so the read never returns
       and the write is lost.
     - deadlock and data loss
     - The channel leaves power-down or self-refresh to drain pending
       requests, then closes the pages and stops.
     - ``test_dr09_cattrip_self_refresh``, ``test_dr09_cattrip_power_down``,
       ``test_cattrip_writes_in_flight``
   * - DR-10
     - A reset in mid-traffic forgets an in-flight REF (tRFC), an open bank or
       self-refresh. The next init sequence then breaks the device's timing or
       talks to a device with CKE low.
     - protocol violation
     - The controller owns the device reset through the PHY interface. Every
       reset resets the device, and init starts from its reset state.
     - ``test_dr10_reset_in_refresh``, ``test_dr10_reset_in_writes``,
       ``test_dr10_reset_in_self_refresh``, each ending with an access in the
       first cycle it is allowed
   * - DR-11
     - The read of an RMW finds a double-bit error. Poisoning the whole atom
       would destroy codewords that decoded correctly or that the write
       replaces completely.
     - data loss
     - Only codewords that decoded uncorrectable and are not completely
       overwritten are poisoned. Every other codeword is merged and encoded
       normally.
     - ``test_dr11_rmw_double_bit``
   * - DR-12
     - A read and a write of the same line enter one pseudo-channel in the same
       cycle, and neither finds the other in the queues. The two are unordered,
       and a later read of the line may link behind the read alone. That read
       can then return old data although its AR came after the write's B.
     - wrong data
     - The read is ordered first, and the write links behind it.
     - ``test_dr12_same_cycle_read_write``, the ordering model
   * - DR-13
     - Aged reads and aged writes wait at once, and each forces its own mode.
       The mode can flip every cycle without issuing either.
     - livelock
     - The mode follows the oldest aged request whose chain predecessor has
       issued, and is held until that request and at least 4 column commands
       have issued.
     - ``test_dr13_aged_both_modes``
   * - DR-14
     - A W beat with all strobes low would take a queue entry for a write of
       nothing, and its atom mask would be zero.
     - protocol violation
     - The front end completes the beat itself. It takes no queue entry or WDB
       slot and counts towards the burst's B.
     - ``test_dr14_zero_strobe_beat``
   * - DR-15
     - A read is forwarded from a full write that issues at once. The write's
       data is sent and its WDB slot released before the front end has
       recorded the forward, so the slot is freed and taken by a new write
       before the copy.
     - wrong data
     - The front end records the forward against the WDB slot in the cycle of
       the forward pulse.
     - order.m, ``test_dr15_forward_release`` (reads 0 to 24 cycles behind
       full writes while a write stream reuses the freed WDB slots)
   * - DR-16
     - A read enters an empty read queue while older writes to its line wait
       in the write queue. The empty-queue bypass loads it into the candidate
       register, and it issues ahead of them.
     - wrong data
     - A request with a pending predecessor is not bypassed.
     - pipe.m, ``test_dr16_bypass_behind_write`` (a read into an empty
       read queue after the B of up to three partial writes to its line)
   * - DR-17
     - A request is inserted in the cycle in which its predecessor on the line
       issues its last column command. It links to the predecessor and waits
       for a wake-up that has already happened, holding a pointer to an entry
       that is then reused.
     - deadlock or wrong data
     - The new entry sees the issue and is released by it one cycle later,
       because the queues apply issues from a registered report. The model
       shows that this rule is needed.
     - pipe.m, ``test_dr17_insert_at_issue`` (write and read pairs in every
       order, gap between the two requests swept over 0 to 8 cycles)
   * - DR-18
     - The ready stage is one cycle old, so the pick can choose the entry in
       the candidate register or one that has just retired, and the candidate
       register then holds a dead entry.
     - wrong data
     - The architecture already makes the pick skip the entry in the candidate
       register and entries that issued in the previous cycle. The model shows
       that both rules are needed.
     - pipe.m, ``test_dr18_back_to_back_picks`` (row-hit reads issuing every
       cycle, each line request issued exactly once)
   * - DR-19
     - Writes to row X of a bank take all twelve staging lines while a younger
       unstaged write U hits the open row Y. The PRE to X waits because a
       waiting request (U) hits Y, U waits for a staging line, and the lines
       are freed only by sending data.
     - deadlock
     - Not reproduced. The hit test behind the PRE (``keep_part`` in
       ``thb_sched_queue``) counts only eligible entries, and a write is
       eligible only once it holds a staging line and the mode is write (or
       its RMW reads are due), so U never holds row Y. A request blocked by the
       age cap is not eligible either. The interface specification (section
       Selection order) now states which requests count in the PRE rule.
     - ``test_dr19_staged_writes_other_row`` (twelve staged writes to row X,
       U to the open row Y arriving before the PRE)
   * - DR-20
     - An aged read O owns a bank open to row X while younger reads that hit X
       keep arriving. They are blocked by the owner, but the architecture
       offers the PRE only when no waiting request hits X, so O never gets its
       PRE.
     - deadlock
     - Not reproduced. A younger read in an owned bank is blocked, and a
       blocked read is not eligible, so it does not count in the hit test
       behind the PRE. A new entry counts as blocked from its first cycle
       until it has been compared with the older entries. The architecture
       text, which said "waiting request", now names the requests that count,
       as the interface specification does.
     - ``test_dr20_owner_under_hits`` (a hit stream to row 100 of a bank while
       a read to row 300 ages, its first RD within L and the ownership checked)
   * - DR-21
     - A lone aged write W forces write mode while an aged read waits. The mode
       is held until W and a batch of 4 column commands have issued, but no
       other write or RMW read exists, so the batch never completes.
     - deadlock
     - Not reproduced. The hold in ``thb_sched_mode`` also ends in the cycle
       after no request of the held mode is free to issue (its chain
       predecessor has issued and the age cap does not block it), so it ends
       once W has issued its last WR, and the aged read takes read mode. The
       interface specification (section Other resources) and the architecture
       now state this end of the hold, and the assertion
       ``hold_needs_free_request`` checks it.
     - ``test_dr21_lone_aged_write`` (a lone write to a bank open to another
       row ages while reads stream, then an aged read waits, its first RD
       within L), and the assertion in every top-level test
   * - DR-22
     - A stored ROB line waits while a stream of younger single-beat reads of
       other IDs keeps the R register busy through the bypass, so the response-
       time bound of the AXI port does not hold.
     - target missed
     - Not reproduced as stated. A bypass needs an empty pick register, and
       the pick holds any ready stored line, so bypasses cannot pass a stored
       line. The bound failed for two other reasons that n did not count. The
       pick took ready lines round robin by slot, so younger lines of other IDs
       could go ahead of a ready older one, and lines of other IDs arrive in any
       order, so younger beats can already be queued for R when an older line
       becomes ready. Fixed: the ROB sends the oldest ready line in AR order
       from an age matrix, picks again in every cycle in which it does not
       send, and bypasses a line only when no stored line is ready and no other
       line can go. The read bound becomes 13 + D + 4n, whose 7 further cycles
       cover three younger beats already queued and a line that cannot bypass.
     - ``test_dr22_rob_behind_bypass`` (passes on the RTL before and after
       the fix, with 11 cycles of margin on 6 + D + 4n, and the fix shortens
       its longest read from 47 to 38 cycles, and from 326 to 259 with RREADY
       low in every other cycle), the ROB assertions ``send_oldest_ready`` and
       ``bypass_oldest_ready`` in every test, and ``fe_bound`` for one burst of
       each direction
   * - DR-23
     - In per-bank mode a REFSB to the aged request's own bank delays its ACT
       by tRFCSB, which the U term of the age-cap bound L does not contain.
     - target missed
     - Reproduced with tRFCSB at 600 slots, where the first RD of the aged
       read came 100 to 143 cycles past L. The bound L of the interface
       specification (section Age cap) now charges U - tRREFD + tRFCSB for a
       REFSB to the request's own bank. The REFSB choice also passes over a
       bank that holds a request unless the refresh is urgent and no owed bank
       is free, and never sends two REFSBs in a row to one bank.
     - ``test_dr23_refsb_own_bank`` (reference tRFCSB and 600 slots, four
       phases of the urgent REFSB against the aging of the read)
   * - DR-24
     - A pull-in PREA that starts in the cycle of an AR handshake of a row hit
       still reaches the PHY, closes the row and pushes the read past the idle
       latency target.
     - target missed
     - Not reproduced. A pull-in starts only while the scheduler of its
       pseudo-channel holds no request and only on closed banks (every bank
       for a REF, a closed owed bank for a REFSB), so it has no row to close.
       A request that arrives drops it before its settle wait of tCCD/2 + 2
       cycles ends. The interface specification now states the rule, and the
       assertion ``pull_in_closes_no_bank`` of the refresh unit checks that a
       PRE or PREA of a refresh sequence issues only at a positive debt.
     - ``test_dr24_pull_in_at_hit`` (all-bank and per-bank pull-ins at phases
       around the AR handshake of a row hit, first RVALID within the idle
       latency target), and the assertion in every top-level test
   * - DR-25
     - A scheduler PRE placed in the only free row slot of a cycle, while both
       pseudo-channels offer an allowed ACT, lets one pseudo-channel fall two
       ACTs behind, against the bound of the pseudo-channel turns.
     - spec contradiction
     - Not reproduced. The packer ranks both scheduler ACTs ahead of both
       scheduler PREs in each slot, so a PRE takes a slot only when no offered
       ACT is allowed there. A PRE in slot 0 forbids no scheduler ACT in
       slot 1, because no rule relates a PRE to an ACT of another bank and the
       scheduler offers its PRE to an open bank and its ACT to a closed one. The
       rule is now stated in the interface specification (section
       Pseudo-channel turns), and the assertion ``a_act_ahead_of_pre`` of the
       packer checks it for slot 0.
     - ``test_dr25_pre_in_act_slot`` (ACT-bound traffic of both
       pseudo-channels under open paging, over 1,000 cycles with an allowed
       ACT on both, difference at most 1), and the assertion in every
       top-level test
   * - DR-26
     - The age cap exempted at most one write per staging register and counted
       two registers; the design has twelve.
     - spec contradiction
     - The count in the interface specification reads twelve, and the section
       Age cap now gives the derivation of the write term of L. Only the
       first release of a staging register counts, because the aged write is
       the first write loaded after it, so the number of holders does not
       enter the bound. The derivation is an argument on the selection rules.
       The formal harness of the scheduler has no device timing and does not
       check it.
     - ``test_dr26_staging_holders`` (an aged write behind a read of its line
       while twelve younger writes to other rows of its bank hold every
       staging register, full writes and partial writes in ECC mode, first
       column command within L)
   * - DR-27
     - PC0 is in read mode. A full write W to row 5 of bank 2 is staged, and
       younger reads to row 9 of bank 2 wait with the bank closed. The ACT
       serves the oldest request, W, and opens row 5. W does not count as a hit
       in read mode, so the PRE is offered for the oldest read and closes row 5
       after tRAS, and the next ACT serves W again. The bank alternates ACT and
       PRE every tRC, and nothing to it issues until write mode is entered or W
       ages (``AGE_CAP``, up to 65,535 cycles). In write mode an older read does the same to
       staged writes. It becomes a deadlock when an aged write R waits for a
       register in write mode (it was passed over under a REFSB of its bank
       while the twelve registers went to writes to row 5 of bank 3) and a read
       Q to row 9 of bank 3, younger than R and older than those writes, takes
       every ACT of bank 3. No register is released, R stays free to issue, the
       hold for R never ends, and the aging of Q does not change the mode.
     - livelock until the age cap, deadlock with an aged write waiting
     - Not reproduced. The ACT pick of the RTL already takes only entries that
       count in the PRE hit test (``entry_eligible`` in ``thb_sched_queue``),
       so W gets no ACT in read mode and a read gets none in write mode. The
       interface specification said that the ACT serves the oldest request in
       either mode. It now names the requests that count for both commands,
       and the two ACTs that may open a row for a request that does not count:
       an offer kept across a change of mode, and in write mode the ACT for a
       write that waits for a staging register in a bank for which no register
       holder waits. Neither repeats, because in write mode such a row is
       closed only for a register holder of the bank, which stops those ACTs.
       In the test, bank 2 took 1 ACT and no PRE before its first column
       command, each read issued its first RD within 19 cycles of entering, and
       W waited in read mode until it aged, as the mode rules allow. In the
       deadlock form Q issued in cycle 10806 and R in 10939, against its bound
       of 11453. The RTL before and after the DR-29 change gave the same
       figures.
     - ``test_dr27_act_pre_alternation`` (W staged in read mode with the reads
       2 and 40 cycles behind it, and the deadlock form under a per-bank
       REFSB)
   * - DR-28
     - All-bank mode, reference timing set. An urgent REF of the pseudo-channel
       of R is carried in cycle a - 1, and R, a read, becomes aged in cycle a
       as the oldest request. The debt rises again only one interval (1,658
       cycles) after it reached POSTPONE, so no REF is carried for over 1,400
       cycles from cycle a on, and L is 83 cycles. The REF keeps every command
       of the pseudo-channel out for tRFC, so the ACT of R comes no earlier
       than cycle a + 148 and its first RD no earlier than a + 154. In per-bank
       mode a REFSB to the bank of R in cycle a - 1 does the same with tRFCSB
       (ACT at a + 299 with the 600 slots of DR-23). The bound holds only if
       "in the interval" is read as starting before cycle a, and the text does
       not say so.
     - spec contradiction
     - Reproduced against the former wording. With a REF carried in cycle
       a - 1 the first RD of R came at a + 154, 71 cycles past the bound, and
       with a REFSB to the bank of R in cycle a - 1 and tRFCSB at 600 slots at
       a + 305, 123 cycles past it. With the reference tRFCSB the REFSB left
       it within the bound. The interface specification (section Age cap) now
       counts every refresh command carried from cycle a - ceil(T/2) on, where
       T is tRFC for a REF, tRFCSB for a REFSB to the bank of R and tRREFD for
       any other REFSB, whose ACT spacing can also reach past cycle a. The RTL
       is unchanged. A run of the test with its bound moved to that window
       met it in every case. The committed test still counts refreshes from
       cycle a on and is listed as a known issue.
     - ``test_dr28_refresh_before_aged`` (all-bank, and per-bank with the
       reference tRFCSB and 600 slots, the read aged at 2 to 40 cycles from
       the debt rise, a refresh within half its time before cycle a in 13 of
       25 runs)
   * - DR-29
     - Per-bank mode, write mode. The staging registers hold writes to open
       rows of banks 4 to 7. Behind them the write queue holds twelve writes to
       bank 3, the only bank still owed in the round, and then more writes to
       banks 4 to 7. The REFSB becomes urgent and goes to bank 3. While the
       bank is held, its writes are passed over and the released registers go
       to writes to banks 4 to 7. Once the REFSB has issued, bank 3 is no
       longer held, its writes are the oldest, and they take each register as
       it is released. After about twelve releases every register holds a write
       whose ACT must wait tRFCSB (68 cycles) from the REFSB, and no WR issues
       for about 50 cycles although banks 4 to 7 could be written. The
       interface specification (section Selection order) states that this
       cannot happen.
     - spec contradiction (write stall)
     - Reproduced: with the traffic 10 and 4 cycles before and 2 and 8 cycles
       after the debt rise, no WR of PC0 issued for 58, 52, 46 and 40 cycles
       while writes to the other banks waited. Fixed in ``thb_sched_queue``.
       After ``ref_block`` falls, the write queue keeps the bank in a refresh
       hold until ``act_soon`` of the bank rises or the bank is open, and a
       write to a held bank that is not aged goes to the stage pick only when
       no other write is ready for it. An aged write is loaded once the REFSB
       has issued, so the write term of L keeps its form. The longest gap fell
       to 1 cycle (limit 21). The plain hold that was proposed, which loads
       none of these writes until ``act_soon`` rises, also fixed the case but
       lowered write streaming with per-bank refresh from 96.7% to 96.3%, and
       to 95.1% with ECC, because the writes of the refreshed bank were then
       loaded only just before their ACT. With the writes of a held bank taken
       last, both stay at 96.7%. The two-to-one mix of ``test_mixed_stream``,
       which has no target, went from 78.1% to 75.9%. A variant that let the
       held writes take registers while more than four were idle gave 80.6%
       on the mix but 95.8% on write streaming with ECC, and with two 74.3%
       and 96.6%, so the mix moves by a few points with small changes of the
       staging order and the rule that keeps both streaming figures was kept.
       The interface specification (section Selection order) and the
       architecture state the rule.
     - ``test_dr29_write_stall_after_refsb`` (the owed bank's twelve writes
       between writes to four open banks, at five offsets from the debt rise),
       ``test_write_streaming``, ``test_write_streaming_ecc``
   * - DR-30
     - Per-bank mode, reference timing set, adaptive paging. PC0 gets one
       single-atom read every 3 cycles, to banks 0 to 14 in turn, each to a new
       row. Each ACT issues on arrival, one every 6 slots, which tRRD and tFAW
       allow. Bank 15 was used least recently, so the last REFSB of the round
       goes to it at the latest. That REFSB needs tRREFD = 7 slots after the
       last ACT of PC0, and the next ACT is allowed after 6 and placed, so the
       REFSB is never legal. Urgency blocks only bank 15, the ACTs go on and
       the debt passes POSTPONE. U allows for one tRREFD only. Any timing set
       with tRRD < tRREFD and tFAW <= 4 (tRREFD - 1) has the case.
     - data loss (refresh missed)
     - Reproduced: the debt of PC0 reached 9 in cycle 2,659 and rose by one
       every interval after. At urgency in per-bank mode the refresh manager
       now holds back every ACT of the pseudo-channel until the REFSB has
       issued, from the cycle in which the REFSB's own bank allows it, counted
       as tRP after the manager's PRE or Y + tRP after the settle wait when
       the bank was already closed. The hold is one flop per pseudo-channel
       that clears the valid bit of the scheduler's ACT candidate, so the ACT
       path gains one gate. The REFSB then waits a single tRREFD, so U and
       its register rule keep their form. With the fix the worst debt is 8,
       and the hold was high three times, for 6 cycles in all, holding an
       offered ACT in 3 of them.
     - ``test_dr30_refsb_behind_acts``, the refresh-debt proof (free
       scheduler ACTs that only the hold stops, REFSBs at tRREFD from the last
       ACT, failing with the hold forced low), the assertion
       ``act_held_for_refresh``
   * - DR-31
     - Per-bank mode. A round ends with REFSBs to banks b and c, and the rule
       that keeps the bank of the last REFSB out of the first pick of the next
       round leaves b free to open it. At urgency the debt rises by one per
       interval, so the second REFSB to b can follow the first by little more
       than one interval, and it then waits for tRFCSB, which U does not
       contain. With the reference tRFCSB of 136 slots the wait stays within
       the next interval. With tRFCSB near the largest value of its field the
       REFSB waits past the next tick and the debt passes ``POSTPONE``.
     - data loss (refresh missed)
     - Fixed in ``thb_refresh_pc``. A bank stays out of the pick until a
       second REFSB to it is legal in either slot, counted by a 9-bit counter
       per bank, and a unit with no owed bank outside its tRFCSB does not
       start. The interface specification (section Refresh) states the rule
       and adds the register rule tRFCSB + 2 <= (NUM_BANKS - 1) times the
       shortest interval, under which an urgent REFSB always finds such a
       bank. On the former RTL ``test_dr31_refsb_round`` (tRFCSB 1023) saw
       REFSBs to bank 3 in cycle 1737, bank 13 in 1841 and bank 3 again in
       2248, 511 cycles later, and the debt of PC0 reached 4 against
       ``POSTPONE`` 1. A bounded proof from reset did not reach the case,
       which needs about 100 cycles at formal size. With the fix the
       round ending b (bank 3) and c (bank 13) started again at bank 11, b
       followed 618 cycles after its previous REFSB, past its tRFCSB, and the
       worst debt was 1 against ``POSTPONE`` 1. The test now sets tRFCSB to the
       largest value that the register rule allows, checks that the first pick
       of a round passes over b while b is inside its tRFCSB, and passes.
       Write and read streaming with per-bank refresh stayed at 96.7% and
       99.6%.
     - ``test_dr31_refsb_round``, the assertions ``refsb_history``,
       ``per_bank_start_after_rfcsb`` and ``target_outside_rfcsb`` in every
       top-level test. The refresh-debt proof (``refresh_prove`` and
       ``refresh_prove_free``, REFSBs granted only at tRFCSB from the last
       REFSB to their bank) does not yet close its induction step, see the
       formal verification manual, section Results.
   * - DR-32
     - Per-bank mode, 16 banks, ``POSTPONE`` 1, tXP 110 (L = 123), TEMP code
       0 at a rate of 0.5 (interval 414) and code 1 at a rate of 2 (103).
       The channel is in power-down with both debts at 0 and the counters at
       200, below the wake threshold of 291. The TEMP code changes to 1, the
       counter passes 103 at once and the debt becomes 1 and urgent. The
       REFSB cannot issue before tXP after the PDX, and the next rise comes
       first, so the debt reaches 2.
     - rule broken (debt limit)
     - Register rule added to the interface specification (section
       Power-down and self-refresh): where the interval can change while
       ``PD_EN`` is set, U + L must be below the shortest interval. The
       registers do not enforce it. The wake itself is unchanged.
     - no test yet, listed in the README's known issues
   * - DR-33
     - ``REF_EN`` is cleared while a debt is positive, then ``SR_REQ`` is set
       on an idle channel. Read literally, the entry issues refreshes until
       neither debt is positive, which never happens while refresh is off.
     - document error
     - The design counts no debt while ``REF_EN`` is 0, so its entry issues no
       refresh and the SRE follows the close. The interface specification now
       says so, and that the counters run after the tXS hold only while
       ``REF_EN`` is 1.
     - ``test_sre_wait_requests`` runs entries with refresh off. No test
       clears ``REF_EN`` while a debt is positive and then enters.
   * - DR-34
     - ``cattrip`` with nothing outstanding. After the last PREA of the close
       no command issues, and the text did not say whether the debts keep
       counting.
     - document error
     - The design holds the counters and debts once the channel has shut
       down. The interface specification (section Catastrophic temperature)
       now states that, and that a refresh starts during the close only when
       urgent.
     - ``test_shutdown_close_last``, the assertion ``no_refresh_once_stopped``
   * - DR-35
     - Closed paging, tWR 200, ``REF_EN`` 0, ``SR_REQ`` 1. A lone WRA is
       followed by both PREAs of the entry. The review expected the SRE to
       wait for the WRA's auto-precharge and its tRP after the PREAs, a read
       in that wait to pass the SRE table, and in per-bank mode the SRE's
       wait to pass the max(E - 1, 4) slots of the register rule for
       self-refresh.
     - none, the case does not occur
     - The timing engine holds every PRE and PREA to a bank until its tRAS
       and column-to-PRE waits have passed (architecture manual, section
       Timing engine), which after an RDA or WRA is its precharge slot P. The
       PREA to the pseudo-channel of the WRA therefore issues in P, and the
       SRE follows the last PREA by tRP. A read in the SRE's wait meets the
       SRE table.
     - no test sets a long tWR or tRAS before an entry
   * - DR-36
     - All-bank mode, both debts at 1. PC0's REF issues in slot t and PC1's in
       t + 2, and both debts rise at t + 4. The text allowed the entry either
       to issue two more REFs or to offer the SRE.
     - document error
     - The interface specification now says that the entry starts no refresh
       after the first cycle in which neither debt is positive and no refresh
       is in progress, which is what the design does and what the register
       rule for self-refresh counts from.
     - ``test_self_refresh_abort``, ``test_sre_short_interval`` and the rules
       checker's SRE wait check in every top-level test
   * - DR-37
     - tXS 306 and an SRX in slot 0 of cycle x. Every command is legal in both
       slots of cycle x + 153, while the text gave cycle floor(tXS/2) + 1 =
       x + 154 as the first such cycle.
     - document error
     - The text now gives cycle floor(tXS/2) + 1 as the first cycle in which
       tXS has passed in both slots whatever the slot of the SRX, which is
       what the design holds the counters to.
     - ``test_refresh_exit_debt_self_refresh``, the assertion
       ``debt_clear_through_xs``
