Lempa-BPOSD interface
=====================

The block has one clock, one synchronous active-low reset, a 64-bit time base,
two AXI4-Stream ports (syndromes in, corrections out), an AXI4-Lite control
port, a write-only AXI4 table port and a level interrupt. Sizes below use the
build parameters N_MAX and M_MAX of the specification.

Ports
-----

===================== ===== ====== ============================================
signal                dir   width  meaning
===================== ===== ====== ============================================
i_clk                 in    1      clock
i_rst_n               in    1      synchronous reset, active low
i_time_base           in    64     time base, +1 per cycle
i_syn_tvalid          in    1      syndrome stream
o_syn_tready          out   1      high except around reset
i_syn_tdata           in    64     header: capture time; then syndrome bits
i_syn_tuser           in    19     header: job ID, frame kind and START;
                                   ignored on the other beats
i_syn_tlast           in    1      last beat of a frame
o_cor_tvalid          out   1      correction stream
i_cor_tready          in    1      must be high whenever a beat is offered
o_cor_tdata           out   64     header or correction bits
o_cor_tuser           out   7      beat index, 0 for the header
o_cor_tlast           out   1      last beat of a packet
i_ctl_*, o_ctl_*      ..    ..     AXI4-Lite, 12-bit address, 32-bit data
i_tbl_*, o_tbl_*      ..    ..     AXI4 write channels, 20-bit address, 64-bit
                                   data, 4-bit ID
o_irq                 out   1      level interrupt
===================== ===== ====== ============================================

The AXI4-Lite port has AW, W, B, AR and R channels without PROT. The table port
has AW (AWID, AWADDR, AWLEN, AWSIZE, AWBURST), W (WDATA, WSTRB, WLAST) and B
(BID, BRESP). Responses are OKAY (0) or SLVERR (2).

Syndrome frames
---------------

A frame is one header beat and SB syndrome beats of the bound bank, with
``SB = ceil(M/64)`` for a hard bank and ``SB = ceil(M/8)`` for a bank with
SOFT set. When the bound bank has ERASE set, ``EB = ceil(N/64)`` erasure beats
follow the syndrome beats, and TLAST is on the last of them.

=============== ============================ ================================
beat            TDATA                        TUSER
=============== ============================ ================================
0               capture time T_c             [15:0] job ID, [16] SOFT_FRAME,
                                             [17] MAP_FRAME, [18] START
1 .. SB, hard   check 64(b-1)+i on bit i     ignored
1 .. SB, soft   check 8(b-1)+k in byte k     ignored
                (bits 8k+7:8k), a signed
                readout value v
SB+1 .. SB+EB   column 64(b-SB-1)+i on bit   ignored
                i, 1 when erased
=============== ============================ ================================

Checks at or above M and columns at or above N are ignored. A soft value v is
an 8-bit two's complement LLR in the units of the priors. Its sign is the
syndrome bit (1 when v < 0) and ``min(|v|, 63)`` its reliability, as the
specification gives.

The length of a frame follows the bank it is bound to. SOFT_FRAME and
MAP_FRAME state the kind of the frame, and a frame whose SOFT_FRAME differs
from the bound bank's SOFT, or whose MAP_FRAME differs from its ERASE, is
rejected as a framing error even when its length is right. The length alone
cannot tell the kinds apart: ``ceil(M/8) = ceil(M/64)`` for M up to 8, and a
hard frame with a map can be as long as a soft frame without one. START marks
the first window of a chain and is allowed only on a frame bound to a bank
with WINDOW set, and a frame with START bound to any other bank is rejected as
a framing error. The admission rules and reason codes are in the
specification.

Correction packets
------------------

A packet is a header beat in the cycle whose expected time (see the
specification) is R, which is the cycle the time base equals R, then
``NB = ceil(N/64)`` data beats on consecutive cycles. A job bound to a bank
with SOFT set adds ``FB = ceil(M/64)`` flip beats after the data beats, so a
packet has ``PB = NB + FB`` beats after its header (FB = 0 for a hard bank).
A job bound to a bank with WINDOW set sends only its commit columns, in
``NB = ceil(NC'/64)`` data beats with ``NC' = min(NC, N)``, and no flip beats.
TUSER carries the beat index (0 for the header, 1 to PB after it) and TLAST is
on beat PB. Data beat b carries column 64(b-1)+i on bit i, and bits of columns
at or above N, or at or above NC' for a window job, are 0. Flip beat NB + b carries the flip of check 64(b-1)+i on
bit i, 1 where the block judged the measurement wrong, and bits of checks at
or above M are 0.

========= ====== ==========================================================
bits      field  meaning
========= ====== ==========================================================
15:0      job    job ID of the frame
18:16     status status code of the specification
19        bank   bank the job was bound to
20        mem    an uncorrectable RAM error stopped part of the job's work
26:21     iter   iterations
35:27     rank   rank
47:36     scored candidates scored, 0 to 2,517
63:48     time   bits 15:0 of the capture time
========= ====== ==========================================================

This layout holds for every bank from release 1.3. Releases 1.0 to 1.2 had a
4-bit status at 19:16, bank at 20, mem at 21, iter at 27:22, a 10-bit rank at
37:28 and a 10-bit scored at 47:38.

**Departure from AXI4-Stream.** Every beat is presented for exactly one cycle,
whatever TREADY is, so that a correction is never late. A beat offered while
i_cor_tready is low is lost. The correction is counted once as an overflow, in the
cycle after its first lost beat, and raises the overflow interrupt, and its remaining beats keep their schedule. A
consumer recognises a damaged packet by a missing beat index, and must discard
any packet whose indices are not 0, 1, .., PB in consecutive cycles. Index 0
always starts a new packet.

Error records
-------------

A record holds the reason code (4 bits), the job ID (16 bits) and a 64-bit
time. Reasons 1 to 7 and 14 (chain) are rejections, 8 and 9 flushes, and 10 to
13 memory errors (10 schedule, 11 dense image, 12 column adjacency, 13 column
store). A
rejection carries the time of its decision beat, and a flush or memory-error
record the time base of the cycle before its flush or act cycle, with the rest
of the rule in the specification. The FIFO holds 16 records. When it is full,
new records are dropped and the overflow flag is set. Records written in one
cycle enter in the order: rejection, then the record of slot 0 (flush or
memory error), then that of slot 1.

Control registers
-----------------

Unused bits read 0 and ignore writes. A write-only register reads 0. WSTRB is ignored (every write is a full
32-bit write). An unmapped address reads 0 with OKAY, and a write to it has no
effect and returns OKAY, as does a write to a read-only register or to
SWITCH_ARM with ARM at 0. A write takes effect in the cycle after both its AW
and W handshakes have completed, and FLUSH pulses in that cycle. A SWITCH_ARM
write with ARM at 1 is the exception: its checks take further cycles, and the
arm is applied in the cycle before BVALID of its response rises (see below). A
read samples the register in its AR handshake cycle.

======= =============== ==== ======== =========================================
offset  name            type reset    fields
======= =============== ==== ======== =========================================
0x000   ID              RO   4C424F44 block identifier
0x004   BUILD           RO   --       [15:0] N_MAX, [31:16] M_MAX
0x008   CTRL            RW   0        [0] ENABLE; [1] FLUSH, write 1 to flush,
                                      reads 0
0x00C   DELAY           RW   3072     [15:0] D
0x010   BANK_STATUS     RO   0x10     [0] ACTIVE, [1] VALID0, [2] VALID1,
                                      [3] PENDING, [4] LOCK0, [5] LOCK1,
                                      [6] FLOOR_VALID
0x014   BANK_CTRL       WO   --       [0] SET_VALID0, [1] SET_VALID1,
                                      [2] CLR_VALID0, [3] CLR_VALID1,
                                      [4] SELECT, [5] SELECT_BANK
0x018   SWITCH_LO       RW   0        boundary B, bits 31:0
0x01C   SWITCH_HI       RW   0        boundary B, bits 63:32
0x020   SWITCH_ARM      WO   --       [0] ARM
0x024   FLOOR_LO        RO   0        floor boundary, bits 31:0, kept
                                      while FLOOR_VALID is 0
0x028   FLOOR_HI        RO   0        floor boundary, bits 63:32, kept
                                      while FLOOR_VALID is 0
0x02C   BUILD2          RO   --       [15:0] N_OSD, [31:16] L_MAX
0x030   IRQ_STATUS      W1C  0        see below
0x034   IRQ_ENABLE      RW   0        same bits as IRQ_STATUS
0x040   ERR_STATUS      RO   0        [4:0] COUNT, [8] OVERFLOW
0x044   ERR_HEAD        RO   0        [15:0] job ID, [19:16] reason
0x048   ERR_TIME_LO     RO   0        record time, bits 31:0
0x04C   ERR_TIME_HI     RO   0        record time, bits 63:32
0x050   ERR_POP         WO   --       any write removes the head record and
                                      clears OVERFLOW when [8] is 1
0x080   ACCEPTED        RO   0        admitted jobs
0x084   REJECTED1..7    RO   0        one counter per reason 1 to 7, at
                                      0x084 + 4 (reason - 1)
0x0A0   RELEASED0..5    RO   0        one counter per status 0 to 5, at
                                      0x0A0 + 4 status
0x0C0   OVERFLOW        RO   0        corrections with a lost beat
0x0C4   HE_ERROR        RO   0        H.e mismatches under status 0 to 3
0x0C8   HE_FALLBACK     RO   0        H.e mismatches under status 4 and 5
0x0CC   TIME_STEP       RO   0        time-base discontinuities
0x0D0   FLUSHED         RO   0        flushed jobs
0x0D4   MEM_CE          RO   0        correctable RAM errors reported
0x0D8   MEM_UE          RO   0        uncorrectable RAM errors reported
0x0DC   REJECTED14      RO   0        frames rejected with reason 14 (chain)
0x0E0   MEM_CE_INFO     RW1C 0        [0] VALID, write 1 to clear; [2:1] RAM,
                                      [3] BANK, [9:4] CHUNK, [16:10] BIT
0x0E4   MEM_CE_ADDR     RO   0        [11:0] word address
0x0E8   MEM_UE_INFO     RW1C 0        [0] VALID, write 1 to clear; [2:1] RAM,
                                      [3] BANK, [9:4] CHUNK
0x0EC   MEM_UE_ADDR     RO   0        [11:0] word address
0x0F0   MEM_INJECT      RW   0        [0] ARM, [1] DONE (RO), [3:2] RAM,
                                      [4] BANK, [10:5] CHUNK, [17:11] BIT0,
                                      [24:18] BIT1, [25] TWO
0x0FC   VERSION         RO   00020000 [15:0] MINOR, [31:16] MAJOR, release
                                      2.0
======= =============== ==== ======== =========================================

LOCK0 and LOCK1 read 1 in each cycle in which the bank is locked.
ERR_HEAD and ERR_TIME read the head record and read 0 when the FIFO is empty.
Counters are 32 bits and wrap.

RAM codes are 0 schedule, 1 dense image, 2 column adjacency and 3 column
store. A capture (MEM_CE_INFO with MEM_CE_ADDR, MEM_UE_INFO with MEM_UE_ADDR)
loads the first event offered to it while VALID is 0, and holds it until
software writes 1 to VALID. That write clears every field of the capture, so
a capture with VALID at 0 reads 0. The word address is the schedule slot, the dense
column, the adjacency word (eight columns) or the column-store word, and the
chunk and BIT follow the specification's numbering.

MEM_INJECT arms the error injection of the specification. A write with ARM at
1 arms it with the fields of the same write and clears DONE. A write with ARM
at 0 disarms it, stores its fields and leaves DONE. ARM reads 1 while armed, and DONE reads 1
after an armed injection was applied, until the next arm. TWO selects a
second flip at BIT1.

IRQ_STATUS bits, each set by its event and cleared by writing 1:

=== ============ ==========================================================
bit name         event
=== ============ ==========================================================
0   REJECT       a frame was rejected
1   OVERFLOW     a correction beat was lost
2   HE_ERROR     an H.e mismatch under status 0 to 3
3   TIME_STEP    a time-base discontinuity
4   ERR_OVF      an error record was dropped
5   SW_DONE      a bank switch retired or completed at a discontinuity
6   SW_CANCEL    a pending switch was cancelled by a discontinuity
7   FLUSH        a job was flushed
8   MEM_CE       a correctable RAM error was reported
9   MEM_UE       an uncorrectable RAM error was reported
=== ============ ==========================================================

The register file takes every event and error record through an input
register. An event in cycle t (for example a rejection at its admission cycle,
a retirement, the flush cycle of a discontinuity, a release in its header
cycle, an H.e result in E, or a lost beat in the cycle after it) therefore
enters
IRQ_STATUS, its counter, ERR_STATUS and the record FIFO at the end of t + 1,
and a read whose AR handshake is in t + 2 or later sees it. o_irq is a flop
loaded from IRQ_STATUS and IRQ_ENABLE, so it is high in the cycle after a
cycle in which a bit is set in both, from t + 3 for an event in t. An event
entering a bit in the same cycle as a write that clears it leaves the bit
set.

Writes that are refused return SLVERR and change nothing:

* DELAY while a switch is pending. Every value of the 16-bit field, up to
  65,535, is accepted otherwise.
* BANK_CTRL with SELECT while ENABLE is 1, a slot is busy or a switch is
  pending. The other bits of the same write still take effect.
* SWITCH_ARM while a switch is pending, while the inactive bank is not valid,
  with B not later than the expected time of the cycle the arm is applied, or
  when that cycle is a discontinuity or the flush cycle after one. The arm is
  applied in the cycle before BVALID of its write response rises.

D is sampled at each frame's decision beat, so a DELAY write changes only
frames decided after it.

Table port
----------

Every table is an array of 64-bit words and is written in whole units. The
layout and small builds keep the map of release 1.4, in which each bank is
64 KiB of byte addresses, address bit 16 selects the bank and bits 19:17 must
be 0. The full build has 256 KiB banks, address bit 18 selects the bank and
bit 19 must be 0.

=================== ================ ============ =========================== ====================
offset, full build  offset, others   table        words                       unit (words)
=================== ================ ============ =========================== ====================
0x00000             0x0000           PARAM        5 (PARAM to PARAM5)         1
0x00800             0x8000           ALPHA        4                           1
0x01000             0x1000           PRIOR        N_MAX / 8                   1
0x08000             0x2000           ADJ          N_MAX                       8
0x10000             0x3000           SCHED        L_MAX x SCHED_SLOT_WORDS    4
0x20000             0x4000           DENSE        N_MAX x DENSE_UNIT          DENSE_UNIT
=================== ================ ============ =========================== ====================

with ``DENSE_UNIT = ceil(M_MAX/64)``, ``SW = ceil(S/64)`` where
``S = (2 log2(M_MAX) - 1) M_MAX / 2`` is the number of network switches,
``BW = ceil(M_MAX (1 + XW) / 64)`` the words of the bank fields, with
``XW = max(1, log2(N_MAX / M_MAX))`` the width of a bank's column index, and
``SCHED_SLOT_WORDS`` equal to ``SW + BW`` rounded up to a multiple of 4.

====== ===== ==== === ==== ============ =================
build  S     SW   XW  BW   slot words   DENSE_UNIT
====== ===== ==== === ==== ============ =================
full   1920  30   4   20   52           4
layout 352   6    1   2    8            1
small  144   3    2   2    8            1
====== ===== ==== === ==== ============ =================

A burst is accepted when AWBURST is INCR, AWSIZE is 3, it starts on a unit
boundary, covers whole units, stays inside one table and the bank is not
locked. Otherwise every beat is accepted and dropped and BRESP is SLVERR. A
unit in which any beat has a WSTRB other than all ones is not written, and the
burst's BRESP is SLVERR, while its other units are written. One burst is taken
at a time. The next AW is accepted after the B handshake, and BVALID rises two
cycles after the last beat, when every unit write has taken effect.

A bank whose lock starts while a burst into it is in progress still receives
that burst, because the lock is checked at the AW handshake. Software must wait
for every response before marking a bank valid or arming a switch, as the
specification requires.

PARAM
~~~~~

======== ============================================================
bits     field
======== ============================================================
12:0     N, 1 to N_MAX
25:16    M, 1 to M_MAX
38:32    L, schedule length, 1 to L_MAX
44:40    alpha, 0 to 16
53:48    I, iterations, 1 to 32
60:56    lambda, 0 to 16
======== ============================================================

A PARAM word with a field out of range is not written and gets SLVERR. Bits
outside the fields are ignored. N and L took bits 9:0 and 35:32 before
release 2.0, and the bits they gained were ignored then, so software that
wrote them as zero is unaffected.

PARAM2
~~~~~~

Word 1 of the PARAM table (offset 0x0008) holds the fields of release 1.2.
Every value of its fields is valid, and bits outside them are ignored.

======== ========== ======================================================
bits     field      meaning
======== ========== ======================================================
0        ERASE      frames bound to the bank carry an erasure map
1        ASCHED     variable pass k scales by entry k of the ALPHA table
15:8     ERASE_LLR  prior of an erased column, 8-bit two's complement
======== ========== ======================================================

Reset clears PARAM2 in both banks, and software that never writes it gets the
decoding of release 1.1.

PARAM3
~~~~~~

Word 2 of the PARAM table (offset 0x0010) holds the fields of release 1.3.
Bits outside the fields are ignored, so software written for release 1.2,
which never writes this word, turns neither feature on.

======== ========== ======================================================
bits     field      meaning
======== ========== ======================================================
0        SOFT       frames carry one soft byte per check, and packets carry
                    flip beats
1        OSD_E      the exhaustive sweep of order ORDER replaces OSD-CS
2        CLUSTER    cluster-local OSD on the OSD-CS candidates (release 1.4)
3        WINDOW     a window bank (release 2.0)
10:8     ORDER      order w of the exhaustive sweep, 0 to 4
14:12    LAYERS     layer count less one, 0 (flooding) to 7 (release 1.4)
======== ========== ======================================================

A PARAM3 word with ORDER above 4, with both OSD_E and CLUSTER set, or with
both SOFT and WINDOW set, is not written and gets SLVERR, like a PARAM word out
of range, and the bank keeps its PARAM3. ORDER is ignored while OSD_E is
clear. Reset clears PARAM3 in both banks. Software written for release 1.3
leaves bits 2, 3 and 14:12 at 0 and so turns no later feature on.

PARAM4
~~~~~~

Word 3 of the PARAM table (offset 0x0018) holds the layer boundaries of a
layered bank, seven 9-bit check indices. The specification gives the layers
they define.

======== ========== ======================================================
bits     field      meaning
======== ========== ======================================================
8:0      B1         first check of layer 1
17:9     B2         first check of layer 2
26:18    B3         first check of layer 3
35:27    B4         first check of layer 4
44:36    B5         first check of layer 5
53:45    B6         first check of layer 6
62:54    B7         first check of layer 7
======== ========== ======================================================

A PARAM4 word in which a boundary is below the one before it (B(g+1) < Bg for
some g from 1 to 6) is not written and gets SLVERR, and the bank keeps its
PARAM4. Every boundary is checked, also those that the bank's LAYERS does not
use. Bit 63 is ignored. Reset clears PARAM4 in both banks, which puts every
check of a layered bank in its last layer.

PARAM5
~~~~~~

Word 4 of the PARAM table (offset 0x0020) holds the window fields of a bank
with WINDOW set. It is read only on such a bank.

======== ========== ======================================================
bits     field      meaning
======== ========== ======================================================
12:0     NC         commit columns, 1 to N_MAX
24:16    SH         shift rows of the carry, 0 to M_MAX
======== ========== ======================================================

A PARAM5 word with NC of 0 or above N_MAX, or SH above M_MAX, is not written
and gets SLVERR, and the bank keeps its PARAM5. Bits outside the fields are
ignored. Reset sets NC = N_MAX and SH = 0 in both banks, so a window bank
marked valid without a PARAM5 write sends every column and keeps its carry
unshifted. Software writes PARAM5 before it marks a window bank valid.

ALPHA
~~~~~

Word w carries alpha_8w to alpha_8w+7, alpha_8w+k in bits 8k+7:8k as an
unsigned byte from 0 to 16. A word with a byte above 16 is not written and
gets SLVERR, like a PARAM word out of range. The table is read only when
ASCHED is set, and a bank that sets ASCHED must have all four words written
before it is marked valid. Entries at or above the bank's I are never used.

PRIOR
~~~~~

Word w carries the priors of columns 8w to 8w+7, column 8w+k in bits
8k+7:8k, as 8-bit two's complement.

ADJ
~~~

Word c describes column c: six 10-bit fields, field f in bits 10f+9:10f, each
``{valid[9], row[8:0]}``. The valid fields list the checks of column c in any
order. A unit is eight columns.

DENSE
~~~~~

Column c occupies words ``c DENSE_UNIT`` to ``c DENSE_UNIT + DENSE_UNIT - 1``.
Bit i of word d of the column is row 64d + i.

SCHED
~~~~~

Slot s (0 to L_MAX - 1) occupies words ``s SCHED_SLOT_WORDS`` onward, read as
one bit vector in which bit k is bit k mod 64 of word k / 64. Bits 0 to S - 1
are the switch settings, and from bit 64 SW the bank fields. Variable-node bank
p (0 to M_MAX - 1) holds the columns j with ``j mod M_MAX = p``, column j at
index ``j div M_MAX``. Its field of 1 + XW bits starts at bit
``64 SW + (1 + XW) p``: the lowest bit is its valid bit and the XW bits above
it, least significant first, the index of the column it sends and receives in
the slot. The remaining bits are ignored. On the layout build this keeps the
bit positions of release 1.4, where bank p held columns 2p and 2p + 1.

The network connects P = M_MAX bank ports to P lane ports (lane l is check l).
It is a Beneš network B(P) of 2x2 switches, defined recursively:

* B(2) is one switch. Its stage 0 holds it.
* B(P) has a first stage of P/2 switches, then an upper B(P/2) and a lower
  B(P/2), then a last stage of P/2 switches, ``2 log2(P) - 1`` stages in all.
* First-stage switch i takes bank ports 2i (input 0) and 2i + 1 (input 1). Its
  output 0 goes to input i of the upper subnetwork, and output 1 to input i of
  the lower subnetwork.
* Last-stage switch i takes output i of the upper subnetwork (input 0) and
  output i of the lower subnetwork (input 1). Its output 0 drives lane port 2i
  and output 1 lane port 2i + 1.
* Stage t of B(P) for 0 < t < 2 log2(P) - 2 is stage t - 1 of the upper
  subnetwork (switches 0 to P/4 - 1) followed by stage t - 1 of the lower
  subnetwork (switches P/4 to P/2 - 1).
* Switch i of stage t is setting bit ``k = t P/2 + i``. A setting of 0 passes
  input 0 to output 0 and input 1 to output 1, and 1 crosses them.
* Inside a subnetwork, its input k and output k take the place of bank port k
  and lane port k in these rules.

In the check pass a slot carries data from banks to lanes. In the variable pass
the same settings carry data from lanes back to banks, which realizes the
inverse permutation. The valid bit travels through the network with the data.
A lane that receives an invalid bank does nothing in that slot in either pass,
and a bank whose valid bit is 0 ignores what comes back to it. A slot is
correct when every valid bank p is routed to a
lane l with an edge between check l and the selected column. The schedule of a
bank is correct when its slots 0 to L - 1 hold every edge of H exactly once.
A lane has at most L_MAX edges (its row weight) and a bank at most
``6 N_MAX / M_MAX = L_MAX`` (column weight 6), so by König's theorem every
admissible H has a schedule of ``max(row weight, bank degree)`` slots, at most
L_MAX. The block does not check the schedule, and
a bank whose schedule is not correct gives undefined BP results.

Requests that meet
------------------

========================================= =====================================
case                                      outcome
========================================= =====================================
table write to a locked bank              SLVERR, nothing written
lock starts during an accepted burst      the burst completes
DELAY write while a switch is pending     SLVERR, no change
DELAY write at a frame's decision beat    the frame uses the old D
arm while a switch is pending             SLVERR
counter read in the cycle it increments   returns the old value (the
                                          increment enters at the end of
                                          the cycle after the event)
two records in one cycle                  both enter, in the fixed order
IRQ event and W1C on one bit, one cycle   bit stays set
header due in a discontinuity's flush     cannot meet, that cycle has no
cycle                                     expected time, so no header is sent
header and software flush in one cycle    the header was committed a cycle
                                          earlier, the packet and check
                                          complete, no record
cutoff and flush in one cycle             flush wins, the job gets a record
flush after a header was sent             packet and check complete, no record
ERR_POP and a record, FIFO full           the pop frees an entry, the record
                                          enters, nothing is dropped
ERR_POP with bit 8 and a dropped record   OVERFLOW stays set
in one cycle
read in the cycle a write takes effect    returns the value before the write
two releases                              cannot meet, the collision check
                                          keeps packets apart
table write and a read of the same bank   cannot meet, a bank in use is locked
SET_VALIDn and CLR_VALIDn in one write    clear wins, the bank is invalid
arm applied in a discontinuity's flush    refused (SLVERR)
cycle
transfer in the first cycle of reset      taken, then cleared with the logic
                                          in the next cycle, no response
transfer offered in the first cycle       taken in the second cycle after
after reset                               reset
event flop loaded in a flush cycle for a  the flushed job or resolved switch
job or switch that the flush removes      has no event in the next cycle
arm applied in a discontinuity cycle      refused (SLVERR)
injection arm and a stored RAM write in   the write is not injected, the next
the cycle the arm takes effect            covering write is
injection arm in the cycle an injection   the new arm holds, with its fields,
is applied                                and DONE reads 0
two injected RAM writes in one cycle      cannot meet, the table port and the
                                          column store never select the same
                                          RAM
capture clear and an event in one cycle   the event is captured
memory records of both slots in one cycle both enter, slot 0 first
PARAM to PARAM5 write while a frame       only to a frame bound to the old
bound to the bank is in the ingress       bank of a retired switch, which is
                                          unlocked. Such a frame is late, and
                                          a write that changes its length or
                                          the kind its bank expects (SOFT,
                                          ERASE) can make its reason framing
                                          (3) instead of late (6). LAYERS,
                                          CLUSTER and PARAM4 change neither,
                                          so such a frame stays late
START frame admitted in a flush cycle     admitted, and the chain is valid
                                          after the cycle
window frame without START admitted in    rejected with reason 14, because
the flush cycle of a software flush       the flush breaks the chain first
UE voiding a window job's check and a     the chain stays valid, and the START
START admission in one cycle              job takes K, cleared, a cycle later
window job cut off before its             released with the hard decision of
predecessor's check ends                  ep, takes K after its release
========================================= =====================================
