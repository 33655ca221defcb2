Lane repair and training sequencer verification
===============================================

The sequencer ``thb_lane_top`` is verified at its ports in its own testbench
(``dv/lane``). The testbench answers the 1500 port with a model of the stack's
wrapper and each channel's PHY port with a PHY model, and both models share one
description of the wires between PHY and device, with the faults and eyes that
a test sets. A reference model written from the lane interface specification
predicts every result that software can read, and a port checker watches the
1500 and PHY ports. The tests were written from the specification, its design
review table, the register header and the top's port list and package types,
without reading the RTL bodies.

Running the tests
-----------------

``make lane-test`` runs the lines of ``dv/lane/tests.txt`` in the simulator,
``JOBS`` at a time, with the same runner as the controller's tests
(``dv/run_tests.sh``, whose ``lane_`` case builds ``dv/lane/files.f``). A line
gives the test, the seed and the build parameters. ``make test`` runs
``lane-test`` first, so CI runs every lane test. The channel counts 3 to 7 are
in ``dv/lane/tests_channels.txt`` and run outside CI by
``make lane-test-channels``. A test is selected by ``+TEST=name`` and prints
``TEST PASSED`` only when every check passed and at least one expected event
(a checked flow, a checked abort, a programmed or refused hard repair) was
seen. Every check that fails prints a line that starts with ``ERROR``.

The testbench also builds in Verilator (``--binary --timing --assert``), which
is where line and branch coverage of the block is measured.

Testbench
---------

================================  ==============================================================
file                              contents
================================  ==============================================================
``thb_lane_env_pkg.sv``           wires of each channel (faults, shorts, eyes), the lane map
                                  helpers, the device data sheet and PHY set-up types, the
                                  check and error counters
``thb_lane_wrapper_model.sv``     the stack's 1500 wrapper
``thb_lane_phy_model.sv``         one channel's PHY test and training port
``thb_lane_ref_pkg.sv``           the reference model (class ``lane_reference``)
``thb_lane_port_checker.sv``      assertions and checks on the 1500 port
``thb_lane_phy_checker.sv``       assertions and checks on one channel's PHY port
``thb_lane_tb.sv``                testbench top, APB driver, comparisons
``thb_lane_tests.svh``            the tests, included into the top
================================  ==============================================================

Wires
~~~~~

Each channel has one wire per lane of the map, numbered by the lane that uses
it when no repair is in force. A code k in group g moves the lanes from the
k-th place of the group onto the wire of the next place, so the spare's wire
carries the last data lane and the k-th wire is unused. The PHY model applies
the codes on ``remap`` and the wrapper model applies its own codes in force
(soft if not 0, else hard), so a disagreement between the two shows as wrong
data on the lanes. A wire can be stuck at 0 or 1, open (the far end reads a
pseudo-random bit each time it is sampled) or shorted to another wire (both
ends read the AND of the two drivers). A fault can also be held back until the
channel's first non-zero ``remap``, which models a fault that only shows after
a repair. Each wire has an eye per direction, the range of taps at which an
at-speed check of the lane it carries passes.

Wrapper model
~~~~~~~~~~~~~

The wrapper model holds one WIR for the stack, whose length, channel field and
opcodes come from a data sheet that the testbench also programs into the
registers. It samples every control and ``wsi`` at the rising edge of WRCK and
drives ``wso`` from the bit that the next shift will move out. ``wso`` is
undefined for H - 1 cycles of ``clk`` after each falling edge, the longest
settling time the specification allows. A WIR load with an unknown opcode, or
with a channel above the build's count, is an error.

================================  ==============================================================
register                          behaviour
================================  ==============================================================
bypass                            1 bit
boundary, per channel             capture takes the to-device lanes at ``bnd_to``, through the
                                  device's codes in force; update drives the from-device lanes
                                  from ``bnd_from`` while the channel's boundary-drive
                                  instruction is in the WIR
soft repair, per channel          the group codes at their offsets; update sets them
hard repair, per channel          capture reads the fuses; update starts the program time
read pattern, per channel         the seed; a read check passes only with the programmed seed
                                  and the read-pattern instruction of the channel in the WIR
sticky compare, per channel       a write check sets the bit of every lane that arrives wrong,
                                  and every bit when the sticky instruction of the channel is
                                  not in the WIR; update writes it, capture reads it
================================  ==============================================================

The program time of a hard repair is the data sheet's value (``HR_WAIT`` in
the tests), counted in WRCK rising edges after the update. A WIR or WDR cycle,
or WRSTN low, inside it is counted as a program error, which fails the test.
WRSTN low sets every WIR to bypass and clears every channel's soft codes, and
keeps the fuses. Every WDR op must shift exactly the length of the register
that the WIR selects.

PHY model
~~~~~~~~~

The PHY model acknowledges drive, sample and check requests after set
response times (0 is allowed, with the acknowledge in the first cycle of the
request). Its acknowledges are combinational on its state, which moves one
time unit after the clock edge, so that they never race with the block
sampling them at the edge. It keeps one tap per lane and direction, reset to ``reset_tap`` with
``rst_n``, and a broadcast changes exactly the trained lanes of the direction
under the codes in force. A read check passes a lane when it is carried on a
good wire whose read eye holds the lane's tap and the wrapper sends the read
pattern on that lane. A write check reports to the wrapper, lane by lane, which
lanes arrive intact; ``check_pass`` of a write check is all ones so that a
block that used it would train wrong taps. A set-up can withhold the
acknowledge of the n-th drive, sample or check request, and a withheld request
that is dropped is followed by a late acknowledge, which the block must
ignore. Refreshes fall due at a set interval, and a check that starts with one
due takes the refresh time longer.

Reference model
~~~~~~~~~~~~~~~

The reference model keeps, per channel, the fuses, the soft codes, the lane
results RAM and the group results, and runs the steps of the specification on
the wires of the environment: ``HARD_READ``, the interconnect test and the
classing table, ``SOFT_REPAIR`` with its re-test, the sweep with the longest
run and centre rule, and the hard repair with its refusals. It predicts each
lane's fail bits per direction, each group's outcome, code, hard and soft
codes, fail count, ``NO_SPARE`` and candidate, the error causes, and each
lane's eye and tap. The tap in force may differ from the prediction by one
``TRAIN_CFG.STEP``, the eye start and length must match exactly. The PHY's
taps must equal the taps in the lane results.

The model also gives the WRCK cycles of a command from the step timing rules
of the specification: the op lengths, the gap function g(x) and the x of each
op with the PHY's response times. A command's WRCK rising edges must be within
5% of the prediction. ``lane_step_timing`` checks that the model gives the
specification's 30,837 cycles for its worked example (one channel of MAP_HBM2
at the register reset values, d = s = 16 and c = 320).

Port checker
~~~~~~~~~~~~

====================================================  ==========================================
rule                                                  how
====================================================  ==========================================
controls and ``wsi`` change only where WRCK falls     assertion
``wrstn`` changes only where WRCK falls, or rises in  assertion
the first cycle after ``rst_n``
WRSTN falls only in the wrapper-reset command         assertion, the testbench marks the command
every WRCK phase lasts ``WRCK_HALF`` cycles, and      check per ``clk`` cycle
WRCK never pauses or stops inside an op
an op has the shape of the specification (WIR of Lw   state machine at each WRCK rising edge
shifts and an update, WDR of capture, shifts and
update, RESET of 4 cycles), each followed by a gap
the next op starts within 4 WRCK cycles (gap          check
included) after a WIR op other than bypass and
after RESET
the read-back of a hard repair starts between K and   check
K + 4 idle WRCK cycles after the program scan
every output quiet and ``remap`` 0 while ``rst_n``    check
is low
a request holds with its data until its               assertions
acknowledge and falls in the cycle after it
a request dropped without acknowledge was high for    check
exactly the watchdog plus one cycle
``remap`` changes only while no request is            assertion
high
``check_count`` and ``check_write`` stable under      assertion
``check_req``
delay writes and checks only with                     check in the PHY model
``training_active``, taps within ``TAP_WIDTH``
====================================================  ==========================================

Test plan
---------

Unless a test says otherwise it runs the default build, H = 4, Lw = 8,
``TRAIN_CFG.STEP`` = 4, ``MIN_EYE`` = 8, ``CHECK_COUNT`` = 8, ``HR_WAIT`` = 300,
PHY response times d = 3, s = 2 and c = 40, random eyes on every wire from the
seed, and a different ``reset_tap`` per channel. Each flow is compared in full
with the reference model.

==========================================  ================================================================
test                                        checks
==========================================  ================================================================
lane_registers                              reset value of every register and field, RW masks, the clamping
                                            of every field with a range, RO and W registers, unmapped and
                                            misaligned addresses, the one wait state, lock of every L
                                            register, ``LANE_SEL`` and ``SCAN_DATA`` while busy with
                                            ``PSLVERR``, a refused command, W1C, ``irq``
lane_no_fault                               flow on every channel, timed
lane_fault_per_group                        one stuck or open lane in every group of two channels, all
                                            repaired
lane_two_faults_in_group                    unrepairable group, ``UNREPAIRABLE``, failed training
lane_faulty_spare                           a spare that fails alone (``NO_SPARE``) and one that fails with a
                                            data lane (unrepairable)
lane_spare_with_data_lane                   the only faulty group has its spare and one data lane broken,
                                            unrepairable with ``NO_SPARE`` in ``GROUP_RESULT`` and the causes
lane_shorts_across_groups                   a short between two byte groups (both repaired) and one between
                                            a group and an ungrouped lane
lane_fault_after_remap                      the spare wire breaks once the group is remapped, repair failed,
                                            ``REPAIR_FAILED``
lane_narrow_and_missing_eyes                eyes shorter than ``MIN_EYE`` at the swept taps and an empty
                                            eye, ``EYE_MIN``, taps kept
lane_step_timing                            every step as a single command and ``WRAPPER_RESET``, timed
lane_ack_watchdog                           drive watchdog in a two-channel flow (the next channel follows),
                                            sample watchdog in a single step
lane_abort_steps                            abort in every step, in the program wait and in
                                            ``WRAPPER_RESET``, with taps, ``remap`` and the device's codes
                                            checked afterwards
lane_hard_repair                            unarmed, disarmed by another write, wrong key, armed (timed),
                                            already programmed and nothing to program (``HR_REFUSED``)
lane_raw_scan                               raw scan into the soft-repair register of the last channel, and
                                            a second one reading it back through ``SCAN_DATA``, timed
lane_reset_mid_scan                         ``rst_n`` inside a WDR scan of a flow, then a full flow
lane_reset_mid_sweep                        ``rst_n`` in a sweep, PHY taps back at ``reset_tap``, then a flow
lane_command_after_reset                    a command in the first cycle after ``rst_n`` is refused, an
                                            abort in INIT has no effect, then a flow
lane_random                                 random faults and shorts on up to three channels, three seeds
lane_random_state                           a flow from a random register state of the sequencer
lane_lr1_hard_repair_at_boot                LR-1: fuses at power-up with the fused-out wire broken, a full
                                            flow, a new fault in another group and a second hard repair
lane_lr2_two_channel_repair                 LR-2: a repair on channel 0 still in force and agreeing with the
                                            device after channel 1's flow, then a re-test
lane_lr2_wrapper_reset_between_flows        LR-2: flow, ``WRAPPER_RESET`` (one WRSTN pulse, device and
                                            ``remap`` agree), flow
lane_lr2_reset_with_repairs                 LR-2: ``rst_n`` with repairs in force clears both sides, flow
lane_lr3_abort_read_sweep                   LR-3: abort in a read sweep, taps in force restored
lane_lr3_abort_write_sweep                  LR-3: the same in a write sweep
lane_lr3_check_watchdog_read                LR-3: check watchdog in a read sweep, taps restored
lane_lr3_check_watchdog_write               LR-3: the same in a write sweep
lane_lr4_abort_in_program_wait              LR-4: abort while ``HR_PROGRAM``, the program and read-back end
lane_lr4_raw_scan_in_program_wait           LR-4: RAW, WRAPPER_RESET and STEP refused while ``HR_PROGRAM``
lane_lr5_sweep_with_refresh                 LR-5: every check takes T_check = 4C + 64 cycles and refreshes
                                            are let in, the longest check is measured against T_check plus
                                            tRFC and no watchdog fires
==========================================  ================================================================

The parameter ends run ``lane_no_fault`` with ``NUM_CHANNELS`` 1, 2 and 8,
``MAX_WDR_BITS`` 192 and 2048, ``TAP_WIDTH`` 4 and 8, and ``lane_fault_per_group``
and ``lane_registers`` with ``LANE_MAP`` = 1.

Where the specification is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests take these readings:

* A group whose spare fails together with a data lane has ``NO_SPARE`` set in
  ``GROUP_RESULT``, because the field is defined as "the spare is used by a
  hard repair or has failed". The classing table names ``NO_SPARE`` only for a
  spare that fails alone.
* A group repaired in the step that fails its re-test may or may not set
  ``UNREPAIRABLE`` besides ``REPAIR_FAILED``. The tests accept both.
* After a watchdog the results of the step that was cut short are not
  compared, only the causes, codes and taps.
* ``CHAN_MASK`` bits of channels that the build does not have are not checked.

Results
-------

``dv/run_tests.sh dv/lane/tests.txt`` with 3 jobs, as ``make lane-test`` runs
it, ran the 41 lines in 526 s on a loaded machine, and every run passed.

WRCK cycles of whole commands against the reference model, from an earlier run
(a command must be within 5%):

=====================================  ==============  ==============
command                                measured        reference
=====================================  ==============  ==============
FLOW, 8 channels, no repair            97,761          97,801
FLOW, 1 channel, no repair             12,221          12,226
FLOW with refreshes (LR-5)             12,753          12,574
HARD_READ                              179             179
ICT                                    6,006           6,006
SOFT_REPAIR                            6,100           6,100
TRAIN_READ                             556             561
TRAIN_WRITE                            5,482           5,482
HARD_REPAIR, programmed                544             544
HARD_REPAIR, refused                   95              95
WRAPPER_RESET, 8 channels              688             688
RAW, 72 bits with capture and update   86              86
=====================================  ==============  ==============

In ``lane_lr5_sweep_with_refresh`` every check took T_check = 96 cycles
(``CHECK_COUNT`` = 8) and a refresh of 120 cycles was let into the checks that
found one due. The longest check measured 216 cycles, which is T_check plus
tRFC, and no check watchdog fired with ``CHECK_WDOG`` at T_check plus two tRFC
and 16 cycles.

``make lane-test-channels JOBS=1`` ran ``lane_no_fault`` with 3 to 7 channels
and ``lane_lr2_two_channel_repair`` with 3 channels, and all six runs passed.

In Verilator (``--binary --timing --assert``) the testbench of the revision
before the per-channel PHY checker ran ``lane_registers`` and
``lane_step_timing``. Every comparison with the reference model and every
timing check passed, and the step timings were the simulator's to the cycle.
Both runs failed on the PHY handshake assertions, which were then written
inside a generate loop: those of channels 1 to 7 fired on channel 0's
requests, while the procedural checks of the same channels saw no request. The
assertions are now in a module per channel (``thb_lane_phy_checker``).
The Verilator build of this revision was not finished in the time given, so
the lane tests have not yet been run in Verilator with the new checker.

Coverage
--------

``make lane-coverage`` (outside CI until its build is seen to finish in time) builds the lane bench in
Verilator with line and branch coverage and runs the passing lane tests of the
default build listed in ``dv/coverage/lane_tests.txt``. Only the lane RTL and
the wrappers it shares are measured (the bench and the macro models are left
out), and the target is 90% of lines and of branches. Exclusions with a reason
go in ``dv/coverage/lane_exclusions.txt``, which is empty.

The figures have not been measured yet. One run with two jobs was stopped after
19 minutes of compiling the bench, on a machine under a load average of about
40, before any test ran.

Mutants
-------

The lane units have 30 mutants of their own in ``dv/mutants/lane_table.tsv``,
drawn once by ``dv/mutants/draw.py`` (seed ``thb-lane``) from the eight unit
files, 15 in control logic and 15 in data. The table was committed before any
run. Each unit's rows run against one test, given in
``dv/mutants/lane_tests.txt``, and the equivalence, waiver and survivor lists
of the table are ``dv/mutants/lane_*.txt``. ``make lane-mutants`` runs them,
and ``make mutants`` leaves them out until every row has been run once. The rows fall on the
register file (11), flow control (9), the interconnect test (3), the scan
engine, the scan buffer and the lane results (2 each) and the repair engine
(1). Row m02 turned ``<=`` into ``<`` in a state assignment, which does not
build, so it was taken out and row m31 (repair, control) was drawn in its
place.

The run was stopped after six rows, because two of them keep the simulator
running until its 900 s limit, and the remaining 24 rows were not run.

=====  ===================================================  ==============================
row    fault                                                result
=====  ===================================================  ==============================
m01    the lane window is cleared in every cycle out of     survives ``lane_abort_steps``,
       reset (``thb_lane_regs``)                            which never reads
                                                            ``LANE_RESULT``
m02    a state assignment becomes a comparison              does not build, taken out
m03    the second pass of a flow is marked after every      survives ``lane_abort_steps``,
       step but the training classification                 which never sets
       (``thb_lane_flow``)                                  ``TRAIN_CFG.ONCE``
m04    the APB wait state is raised outside an access       killed
       (``thb_lane_regs``)
m05    APB access on PSEL alone (``thb_lane_regs``)         the bench reports every transfer
                                                            as an error and does not end,
                                                            no verdict when stopped
m06    repair starts in every state but the step start      ``start_when_idle`` fires in
       (``thb_lane_flow``)                                  every cycle, the bench does not
                                                            end, no verdict when stopped
=====  ===================================================  ==============================

The mutant script counts a run that reaches the time limit as a survivor, so
m05 and m06 would count as survivors although the bench reports errors. The
bench needs a limit on a test's run time, or an end at its first error, for
such rows to end as killed. m01 and m03 need tests that read the lane window
after a flow and that run a flow with ``TRAIN_CFG.ONCE`` set.
