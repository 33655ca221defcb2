Lane repair and training sequencer interface specification
============================================================

The sequencer (``thb_lane_top``) serves one HBM2 stack of up to eight channels.
It drives the stack's single IEEE 1500 wrapper serial port and one test and
training port per channel on the PHY, and software controls it through an APB
port. A full flow finds broken lanes of a channel by an interconnect test,
repairs them onto the spare lanes by soft repair, tests the repaired channel
again and then trains the per-lane read and write delays at speed. Hard repair
is a separate command. The block knows the 1500 protocol but none of the
device's instruction set: every opcode, the WIR length, the position and width
of the channel field in the WIR and the length of every data register are
registers that software loads from the device data sheet.

Parameters
----------

The top takes the four fields of the configuration struct ``thb_lane_cfg_t``
as parameters and builds the struct from them for its units.

============  =============================  =========  ==============================================
parameter     range                          default    meaning
============  =============================  =========  ==============================================
NUM_CHANNELS  1 to 8                         8          channels served, numbered from 0
MAX_WDR_BITS  192 to 2048                    512        scan buffer length, the longest WDR scan
TAP_WIDTH     4 to 8                         6          bits of a PHY delay tap, 2^TAP_WIDTH taps
LANE_MAP      0 (MAP_HBM2), 1 (MAP_TEST)     0          lane map of every channel
============  =============================  =========  ==============================================

MAX_WDR_BITS must be at least the longest data register of the lane map
(184 bits for MAP_HBM2).

Ports
-----

The APB and PHY ports are packed structs whose types are parameters
(``apb_req_t``, ``apb_rsp_t``, ``phy_req_t`` and ``phy_rsp_t``), with the
defaults of ``thb_lane_pkg``, and the 1500 outputs are one struct
(``thb_lane_wsp_t``). PHY vectors have ``MAX_LANES`` (192) bits indexed
by the PHY index of the lane map, and bits above the map's lanes are driven 0
and ignored.

==========  =========  ===========================  ==================================================
port        direction  type                         meaning
==========  =========  ===========================  ==================================================
clk         in         logic                        clock of the whole block (425 MHz reference)
rst_n       in         logic                        asynchronous reset, active low, released
                                                    synchronously to ``clk``
apb_req     in         apb_req_t                    APB inputs (psel, penable, pwrite, paddr,
                                                    pwdata, pstrb, pprot)
apb_rsp     out        apb_rsp_t                    APB outputs (pready, prdata, pslverr)
wsp         out        thb_lane_wsp_t               1500 outputs: wrck, wrstn, select_wir,
                                                    capture_wr, shift_wr, update_wr, wsi
wso         in         logic                        1500 serial output of the wrapper
phy_req     out        phy_req_t [NUM_CHANNELS]     test and training requests, one per channel
phy_rsp     in         phy_rsp_t [NUM_CHANNELS]     test and training responses, one per channel
irq         out        logic                        interrupt, active high, from a flop
==========  =========  ===========================  ==================================================

========================  ======  ============================================================
phy_req field             width   meaning
========================  ======  ============================================================
training_active           1       channel in training, keep data traffic off it
remap[g]                  18 x 4  code in force of repair group g, 0 for no repair
drive_en                  1       PHY drives ``drive_data`` onto the to-device lanes
drive_req                 1       new ``drive_data``, held until ``drive_ack``
drive_data                192     pattern, one bit per PHY lane
sample_req                1       sample the from-device lanes, held until ``sample_ack``
delay_valid               1       one delay write in this cycle
delay_all                 1       write every lane of the direction (broadcast)
delay_write               1       direction of the delay write, 1 write, 0 read
delay_lane                8       PHY lane of a per-lane write
delay_tap                 8       tap, upper bits above TAP_WIDTH are 0
check_req                 1       run one at-speed check, held until ``check_ack``
check_write               1       direction of the check, 1 write, 0 read
check_count               16      bursts in the check, from ``CHECK_COUNT``
========================  ======  ============================================================

========================  ======  ============================================================
phy_rsp field             width   meaning
========================  ======  ============================================================
drive_ack                 1       ``drive_data`` is on the lanes
sample_ack                1       ``sample_data`` valid in this cycle
sample_data               192     sampled from-device lanes
check_ack                 1       check finished, ``check_pass`` valid in this cycle
check_pass                192     per-lane pass of a read check
reset_tap                 8       the PHY's delay of every lane after reset, static
========================  ======  ============================================================

Clock and reset
---------------

The block has one clock, ``clk``, and one reset, ``rst_n``. While ``rst_n`` is
low, ``wrck`` is low and stopped, ``wrstn`` is low, every other 1500 output is
low, every ``remap`` code is 0 and every PHY request and ``training_active`` is
low. A reset of the sequencer is therefore also a reset of the stack's wrapper.

The device model and the device are taken to behave as follows while ``wrstn``
is low: the WIR of every channel returns to bypass, the soft-repair register
of every channel is cleared to 0, and the hard-repair register keeps its
codes. The device then uses its hard codes, while the PHY, whose remap codes
the sequencer has just cleared, uses none. After a reset, a channel whose device
holds hard repairs is therefore unusable until the step ``HARD_READ`` (alone or
in a full flow) has run on it. The PHY must reset its delays to ``reset_tap``
together with ``rst_n``.

After ``rst_n`` rises, the block initializes the lane results RAM (status
``INIT``). For every channel it writes every lane's taps in force to the
channel's ``reset_tap`` and clears every result. This takes N + 4 cycles of
``clk`` per channel, N being the lane count of the map (1,504 cycles for eight
channels of MAP_HBM2).
Registers can be accessed from the first cycle after reset, but every command
written during ``INIT`` is refused.

A reset during the program wait of a hard repair leaves the fuses of the
groups being programmed in an unknown state. Software must then read the
hard-repair register (step ``HARD_READ``) and decide from the codes found.

The 1500 port
-------------

WRCK is divided from ``clk``. Each half period lasts H = ``WRCK_HALF`` cycles
of ``clk`` (at least 4), so a WRCK cycle lasts 2H cycles. WRCK starts low when
a command starts, rises H cycles later, and stops low at the end of the command
(it does not run during ``INIT``). Every 1500 output is driven from a flop.
``wrstn``, ``select_wir``, ``capture_wr``, ``shift_wr``, ``update_wr`` and
``wsi`` change only in the ``clk`` cycle in which WRCK falls, and are stable at
the rising edge, where the device samples them. The one exception is the rise of
``wrstn`` in the first cycle after ``rst_n``, while WRCK is stopped low.

The device changes WSO after the falling edge of WRCK. ``wso`` passes through a
two-flop synchronizer and is taken three ``clk`` cycles after the cycle in which
WRCK rose, so the value taken is the one present at the block's pin during the
first ``clk`` cycle after the rising edge. WSO must therefore settle at the pin
within H - 1 cycles of ``clk`` after the falling edge and hold until the next
falling edge. ``wso`` is a false path in the constraints.

Shift order is LSB first on both WSI and WSO. In the WRCK cycle of the k-th
shift of a scan (k from 0), ``wsi`` carries bit k of the value shifted in and
the block takes bit k of the value shifted out.

Scan ops
~~~~~~~~

The scan engine runs one op at a time. An op is a sequence of WRCK cycles, each
with one setting of the control outputs, followed by one gap cycle with every
control low. WRCK runs through every cycle of an op without a pause.

========  =====================================================  ============================
op        WRCK cycles in order                                   length in WRCK cycles
========  =====================================================  ============================
WIR       Lw shift cycles then one update cycle, all with        Lw + 2
          ``select_wir`` high, then the gap
WDR       an optional capture cycle, L shift cycles, an          L + c + u + 1
          optional update cycle, then the gap
RESET     ``wrstn`` low for 4 cycles, then the gap               5
WAIT      K cycles with every control low, then the gap          K + 1
========  =====================================================  ============================

Lw is ``WIR_CFG.LEN``, L the WDR length of the op, c and u are 1 when the op
captures or updates, and K is ``HR_WAIT``. The value shifted into the WIR is
the op's opcode with bits ``CH_POS`` to ``CH_POS + CH_WIDTH - 1`` replaced by
the channel number, truncated to Lw bits. A WDR op shifts bits 0 to L - 1 of
the scan buffer out on ``wsi`` and puts the bits of ``wso`` in their place, so
after the op bits 0 to L - 1 of the buffer hold the value shifted out, and bits
from L upwards are undefined.

A request is accepted whenever no other request waits, and the op starts at a
falling edge of WRCK. Let x be the number of ``clk`` cycles from the cycle in
which an op reports done to the cycle in which the next request is accepted (1
when it is accepted in the very next cycle). The next op then starts after

    g(x) = max(1, ceil((x + 5 - H) / 2H))

idle WRCK cycles, counting the gap, so it follows the gap directly whenever
x <= 3H - 5. WRCK starts when a command starts, and its first op starts after
max(1, ceil((x + 1) / 2H)) WRCK cycles, x here counting from the first cycle of
WRCK. WRCK stops at the end of the gap of the last op.

Registers
---------

Access
~~~~~~

The register file is an APB slave on ``clk`` with a 12-bit address and 32-bit
data, following the controller's conventions. Every transfer has exactly one
wait state. ``PREADY`` is low in the first cycle of the access phase and high in
the second, and ``PRDATA`` and ``PSLVERR`` come from flops and are valid in that
second cycle. A read returns the value of the first access cycle, and a write
takes effect at the clock edge that ends its access phase. ``PSTRB`` and
``PPROT`` are ignored.

* Reserved bits read as zero and ignore writes.
* An unmapped address, or one whose bits 1:0 are not zero, is answered with
  ``PSLVERR``. A read returns zero and a write has no effect.
* A write to a read-only register is ignored and answered without error.
* A write to a locked register (L below) while ``STATUS.BUSY`` is 1 is ignored
  and answered with ``PSLVERR``. ``BUSY`` is sampled in the first access cycle.
* ``LANE_SEL`` writes and ``SCAN_DATA`` reads and writes are answered with
  ``PSLVERR`` and have no effect while ``BUSY`` is 1.
* A value below a field's minimum or above its maximum is stored as that
  minimum or maximum, as given in the field tables.

Access types are RO (read-only), RW (read and write), W (write, reads zero) and
W1C (write one to clear).

Register map
~~~~~~~~~~~~

Reset values are those of the default build.

========  ================  ======  ====  ============
offset    name              access  lock  reset
========  ================  ======  ====  ============
0x000     ID                RO            0x5448_4C01
0x004     CONFIG            RO            0x0200_0068
0x008     CMD               RW            0x0000_0000
0x00C     STATUS            RO            0x0000_0003
0x010     INT_STATUS        W1C           0x0000_0000
0x014     INT_ENABLE        RW            0x0000_0000
0x018     ARM               W             0x0000_0000
0x020     ERR_CAUSE0 to 7   W1C           0x0000_0000
0x040     WRCK_HALF         RW      L     0x0000_0008
0x044     CHAN_MASK         RW      L     0x0000_00FF
0x048     WIR_CFG           RW      L     0x0003_0508
0x04C     OPC_BYPASS        RW      L     0x0000_0000
0x050     OPC_BND_CAPTURE   RW      L     0x0000_0000
0x054     OPC_BND_DRIVE     RW      L     0x0000_0000
0x058     OPC_SOFT_REPAIR   RW      L     0x0000_0000
0x05C     OPC_HARD_REPAIR   RW      L     0x0000_0000
0x060     OPC_READ_PATTERN  RW      L     0x0000_0000
0x064     OPC_STICKY        RW      L     0x0000_0000
0x068     LEN_BND           RW      L     0x0000_00B8
0x06C     LEN_REPAIR        RW      L     0x0000_0048
0x070     LEN_SEED          RW      L     0x0000_0020
0x074     LEN_STICKY        RW      L     0x0000_00A4
0x078     READ_SEED         RW      L     0x0000_0000
0x07C     HR_WAIT           RW      L     0x0000_1000
0x080     TRAIN_CFG         RW      L     0x0000_0801
0x084     CHECK_COUNT       RW      L     0x0000_0040
0x088     ACK_WDOG          RW      L     0x0000_1000
0x08C     CHECK_WDOG        RW      L     0x0001_0000
0x090     RAW_OPC           RW      L     0x0000_0000
0x094     RAW_CTRL          RW      L     0x0000_0020
0x098     SCAN_INDEX        RW            0x0000_0000
0x09C     SCAN_DATA         RW            undefined
0x0A0     GROUP_SEL         RW            0x0000_0000
0x0A4     GROUP_RESULT      RO            0x0000_0000
0x0A8     LANE_SEL          RW            0x0000_0000
0x0AC     LANE_RESULT0      RO            0x0000_0000
0x0B0     LANE_RESULT1      RO            0x0000_0000
0x0B4     LANE_RESULT2      RO            0x0000_0000
========  ================  ======  ====  ============

ERR_CAUSEc is at 0x020 + 4c. The registers of channels at or above
NUM_CHANNELS read zero. ``CHAN_MASK`` resets to one bit per channel present.
The reset values of the ``LEN_`` registers are the lengths of the lane map
(MAP_TEST: 9, 8, 32 and 5).

Fields
~~~~~~

==================  ======  ====================================================================
field               bits    meaning
==================  ======  ====================================================================
CONFIG.CHANNELS     3:0     NUM_CHANNELS
CONFIG.TAP_WIDTH    7:4     TAP_WIDTH
CONFIG.MAP          8       LANE_MAP, 1 for MAP_TEST
CONFIG.WDR_BITS     27:16   MAX_WDR_BITS
CMD.CMD             3:0     command written (table below), read back as given below
CMD.STEP            6:4     step of a ``STEP`` command
CMD.CHANNEL         10:8    channel of a ``STEP`` or ``HARD_REPAIR`` command
STATUS.BUSY         0       a command or the RAM initialization runs
STATUS.INIT         1       RAM initialization runs
STATUS.ARMED        2       the last APB write was the arm key
STATUS.HR_PROGRAM   3       hard-repair codes scanned, read-back not yet ended
STATUS.ABORTING     4       abort accepted and not yet finished
STATUS.ABORTED      5       the last command ended by abort
STATUS.CHANNEL      10:8    channel in work
STATUS.STEP         14:12   step in work
STATUS.DONE_MASK    23:16   channels whose flow or step ended in the last command
STATUS.TRAINING     31:24   ``training_active`` of each channel
INT_STATUS.DONE     0       a command ended
INT_STATUS.REFUSED  1       a command was refused
INT_STATUS causes   9:2     an error cause was set in any ERR_CAUSE register
ERR_CAUSE causes    9:2     error causes of one channel (table in Errors)
WRCK_HALF           7:0     H, 4 to 255
CHAN_MASK           7:0     channels of a full flow
WIR_CFG.LEN         5:0     Lw, 1 to 32
WIR_CFG.CH_POS      12:8    position of the channel field in the WIR
WIR_CFG.CH_WIDTH    18:16   width of the channel field, 0 to 3
OPC_*               31:0    opcode of each instruction, low Lw bits used
LEN_*               11:0    WDR lengths, 1 to MAX_WDR_BITS
READ_SEED           31:0    seed of the read pattern, shifted as bits 0 to 31 of the seed WDR
                            (bits from 32 up are 0)
HR_WAIT             23:0    K, WRCK cycles of the hard-repair program wait, 1 to 2^24 - 1
TRAIN_CFG.STEP      7:0     tap step of a sweep, 1 to 255
TRAIN_CFG.MIN_EYE   16:8    minimum eye length in taps
TRAIN_CFG.ONCE      24      repair lanes that fail training and train again, once
CHECK_COUNT         15:0    bursts of one at-speed check, 1 to 65535
ACK_WDOG            19:0    cycles of ``clk`` allowed for ``drive_ack`` and ``sample_ack``,
                            1 to 2^20 - 1
CHECK_WDOG          23:0    cycles of ``clk`` allowed for ``check_ack``, 1 to 2^24 - 1
RAW_OPC             31:0    opcode of a raw scan
RAW_CTRL.LEN        11:0    WDR length of a raw scan, 1 to MAX_WDR_BITS
RAW_CTRL.CAPTURE    16      raw scan captures
RAW_CTRL.UPDATE     17      raw scan updates
RAW_CTRL.CHANNEL    26:24   channel of a raw scan
SCAN_INDEX          5:0     word of the scan buffer seen at ``SCAN_DATA``
SCAN_DATA           31:0    bits 32i to 32i + 31 of the scan buffer, i = ``SCAN_INDEX``
GROUP_SEL.CHANNEL   2:0     channel of the group window
GROUP_SEL.GROUP     12:8    repair group of the group window
LANE_SEL.CHANNEL    2:0     channel of the lane window
LANE_SEL.LANE       15:8    lane number of the lane window
==================  ======  ====================================================================

``CMD.CMD`` reads the last command written without ``PSLVERR``, apart from an
``ABORT`` written while ``BUSY`` is 0. An ``ABORT`` written during ``INIT``
therefore reads back as 6. In a ``FLOW``, ``STATUS.CHANNEL`` shows the first
channel of ``CHAN_MASK`` from the third cycle after the ``CMD`` write, and its
value before that is not defined.

The arm key is 0x4852_4B59, written to ``ARM``. ``STATUS.ARMED`` is set by that
write and cleared by every other APB write, so a ``HARD_REPAIR`` command is
armed only when it is the write right after the key. Reads do not disarm.

Result windows
~~~~~~~~~~~~~~

``GROUP_RESULT`` shows the group selected by ``GROUP_SEL`` and follows it in the
same cycle. It may be read at any time and is live while a command runs.

=========================  ======  ===========================================================
GROUP_RESULT field         bits    meaning
=========================  ======  ===========================================================
OUTCOME                    1:0     0 clean, 1 repaired, 2 unrepairable, 3 repair failed
CODE                       7:4     code in force (soft if not 0, else hard), as on ``remap``
HARD                       11:8    code read from the hard-repair register
SOFT                       15:12   soft code scanned by the block
FAIL_COUNT                 17:16   failing lanes in the last test, 2 for two or more
NO_SPARE                   20      the spare is used by a hard repair or has failed since the
                                   last ``HARD_READ`` of the channel
CANDIDATE                  27:24   candidate code of the last test (Repair)
=========================  ======  ===========================================================

A group at or above the number of groups of the lane map reads zero.

A ``LANE_SEL`` write while idle reads the lane's entry from the lane results
RAM into ``LANE_RESULT0`` to ``LANE_RESULT2``, which hold it until the next
``LANE_SEL`` write. The RAM is read in the cycle that ends the write, so the
window is loaded before the next transfer can read it. Lane numbers at or above
the map's lane count, and channels at or above NUM_CHANNELS, read zero.

=========================  ======  ===========================================================
LANE_RESULT field          bits    meaning
=========================  ======  ===========================================================
0: FAIL_TO                 0       failed the last to-device interconnect test
0: FAIL_FROM               1       failed the last from-device interconnect test
0: TRAIN_FAIL_READ         2       read eye below ``MIN_EYE``
0: TRAIN_FAIL_WRITE        3       write eye below ``MIN_EYE``
0: TAP_READ                15:8    read tap in force
0: TAP_WRITE               23:16   write tap in force
1: EYE_START_READ          7:0     first tap of the longest passing read run
1: EYE_LENGTH_READ         24:16   length of that run in taps
2: EYE_START_WRITE         7:0     first tap of the longest passing write run
2: EYE_LENGTH_WRITE        24:16   length of that run in taps
=========================  ======  ===========================================================

Commands
--------

A write of ``CMD`` with a non-zero ``CMD.CMD`` starts a command when the block is
idle. A command written while ``BUSY`` is 1, other than ``ABORT``, is refused: the
write is answered with ``PSLVERR``, ``INT_STATUS.REFUSED`` is set and nothing
else changes. A ``HARD_REPAIR`` that is not armed, and a ``STEP`` with a step
code above 4, are refused in the same way, as is a ``STEP`` or ``HARD_REPAIR``
whose channel is at or above NUM_CHANNELS. Every command that starts ends with
``INT_STATUS.DONE``.

=====  ==============  ===================================================================
code   command         action
=====  ==============  ===================================================================
0      none            no effect
1      FLOW            full flow on every channel of ``CHAN_MASK``, in channel order
2      STEP            one step on ``CMD.CHANNEL``
3      RAW             raw scan: WIR with ``RAW_OPC`` and ``RAW_CTRL.CHANNEL``, then one
                       WDR op of ``RAW_CTRL``, leaving the value shifted out in the buffer
4      WRAPPER_RESET   RESET op, then the soft codes in force rescanned into every channel,
                       then WIR bypass
5      HARD_REPAIR     armed hard repair of ``CMD.CHANNEL``
6      ABORT           stop the running command
=====  ==============  ===================================================================

=====  ============  =====================================================================
step   name          ops
=====  ============  =====================================================================
0      HARD_READ     read the hard-repair register, clear the soft codes, drive the codes
                     in force to ``remap``
1      ICT           interconnect test in both directions
2      SOFT_REPAIR   soft repair of the repairable groups of the last test, remap, re-test
3      TRAIN_READ    read sweep and final read taps
4      TRAIN_WRITE   write sweep and final write taps
=====  ============  =====================================================================

Every step and every command that scans ends with a WIR op loading
``OPC_BYPASS`` into the WIR, so the device's pins are never left under a
boundary instruction. A full flow runs, for each channel of ``CHAN_MASK``:
HARD_READ, ICT, SOFT_REPAIR when the test found a repairable group, then
TRAIN_READ and TRAIN_WRITE. With ``TRAIN_CFG.ONCE`` set, the groups are then
classed again as given in Repair, and SOFT_REPAIR, TRAIN_READ and TRAIN_WRITE
run once more only when a group is then repairable. A watchdog ends the
channel's flow and the next channel follows.

The raw scan uses the scan buffer as loaded through ``SCAN_DATA`` and leaves the
WIR holding ``RAW_OPC``, so software can follow it with another raw scan of the
same instruction. It is the only command that does not end with bypass.

Meeting commands and aborts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================================================  =====================================================
case                                                outcome
==================================================  =====================================================
any command while ``BUSY`` (ABORT excepted)         refused, ``PSLVERR``, ``REFUSED``
ABORT while idle or during ``INIT``                 no effect, no interrupt
ABORT during a scan op                              the op finishes, then as below
ABORT while a drive, sample or check request waits  the acknowledge or its watchdog ends the wait, then
                                                    as below
ABORT outside a sweep                               WIR bypass, command ends with ``ABORTED``
ABORT in a sweep                                    taps in force written back to every lane of the
                                                    direction, WIR bypass, ``training_active`` falls,
                                                    command ends with ``ABORTED``
ABORT in a hard repair before the program scan      nothing programmed, WIR bypass, ``ABORTED``
ABORT once the program scan has started             the scan, the wait and the read-back finish (with
                                                    the mismatch check), then bypass and ``ABORTED``
ABORT in a WRAPPER_RESET                            the rescan of every channel finishes, then bypass
                                                    and ``ABORTED``
second ABORT                                        no further effect
ABORT and the end of the command in one cycle       the command ends normally, the abort has no effect
``ARM`` then any write other than ``CMD``           disarmed
``ARM`` then a command other than HARD_REPAIR       the command runs (or is refused), disarmed
watchdog in a full flow                             channel error, the channel's flow ends after the
                                                    restore and bypass, the next channel follows
watchdog in a single step                           channel error, the command ends after restore and
                                                    bypass
``rst_n`` in any op                                 as in Clock and reset
==================================================  =====================================================

Results of channels whose flow ended are kept after an abort. The aborted
channel keeps what its finished steps wrote, and its bit in ``DONE_MASK`` stays
0.

Errors
------

Each channel has its own causes in ``ERR_CAUSEc``. A cause is set when the step
that found it ends, and is cleared only by software. Setting a cause of any
channel also sets the same bit of ``INT_STATUS``. ``irq`` is high in the cycle
after any bit of ``INT_STATUS & INT_ENABLE`` is 1.

===  ===============  ==============================================================  =============================
bit  cause            set when                                                        the block then
===  ===============  ==============================================================  =============================
2    UNREPAIRABLE     a test leaves a group with two or more failing lanes, a group   goes on with the step
                      with no spare with a failing lane, or a failing lane outside
                      a group
3    REPAIR_FAILED    a lane of a group repaired in the step fails the re-test        goes on
4    NO_SPARE         the spare of a group with no code in force fails                goes on
5    EYE_MIN          a trained lane fails the minimum eye (Training)                 keeps the lane's tap in force
6    HR_REFUSED       a hard repair finds no group to program, or a group to          ends the command, nothing
                      program that already holds a hard code                          programmed
7    HR_MISMATCH      the hard-repair read-back differs from the expected codes       ends the command
8    ACK_WDOG         no ``drive_ack`` or ``sample_ack`` in the first                 drops the request, ends the
                      ``ACK_WDOG`` + 1 cycles of the request                          channel's step
9    CHECK_WDOG       no ``check_ack`` in the first ``CHECK_WDOG`` + 1 cycles of      drops the request, restores
                      the request                                                     taps, ends the channel's step
===  ===============  ==============================================================  =============================

Lane map
--------

The lane map is a constant table in ``thb_lane_pkg`` (``lane_map``). Every
channel uses the same map. An integrator replaces it for the device at hand.

=============  ============================================================================
entry field    meaning
=============  ============================================================================
kind, index    name of the lane (for example DQ and 13 for DQ13)
dir            to device, from device, or both
phy            index of the lane in the PHY's vectors
bnd_to         bit of the boundary register captured in the to-device test
bnd_from       bit of the boundary register driven in the from-device test
sticky         bit of the sticky compare register, if ``sticky_valid``
group, place   repair group and place in it, from 1, if ``grouped``
=============  ============================================================================

Each group also has the offset of its code in the soft- and hard-repair WDRs
(``CODE_WIDTH`` = 4 bits, LSB at the offset) and its size. The last place of a
group is its spare. The default map (MAP_HBM2) has 184 lanes: lanes 0 to 5 are
R0 to R5 and lane 6 is RRED (group 0), lanes 7 to 14 are C0 to C7 and lane 15 is
CRED (group 1), then each byte b from 0 to 15 has DQ8b to DQ8b+7, DM and DBI at
lanes 16 + 10b onwards (group 2 + b, DBI the spare), then PAR0 to PAR3 (lanes
176 to 179) and DERR0 to DERR3 (lanes 180 to 183) without groups. R, C and their
spares go to the device, DERR comes from it and the others go both ways. The
PHY index and both boundary bits equal the lane number, so the boundary
register is 184 bits long. The sticky bit of a byte lane is 10b + place - 1 and
of PARi 160 + i, so the sticky register is 164 bits long. Group g's code is at
4g in a 72-bit repair WDR.

MAP_TEST has nine lanes: R0, R1 and RRED (group 0), DQ0, DQ1, DQ2 and DBI
(group 1), PAR0 and DERR0, with PHY indices 0, 2, 4, 6, 8, 1, 3, 5, 7, boundary
bits 8 down to 0, sticky bits 0 to 4 for the group 1 lanes and PAR0, and the
group codes at 0 and 4 of an 8-bit repair WDR.

A code of k (1 to size - 1) replaces the k-th lane of its group. Both the PHY
and the device shift the lanes from the k-th toward the spare, so the logical
lanes keep their numbers, and the PHY vectors and the boundary and sticky
registers are all seen in logical lanes. The spare of a group whose code in
force is not 0 carries a data lane and is not tested or trained as a lane of
its own.

Interconnect test
-----------------

Lane l (from 0) of the map has the code l + 1. With N lanes, the test uses
W = ceil(log2(N + 2)) code bits (8 for MAP_HBM2, 4 for MAP_TEST) and 2W patterns
per direction. In pattern p (0 to 2W - 1) lane l carries bit (p mod W) of its
code, inverted when p >= W. A lane is compared in a direction when its
direction includes it and it is not the spare of a group with a code in force.
A compared lane that differs in any pattern of a direction fails in that
direction.

The to-device test loads ``OPC_BND_CAPTURE`` and then, for each pattern, raises
``drive_req`` with the pattern in ``drive_data`` (bit ``phy`` of each lane),
waits for ``drive_ack`` and runs a WDR op of ``LEN_BND`` bits with capture and
without update. Bit ``bnd_to`` of the buffer is compared with the lane's pattern
bit. ``drive_en`` is high from the first ``drive_req`` to the end of the last
scan.

The from-device test loads ``OPC_BND_DRIVE`` and for each pattern runs a WDR
op of ``LEN_BND`` bits with update and without capture, whose buffer holds the
pattern bit of every from-device lane at ``bnd_from`` and 0 elsewhere. It then
raises ``sample_req``, and at ``sample_ack`` bit ``phy`` of ``sample_data`` is
compared. The results are written to the lane results RAM at the end of the
step (one walk).

Repair
------

``HARD_READ`` loads ``OPC_HARD_REPAIR`` and reads the hard-repair register (WDR op
of ``LEN_REPAIR`` bits with capture), loads ``OPC_SOFT_REPAIR`` and shifts zeros
with update, so the soft codes of the channel are 0, and sets the codes in force
to the hard codes, which go to ``remap`` at once. A group with a hard code has
no spare left.

After every interconnect test each group is classed from its compared lanes
that fail in either direction:

====================================  =============================  =====================
failing lanes of the group            outcome                        candidate code
====================================  =============================  =====================
none, no code in force                clean                          0
none, code in force                   repaired                       0
one, not the spare, no code in force  clean (repairable)             its place
only the spare, no code in force      clean, ``NO_SPARE``            0
one, code in force                    unrepairable                   0
two or more                           unrepairable                   0
====================================  =============================  =====================

A group is repairable when its candidate is not 0 and it holds no code. In the
test that follows a soft repair, a group repaired by it is marked repaired when
none of its lanes fails and repair failed otherwise. The other groups are
classed by the table.

``SOFT_REPAIR`` takes every repairable group, whose hard code is 0, sets its soft
code to the candidate, scans the soft codes of the channel (``OPC_SOFT_REPAIR``,
WDR op of ``LEN_REPAIR`` bits with update, every group's soft code at its
offset), drives the new codes in force to ``remap`` and runs the interconnect
test again. A repaired group with a lane that still fails is marked repair
failed. Groups with a hard code are never changed. An unrepairable group is
never remapped.

With ``TRAIN_CFG.ONCE``, every group that holds no code is classed again by the
table after the training steps of a flow, with a lane that failed training
counted as a failing lane. This sets ``GROUP_RESULT`` and the causes as a test
does.

``HARD_REPAIR`` of a channel first reads the hard-repair register. The groups to
program are those whose soft code is not 0. It is refused (``HR_REFUSED``) when
there is none, or when one of them already holds a hard code. Otherwise it loads
``OPC_HARD_REPAIR``, shifts the codes of the groups to program (0 for the other
groups) with update, runs a WAIT op of ``HR_WAIT`` WRCK cycles, and reads the
register back with capture. The read-back must show the new codes in the groups
programmed and the previous hard codes elsewhere, or ``HR_MISMATCH`` is set. The
hard codes read back become the groups' hard codes. From the program scan until
the read-back ends ``STATUS.HR_PROGRAM`` is 1.

The WRAPPER_RESET command runs a RESET op, then for every channel (whatever
``CHAN_MASK`` holds, because WRSTN clears them all) a WIR op of
``OPC_SOFT_REPAIR`` and a WDR op that shifts the channel's soft codes with
update, then bypass. ``remap`` does not change, and
the device is back in agreement with it when the rescan ends.

Training
--------

A sweep of one direction on one channel covers the taps t_i = i x STEP for i
from 0 to S - 1, with S = floor((2^TAP_WIDTH - 1) / STEP) + 1. Read training
covers the lanes whose direction includes from-device, and write training the
lanes with a sticky bit, in both cases except the spare of a group with a code
in force. The PHY's broadcast changes exactly these lanes of its direction.

``training_active`` of the channel rises with the first delay write of a
training step and falls when the step ends, after the last per-lane tap write
(of the final taps, or of the restore after an abort or watchdog) and the
bypass load that follows it. In a full flow the read and the write sweep are one
step.

A training step first clears the eye state of its direction in the RAM (one
walk). For every tap it writes the tap to all lanes by one broadcast, runs one
check and hands the pass vector to the walker.

* Read check. Before the sweep, ``OPC_READ_PATTERN`` is loaded and a WDR op of
  ``LEN_SEED`` bits with update shifts ``READ_SEED``. The instruction stays in
  the WIR through the sweep. Each check raises ``check_req`` with
  ``check_write`` low, and the pass vector is ``check_pass`` at ``check_ack``.
* Write check. ``OPC_STICKY`` is loaded before the sweep. Each check first
  shifts zeros through the sticky register (``LEN_STICKY`` bits, update), then
  raises ``check_req`` with ``check_write`` high, and after ``check_ack`` reads
  the sticky register (capture). A lane passes when its sticky bit is 0.
  ``check_pass`` is ignored.

The walker updates each trained lane in lane order, one a cycle. For a passing
lane at tap t, a new run starts at t if none is open, and when the open run's
length (t minus its start, plus 1) exceeds the longest run's, the open run
becomes the longest. A failing lane closes its open run. Ties keep the earlier
run. At the end of the sweep the centre of each trained lane is its longest
run's start plus half its length, rounded down. A lane that never passed, or
whose longest run is shorter than ``MIN_EYE``, fails training and keeps its tap
in force, and every other trained lane takes its centre as its tap in force.
Every lane of the direction, trained or not, then gets one per-lane write of its
tap in force.

An abort or a check watchdog in a sweep skips the centre rule, writes every
lane of the direction back to its tap in force by per-lane writes, loads
bypass, and only then drops ``training_active``.

PHY handshakes
--------------

Requests are levels. A request rises with its data, holds both until its
acknowledge, which is high for one cycle, and falls in the next cycle. An
acknowledge may come in the first cycle of the request. An acknowledge while
the request is low is ignored. When a watchdog expires the request falls and a
later acknowledge is ignored.

* ``drive_data`` stays on the lanes until the next ``drive_req`` or until
  ``drive_en`` falls.
* ``delay_valid`` is a one-cycle strobe with no acknowledge. The PHY takes one
  write in every cycle and applies it before it acknowledges the next check.
* ``remap`` changes only while no request is high, and the PHY applies it
  before it acknowledges the next request.
* ``check_count`` and ``check_write`` are stable while ``check_req`` is high.

The PHY runs a check between the controller's own commands and may let
refreshes through, because no grant is held across checks. It must acknowledge
a check of C = ``CHECK_COUNT`` bursts within T_check = 4C + 64 cycles of
``clk`` plus the refresh time it lets in. C must be chosen so that T_check is
below tREFI, and ``CHECK_WDOG`` above T_check plus two tRFC.

Step timing
-----------

A command lasts the initial cycles of its first op plus the sum of
(L_i + g(x_(i+1))) over its ops, where L_i is the length of op i without its gap
(Lw + 1 for a WIR op, L + c + u for a WDR op, 4 for RESET and K for WAIT),
x_(i+1) is the x of the op that follows, and the last op counts g = 1. The
table gives, for every op of every step, its length and x, in terms of Lw, Lb
(``LEN_BND``), Lr (``LEN_REPAIR``), Ls (``LEN_SEED``), Lk (``LEN_STICKY``), K
(``HR_WAIT``), N lanes, W code bits, S taps, and the PHY's response times d, s
and c. A response time counts the cycles from the first cycle of the request to
the cycle of its acknowledge (0 when the
acknowledge comes in the first cycle). The x of the first op of a step is given
for the step that precedes it in a full flow.

==============  ==============================  =========  ========================================
step            op                              L          x
==============  ==============================  =========  ========================================
HARD_READ       WIR, hard repair                Lw + 1     first op, or 4 after the previous channel (8 after its ``TRAIN_CFG.ONCE`` classing)
                WDR capture                     Lr + 1     1
                WIR, soft repair                Lw + 1     2
                WDR update, zeros               Lr + 1     2
                WIR, bypass                     Lw + 1     2
ICT             WIR, boundary capture           Lw + 1     3
                2W x WDR capture                Lb + 1     d + 2, then d + 4
                WIR, boundary drive             Lw + 1     2
                2W x WDR update                 Lb + 1     2, then s + 4
                WIR, bypass                     Lw + 1     s + N + 5
SOFT_REPAIR     WIR, soft repair                Lw + 1     7
                WDR update, soft codes          Lr + 1     2
                WIR, bypass                     Lw + 1     2
                then ICT                                   3 for its first op
TRAIN_READ      WIR, read pattern               Lw + 1     N + 10
                WDR update, seed                Ls + 1     2
                WIR, bypass                     Lw + 1     S (c + N + 6) + N + 4
TRAIN_WRITE     WIR, sticky                     Lw + 1     N + 4
                S x WDR update, zeros           Lk + 1     3, then 5
                S x WDR capture                 Lk + 1     c + 3
                WIR, bypass                     Lw + 1     2N + 7
HARD_REPAIR     WIR, hard repair                Lw + 1     first op
                WDR capture                     Lr + 1     1
                WDR update, codes               Lr + 1     3
                WAIT                            K          1
                WDR capture, read-back          Lr + 1     1
                WIR, bypass                     Lw + 1     2
WRAPPER_RESET   RESET                           4          first op
                per channel WIR, soft repair    Lw + 1     1 after RESET, else 2
                per channel WDR update          Lr + 1     2
                WIR, bypass                     Lw + 1     2
RAW             WIR, ``RAW_OPC``                Lw + 1     first op
                WDR of ``RAW_CTRL``             L + c + u  1
==============  ==============================  =========  ========================================

The x of a first op, counted from the first cycle of WRCK, is 2 for FLOW,
N + 4 for a single TRAIN_READ or TRAIN_WRITE and 1 for every other command, so
the first op starts after one WRCK cycle unless the clear walk of a training
step is longer than 2H - 1 cycles. A refused hard repair ends after its first
WDR with the bypass (x = 2).

With every x at most 3H - 5 a step costs the sum of L + 1 over its ops, and a
PHY response or a walk adds cycles only where g exceeds 1. With the reset values
(H = 8, Lw = 8, STEP = 1, so S = 64), MAP_HBM2 (N = 184, W = 8) and a PHY that
answers a drive or a sample with d = s = 16 and a check with c = 320, a full
flow on one channel without faults takes 1 + 178 (HARD_READ) + 6,035 (ICT) +
2,116 (TRAIN_READ) + 22,507 (TRAIN_WRITE) = 30,837 WRCK cycles, each step
counted with the gap after its last op.
