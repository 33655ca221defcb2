Taupe-HBMC interface specification
==================================

Taupe-HBMC controls one HBM2 channel in pseudo-channel mode. The channel is
served as two 64-bit pseudo-channels (PC0 and PC1) that share one row command
bus and one column command bus. An AXI4 slave port of 512 bits carries one
64-byte line per beat, an APB port reaches the registers, and the controller
ends at a command-level PHY interface. This document specifies everything that
is seen at these ports and in the registers.

Parameters
----------

The block is configured by one ``thb_cfg_t`` value, ``CFG``, and by the types
of its port structs. Every parameter is tested at both ends of its range and at
its default.

==============  =====================================  =======
parameter       range                                  default
==============  =====================================  =======
NUM_BANKS       8, 16 or 32 banks per pseudo-channel   16
QUEUE_DEPTH     16 to 64 entries per queue             32
ROW_WIDTH       12 to 15 bits                          14
AXI_ID_WIDTH    1 to 16 bits                           8
==============  =====================================  =======

The formal proofs also build NUM_BANKS = 4 and QUEUE_DEPTH = 8. These sizes are
not supported in a product.

Ports
-----

The top level is ``thb_top``. The AXI, APB and PHY ports are packed structs
whose types are parameters (``axi_req_t``, ``axi_rsp_t``, ``apb_req_t``,
``apb_rsp_t``, ``phy_req_t`` and ``phy_rsp_t``). The defaults are the
``thb_pkg`` types, and a build with another ID width passes structs with the
same field names.

=========  =========  ===============  ================================================
port       direction  type             meaning
=========  =========  ===============  ================================================
clk        in         logic            controller clock, 425 MHz in the reference flow
rst_n      in         logic            active-low reset, asynchronous assertion
axi_req    in         axi_req_t        AXI4 slave inputs (AW, W, AR channels, BREADY, RREADY)
axi_rsp    out        axi_rsp_t        AXI4 slave outputs
apb_req    in         apb_req_t        APB inputs
apb_rsp    out        apb_rsp_t        APB outputs
phy_req    out        phy_req_t        PHY commands, write data, device reset and CKE
phy_rsp    in         phy_rsp_t        PHY read data, status and device reports
irq        out        logic            interrupt, active high
=========  =========  ===============  ================================================

The AXI structs carry the AXI4 signals of the same names in lower case without
the channel prefix (for example ``axi_req.ar.len`` is ARLEN and
``axi_req.w.strb`` is WSTRB). The APB structs carry ``psel``, ``penable``,
``pwrite``, ``paddr``, ``pwdata``, ``pstrb`` and ``pprot`` in and ``pready``,
``prdata`` and ``pslverr`` out.

=============================  =======  ============================================================
PHY field                      width    meaning
=============================  =======  ============================================================
phy_req.dram_rst_n             1        device reset, active low
phy_req.cke                    1        clock enable to the device
phy_req.row[s]                 2 x 25   row command slot s (``thb_row_slot_t``)
phy_req.col[s]                 2 x 22   column command slot s (``thb_col_slot_t``)
phy_req.wdata[p][s]            4 x 145  write data of pseudo-channel p in slot s (``thb_slot_data_t``)
phy_rsp.ready                  1        PHY trained and ready
phy_rsp.temp                   3        device TEMP code
phy_rsp.cattrip                1        catastrophic temperature flag
phy_rsp.par_ca[p]              2        command/address parity error reported by pseudo-channel p
phy_rsp.par_wd[p]              2        write-data parity error reported by pseudo-channel p
phy_rsp.par_rd[p]              2        read-data parity error found by the PHY on pseudo-channel p
phy_rsp.rdata[p][s]            4 x 145  read data of pseudo-channel p in slot s
=============================  =======  ============================================================

Clock and reset
---------------

The block has one clock, ``clk``, and one reset, ``rst_n``. The APB port, the
AXI port and the PHY interface are all synchronous to ``clk``. The integrator
synchronizes the release of ``rst_n`` to ``clk``. Because there is only one
clock domain, a reset always resets the whole block.

HBM CK runs at twice the frequency of ``clk``. One CK cycle is a slot. Every
``clk`` cycle holds slot 0 followed by slot 1, and a PHY field indexed by slot
refers to these two. The absolute slot of element s in cycle m is 2m + s, and
every timing rule in this document is a distance between absolute slots.

Reset drops every accepted request and every queued command and returns all
state to its reset value. No port accepts a transfer while the logic behind it
is in reset. While ``rst_n`` is low and in the first cycle after it rises, the
block behaves as follows:

* ``AWREADY``, ``WREADY``, ``ARREADY``, ``BVALID``, ``RVALID`` and ``PREADY``
  are low.
* Every command slot holds NOP, every write data ``valid`` bit is low,
  ``dram_rst_n`` and ``cke`` are low and ``irq`` is low.

The controller owns the device reset. ``dram_rst_n`` stays low after
``rst_n`` rises until the init sequence releases it, so every reset of the
block also resets the device, and the DRAM contents are lost. A transfer
offered in the first cycle after reset is simply not accepted in that cycle.

AXI4 slave port
---------------

Acceptance
~~~~~~~~~~

The port accepts at least 64 read bursts and 32 write bursts that have not
completed. A read burst is outstanding from its AR handshake to the handshake
of its last R beat, and a write burst from its AW handshake to its B handshake.
The port can take 64 read bursts before any R beat is accepted by the master
and 32 write bursts with all their W beats before any B is accepted. A burst
waits in the AR or AW queue (64 and 32 entries) only until it has been split
into line requests, so more bursts than these can be outstanding while their
lines wait in the reorder buffer or their B in the B queue. Every burst type is
supported:

* FIXED and INCR bursts of 1 to 256 beats.
* WRAP bursts of 2, 4, 8 or 16 beats with an address aligned to the size.
* Sizes of 1 to 64 bytes (AxSIZE 0 to 6), narrow and unaligned beats
  included.

A burst must not cross a 4 KB boundary, and the port does not check this.
AxCACHE, AxPROT and AxQOS are ignored. WREADY may stay low until the burst's
AW has been accepted.

Each beat addresses bytes of one 64-byte line by the AXI address rules. A
FIXED burst repeats the same bytes on every beat. A write beat writes exactly
the bytes whose WSTRB bit is set, and WSTRB bits outside the beat's byte lanes
must be low. A write beat with no strobe set writes nothing and still counts
towards its burst's B. A read beat returns its bytes on their lanes of RDATA,
and the other lanes of RDATA are undefined.

Responses
~~~~~~~~~

B responses are sent in AW handshake order, whatever their IDs, once every
beat of the burst has been taken into the controller. Writes are posted, so a
B does not wait for the DRAM. R beats carry RID, RRESP per beat and RLAST on
the last beat of each burst.

=========================================================  =============================
condition                                                  response
=========================================================  =============================
normal access                                              OKAY
start address at or above the capacity                     DECERR on every beat, or on B
request before ``STATUS.INIT_DONE`` or after shutdown      SLVERR on every beat, or on B
read of a line with an uncorrectable ECC error             SLVERR on that beat
exclusive access (AxLOCK = 1)                              as a normal access, OKAY
=========================================================  =============================

DECERR takes priority over SLVERR. Read beats answered with DECERR or with
SLVERR for an unserved request carry zero data. A beat with an uncorrectable
ECC error carries the data as read. An exclusive access is performed as a
normal access and is answered with OKAY, never EXOKAY, so the master sees the
exclusive fail. No request that gets DECERR or the unserved SLVERR reaches the
DRAM, and their W beats are accepted and dropped.

The front end adds a bounded delay to that of the schedulers. Suppose each
scheduler takes a line request at the latest in the cycle after it is offered,
every read line arrives within D cycles of the cycle in which its request was
taken, and RREADY and BREADY are never low in two consecutive cycles while
RVALID or BVALID is high. The last R beat of a read burst is then handed over
within 13 + D + 4n cycles of its AR handshake, and the B of a write burst within
6 + 4n cycles of its last W handshake. Here n is the number of beats of the
burst plus the beats still owed to older bursts of the same direction when
the count starts. Each of these beats costs at most one line request and one
R beat or B, each of which can wait one cycle, which gives the factor 4. The
constant 6 covers the address register, the ROB or WDB allocation, the R or B
register and three cycles of pipelining.

Read lines of different IDs can arrive in any order. Of the lines that are
ready and next for their ID, the front end returns the oldest in AR order
first, so a younger beat goes ahead of a line only if it was already queued
for R when the line became ready. Up to three such beats can be queued, and
they cost two cycles each. A line that arrives while R is idle but cannot
bypass the ROB, because another line arrives with it, is found a cycle later.
These give the 7 cycles by which the read constant exceeds the write constant.

Ordering
~~~~~~~~

The following orders hold:

* R beats of one ID are returned in AR order, and the bursts of one ID are not
  interleaved. Bursts of different IDs may interleave beat by beat.
* Writes to the same bytes take effect in AW handshake order.
* A read whose AR handshake comes after the B handshake of a write returns, for
  the bytes that write wrote, the data of that write or of a later one.
* An R beat whose handshake comes before the AW handshake of a write never
  returns that write's data.

A read and a write that overlap in time in any other way are unordered. For
each beat, the read then returns either the old data or the data of that
write's beat as a whole, never a mix within one line.

Address map and capacity
------------------------

The capacity is C = 2 x NUM_BANKS x 2^ROW_WIDTH x 1 KB (512 MB in the
default build). A request whose start address is at or above C gets DECERR.
The line address L is AXI address bits 31:6. It is decoded as follows, with
``log2(NUM_BANKS)`` written B and the map register fields named as in
`Address map`_:

* The pseudo-channel is ``L[PC_BIT]``.
* Line column bit i (i = 0 to 3) is ``L[COL_BITi]``.
* Bank bit i (i = 0 to B - 1) is ``L[BANK_BITi]``.
* The row is ``L[ROW_BASE + ROW_WIDTH - 1 : ROW_BASE]``.
* When ``HASH_EN`` is 1, the bank is XORed with
  ``row[HASH_BASE + B - 1 : HASH_BASE]``.

Line address bits above 25, and row bits above ROW_WIDTH - 1, read as zero.
Software must program a one-to-one map, in which the selected PC, column and
bank bits and the row bits are distinct and all lie below log2(C) - 6. Other
maps alias addresses and are not checked. The reset map places the PC in line
address bit 0, the line column in bits 1 to 4, the bank in the next B bits and
the row above it, so a sequential stream alternates pseudo-channels and stays in
one page of each for 16 lines.

Data layout
-----------

A 64-byte line holds two 32-byte atoms on one pseudo-channel, one bank and one
row. Atom 0 is line bytes 0 to 31 and atom 1 is bytes 32 to 63. The atom
column on the PHY interface is the line column times 2 plus the atom, so a
1 KB page holds 32 atoms and 16 lines. An atom is sent in two consecutive slots
as two 128-bit slot words. Slot word 0 carries atom bytes 0 to 15, with byte 0
in data bits 7:0, and slot word 1 carries bytes 16 to 31. Byte i of the line is
AXI data lane i.

In non-ECC mode, DM bit i masks byte i of the slot word when it is 1. In ECC
mode every byte is written, and the DM bits carry the check bits of the two
codewords in the slot word, as given in `ECC`_.

A read or write of a line touches only the atoms that hold bytes of the beat.
Write atoms with no strobe set are not written.

PHY interface
-------------

Command slots
~~~~~~~~~~~~~

Each cycle ``phy_req`` carries two row command slots and two column command
slots, and the PHY places slot 0 before slot 1 on the device pins. A slot with
``cmd`` NOP carries no command, and its other fields are not defined.

=============  ======  ========================================================
row field      bits    meaning
=============  ======  ========================================================
cmd            4       ``thb_row_cmd_e``
pc             1       pseudo-channel, used by ACT, PRE, PREA, REFSB and REF
bank           5       bank, used by ACT, PRE and REFSB
row            15      row, used by ACT
=============  ======  ========================================================

=============  ======  ========================================================
column field   bits    meaning
=============  ======  ========================================================
cmd            3       ``thb_col_cmd_e``
pc             1       pseudo-channel, used by RD, RDA, WR and WRA
bank           5       bank, or the mode register number for MRS
col            5       atom column, used by RD, RDA, WR and WRA
mr_op          8       mode register value, used by MRS
=============  ======  ========================================================

=========  =====  ============================================================
command    code   action
=========  =====  ============================================================
ROW_ACT    1      activate ``row`` in ``bank`` of ``pc``
ROW_PRE    2      precharge ``bank`` of ``pc``
ROW_PREA   3      precharge every bank of ``pc``
ROW_REFSB  4      refresh ``bank`` of ``pc``
ROW_REF    5      refresh every bank of ``pc``
ROW_PDE    6      enter power-down, whole channel
ROW_PDX    7      exit power-down, whole channel
ROW_SRE    8      enter self-refresh, whole channel
ROW_SRX    9      exit self-refresh, whole channel
COL_RD     1      read one atom
COL_RDA    2      read one atom, then precharge the bank
COL_WR     3      write one atom
COL_WRA    4      write one atom, then precharge the bank
COL_MRS    5      write ``mr_op`` to mode register ``bank[3:0]``, whole channel
=========  =====  ============================================================

An ACT takes two CK on the row pins. It occupies its own slot and the next row
slot, which is then empty, even when that slot is slot 0 of the next cycle.
Every other command takes one slot. The bank field of a PREA or REF and the pc
field of a channel command are not defined.

Write data
~~~~~~~~~~

For a WR or WRA of pseudo-channel p issued in absolute slot T, ``wdata[p]``
carries slot word 0 in slot T + WL and slot word 1 in slot T + WL + 1, with
``valid`` high in exactly those slots. The two slots straddle a cycle boundary
when T + WL is odd. ``valid`` is low in every other slot.

Read data
~~~~~~~~~

For a RD or RDA issued in slot T, the testbench PHY returns slot word 0 in
``rdata[p]`` in slot T + RL and slot word 1 in slot T + RL + 1, each with
``valid`` high, and adds no delay of its own. The controller matches read data
to its reads by order per pseudo-channel and does not count RL, so a PHY with a
fixed extra delay also works. The two slot words of an atom must arrive in
consecutive slots. Read data that arrives when no read of that pseudo-channel is
outstanding is dropped, counted in ``PHY_ERR`` and raises the PHY_ERR interrupt.
In ECC mode the DM bits of read data carry the stored check bits, and in
non-ECC mode they are ignored.

The controller holds the tags of at most 32 outstanding reads per
pseudo-channel and issues a read only while its pseudo-channel has a free tag.
A read issued in slot s of cycle n holds its tag from cycle n + 1 through the
cycle after the one whose ``rdata`` carries its slot word 1, which is
floor((RL + s + 3)/2) + 1 cycles. Reads therefore issue at the full rate of one
per cycle on each pseudo-channel for every RL up to 57. For a larger RL a
pseudo-channel issues at most 32 reads in any floor((RL + 3)/2) + 2 consecutive
cycles, for example 32 in 131 cycles at RL = 255, and the data returned stays
correct.

Status and reports
~~~~~~~~~~~~~~~~~~

``phy_rsp.ready`` is sampled only by the init sequence. ``temp`` may change in
any cycle, and the refresh rate follows it from the next cycle. ``cattrip`` is
level sensitive. Each parity input counts one report per cycle in which it is
high.

``dram_rst_n`` is low while ``rst_n`` is low and stays low until the init
sequence releases it. ``cke`` is low from reset until the init sequence raises
it. After that it is low from the cycle after the one that carries a PDE or SRE
through the cycle that carries the matching PDX or SRX, and high otherwise.

Command timing
--------------

Bank state
~~~~~~~~~~

The controller issues a command only when the banks are in the state it needs:

* ACT to a closed bank, and a column command to an open bank.
* REF when every bank of its pseudo-channel is closed, and REFSB when its bank
  is closed.
* MRS and SRE when every bank of the channel is closed and the channel is
  active.
* No command except PDX while in power-down, and none except SRX while in
  self-refresh.

PRE opens nothing and may be issued to a closed bank, where it has no effect on
state or timing. A bank counts as closed from the slot of an RDA or WRA to it.

Rules
~~~~~

Every rule gives the minimum distance in slots from the earlier command to the
later one. A bank is named by its pseudo-channel and bank number, and PREA acts
as a PRE to every bank of its pseudo-channel. Every timing register has a
minimum value of 2.

==============================  ==================================  ==============================
earlier command                 later command                       minimum distance
==============================  ==================================  ==============================
ACT                             ACT, same bank                      tRC
ACT                             ACT, other bank of the PC           tRRD
ACT, four back                  ACT of the same PC                  tFAW
ACT                             RD, RDA, WR or WRA, same bank       tRCD
ACT                             PRE, same bank                      tRAS
ACT                             REFSB, other bank of the PC         tRREFD
ACT                             any row command                     2
PRE                             ACT, same bank                      tRP
PRE                             REF or REFSB covering the bank      tRP
PRE                             MRS or SRE                          tRP
RD, RDA, WR or WRA              any column command of the PC        tCCD
RD or RDA                       WR or WRA of the PC                 tRTW
WR or WRA                       RD or RDA of the PC                 WL + 2 + tWTR
RD                              PRE, same bank                      tRTP
WR                              PRE, same bank                      WL + 2 + tWR
RD or RDA                       PDE or SRE                          RL + 2
WR or WRA                       PDE or SRE                          WL + 2 + tWR
REF                             any command of the PC               tRFC
REF                             SRE                                 tRFC
REFSB                           ACT or REFSB, same bank             tRFCSB
REFSB                           REF of the PC, or SRE               tRFCSB
REFSB                           ACT or REFSB, other bank of the PC  tRREFD
MRS                             any command                         tMRD
PDE                             PDX                                 tCKE
PDX                             any command                         tXP
SRE                             SRX                                 tCKE
SRX                             any command                         tXS
==============================  ==================================  ==============================

No rule binds a PDE after a REF or REFSB, and the refresh completes in
power-down.

An RDA or WRA precharges its bank in slot P, the earliest slot in which the
ACT, RD and WR rules above would allow a PRE to that bank if the RDA were a RD
and the WRA a WR. With A the slot of the ACT that opened the bank, R the slot
of the latest RD or RDA to the bank since then and W that of the latest WR or
WRA, the RDA or WRA itself included,

P = max(A + tRAS, R + tRTP, W + WL + 2 + tWR)

where the R or W term is left out when no such command was issued. Every rule
from PRE then applies from slot P.

The tFAW rule says that no window of tFAW consecutive slots holds more than
four ACTs of one pseudo-channel. tRRD, tFAW, tCCD, tWTR and tRTW apply within a
pseudo-channel, and the two pseudo-channels meet only on the shared row and
column buses and in the channel commands.

Commands in one cycle
~~~~~~~~~~~~~~~~~~~~~

A row command and a column command may share a slot unless a rule or a bank
state condition relates them in either order. PRE or PREA against a RD or WR of
the same bank or pseudo-channel is the common case. A power command or MRS
never shares its slot. A command in slot 1 is one slot after the command in
slot 0 of the same cycle, on either bus. Because every distance in the table is
at least 2, any two related commands are never placed in slot 0 and slot 1 of
one cycle, and the same holds across the boundary between slot 1 of one cycle
and slot 0 of the next.

Pseudo-channel turns
~~~~~~~~~~~~~~~~~~~~

When the commands of both pseudo-channels could take the same slot, the
pseudo-channel that holds the turn of that bus is placed first. Each bus has
its own turn, and both start at PC0 after reset. A pseudo-channel takes the
turn when its scheduler offered a command that the rules allowed in a slot of
the cycle and that was not placed, while a command of the other pseudo-channel
was placed. On the row bus only ACTs count for this, and on the column bus RD,
RDA, WR and WRA. A read that waits for a free tag (see `Read data`_) counts as
not offered. The turns bound the difference between the pseudo-channels as
follows, counted on ``phy_req`` over any window of consecutive cycles in which
refresh is disabled, no init or power command is placed and the stated
condition holds in every cycle:

=========================================================  ===============================================
condition in every cycle of the window                     bound
=========================================================  ===============================================
each scheduler offers a RD, RDA, WR or WRA that the rules  the numbers of RD, RDA, WR and WRA of PC0 and
allow in at least one slot of the cycle                    of PC1 differ by at most 1
each scheduler offers an ACT that the rules allow in at    the numbers of ACTs of PC0 and of PC1 differ by
least one slot of the cycle                                at most 1
=========================================================  ===============================================

On the row bus an ACT that the rules allow in a slot goes ahead of a scheduler
PRE in that slot, so a PRE never costs a pseudo-channel its ACT. Under the ACT
condition exactly one ACT is placed in every cycle, and the pseudo-channels
alternate.

Refresh
-------

Each pseudo-channel owes refresh commands as a debt, counted in commands. The
refresh interval in slots is tREFI shifted by the rate that ``TEMP_RATE`` gives
for the current TEMP code. The shift is left by 2 for a rate of 0.25 and by 1
for 0.5, right by 1 for 2 and by 2 for 4, and there is none for 1. In per-bank mode the interval is further
shifted right by log2(NUM_BANKS), and each command is a REFSB instead of a REF.

Each pseudo-channel has an interval counter. The counters and the debts are 0
in the first cycle in which ``STATUS.INIT_DONE`` reads 1 (cycle i), and each
counter advances by 2 every cycle. A rise of the debt by 1 shows in
``STATUS.DEBT`` from the cycle in which the counter reaches or passes the
interval in force in the cycle before, and the counter is 0 in that cycle.
With an unchanged interval of I slots, the k-th rise shows from cycle
i + k x ceil(I/2). A TEMP code is in force from the cycle after it appears on
``temp``, and a ``TEMP_RATE`` value from the second cycle after the cycle in
which its write completes. A write that completes two cycles before a rise
would show therefore does not change that rise. After a change of the interval
the running counter is compared with the new interval, and the debt is kept.
Each REF or REFSB lowers the debt by 1. The counters and the debts are held
while ``CTRL.REF_EN`` is 0. The debt limits hold while ``CTRL.REF_EN`` stays 1.
Clearing it also drops a refresh in progress, so software that clears it takes
over the refresh obligation until it is set again.

The controller issues a refresh while the debt is positive and the banks it
refreshes are free. A bank is free when its pseudo-channel holds no request to
it (a request is held from its arrival until its last column command has
issued, as given below). A REF that is not urgent waits until the
pseudo-channel holds no request. The controller may issue refreshes early while
the debt is above ``-PULL_IN``. When the debt reaches
``POSTPONE``, the refresh becomes urgent. No new ACT and no first column command of a new line is then issued to
the banks concerned, although a line whose first column command has issued
completes. The banks are closed and the refresh is issued. Every urgent refresh issues before
the next interval ends, so the debt always stays within
``-PULL_IN <= debt <= POSTPONE``.

In per-bank mode an urgent REFSB also holds back every ACT of its
pseudo-channel until it has issued, because ACTs to other banks spaced closer
than tRREFD, which tRRD and tFAW can allow, would otherwise keep it out. The
hold starts once the rules of the REFSB's own bank allow it, counted
conservatively: tRP after the refresh manager's PRE to the bank, or Y + tRP
(with Y as in `Age cap`_) after the wait of tCCD plus two cycles that follows
the block when the bank was already closed, because an RDA or WRA may still
precharge it. The hold never applies to a REF, to a REFSB that is not urgent or
to the other pseudo-channel.

In per-bank mode every bank of a pseudo-channel is refreshed once in each round
of NUM_BANKS REFSB commands before any bank is refreshed again. A round starts
when ``STATUS.INIT_DONE`` is set and is kept through power-down, self-refresh
and a cleared ``CTRL.REF_EN``. Each REFSB goes to a bank still owed in the
round, never to the bank of the previous REFSB of the pseudo-channel and never
to a bank that is still inside tRFCSB of its own last REFSB. For this rule a
REFSB issued in cycle c keeps its bank out of every start before cycle
c + ceil((tRFCSB + 1)/2), the first cycle in which a second REFSB to the bank
is allowed in either slot. The bank is chosen among the remaining owed banks in
this order:

1. a closed free bank,
2. an open free bank, whose row is closed first,
3. at urgency only, when no owed bank is free, a closed bank and then any bank.

Within the first two groups the bank used most recently is taken. A bank is
used in every cycle in which its pseudo-channel holds a request to it. Of two
banks, the one last used at least 8 cycles later is taken if it was last used
within the previous 112 cycles, and otherwise the choice between them is free.
When no owed bank is free, a due REFSB is postponed, and it starts once an
owed bank becomes free or the refresh becomes urgent. When every owed bank is
excluded by the two rules above, no REFSB starts, whether due, urgent, a
pull-in or part of a self-refresh entry, until one of them leaves its tRFCSB.
Under the register rule below this never happens to an urgent REFSB, because
REFSBs to NUM_BANKS banks within tRFCSB leave the debt too low for urgency.

A refresh that issues while the debt is at or below zero is a pull-in. Pull-ins
give way to requests. A request arrives for its pseudo-channel in its entry
cycle E (see `Selection order`_), which for a lone request is the second cycle
after the AR handshake of a read and the first cycle after the W handshake of a
write. The pseudo-channel holds the request from its arrival until the
request's last column command has issued.

* A pull-in starts only while its pseudo-channel holds no request, and only on
  closed banks (every bank of the pseudo-channel for a REF, a closed bank still
  owed in the round for a REFSB). It therefore never issues a PRE or PREA.
* A pull-in whose REF or REFSB has not issued when a request arrives for its
  pseudo-channel is withdrawn, and its banks are released at once. Its REF or
  REFSB can still appear on ``phy_req`` up to the second cycle after the
  arrival, and none appears later while the pseudo-channel holds a request.

A refresh that is due (positive debt) is never withdrawn. It still starts while
the pseudo-channel holds requests, as long as the banks it refreshes are free,
and at urgency as described above. A withdrawn pull-in lowers no debt,
so the limits above are not affected.

An urgent pseudo-channel's close and refresh go ahead of any refresh work of
the other pseudo-channel that is not urgent, and two urgent pseudo-channels
take turns. The time from urgency to the refresh is at most

U = max(tRAS, tCCD + max(tRTP, WL + 2 + tWR)) + tRP + F + tCCD + 17

slots, where F is tRFC in all-bank mode and tRREFD in per-bank mode. In
per-bank mode a single tRREFD suffices because of the ACT hold described
above, and because no REFSB goes to a bank inside its tRFCSB, so a REFSB never
waits for tRFCSB. The last two terms are the controller's own delay. They cover the wait
of tCCD plus two cycles after the banks are blocked, the maintenance candidate
register and the turns of two urgent pseudo-channels. Software must keep U below the shortest
interval that the TEMP table can select. With the reference timing set in
all-bank mode U is 357 slots against a shortest interval of 828 at the rate of
4. In per-bank mode with 16 banks U is 66 slots, which allows rates up to 2
(shortest interval 103) but not 4 (51).

In per-bank mode software must also keep tRFCSB + 2 at most (NUM_BANKS - 1)
times the shortest interval. With the reference timing set and 16 banks the
limit on tRFCSB is 1,543 slots at a rate of 2, above the largest value of the field, and
with 8 banks at a rate of 4 it is 719 slots.

When self-refresh is used, software must also keep max(E - 1, 4) + U at most
``POSTPONE`` times the shortest interval, where E is the larger of tRP and tRFC
in all-bank mode and the larger of tRP and tRFCSB in per-bank mode. The debts
keep rising while the SRE waits for the last refresh or PREA of its entry (see
`Power-down and self-refresh`_), for at most max(E - 1, 4) slots after the
entry last found neither debt positive. A refresh that becomes urgent in that
wait issues at most U slots after a request withdraws the SRE. With the
reference timing set the sum is 654 slots in all-bank mode, below every
interval the TEMP table can select. In per-bank mode it is 201 slots, so a
shortest interval of 103 (16 banks at a rate of 2, 32 banks at a rate of 1,
8 banks at a rate of 4) needs ``POSTPONE`` of 2 or more.

Power-down and self-refresh
---------------------------

The channel is idle when no AXI request is outstanding and no command or data
transfer is in flight. Refresh commands do not end idleness. With
``CTRL.PD_EN`` set, the channel enters power-down (PDE) after ``PD_IDLE``
consecutive idle cycles in which neither pseudo-channel is awake. The count of
these cycles also restarts in every cycle in which a refresh is in progress.

The interval counters keep running in power-down. While ``CTRL.REF_EN`` is 1, a
pseudo-channel is awake when its debt is positive, when its debt is zero and
its interval counter is at or above the interval less L, and at any debt when
the interval is below L, where L = tCKE + tXP + 8 slots. The comparison takes
the interval of the previous cycle. The channel leaves power-down (PDX) when a
request arrives or a pseudo-channel is awake, and the PDX is offered in the
cycle after a pseudo-channel wakes, so tXP after the PDX has passed when the
debt becomes positive. A PDE that has not issued is withdrawn for the same
reasons, and a PDE that issues in the cycle a pseudo-channel wakes is followed
at once by the PDX. Refresh can start while the PDX waits. Banks may stay open
in power-down.

A change of the TEMP code or of ``TEMP_RATE`` in power-down that brings the
interval within L of the counter can still make a debt positive within tXP of
the PDX. Where the interval can change while ``PD_EN`` is set, software must
therefore keep U + L below the shortest interval that the TEMP table can
select. With the reference timing set this sum is 377 slots in all-bank mode
and 86 in per-bank mode with 16 banks.

With ``CTRL.SR_EN`` set, the channel enters self-refresh after ``SR_IDLE``
consecutive idle cycles. It also enters as soon as it is idle while
``CTRL.SR_REQ`` is 1, whatever ``SR_EN``. Before SRE it closes every bank
(PREA to both pseudo-channels) and, while ``CTRL.REF_EN`` is 1, issues
refreshes until neither debt is positive. The entry starts no refresh after
the first cycle in which neither debt is positive and no refresh is in
progress, and the SRE is offered from then on. With ``REF_EN`` at 0 the entry
issues no refresh. A refresh that becomes urgent during the close abandons the
entry, and a PREA that has not issued is withdrawn. The entry is tried again
once the channel is idle.

A debt that rises while the SRE waits does not withdraw it, because the device
refreshes itself and both debts restart at zero after the SRX. The register
rule for self-refresh in `Refresh`_ keeps such a debt within ``POSTPONE``. An
SRE that has not issued when a request arrives, when ``SR_REQ`` is cleared
after it caused the entry, or when ``cattrip`` rises, is withdrawn. The channel
then stays active, or after ``cattrip`` shuts down as given in `Catastrophic
temperature`_. It leaves self-refresh (SRX) when a request arrives, or when
``SR_REQ`` is cleared if ``SR_REQ`` caused the entry. If power-down is active
when self-refresh is due, the channel leaves power-down first.

Both debts and both interval counters are 0 from the cycle after the SRE
appears on ``phy_req``, so ``STATUS.DEBT`` reads 0 in self-refresh. They stay
at 0 after the SRX up to the first cycle in which tXS has passed in both slots
whatever the slot of the SRX, which is cycle floor(tXS/2) + 1 after the SRX,
and from that cycle they run as after init while ``REF_EN`` is 1.

For this rule a read arrives with its AR handshake and a write with its first W
handshake. The SRE can still appear on ``phy_req`` up to the second cycle after
the AR handshake of a read or the first cycle after the W handshake of a write,
and none appears later while the request is outstanding. It can also appear up
to the second cycle after a ``CTRL`` write that clears ``SR_REQ``, and is then
followed by the SRX. The SRE's wait is the time from the cycle after the last
PREA, REF or REFSB of the entry appears on ``phy_req`` to the cycle in which
the SRE would appear. A lone request whose handshake falls in the SRE's wait,
with neither debt positive from the handshake until its column command, meets
these bounds, counted as in `Performance targets`_:

=====================================  ====================================  ====================================
request                                SRE withdrawn                         SRE on ``phy_req``
=====================================  ====================================  ====================================
read, first RVALID                     ceil((G + RL + tRCD)/2) + 10 cycles   ceil((S + RL + tRCD)/2) + 10 cycles
full-line write, WR                    ceil((G + tRCD)/2) + 12 cycles        ceil((S + tRCD)/2) + 12 cycles
partial write, ECC mode, WR            ceil((G + RL + tRCD)/2) + 20 cycles   ceil((S + RL + tRCD)/2) + 20 cycles
=====================================  ====================================  ====================================

G is tRP with ``CTRL.REF_EN`` at 0, and F (tRFC in all-bank mode, tRFCSB in
per-bank mode) with it at 1. S is tCKE + tXS. With the reference timing set and
refresh disabled the bounds are 30, 24 and 40 cycles when the SRE is withdrawn,
and 180, 174 and 190 cycles when it appears.

Clearing ``PD_EN`` or ``SR_EN`` withdraws no entry that has begun. The PDE, or
the close and the SRE of a self-refresh entry, still follows.

``STATUS.POWER`` shows the new state from the cycle in which the PDE or SRE
appears on ``phy_req``, and returns to active in the cycle in which the PDX or
SRX appears. Requests that arrive in either state are accepted and wait for
the exit.

Catastrophic temperature
------------------------

When ``cattrip`` is high in any cycle after reset, the controller shuts the
channel down. ``STATUS.SHUTDOWN`` and the CATTRIP interrupt are set in the next
cycle, and both stay set until reset. Every request whose AR or AW handshake
comes 2 or more cycles after the first cycle with ``cattrip`` high is answered
with SLVERR and does not reach the DRAM. Every request accepted before that
cycle completes normally, including posted writes, whose data is written to the
device. A request accepted in between completes in either way.

Refresh continues while accepted requests drain. When nothing is outstanding
the controller closes every bank (PREA to both pseudo-channels), stops issuing
commands of any kind and sets ``STATUS.SHUT_DONE``. During the close a refresh
starts only when it is urgent, and the urgency abandons the close until the
refresh has issued. No refresh follows the last PREA of the close, and the
debts and interval counters are held from then on, so the debt limits end
there. If the channel is in
power-down or self-refresh with accepted requests pending, it exits to drain
them. If it is in self-refresh with nothing pending, it stays there and sets
``SHUT_DONE`` without issuing a command. If it is in power-down with nothing
pending, it exits, closes the banks and stops.

If ``cattrip`` rises two or more cycles before the last init command would
appear on ``phy_req``, the init sequence stops where it is. An init command is
then carried on ``phy_req`` at the latest in the cycle after the first cycle
with ``cattrip`` high, and none follows. ``INIT_DONE`` stays 0, and
``SHUT_DONE`` is set from the second cycle after ``cattrip`` rises without any
command. If ``cattrip`` rises later, the init completes (``INIT_DONE`` reads 1
from the cycle of its last command), and the shutdown proceeds as after init.

Initialization
--------------

After reset the controller is uninitialized, and every AXI request completes
with SLVERR. Software programs the registers and writes ``CTRL`` with
``ENABLE`` and ``INIT`` set. The init sequence then runs these steps:

#. Hold ``dram_rst_n`` low for ``INIT_RESET`` cycles after the ``CTRL`` write,
   then release it. With w the cycle in which the write completes (its second
   access cycle), ``dram_rst_n`` is first high in cycle w + ``INIT_RESET`` + 2,
   or w + 3 for an ``INIT_RESET`` of 0.
#. Wait until ``phy_ready`` is 1 and then for ``INIT_DELAY`` more cycles.
#. Raise ``cke``. Let r be the first cycle, from the one before ``dram_rst_n``
   rises, in which ``phy_ready`` is 1. ``cke`` is first high in cycle
   r + ``INIT_DELAY`` + 2, or r + 3 for an ``INIT_DELAY`` of 0.
#. Issue PREA to PC0 and then PREA to PC1, the first no earlier than tXP slots
   after the first cycle with ``cke`` high.
#. Issue an MRS for each mode register whose ``MR_EN`` bit is set, in
   ascending order, with ``mr_op`` from ``MR_VAL``, the mode register number in
   ``bank[3:0]`` and tMRD between them.
#. Set ``STATUS.INIT_DONE`` and the INIT_DONE interrupt.

AXI requests are served from the cycle after ``INIT_DONE`` is set. The timing
rules apply to the first traffic commands as to any others, so the first
command after the last MRS keeps tMRD. Refresh starts with ``INIT_DONE`` as
given in `Refresh`_. ECC mode (``CTRL.ECC_EN``) must agree with the ECC mode
that the MR values program in the device, and the controller does not check
this.

ECC
---

In ECC mode each slot word is two codewords of a (72,64) SECDED code. Codeword
k of an atom (k = 0 to 3) is atom data bits 64k + 63 to 64k with check bits
8k + 7 to 8k. Slot word s carries codewords 2s and 2s + 1, with the first in
data bits 63:0 and DM bits 7:0. The code itself is chosen by the
implementation. The testbench device model stores the 16 DM bits of each slot
word with its data and returns them unchanged, so a test sees the code only
through the outcome of a decode:

* A codeword with one flipped bit is corrected. The read returns the corrected
  data with OKAY, and the codeword is counted and logged as CE.
* A codeword with two flipped bits is uncorrectable. The read returns the data
  as read, its line's beats get SLVERR, and the codeword is counted and logged
  as UE.
* A poisoned codeword reads as uncorrectable. A further bit error in a
  poisoned codeword may change that outcome.

A full write encodes the atom from the write data. In ECC mode, a write to an
atom with some but not all of its 32 strobes set needs a read-modify-write. The controller
reads the atom, corrects it, replaces the strobed bytes and writes the whole
atom with new check bits. The read of a read-modify-write is not returned on
AXI.

When that read finds an uncorrectable codeword, the B response has already
been sent, so the event is reported through ``RMW_UE_COUNT``, ``RMW_UE_ADDR``
and the RMW_UE interrupt. A codeword that decoded uncorrectable and is not
completely overwritten by the strobes (all 8 of its bytes) is written back
with the merged data and poisoned check bits. Every other codeword of the atom,
including one that decoded uncorrectable but is completely overwritten, is
merged and encoded normally.

A read that is forwarded from a write (see `Requests that meet`_) returns the
write data and never reports an ECC error.

Errors
------

=================================================  ============================================================
event                                              outcome
=================================================  ============================================================
start address at or above the capacity             DECERR, no DRAM access
request before init done or after shutdown         SLVERR, no DRAM access, zero read data
exclusive access                                   normal access, OKAY
correctable ECC error on a read                    corrected data, OKAY, CE count and log, interrupt
uncorrectable ECC error on a read                  data as read, SLVERR on the line's beats, UE count and log, interrupt
uncorrectable ECC error on an RMW read             poisoned write-back, RMW_UE count and log, interrupt
device or PHY parity report                        count by kind, first capture, interrupt
read data with no read outstanding                 dropped, PHY_ERR count, interrupt
unmapped APB address                               PSLVERR, read zero
locked register write while enabled                ignored, PSLVERR
CATTRIP                                            drain, close pages, stop, status, interrupt
=================================================  ============================================================

The controller never retries a command.

Requests that meet
------------------

Per-line order
~~~~~~~~~~~~~~

Inside a pseudo-channel, requests to the same line are kept in the order in
which they enter the scheduler. Each request waits until the previous request
to its line has issued its last column command before it issues its first one.
The front end enters read and write line requests in AR and AW order on two
independent paths, one request a cycle on each. A read and a write of the same
line that enter one pseudo-channel in the same cycle are ordered read first.
Because of the per-line order, the AXI rules in `Ordering`_ hold. A write is
full for a read when its strobes cover every byte of every atom that the read
needs. The outcome of each collision is the following.

===================================================  ================================================================
requests                                             outcome
===================================================  ================================================================
read after a full write                              the write data, from the write data buffer without DRAM access,
                                                     or from the DRAM after the write when the forward buffer is busy
read after any other write                           waits until the write's last WR has issued, then reads the DRAM
                                                     and returns the written data
write after a read                                   the read returns the old data
write after a write                                  the later write's bytes win
read and write entering in the same cycle            read first, old data
partial ECC write after a queued read                the read issues first and returns the old data, then the RMW
                                                     read, then the write
read after a partial ECC write                       waits for the write's last WR, returns the merged data
partial ECC write after a partial ECC write          the second RMW read follows the first write's last WR and sees
                                                     its data
W beat with no strobe set                            written nowhere, takes no queue entry, counts towards B
RMW read with an uncorrectable codeword              poison as given in `ECC`_, the line's other codewords are kept
===================================================  ================================================================

A read that is forwarded returns the data of the write it follows, even if
that write's data has not yet reached the DRAM. A line's column commands issue
on consecutive column turns of its pseudo-channel, with no command of another
request between them.

Selection order
~~~~~~~~~~~~~~~

Each pseudo-channel is scheduled on its own, and the rules in this section
compare requests of one pseudo-channel. A request is one line: one line of a
read burst, or one W beat with a strobe set. A forwarded read is not a request
here.

A request enters the scheduler in its entry cycle E. Reads of a pseudo-channel
enter in AR handshake order, the lines of a burst in beat order, and writes
enter in W handshake order. An AXI port sees the entry cycle only within
bounds: a read line enters at least 2 cycles after its AR handshake and a write
at least 1 cycle after its W handshake, later when its path is backed up.

The read path waits for the reorder buffer and for the read queue. Every read
beat, a refused one included, takes one of the 64 slots of the reorder buffer
in AR and beat order, and its line request is offered in the cycle after. A
slot is released when its beat leaves for R, and at most 3 beats have left
their slots without having had their R handshake. Counting read beats and R
handshakes from reset, read beat k therefore enters at least 2 cycles after the
R handshake numbered k - 67. While the read queue of its pseudo-channel has
room, it also enters no later than the latest of 2 cycles after its AR
handshake, 1 cycle after the entry of the read line before it, and 1 cycle
after the R handshake numbered k - 64. With a full reorder buffer, E can
therefore come long after the AR handshake.

Request A is older than request B when A entered in an earlier cycle, or in the
same cycle as a read with B a write. Between two reads, and between two writes,
the handshake order therefore decides. Between a read and a write it is known
at the ports only when both paths are idle, as in a directed test.

Column commands to open rows are chosen oldest first. For reads this is
observable as follows. A read is ready in cycle t when all of these hold:

* Its row is open in its bank, given the commands carried on ``phy_req`` up to
  and including cycle t, and the ACT that opened it was carried at least tRCD
  slots earlier.
* Every earlier request to its line has issued its last column command.
* No refresh of its pseudo-channel is urgent.
* Its bank is not owned by an older aged request (see `Age cap`_).

Let A be older than B, both reads of one pseudo-channel. If A is ready in every
cycle from t - P to t and the first column command of B is carried in cycle t,
then the first column command of A was carried in an earlier cycle, with

P = 6 + ceil(max(tRCD, tRTW, WL + 2 + tWTR) / 2) cycles

(13 cycles with the reference timing set). P covers the selection pipeline and
the longest time a chosen column command waits in its candidate register for
the timing rules. Writes are loaded into the staging registers oldest first,
among the writes whose earlier requests to the line have all issued and whose
bank is neither owned by an older aged request nor held for a refresh (from the
start of a refresh sequence on the bank until its REF or REFSB has issued, see
`Refresh`_). A write whose bank is held in this way is passed over. After the
REF or REFSB, until tRFC or tRFCSB has passed, a write to the bank that is not
aged is loaded only when no other write can be loaded. A write to a bank under
refresh therefore never
takes a staging register that a write to another bank waits for, and an aged
write is loaded as soon as the REF or REFSB has issued. The writes that hold a
staging register issue oldest first
among those that are ready. The read and write modes decide between reads and
writes.

Row commands serve the oldest requests that can use the row. For the ACT and
the PRE a read counts only in read mode, a write only in write mode and while
it holds a staging register (or in either mode while its RMW reads are due),
and a request whose bank is owned by an older aged request never counts. The
ACT is offered for the oldest request that counts, whose bank is closed and
whose bank rules (tRP, tRC and the refresh times) allow an ACT within two
cycles, and it opens that request's row. In write mode a write that waits for
a staging register also counts for the ACT, but only in a bank for which no
write that holds a register waits. The offer is kept while only tRRD, tRREFD,
tFAW, the row bus or the ACT hold of an urgent REFSB (see `Refresh`_) hold it
back, so it issues in the first slot that the rules and the hold allow, also
when the mode has changed since it was made. The PRE is offered
for the oldest request that counts whose bank is open to another row, when no
ready request that counts hits that row and no column command to the bank has
been chosen. A write that waits for a staging register or a blocked request
therefore never holds a row open. A row is opened only for a request that
counts as a hit once it is open, apart from the two cases above, and a PRE in
write mode comes from a write that holds a register, which stops the ACTs for
waiting writes to its bank. A bank therefore does not alternate between ACT
and PRE while its requests wait.

For two reads A older than B that need ACTs, if A's bank has allowed an ACT
by its bank rules in every cycle from t - P - ceil(tFAW / 2) to t and B's ACT is carried in cycle t, then
an ACT to A's bank was carried in an earlier cycle of that window, unless A's
bank is owned by an older aged request.

The following are free: the order between reads and writes within the mode
rules, the order between the two pseudo-channels, the placement of a row and
a column command in a slot, the order of a PRE against an ACT of another bank
and the choice of auto-precharge within the page policy.

Age cap
~~~~~~~

A request is aged from cycle E + ``AGE_CAP``. Every request ages at the same
rate, so the aged requests are always the oldest ones, and a bank that holds an
aged request has an aged request as its oldest. That oldest request owns the
bank. Until it has issued its last column command, no other request of the
pseudo-channel issues an ACT, a PRE or a first column command to the bank. Two
kinds of command are exempt:

* The second column command of a line whose first command has issued. It
  always follows on the next column turn.
* The commands of a write that holds a staging register. A write is loaded
  into a staging register only while no older aged request owns its bank, so
  the exempt writes are those loaded before the bank was owned. They are at
  most one per staging register of the pseudo-channel (twelve), and each entered
  before cycle E + ``AGE_CAP`` + 8 of the owner.

When the owner has issued its last column command, the next oldest request of
the bank owns it if it is aged. Apart from the exempt writes, an ACT to an
owned bank therefore opens the owner's row, and a PRE to it closes a row that
the owner does not hit. The rule holds for every command carried on
``phy_req`` from cycle E + ``AGE_CAP`` + 8 of the owner on, and assumes that
``AGE_CAP`` is not changed while the owner waits. The PRE, PREA and refresh
commands of the refresh manager are not bound by it.

Aged requests in different banks do not order each other, but the mode follows
the oldest aged request (see `Other resources`_). An aged request that is the
oldest of its pseudo-channel issues its first column command within a bound.
Let R become aged in cycle a while every request of its pseudo-channel that
entered before it has issued its last column command, with ``CTRL.REF_EN`` at
0. The first column command of R is then carried on ``phy_req`` no later than
cycle a + L, with

=====================================  ===================================================
request                                L in cycles
=====================================  ===================================================
read                                   16 + ceil((X + 2Y + tRP + tRCD + 2 tFAW) / 2)
write                                  the read bound + 16 + ceil((2Y + tRP + tRCD + tFAW
                                       + RL + WL) / 2)
=====================================  ===================================================

where X = max(tRTW, WL + 2 + tWTR) is the turn of the column bus and
Y = max(tRAS, tCCD + max(tRTP, WL + 2 + tWR)) the time to close a bank. With the
reference timing set the bounds are 83 cycles for a read and 160 for a write.
The write term covers the staging registers held by younger writes and, in ECC
mode, their RMW reads. With refresh enabled, each REF or REFSB of the
pseudo-channel adds U slots (see `Refresh`_), except that a REFSB to the bank
of R adds U - tRREFD + tRFCSB slots, because the ACT of R then waits tRFCSB
where an ACT to another bank waits tRREFD. A refresh command counts when it is
carried up to the first column command of R and no earlier than cycle
a - ceil(T / 2), where T is the time for which it keeps the ACT of R out: tRFC
for a REF, tRFCSB for a REFSB to the bank of R and tRREFD for any other REFSB.
A refresh carried shortly before cycle a therefore counts as well. A REFSB
starts on a bank that holds a request only at urgency, when no bank still owed
in the round is free.

The write term is the wait of R for a staging register while younger writes
hold all twelve, followed by the opening of its own row. From cycle a, R is
the oldest request of its pseudo-channel, its line has no earlier request, and
neither an aged request nor a refresh holds its bank, so it is the first write
loaded once a register is released. Write mode is entered and held, because R
is the oldest aged request. In write mode only the writes that hold a register
take column commands, and PREs and ACTs for their rows, so the oldest holder H
is served as the read bound serves an aged read. A younger holder goes ahead of
H only while H cannot issue, and it then issues its own line and releases its
register no later than H would. Only the first release counts, so the number
of holders does not enter the bound:

=====================================  ==========================================  ==================================
step                                   ends with                                   cycles
=====================================  ==========================================  ==================================
H is served                            the first column command of H, an RMW read  the read bound
                                       in ECC mode
H completes                            the last write data of H sent, its          8 + ceil((RL + WL) / 2)
                                       register released and loaded with R
R opens its row                        the first column command of R, an RMW read  8 + ceil((2Y + tRP + tRCD + tFAW)
                                       in ECC mode                                 / 2)
=====================================  ==========================================  ==================================

In ECC mode the WR of H waits RL for the data of its RMW read, and its last
write data leaves WL after the WR. Release, reload, the WDB fetch and the
encode of R take up to 8 cycles. R then owns its bank and is the oldest request
that can issue, but the other eleven holders are exempt. Those that hit the
open row keep it open while they issue. They were all loaded before cycle a, so
their WRs, at most 22, take the column turns from cycle a on and are done
within the read bound, which is at least 31 cycles. The row can be closed
within Y of the last of them, and a row that one of them opened needs at most
tRAS, also within Y. The PRE of R's bank, tRP, the ACT of R within one tFAW
window and tRCD follow, and 8 cycles of selection pipeline and candidate
registers bring the first column command of R to ``phy_req``. The two 8-cycle
terms make the 16 of the write term.

Other resources
~~~~~~~~~~~~~~~

===================================================  ================================================================
case                                                 outcome
===================================================  ================================================================
requests of one AXI ID                               R in AR order per ID, B in AW order
refresh against traffic                              at urgency, new ACTs and new lines to the banks concerned wait,
                                                     and a started line completes first, and in per-bank mode every
                                                     ACT of the pseudo-channel waits from the hold of `Refresh`_ on
TEMP change while refreshes are postponed            new interval from the next cycle, debt kept, limits still hold
CATTRIP against requests in flight                   accepted requests complete, the window of `Catastrophic
                                                     temperature`_ decides for the two cycles at the edge
live register write against traffic                  used from the cycle after the write, by queued requests too,
                                                     except ``TEMP_RATE`` (see `Refresh`_)
locked register write while enabled                  ignored, PSLVERR
``REF_EN`` cleared                                   no refresh issues from the second cycle after the write
interrupt event in the cycle of its W1C write        the bit stays set
aged reads and aged writes both waiting              the mode follows the oldest aged request whose predecessor on
                                                     its line has issued, and is held until that request and at
                                                     least 4 column commands have issued, or until no request of
                                                     that mode can issue
===================================================  ================================================================

The order between the two pseudo-channels, between different lines, between
reads of different IDs and between requests that overlap in time as described
in `Ordering`_ is free.

Registers
---------

Access
~~~~~~

The register file is an APB slave on ``clk`` with a 12-bit address and 32-bit
data. Every register is 32 bits wide and 4-byte aligned. Every transfer has
exactly one wait state. ``PREADY`` is low in the first cycle of the access phase
and high in the second, and ``PRDATA`` and ``PSLVERR`` are driven from flops and
are valid in that second cycle. Outside it all three are low. A read returns the
register value of the first access cycle. ``PSTRB`` and ``PPROT`` are ignored,
and a write always writes the whole register. A write takes effect at the clock
edge that ends its access phase.

The following rules apply to every register:

* Reserved bits read as zero and ignore writes.
* A read or a write of an unmapped address is answered with ``PSLVERR``. The
  read returns zero and the write has no effect.
* An address whose bits 1:0 are not zero is unmapped, even where it falls
  inside the four bytes of a register.
* A write to a read-only register is ignored and answered without error.
* A write to a locked register while ``CTRL.ENABLE`` is 1 is ignored and
  answered with ``PSLVERR``. Locked registers are marked L in the map below.
  ``CTRL.ECC_EN`` is locked in the same way, but because ``CTRL`` also holds
  live bits, a ``CTRL`` write while ``CTRL.ENABLE`` is 1 updates the other bits,
  keeps ``ECC_EN`` and is answered without error.
* ``ENABLE`` is sampled before the write, so one write can both clear
  ``ENABLE`` and leave a locked register writable in the next transfer, and a
  write that sets ``ENABLE`` still writes ``ECC_EN``.

Access types are RO (read-only), RW (read and write) and W1C (write one to
clear).

Register map
~~~~~~~~~~~~

Reset values are those of the default build. ``CONFIG`` and ``MAP0`` depend on
the build parameters, as given in their field tables.

========  ================  ======  ====  ============
offset    name              access  lock  reset
========  ================  ======  ====  ============
0x000     ID                RO            0x5448_0100
0x004     CONFIG            RO            0x080E_2010
0x008     CTRL              RW            0x0000_0008
0x00C     STATUS            RO            0x0000_0000
0x010     INT_STATUS        W1C           0x0000_0000
0x014     INT_ENABLE        RW            0x0000_0000
0x020     TIM0              RW      L     0x0C0C_0610
0x024     TIM1              RW      L     0x1404_281C
0x028     TIM2              RW      L     0x0D0E_0602
0x02C     TIM3              RW      L     0x0507_0704
0x030     TIM4              RW      L     0x0132_0008
0x034     TIM5              RW      L     0x0088_012A
0x038     TIM6              RW      L     0x0000_0CF3
0x040     MAP0              RW      L     0x0000_0900
0x044     MAP1              RW      L     0x0403_0201
0x048     MAP2              RW      L     0x0807_0605
0x04C     MAP3              RW      L     0x0000_0009
0x050     SCHED0            RW            0x0100_0000
0x054     SCHED1            RW            0x0018_040C
0x060     REF_CTRL          RW      L     0x0004_0800
0x064     TEMP_RATE         RW            0x2222_2222
0x070     PD_IDLE           RW            0x0000_0040
0x074     SR_IDLE           RW            0x0000_1000
0x080     INIT_RESET        RW      L     0x0001_4C08
0x084     INIT_DELAY        RW      L     0x0003_3E14
0x088     MR_EN             RW      L     0x0000_0000
0x090     MR_VAL0           RW      L     0x0000_0000
0x094     MR_VAL1           RW      L     0x0000_0000
0x098     MR_VAL2           RW      L     0x0000_0000
0x09C     MR_VAL3           RW      L     0x0000_0000
0x0A0     CE_COUNT          RO            0x0000_0000
0x0A4     CE_ADDR           RO            0x0000_0000
0x0A8     UE_COUNT          RO            0x0000_0000
0x0AC     UE_ADDR           RO            0x0000_0000
0x0B0     RMW_UE_COUNT      RO            0x0000_0000
0x0B4     RMW_UE_ADDR       RO            0x0000_0000
0x0C0     PAR_CA_COUNT      RO            0x0000_0000
0x0C4     PAR_WD_COUNT      RO            0x0000_0000
0x0C8     PAR_RD_COUNT      RO            0x0000_0000
0x0CC     PAR_FIRST         RO            0x0000_0000
0x0D0     PAR_STAMP         RO            0x0000_0000
0x0E0     PHY_ERR           RO            0x0000_0000
========  ================  ======  ====  ============

Every other address in the 4 KB space is unmapped.

Identification and build
~~~~~~~~~~~~~~~~~~~~~~~~

==========  =======  ======  ======  ==================================================
register    bits     field   reset   meaning
==========  =======  ======  ======  ==================================================
ID          31:16    BLOCK   0x5448  block code (ASCII "TH")
ID          15:8     MAJOR   0x01    major version, changes with any register map change
ID          7:0      MINOR   0x00    minor version
CONFIG      5:0      BANKS   16      ``NUM_BANKS``, banks per pseudo-channel
CONFIG      14:8     DEPTH   32      ``QUEUE_DEPTH``, entries per scheduler queue
CONFIG      19:16    ROWS    14      ``ROW_WIDTH``, row address bits
CONFIG      28:24    IDS     8       ``AXI_ID_WIDTH``, AXI ID bits
==========  =======  ======  ======  ==================================================

Control and status
~~~~~~~~~~~~~~~~~~

==========  =====  ==========  ======  ===========================================================
register    bits   field       reset   meaning
==========  =====  ==========  ======  ===========================================================
CTRL        0      ENABLE      0       controller enabled, locked registers read-only
CTRL        1      INIT        0       write 1 starts the init sequence, reads 0
CTRL        2      ECC_EN      0       ECC mode, locked
CTRL        3      REF_EN      1       refresh enabled
CTRL        4      PD_EN       0       automatic power-down enabled
CTRL        5      SR_EN       0       automatic self-refresh enabled
CTRL        6      SR_REQ      0       self-refresh requested by software
STATUS      0      INIT_DONE   0       init sequence complete
STATUS      1      SHUTDOWN    0       CATTRIP seen, sticky until reset
STATUS      2      SHUT_DONE   0       shutdown drain complete and pages closed
STATUS      5:4    POWER       0       power state (0 active, 1 power-down, 2 self-refresh)
STATUS      12:8   DEBT0       0       refresh debt of PC0, two's complement, in commands
STATUS      20:16  DEBT1       0       refresh debt of PC1, two's complement, in commands
==========  =====  ==========  ======  ===========================================================

The init sequence starts when a ``CTRL`` write has ``INIT`` set and leaves
``ENABLE`` at 1, provided that no init sequence has started since reset. A
later ``INIT`` write is ignored. ``ENABLE`` does not gate traffic. AXI requests
are served once ``STATUS.INIT_DONE`` is 1 and until ``STATUS.SHUTDOWN`` is set,
whatever the value of ``ENABLE``. Software clears ``ENABLE`` after
initialization only to change a locked register, and then only while no AXI
request is outstanding and after at least tRFC slots without traffic. The
timing of commands around such a change is otherwise undefined.

``SR_REQ`` is a level. While it is 1 the channel enters self-refresh whenever
it is idle, as given in `Power-down and self-refresh`_.

Interrupts
~~~~~~~~~~

``INT_STATUS`` and ``INT_ENABLE`` share one bit layout, which is the layout of
``thb_irq_t``. A status bit is set by its event whether or not it is enabled,
and is cleared by writing 1 to it. An event in the same cycle as the clearing
write keeps the bit set. For this rule a parity report is an event in the cycle
after its input is high, read data with no read outstanding is an event two
cycles after it arrives, and CATTRIP is an event in the cycle in which
``cattrip`` rises. The ``irq`` output is a register that is set in the
cycle after any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``, and
cleared in the cycle after no such bit remains.

===  ==========  ===============================================================
bit  field       set by
===  ==========  ===============================================================
0    INIT_DONE   init sequence complete
1    CE          correctable ECC error on a read
2    UE          uncorrectable ECC error on a read
3    RMW_UE      uncorrectable ECC error on the read of a read-modify-write
4    PAR_CA      command/address parity report from the device
5    PAR_WD      write-data parity report from the device
6    PAR_RD      read-data parity report from the PHY
7    PHY_ERR     read data arrived with no read outstanding
8    CATTRIP     CATTRIP rose
===  ==========  ===============================================================

Timing
~~~~~~

Every timing field is a count of slots (HBM CK cycles) and must be at least 2.
The reset values are the reference timing set. Smaller values are not checked
by hardware and give undefined results.

========  ======  ======  =====
register  bits    field   reset
========  ======  ======  =====
TIM0      7:0     RL      16
TIM0      15:8    WL      6
TIM0      23:16   TRCD    12
TIM0      31:24   TRP     12
TIM1      7:0     TRAS    28
TIM1      15:8    TRC     40
TIM1      23:16   TRRD    4
TIM1      31:24   TFAW    20
TIM2      7:0     TCCD    2
TIM2      15:8    TWTR    6
TIM2      23:16   TRTW    14
TIM2      31:24   TWR     13
TIM3      7:0     TRTP    4
TIM3      15:8    TRREFD  7
TIM3      23:16   TXP     7
TIM3      31:24   TCKE    5
TIM4      7:0     TMRD    8
TIM4      25:16   TXS     306
TIM5      9:0     TRFC    298
TIM5      25:16   TRFCSB  136
TIM6      15:0    TREFI   3315
========  ======  ======  =====

Address map
~~~~~~~~~~~

The map fields select bits of the line address, which is AXI address bits 31:6
with line address bit 0 at AXI bit 6. Each select field holds a line address
bit number from 0 to 25. Only the low log2(``NUM_BANKS``) bank selects are used.

========  ======  ==========  ==========================  ==============================================
register  bits    field       reset                       meaning
========  ======  ==========  ==========================  ==============================================
MAP0      4:0     PC_BIT      0                           line address bit giving the pseudo-channel
MAP0      12:8    ROW_BASE    5 + log2(NUM_BANKS) (9)     lowest line address bit of the row
MAP0      16      HASH_EN     0                           bank XOR hashing enabled
MAP0      23:20   HASH_BASE   0                           lowest row bit XORed into the bank
MAP1      4:0     COL_BIT0    1                           line column bit 0
MAP1      12:8    COL_BIT1    2                           line column bit 1
MAP1      20:16   COL_BIT2    3                           line column bit 2
MAP1      28:24   COL_BIT3    4                           line column bit 3
MAP2      4:0     BANK_BIT0   5                           bank bit 0
MAP2      12:8    BANK_BIT1   6                           bank bit 1
MAP2      20:16   BANK_BIT2   7                           bank bit 2
MAP2      28:24   BANK_BIT3   8                           bank bit 3
MAP3      4:0     BANK_BIT4   9                           bank bit 4
========  ======  ==========  ==========================  ==============================================

The decoding is given in `Address map and capacity`_.

Scheduler
~~~~~~~~~

========  ======  ========  =====  ===============================================================
register  bits    field     reset  meaning
========  ======  ========  =====  ===============================================================
SCHED0    1:0     PAGE      0      page policy (0 open, 1 closed, 2 adaptive, 3 acts as open)
SCHED0    31:16   AGE_CAP   256    age in cycles at which a request is aged (see `Age cap`_)
SCHED1    6:0     WR_HIGH   12     write queue level that enters write mode
SCHED1    14:8    WR_LOW    4      write queue level that may leave write mode
SCHED1    21:16   WDB_HIGH  24     write data buffer level that enters write mode
========  ======  ========  =====  ===============================================================

Software must keep WR_LOW < WR_HIGH <= min(``QUEUE_DEPTH``, 32) and
1 <= WDB_HIGH <= 32. These registers are live and may be changed at any time.

Refresh and power
~~~~~~~~~~~~~~~~~

==========  ========  ==========  ======  ===============================================================
register    bits      field       reset   meaning
==========  ========  ==========  ======  ===============================================================
REF_CTRL    0         PER_BANK    0       0 all-bank refresh (REF), 1 per-bank refresh (REFSB)
REF_CTRL    11:8      POSTPONE    8       debt at which refresh becomes urgent, 1 to 8 commands
REF_CTRL    19:16     PULL_IN     4       refreshes that may be issued ahead, 0 to 15 commands
TEMP_RATE   4k+2:4k   RATE\ *k*   2       refresh rate for TEMP code *k* (k = 0 to 7)
PD_IDLE     15:0      PD_IDLE     64      idle cycles before power-down entry
SR_IDLE     23:0      SR_IDLE     4096    idle cycles before self-refresh entry
==========  ========  ==========  ======  ===============================================================

A rate field holds 0 for 0.25 times the normal rate, 1 for 0.5, 2 for 1, 3 for
2 and 4 for 4. Values 5 to 7 read back as written and act as 2. The reset table
gives the normal rate for every TEMP code. ``TEMP_RATE``, ``PD_IDLE`` and
``SR_IDLE`` are live.

Initialization
~~~~~~~~~~~~~~

============  ============  ============  =========  ===========================================
register      bits          field         reset      meaning
============  ============  ============  =========  ===========================================
INIT_RESET    23:0          RESET_HOLD    85000      cycles ``dram_rst_n`` is held low (200 us)
INIT_DELAY    23:0          POWER_UP      212500     cycles from ``phy_ready`` to CKE high (500 us)
MR_EN         15:0          MR_EN         0          bit *n* enables the write of mode register *n*
MR_VAL\ *m*   8j+7:8j       MR\ *4m+j*    0          value of mode register 4m + j (j = 0 to 3)
============  ============  ============  =========  ===========================================

Error logs
~~~~~~~~~~

All log registers are read-only and are cleared only by reset. Every count is
16 bits in bits 15:0 and saturates at 0xFFFF.

=============  ======  ============  ===============================================================
register       bits    field         meaning
=============  ======  ============  ===============================================================
CE_COUNT       15:0    COUNT         corrected codewords on reads
CE_ADDR        27:0    ADDR          address of the most recent corrected codeword
UE_COUNT       15:0    COUNT         uncorrectable codewords on reads
UE_ADDR        27:0    ADDR          address of the most recent uncorrectable codeword
RMW_UE_COUNT   15:0    COUNT         read-modify-write reads that found an uncorrectable codeword
RMW_UE_ADDR    27:0    ADDR          address of the most recent such read
PAR_CA_COUNT   15:0    COUNT         command/address parity reports
PAR_WD_COUNT   15:0    COUNT         write-data parity reports
PAR_RD_COUNT   15:0    COUNT         read-data parity reports
PAR_FIRST      0       VALID         a parity report has been captured
PAR_FIRST      5:4     KIND          kind of the first report (1 CA, 2 WD, 3 RD)
PAR_FIRST      9:8     PC            pseudo-channels reporting that kind in that cycle
PAR_STAMP      31:0    STAMP         cycle count since reset at the first report
PHY_ERR        15:0    COUNT         read-data arrivals with no read outstanding
PHY_ERR        17:16   PC            pseudo-channels that have had such an arrival
=============  ======  ============  ===============================================================

Every ``ADDR`` field has the layout of ``thb_err_addr_t``:

=====  ==========  ==================================================
bits   field       meaning
=====  ==========  ==================================================
1:0    CODEWORD    codeword within the atom, 0 to 3
6:2    COL         atom column, line column times 2 plus the atom
21:7   ROW         row
26:22  BANK        bank
27     PC          pseudo-channel
=====  ==========  ==================================================

Counting follows these rules:

* Each codeword counts once. An atom with two corrected codewords adds 2 to
  ``CE_COUNT``, and both pseudo-channels can add in one cycle.
* When several codewords are logged in one cycle, the address kept is that of
  the highest pseudo-channel and, within it, the highest codeword.
* Reads of a read-modify-write are not counted in ``CE_COUNT`` or
  ``UE_COUNT``. A corrected codeword there is corrected silently. An atom with
  any uncorrectable codeword adds 1 to ``RMW_UE_COUNT`` and logs its highest
  uncorrectable codeword.
* ``PHY_ERR`` counts 1 for each cycle and pseudo-channel in which ``rdata``
  carries valid data that belongs to no outstanding read. An atom that
  straddles two cycles therefore counts 2.
* A parity input that is high counts once per cycle per pseudo-channel. The
  first capture is taken in the first cycle with any report, with kind
  priority CA over WD over RD. ``PAR_STAMP`` counts ``clk`` cycles from the
  release of ``rst_n``.
* In non-ECC mode nothing is counted in the ECC logs.

Performance targets
-------------------

The targets are measured at the PHY interface and the AXI port with the
reference timing set, the default build, RREADY and BREADY always high and the
channel active.

==========================  ====================================================  ==================================
target                      measurement                                           limit
==========================  ====================================================  ==================================
streaming utilization       INCR reads of sequential lines over both pseudo-      at least 90%
                            channels, per-bank refresh at the normal rate.
                            Read data slots with ``valid`` high on both
                            pseudo-channels over 2 x the slots of a window of
                            at least 4 tREFI after the first read data
random-read rate            single-atom reads (32 bytes) to random addresses,     at least 95% of
                            each read with its own AXI ID, adaptive paging,       2 x min(1/tRRD, 4/tFAW) per slot
                            refresh off, 64 reads outstanding. ACTs per slot      (0.38 for the reference set)
                            over a window of at least 10,000 slots
earliest-slot ACT           activate-bound patterns (tRRD-bound and               no ACT late
                            tFAW-bound). An ACT is late when an earlier slot
                            existed in which the rules allowed it, given the
                            commands before it, and its request had waited 4
                            cycles since its AR handshake
idle read latency           one read hitting an open row, no other traffic, no    at most ceil(RL/2) + 10 cycles
                            refresh due. Cycles from the AR handshake to the
                            first RVALID
==========================  ====================================================  ==================================

The streaming figure is also reported in all-bank mode, and the idle latency
to a closed bank, which adds ceil(tRCD/2) cycles, is reported beside the
open-row figure.

Write streaming is reported beside the read figure. It is measured like the
streaming target, with INCR writes of full sequential lines over both
pseudo-channels, in non-ECC mode or in ECC mode with every strobe set, and
``wdata`` slots in place of read data slots. The write path sustains a WR in
every cycle on each pseudo-channel for WL up to 12 in either mode, with the
reference values of the other timings. A larger WL lowers the write rate and
leaves the data correct.

A lone write to a closed bank with no other traffic reaches the PHY within the
bounds below, counted from the W handshake of its beat to the cycle in which
``phy_req`` carries the WR. Without refresh the bound holds when no refresh is
due or running. With refresh enabled it holds when the debt of the write's
pseudo-channel is at or below zero from the W handshake until the WR, so the
refresh is neither due nor urgent. The write then waits at most for one pull-in
that was already on the bus. F is tRFC in all-bank mode and tRFCSB in per-bank
mode.

=====================================  ===============================  ===================================
write                                  no refresh due or running        refresh enabled, debt at most zero
=====================================  ===============================  ===================================
full line                              ceil(tRCD/2) + 12 cycles         ceil((F + tRCD)/2) + 12 cycles
partial, ECC mode (RMW read first)     ceil((RL + tRCD)/2) + 20 cycles  ceil((F + RL + tRCD)/2) + 20 cycles
=====================================  ===============================  ===================================

A lone read to a closed bank under the same refresh conditions gives its first
RVALID within ceil((F + RL + tRCD)/2) + 10 cycles of its AR handshake. With the
reference timing set these bounds are 167, 183 and 173 cycles in all-bank mode
and 86, 102 and 92 cycles in per-bank mode. A positive debt is outside these
bounds, because due refreshes to free banks can go ahead of the request, one
F each, until the debt is back at zero.

Model checking
--------------

The per-line ordering protocol and the scheduler's insertion and issue
pipeline are model-checked in Murphi. ``model/run.sh`` builds and runs both
models, and each must finish within five minutes with no error.

=========  ===================================================  ==========================================
model      contents                                             result
=========  ===================================================  ==========================================
order.m    one pseudo-channel, one line of two atoms with two   no error, 3.6 million states, about 1
           codewords each, three requests (reads, full and      minute on 8 threads
           partial writes), two entries per queue, two WDB
           slots, two staging registers, one forward buffer
           entry, ECC on and off. Checks the data of every
           read against the order of insertion, every
           unexpected message and deadlock.
pipe.m     one pseudo-channel, four requests on two lines,      no error, 64,000 states, about 2 minutes
           two entries per queue, cycle by cycle, with the      on 8 threads
           CAM compare at insertion, chain wake-up, ready
           stage, pick stage, candidate register, empty-queue
           bypass, forwarding, same-cycle insertion and
           issue, and a read and a write in one cycle. Checks
           issue order per line, stale entries and that every
           request can complete.
=========  ===================================================  ==========================================

The models leave out the timing rules, refresh, bank state, ACT and PRE
candidates, the age cap and the read and write modes. Any eligible request may
issue in any cycle, which covers every order that FR-FCFS can choose. The
device acts in issue order, which the rules tWTR, tRTW and tCCD guarantee. ECC
errors and poison are not modelled, and the ordering of AXI IDs is outside the
models.

The design must follow these rules, which the models showed to be needed:

* A forward is recorded against its WDB slot in the cycle of the forward
  pulse. Otherwise the release of the slot can arrive first, the slot is
  freed and reused, and the forwarded read returns the data of another write.
* A request whose line has a pending predecessor is never loaded through the
  empty-queue bypass. Otherwise a read into an empty read queue issues ahead of
  older writes to its line that wait in the write queue.
* An entry inserted in the cycle in which its predecessor issues its last
  column command is released by that issue, one cycle later, together with the
  predecessor's other successors. Otherwise it waits for a wake-up that has
  already happened and keeps a pointer to a freed entry.
* A read and a write of one line that enter in the same cycle are compared
  with each other, and the write waits for the read. Otherwise the write can be
  bypassed into the candidate register and issue first.
* The pick skips the entry in the candidate register and every entry that
  issued in the previous cycle. Without either rule a retired entry is loaded
  into the candidate register.
