Taupe-HBMC verification
=======================

The controller is verified at the ports of ``thb_top`` in the top-level
testbench (``dv/tb``) and, for the timing engine and the ECC codec, in unit
benches (``dv/unit``). The testbench drives AXI and APB traffic, answers the
PHY with a device model that stores data and returns reads after RL, and checks
every command against the timing rules and every response against a reference
model. The tests are listed in ``dv/tests.txt`` and run in the simulator by
``make test``. Each test prints ``TEST PASSED`` when every check passed and at
least one check ran. A test that fails for a known reason is listed in
``dv/known_issues.txt``, either by its name or, for one run, by the run's tag
(test, seed and build parameters joined by dots).

Each line of ``dv/tests.txt`` gives a test, a seed and the build parameters,
and ``make test`` runs the lines ``JOBS`` at a time. The simulator builds each
run on its own, because a top-level run starts from a register state drawn from
its seed. The target fails when a test fails, unless it is a known issue, and
when a listed line gives no verdict or more than one. It prints the time of
each passing run.

Three measures tell how much of the design the tests reach: the cover points
of the test plan, line and branch coverage of the RTL, and mutants.

Cover points
------------

The cover points are covergroups in ``dv/tb/tb_cover.sv``, which is
instantiated in the testbench and samples only the ports of ``thb_top``. A
point is named ``covergroup.coverpoint.bin`` in the reports, and a cross bin
joins its coverpoint bins with ``_x_``. Every bin must be hit at least once over
the coverage runs, unless it is listed with a reason in
``dv/coverage/cover_waivers.txt``.

PHY commands are sampled once per slot, so a cycle with commands in both slots
counts twice. The pseudo-channel of a row command is that of its ``pc`` field.

==========================================  ================================================================
point                                       hit when
==========================================  ================================================================
cg_row_command.x_cmd_pc_slot                ACT, PRE, PREA, REFSB and REF, each on both pseudo-channels and
                                            in both slots
cg_power_command.cp_cmd                     PDE, PDX, SRE and SRX
cg_col_command.x_cmd_pc_slot                RD, RDA, WR and WRA, each on both pseudo-channels and in both
                                            slots
cg_mrs.cp_cmd                               an MRS
cg_slot_share.x_row_col                     a row command (ACT, PRE or PREA, REF or REFSB) and a read or a
                                            write in the same slot
cg_cycle.x_act_pre_col                      every combination of ACT, precharge and column command present or
                                            absent in one cycle while CKE is high
cg_cycle.cp_ref_col                         a refresh and a column command in one cycle
cg_cycle.cp_row_pair                        two row commands in one cycle, by kind of slot 0 and slot 1
cg_cycle.cp_col_pair                        two column commands in one cycle, read or write in each slot
cg_read_data.x_pattern_pc                   read data valid in slot 0 only, slot 1 only and both slots, per
                                            pseudo-channel
cg_write_data.x_pattern_pc                  the same for write data
cg_parity.x_kind_pc                         each of ``par_ca``, ``par_wd`` and ``par_rd`` high, per
                                            pseudo-channel
cg_temp.cp_code                             each TEMP code, sampled when the code changes
cg_cattrip.cp_state                         ``cattrip`` rising while the device is in reset or init (CKE not
                                            yet raised), active, in power-down and in self-refresh
cg_ar, cg_aw                                burst type (FIXED, INCR, WRAP) crossed with every size from 1 to
                                            64 bytes, the lengths 1, 2, 4, 8, 16, 256, the other short
                                            lengths and 17 to 255 beats, and an exclusive access
cg_w_strobe.cp_strobe                       a W beat with no strobe, some strobes and all strobes set
cg_b.cp_resp, cg_r.cp_resp                  OKAY, SLVERR and DECERR on B and on R
cg_back_pressure                            valid held against low ready on each of AW, W and AR, and
                                            BVALID and RVALID held against low BREADY and RREADY
cg_apb.x_write_error                        reads and writes answered with and without ``PSLVERR``
cg_irq.cp_rise                              ``irq`` rising
==========================================  ================================================================

The channel state of ``cg_cattrip`` is taken from the pins. It is in reset
while ``dram_rst_n`` is low and in init until CKE first rises. After that a PDE
or SRE moves it to power-down or self-refresh, and a PDX or SRX back to active.

One point is waived. Two refreshes never share a cycle
(``cg_cycle.cp_row_pair.ref_ref``), because the refresh manager offers one
maintenance command per cycle.

Some points and paths need traffic or settings that the functional tests do
not make. The tests below are aimed at them, and each checks its outcome
against the specification as well.

==========================  ===================================  ==================================================
test                        point or path                        checks
==========================  ===================================  ==================================================
test_parity_wd_pc0          ``cg_parity.x_kind_pc``, ``par_wd``  the three counts, ``PAR_FIRST`` (kind WD, PC0),
                            on PC0 with no CA report in the      ``PAR_STAMP``, the PAR_WD interrupt and ``irq``,
                            cycle                                then both pseudo-channels and an RD report in one
                                                                 cycle
test_temp_sweep             ``cg_temp.cp_code``, every code      REFs of each pseudo-channel against the interval
                                                                 that the code's ``TEMP_RATE`` field gives, values
                                                                 5 to 7 included
test_pre_ref_one_cycle      ``cg_cycle.cp_row_pair.pre_ref``     the timing rules and the read data
test_act_pre_col_one_cycle  ``cg_cycle.x_act_pre_col``, all      the timing rules, the read data and the device
                            three present                        contents
test_init_no_mrs            init with no ``MR_EN`` bit set       no MRS, PREA to PC0 and then PC1 no later than the
                                                                 INIT_DONE interrupt, traffic after init, then an
                                                                 init with MR15 alone
test_apb_unaligned          APB addresses whose bits 1:0 are     ``PSLVERR`` and zero read data on every such
                            not zero                             address next to each register, and every register
                                                                 unchanged, with the controller disabled and
                                                                 enabled
==========================  ===================================  ==================================================

The TEMP sweep sets ``PULL_IN`` to 0 and ``POSTPONE`` to 1, so the debt of each
pseudo-channel stays at 0 or 1 and a code held for six of its intervals must
give six REFs, give or take one. Each code is held once, and the code is changed
only while neither debt is positive. The two tests of commands in one cycle
program tRP to 13 slots instead of 12, so that an ACT or a REF that waits for a
PRE in slot 0 falls into slot 1, where a command of the other pseudo-channel
can take slot 0. Both use all-bank refresh at the rate of 4. The debts of the
two pseudo-channels rise in the same cycle, so the PRE and REF test lets both
pull in to ``PULL_IN`` (15) before each round, and PC0 then runs row misses with
no refresh due while PC1 refreshes. The placement of commands within a cycle is
free, so these two tests report how many such cycles they made, and only the
coverage run checks that the point is hit.

Review cases and bounds
-----------------------

The tests named ``test_drNN`` rebuild the failing cases of the design review,
one row each, and ``test_review_stress`` mixes their traffic at random. These
tests check the bounds of the interface specification from the ports.

======================  ============================================  ==============================================
test                    stimulus                                      checks
======================  ============================================  ==============================================
test_review_stress      2,000 operations per seed, with the settings  the response-time bound on every read burst
                        drawn from the seed: ECC on, AGE_CAP 16 to    and every write burst, the age cap bound L on
                        64, low watermarks, any page policy, either   every request, the device contents and the
                        refresh mode and TEMP changes. Full-line      refresh debt, and that some reads went to a
                        reads and writes, partial writes and narrow   line that a pending read held
                        write bursts go to three rows of two banks
                        of each pseudo-channel, and a third of the
                        reads go to a line that a pending read holds
test_dr31_refsb_round   per-bank refresh, ``POSTPONE`` 1,             no REFSB within tRFCSB of the previous REFSB
                        ``PULL_IN`` 0, tRFCSB at the largest value    to its bank, the debt within ``-PULL_IN`` and
                        that the field and the register rule allow,   ``POSTPONE``, every whole round of REFSBs
                        with tREFI shortened where that lets the      refreshing each bank once, and that the case
                        rule set the limit (1,018 slots at a          was built: a first REFSB of a round went to
                        per-bank interval of 68 with 16 banks).       another bank while the bank b of the round's
                        Banks b and c are opened first, so they are   second last REFSB was closed, free and inside
                        owed last in the round, and then every        its tRFCSB, and every other bank but c was
                        other bank gets a read and stays open, so     open or busy
                        that b, still inside its tRFCSB, is the
                        only closed free bank at the first pick of
                        the next round
======================  ============================================  ==============================================

The tests below check refresh stops, the power-state exits and ACTs of reads
that arrive in close succession. Each failed on the RTL before the change that
its row names in the interface specification, and each sweeps the moment that
the case depends on.

====================================  ===================================================  ===========================================
test                                  stimulus                                             checks
====================================  ===================================================  ===========================================
test_ref_stop_candidate               200 points, each from its own reset, that clear      no REF or REFSB from the second cycle
                                      ``REF_EN`` 0 to 39 cycles after init while a         after the ``CTRL`` write, and that a
                                      refresh is almost always pending, in all-bank        refresh was allowed at most points
                                      and per-bank mode, some with a lone request
                                      just before the write
test_shutdown_close_last              ``cattrip`` at 52 offsets around a debt rise,        a PREA to each pseudo-channel after
                                      per-bank refresh due about every 52 cycles,          ``cattrip``, no command after the later
                                      ``POSTPONE`` 8                                       one, ``SHUTDOWN`` and ``SHUT_DONE``
test_sre_short_interval               per-bank refresh at an interval of 103 slots,        the SRE within the close, one tRFCSB
                                      below tRFCSB, on 8, 16 and 32 banks, entries by      wait and the flush plus 16 cycles (SR_IDLE
                                      ``SR_REQ`` at four phases of the debt rises and      and an interval more with ``SR_EN``), and
                                      by ``SR_EN``                                         ``STATUS.POWER`` in self-refresh
test_refresh_exit_debt_self_refresh   per-bank refresh, ``POSTPONE`` 1, tXS of 600 and `   `STATUS.DEBT`` and the checker's debt
                                      450 slots against an interval of 285, three          within the limit, every urgent refresh
                                      self-refresh rounds of different lengths             within U, refreshes after tXS
test_refresh_exit_debt_power_down     per-bank refresh, ``POSTPONE`` 1, interval 142,      the same, and that power-down was entered
                                      tXP of 255, 100 and 7 slots, ``PD_IDLE`` 4, 27
                                      and 50 to move the entry phase
test_act_back_to_back                 closed paging, refresh off, single-atom reads to     no late ACT by the earliest-slot rule of
                                      other banks of one pseudo-channel, AR handshakes     the performance targets, every ACT matched
                                      1, 2 and 3 cycles apart and in runs of three and     to its read, the gaps as intended
                                      four, on both pseudo-channels, 56 groups
====================================  ===================================================  ===========================================

``test_self_refresh_abort`` accepts an SRE after a debt rise in its wait when it
comes within max(E - 1, 4) slots of the rise, and ``test_power_down_abort``
places the pending PDE around the cycle in which a pseudo-channel wakes and
checks that tXP has passed at the rise. The rules checker accepts an SRE whose
debts rose after the entry found neither debt positive, within the same wait.

The stress test runs on eight seeds in ``dv/tests.txt``: seeds 1 to 4 on the
default build, and one seed each with ``NUM_BANKS`` 8 and 32 and with
``QUEUE_DEPTH`` 16 and 64. The stimulus keeps the pending read and write lines
of each pseudo-channel below ``QUEUE_DEPTH`` - 8, so that the schedulers take
every request when it is offered, as the response-time bound assumes.

The response-time bound is that of the AXI port: the last R beat within
13 + D + 4n cycles of the AR handshake and the B within 6 + 4n cycles of the
last W handshake. D is measured as the longest time from two cycles after an
AR handshake to the arrival of one of its lines, which is taken as three cycles
after the PHY cycle of the line's last read data.

The age cap bound needs the entry cycle E, which the ports do not show. The
testbench logs every AR burst and R handshake from reset and gives each request
an interval [E_low, E_high] that must hold E under the limits of the
specification (Selection order). Read beats are numbered from reset in AR and
beat order, refused and forwarded ones included. For read beat k:

* E_low is the latest of the AR handshake + 2, R handshake k - 67 + 2 and E_low
  of the read line before it on the same pseudo-channel.
* E_high is the latest of the AR handshake + 2, R handshake k - 64 + 1 and
  E_high of the read line before it + 1, and is then delayed while the read
  queue of its pseudo-channel may be full.

The queue may be full in a cycle when ``QUEUE_DEPTH`` earlier reads of the
pseudo-channel may hold an entry, that is, their E_low has passed and their
last column command is no more than 2 cycles back. The ports do not show when
an entry is released, so it is taken to stay held for those 2 cycles, which
can only delay E_high. The specification gives no upper limit for a write, so
a write is taken to enter 1 cycle after its W handshake, one a cycle, with the
same delay while its write queue may be full.

The count starts at the later of E_high + ``AGE_CAP`` and the last column
command of every request of the pseudo-channel that may be older, which is
every request whose E_low is before the request's E_high, or equal to it for a
read before a write. Both choices can only lengthen the bound. Each REF or
REFSB carried from half its hold time before the earliest possible start to
the first column command adds U, and a REFSB to the request's own bank adds
U - tRREFD + tRFCSB. The earliest start uses E_low and the requests that are
older for every E in the intervals, because each refresh counted adds U. The
first column command of a partial write in ECC mode is its RMW read. Forwarded
reads are not requests and are left out.

The order monitor charges the RDs of a line to its reads in order. A read that
is forwarded takes no RD, and whether it was forwarded shows only when its
burst completes. At that point a read with no RD that could not have been
forwarded, or one that returned before the data of its RD could reach the PHY,
takes the RDs of the nearest older read of its line that could have been
forwarded. That read is counted as forwarded, and the RDs between them move one
read younger. A read could have been forwarded when a write of its line, full
for the atoms it needs, had not issued its last WR by the read's AR handshake.
Where two reads qualify, the one whose write had its W handshake by the cycle
after the read's AR handshake is taken. A read that none of these rules
explains fails the stress test.

Both bound checks were run on seed 1 with the bounds tightened in a copy of the
testbench. With the age cap bound 40 cycles shorter the run failed on 2
requests, the worst 18 cycles past it, and with the read response bound 200
cycles shorter it failed on 4 bursts.

``test_dr31_refsb_round`` was run with ``dv/run_tests.sh`` on seeds 1 to 3 of
the default build (16 banks) and on seed 1 with ``NUM_BANKS`` 8 and 32, where
tRFCSB is 1,018, 1,020 and 1,023 slots. Each run built the case once and passed,
with a worst debt of 1 on each pseudo-channel against a ``POSTPONE`` of 1. On
the default build the closest REFSBs to one bank were 1,075 slots apart. ``dv/tests.txt`` lists seed 1 of
the default, 8-bank and 32-bank builds. With its tRFCSB check tightened
by 64 slots in a copy of the testbench, the default run failed on 16 REFSBs. Run
in a copy against the controller as it was before a bank inside its tRFCSB was
kept out of the pick, it failed, with the debt of PC0 past ``POSTPONE`` from
cycle 775 and at 14 when the run stopped after 20 errors.

The eight stress runs of ``dv/tests.txt`` were run with ``dv/run_tests.sh``
and 2 jobs, and all passed. The margin is that of the request closest to its
age cap bound, and a hold is a read or write whose E_high was delayed because
its queue might be full.

=========================  ========  ===========  ==========  ========  ===========
run                        requests  aged first   widest      holds     worst
                                     column       E interval            margin
=========================  ========  ===========  ==========  ========  ===========
seed 1                     3,125     2,931        288         0         22
seed 2                     3,401     3,087        58          0         43
seed 3                     3,345     3,025        58          0         37
seed 4                     3,143     3,035        191         0         43
seed 5, NUM_BANKS 8        3,359     3,043        78          0         20
seed 6, NUM_BANKS 32       3,238     2,842        168         1         37
seed 7, QUEUE_DEPTH 16     3,412     2,832        213         15        33
seed 8, QUEUE_DEPTH 64     3,258     3,052        439         0         22
=========================  ========  ===========  ==========  ========  ===========

Intervals and margins are in cycles. On a heavily loaded machine the eight runs
took 642 s, each from 84 s (``QUEUE_DEPTH`` 16) to 204 s (``QUEUE_DEPTH``
64).

Line and branch coverage
------------------------

``make coverage`` builds the top-level testbench in Verilator with line
coverage and the covergroups (``--coverage-line --coverage-user``), runs the
tests of ``dv/coverage/tests.txt`` and merges their data. The builds are listed
in ``dv/coverage/builds.txt``: the default parameters and one build with every
parameter at its low end. The builds are made one after another, each with
``JOBS`` compile jobs, and all tests of a build then run from its binary,
``JOBS`` at a time (``nproc`` by default). The builds split the design's
per-cycle function into pieces of 2,000 statements, which took about a third off
the C++ compile of the default build.

The build with every parameter at its high end (``NUM_BANKS`` 32,
``QUEUE_DEPTH`` 64, ``ROW_WIDTH`` 15, ``AXI_ID_WIDTH`` 16) is measured by
``make coverage-high``, which is not part of ``make ci`` because its C++ compile
alone takes over 15 minutes. It runs the default build's tests of
``dv/coverage/tests.txt`` and has the same pass rules as ``make coverage``.

The figures are those of ``verilator_coverage --report summary`` on the merged
data. Lines and branches are counted per instance and per parameter set, so a
line of a unit that is instantiated once per pseudo-channel counts twice. The
testbench, the macro models and the simulation-only timing reference are left
out when the builds are made, as is every range of ``dv/coverage/exclusions.txt``.
Each exclusion gives its reason and a word that must still stand on the first
line of its range, so that an exclusion whose line has moved fails.

``make coverage`` passes when lines and branches both reach 90% and every
cover point is hit or waived. It fails when a tool is missing, a build or a
test fails (unless the test is a known issue), a listed build or run gives no
result, or a figure cannot be read.

Unreached lines and branches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the tests of ``dv/tb/tb_tests_limits.svh`` were added, ``make coverage``
left 9 lines and 67 branches unreached. Each is listed below with the test that
now reaches it or the reason it is left. Line numbers are those of
the RTL files, and a point counts once per parameter set, so a branch of a unit
that is built with two parameter sets can appear twice.

=========================================  ========  ==============================================================
RTL file and lines                         points    test or reason
=========================================  ========  ==============================================================
``thb_refresh_pc.sv`` 106 to 367,          8 lines,  Low-end build only. Reached since that build also runs
``thb_fe_rd.sv`` 85, ``thb_fe_wr.sv``      27        ``test_dr01_refresh_under_hits``, ``test_errors``,
136, ``thb_fe_rob.sv`` 358 to 495          branches  ``test_ecc_errors``, ``test_power_states`` and
                                                     ``test_dr15_forward_release``.
``thb_ecc.sv`` 44                          1 branch  ``test_ce_count_saturation`` takes ``CE_COUNT`` across 0xFFFF.
``thb_refresh_power.sv`` 85                1 branch  ``test_pd_idle_max`` waits out the largest ``PD_IDLE``.
``thb_timing_delays.sv`` 90,               2         ``test_timing_unusual_orders`` programs tCCD above tRTW and
``thb_timing_bank.sv`` 149                 branches  WL + 2 + tWTR, and tRTP above a write's recovery.
``thb_refresh_power.sv`` 138               1 line    ``test_sr_request_during_refresh`` sends a read while a
                                                     self-refresh entry waits for a refresh precharge.
``thb_sched_queue.sv`` 259, 263, 360,      12        The arm depends on ``WRITE``, directly or through the staging
383, 398, 512, 527, 626                    branches  and read-modify-write inputs that only the write queue uses,
                                                     so it is fixed in each queue. The other queue reaches it.
``thb_timing_counter.sv`` 26               4         These counters have ``NUM_LIMITS`` equal to ``NUM_SLOTS``, and
                                           branches  ``limit`` is only called with an index below ``NUM_LIMITS``.
``thb_timing_counter.sv`` 81               6         ``GIVEN_FITS`` is zero in these counters. Only the tRP counter
                                           branches  sets it, and there the arm is reached.
``thb_fe_rob.sv`` 191                      2         The arm runs (``slot_older`` is called with j < i in the pick
                                           branches  loop), but the simulator does not count the taken arm of an
                                                     ``if`` whose body ends in ``return`` in a function. A
                                                     stand-alone copy of the function and loop also showed zero,
                                                     and counted the arm once it set a result instead.
``thb_cmd_capture.sv`` 128, 133, 143       6         Each needs the two slot words of an atom in slots that are not
                                           branches  consecutive, which the interface specification (PHY interface,
                                                     Read data) does not allow.
``thb_fe_beat.sv`` 26                      1 branch  AxSIZE 7, a beat wider than the 64-byte bus, which AXI4 and the
                                                     interface specification (AXI4 slave port, Acceptance) exclude.
``thb_timing_counter.sv`` 59               2         ``test_timing_lowered_in_wait`` lowers tRAS and tRC by the
                                           branches  procedure for a locked register while the waits of an open row
                                                     still run, so the tRAS and tRC counters hold a wait above the
                                                     end of the new option and keep it. With registers that do not
                                                     change, a wait is at most one slot above its own option and
                                                     never above its end. The tRFC and tRFCSB counters share their
                                                     point with the tRC counter, and no test lowers TIM5 during a
                                                     refresh wait.
``thb_init_seq.sv`` 109, 117               2         Cannot be reached. Before init is done no other row command is
                                           branches  offered, and the timing engine holds no wait that applies to
                                                     a PREA, because the reset wait ends 2 cycles after reset
                                                     and the first PREA comes at least 7 cycles after it. The
                                                     assertion ``prea_issues_when_offered`` checks this in every
                                                     test. CATTRIP does not reach these arms either. In the cycle
                                                     it rises the PREA still issues, and from the next cycle the
                                                     sequence takes its stop branch ahead of them.
                                                     ``test_cattrip_at_init_prea`` checks the specification's
                                                     outcome for CATTRIP in each cycle around the first PREA.
``thb_refresh_power.sv`` 74                1 branch  Not reached. The arm holds the self-refresh idle count at
                                                     0xFFFFFF after 16,777,215 idle cycles (39 ms), beyond the run
                                                     time of a test, and no register shortens the count. The
                                                     assertion ``idle_count_holds_at_top`` states that the count
                                                     stays at its top while the channel stays idle. No simulation
                                                     reaches it, and the k-induction of ``make formal`` (task
                                                     ``refresh_prove``) proves it. With the hold removed on a copy
                                                     of the RTL, that task fails.
=========================================  ========  ==============================================================

Mutants
-------

A mutant is a copy of the RTL with one line changed. ``dv/mutants/table.tsv``
holds the rows, each with its file, the line it was drawn at, the old and the
new text and the test that should catch it. ``dv/mutants/draw.py`` draws rows
from the RTL with a fixed seed and only appends to the table. A row is applied
by finding its old text in its file, taking the match nearest to the drawn line,
so that a row survives edits that move its line.

``make mutants`` runs every row's test on its own copy, ``JOBS`` at a time, and
gives each row one verdict.

=========  =========================================================================
verdict    meaning
=========  =========================================================================
KILLED     the test failed while running
SURVIVED   the test passed
TIMEOUT    the test ran past 900 seconds
NOBUILD    the copy did not compile or the test failed before running
GONE       the old text is no longer in the file
AMBIGUOUS  two matches of the old text are equally near the drawn line
=========  =========================================================================

A row that is GONE, AMBIGUOUS or NOBUILD fails the run and is then taken out
of the table, and a row of the same kind (control or data) is drawn into the
same unit in its place. No row leaves the table for another reason. A test
that runs past the 900 s limit does not kill its row, while a test that the
testbench's cycle watchdog stops does.

A surviving row passes in one of three ways. A row of
``dv/mutants/equivalent.txt`` is proved equivalent in the same run. The
original module is synthesized at the default parameters, and the equivalence
checker proves its netlist equal from a reset both to the original module and
to the mutated one. The netlist and its proof against the original module are
made once per module and shared by the rows of that module. An x of the mutant,
such as an out-of-range read, may hold any value in that proof, so the proof
covers every value it can take. Assertions are not part of the comparison. A
proof that does not finish fails. At most two rows may be waived in
``dv/mutants/waived.txt``, each with its reason. A row of
``dv/mutants/survivors.txt`` is a known survivor that waits for a test. Every
other survivor fails the run.

Whole run
---------

``make ci`` runs ``lint``, ``elab``, ``test``, ``coverage``, ``formal`` and
``mutants`` in that order, each with ``JOBS`` jobs at a time, and ``.ci/run``
calls it. A whole run aims at half an hour. Every target counts what it ran
and fails on a listed run, build, task or row that gives no result. The time
limits that bound a run are 900 s for a test or a mutant row, 1,800 s for a
coverage run and the limit of each formal task, which the formal verification
manual gives under Harnesses and modes.

The table gives one run of ``make -k ci JOBS=2`` on a clean clone of revision
b3a08d4, held to 2 cores of an 8-core machine (``taskset -c 0,1``), with an empty
``HOME``. Other work kept the other six cores busy during the run, at a load
average of 30 to 40, and until 21:50 it also ran on the two cores of the run, so
``lint`` took about three times its earlier figure. The controller RTL of that
revision is that of release 1.0 but for assertions and one flop that only an
assertion reads. The lane sequencer's lint ran in it, and its tests and proofs
did not, because they joined CI later.

==========  ========  ==============================================================
target      time      note
==========  ========  ==============================================================
lint        879 s     18 controller and 14 lane builds, the format check of 84 files
elab        8 s
test        1,985 s   120 runs, 118 passed, 1 known issue, 1 failed (a stress run that
                      the later bound on the entry cycle passes)
coverage    981 s     builds 767 s, runs 214 s, one cover point missed (a REFSB of PC1
                      in slot 1, since added to the coverage list)
formal      1,408 s   9 tasks, the two refresh tasks of that revision undecided
mutants     1,211 s   30 rows, 23 killed, 6 proved equivalent, 1 waived
==========  ========  ==============================================================

The whole run took 6,472 s (108 minutes), which misses the half-hour aim. On
the release revision the refresh tasks take 225 s and 71 s alone
(``refresh_prove`` and ``refresh_cover``) in place of the 885 s they held here,
the lane tests add 40 runs (138 s with 6 jobs) and the lane proofs about 10 s.
No whole run on an idle 2-core machine has been made.

Results
-------

The default coverage figures and the mutant figures come from ``make
coverage`` with ``JOBS=4`` and ``make mutants`` with ``JOBS=2``, run side by
side on a clean clone of revision 63f9d46. The high-end figures come from one
run of ``make coverage-high`` with ``JOBS=2`` on a machine of 8 cores that other
work loaded to a load average of 30 to 60. The high-end run was made before the
four tests ``test_ce_count_saturation``, ``test_pd_idle_max``,
``test_timing_unusual_orders`` and ``test_sr_request_during_refresh`` were
added to its list.

=============================  ===================================================  ======================
figure                         measured                                             make target
=============================  ===================================================  ======================
line coverage                  99.9% (1,067 of 1,068)                               ``make coverage``
branch coverage                96.6% (1,234 of 1,278)                               ``make coverage``
cover points                   241 of 242 hit, 1 waived                             ``make coverage``
coverage wall time             922 s (builds 774 s, runs 148 s)                     ``make coverage``
high-end line coverage         99.9% (839 of 840)                                   ``make coverage-high``
high-end branch coverage       96.1% (969 of 1,008)                                 ``make coverage-high``
high-end cover points          241 of 242 hit, 1 waived                             ``make coverage-high``
high-end wall time             2,106 s (build 1,435 s, runs 671 s)                  ``make coverage-high``
mutants                        33 rows, 25 killed, 7 proved equivalent, 1 waived    ``make mutants``
mutant wall time               784 s                                                ``make mutants``
=============================  ===================================================  ======================

Rows m02, m12 and m19 are the rows of the refresh and power manager, at the
lines where their statements stand. m02 and m12 are killed, and m19, whose
extra loop pass compares the pick with a request number that the arbiter never
picks, is proved equivalent.

Row m06 left the table when its line left the scheduler, and m34 was drawn in
its place with a second seed. m34 is waived, because it changes the APB setup
decode only in idle cycles, which a transfer could see only by skipping its
setup phase.

Rows m14 and m33 left the table when the scheduler was split, because their
lines moved from ``thb_sched.sv`` to ``thb_sched_pick.sv``. m35 (control) and
m36 (data) were drawn into the scheduler in their place with the seed
``thb3``. m35 drops the empty-queue bypass of a read to an open row, which
only costs latency, so ``test_random`` passes with it. It is killed by
``test_target_idle_latency``, whose open-row read then misses the
specification's idle latency limit by one cycle. The six rows of ``dv/mutants/equivalent.txt`` were
proved equivalent again on the split scheduler and the retimed timing engine.

Open items
----------

On revision 63f9d46 one RTL line and 44 branches are not reached. The line
and the ten branches more than on release 1.0 lie in RTL changed since, and
have no test or reason yet. Of the other 34 branches, 33 cannot be reached or
are not counted by the simulator, for the reasons given under Unreached lines
and branches. The last one, the saturation of the
self-refresh idle count, can be reached but takes 39 ms of idle time, so no
test reaches it. Its hold is proved by the refresh proof instead. The tRFC and
tRFCSB counters reach the arm of ``thb_timing_counter.sv`` line 59 only
through the point they share with the tRC counter, and no test lowers TIM5
during a refresh wait. The high-end build leaves one
line unreached, line 138 of ``thb_refresh_power.sv``, which
``test_sr_request_during_refresh`` reaches in the default build but which was
not in the high-end run's list.
