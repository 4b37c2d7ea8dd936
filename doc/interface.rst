=====================================
Sambalpur-INR Interface Specification
=====================================

1  Overview
===========

Sambalpur-INR is an in-network reduction engine that is placed beside the
forwarding pipeline of a switch. The workers of a training job, and at upper
levels the engines below, are the children of a reduction group. Each child
sends one contribution per gradient
chunk, and the engine combines the contributions of every child with sum, min
or max over FP32, BF16, FP16, FP8 or INT32 values. At the root of a job's tree
the result is sent down once to a multicast group. At an inner node the partial
result is sent up to the parent engine, and the parent's result is sent down
when it arrives.

Packets enter on ``STREAMS`` AXI4-Streams (one or two) and results leave on as
many. The first beat of every packet carries the aggregation header. Commands,
counters, fault records and configuration are reached through a 32-bit
AXI4-Lite port, and one level interrupt reports events.

The engine holds ``SLOTS`` aggregation slots of 2 KiB and ``GROUPS`` reduction
groups of up to ``MAX_CHILDREN`` children. A slot holds one chunk of one group
from the chunk's first contribution until every child has proved that it
received the result. Ingress never waits for a slot. A contribution that finds
none is dropped and counted, so a parent's result can never queue behind
contributions that wait for it. Groups are created, changed and retired by
commands while the other groups run, and every change to a live group takes
effect through an epoch flip.

The block has one clock (``clk``, near 384 MHz) and one asynchronous
active-low reset (``rst_n``). Its structure is shown below.

::

                  +----------------------------------------------------------+
    s_axis ------>| ingress parser ---> slot-op pipeline                     |
    (STREAMS,     | and checker         G  group table                       |
     src port,    | (one per stream)    A  window map, free list, quotas     |
     length)      |       |             T  contribution tracker              |
                  |       |               ^              |                   |
                  |       v               | spawned and  | decision          |
                  |  payload FIFO         | background   v                   |
                  |  (one per stream)     |                                  |
                  |       +---------> accumulator (DP_LANES lanes, RMW)      |
                  |                        ^    |                            |
                  |                        |    v                            |
                  |            aggregation buffer (4 banks, SECDED)          |
                  |                             |                            |
                  |  reliability unit ---> result builder ---> egress WRR -->|---> m_axis
                  |  (deadlines, copies)   (packet buffers)                  |    (STREAMS,
                  |                                                          |     dest,
                  |                                                          |     length)
    s_axil <----->| register block <---> command engine, counters, events -->|---> irq
                  +----------------------------------------------------------+

Every change to group or slot state is an op in one ordered pipeline with
three stages: group table (G), slot allocator (A) and contribution tracker
(T). Ops are ingress headers, ops spawned by earlier ops (receipt acks,
releases, "sent" ops, poison), and background ops (expiries, command ops and
walks). Every op sees the effect of every op issued before it. The payload of
an accepted packet follows its header decision through a read-modify-write
accumulator over the aggregation buffer.


2  Configuration
================

2.1  Build Parameters
---------------------

A build is chosen by six defines. They fill the configuration struct
``sbr_pkg::sbr_cfg_t``, which is the ``CFG`` parameter of ``sbr_top``. Without
defines the build has the full size. The fields and their ranges are listed
below.

============  ==================  =======  =========================
Field         Define              Default  Range
============  ==================  =======  =========================
SLOTS         SBR_SLOTS           1024     64 to 1024, power of two
GROUPS        SBR_GROUPS          1024     16 to 1024, power of two
MAX_CHILDREN  SBR_MAX_CHILDREN    64       4 to 64
STREAM_BITS   SBR_STREAM_BITS     1024     512 or 1024
MAX_WINDOW    SBR_MAX_WINDOW      16       2 to 16, power of two
STREAMS       SBR_STREAMS         1        1 or 2
============  ==================  =======  =========================

2.2  Derived Values
-------------------

The values below follow from the build parameters.

===========  =====================  =========  =========================
Name         Formula                1024 bits  512 bits
===========  =====================  =========  =========================
BEAT_BYTES   STREAM_BITS / 8        128        64
LANES        STREAM_BITS / 16       64         32
ROWS         8192 / STREAM_BITS     8          16
row width    LANES x 39 bits        2496       1248
===========  =====================  =========  =========================

A slot is ``ROWS`` buffer rows. A row holds ``LANES`` FP32 words, each with 7
SECDED check bits. The largest payload (1,024 bytes) fills exactly ``ROWS``
beats. The largest FP8 payload (512 bytes) fills the same ``ROWS`` rows in
``ROWS / 2`` beats. Slot and group numbers are 10 bits wide in registers and
event records in every build. A smaller build uses the low bits and reads the
others as zero.

The accumulator and the buffer work on datapath rows. At one stream a
datapath row is one row. At two streams it is a double row, rows ``2k`` and
``2k + 1`` of one slot side by side, so the datapath takes two rows per cycle
(section 20.2). The values that follow from ``STREAMS`` are listed below.

==============  =================  =========  ================
Name            Formula            1 stream   2 streams
==============  =================  =========  ================
datapath row    STREAMS rows       row k      rows 2k, 2k + 1
DP_LANES        LANES x STREAMS    LANES      2 x LANES
DP_ROWS         ROWS / STREAMS     ROWS       ROWS / 2
packet buffers  -                  3          5
==============  =================  =========  ================

``DP_LANES`` is the number of lanes of a datapath row and of a buffer word,
and ``DP_ROWS`` the number of datapath rows of a slot. The packet buffers hold
the packets that the result builder has read and that wait for or leave on
egress.


3  Ports
========

The ports of ``sbr_top`` are listed below. Every port is synchronous to
``clk`` except ``rst_n``. Every ``s_axis_*`` and ``m_axis_*`` signal is a
packed vector with one element per stream, stream index outermost (for
example ``s_axis_tdata[STREAMS-1:0][STREAM_BITS-1:0]``), and element *s*
belongs to stream *s*. At ``STREAMS = 1`` each such port is one stream's
signal, so a one-stream build has the ports of release 1.0 bit for bit.

====================  =====  ======================  ===========================================
Port                  Dir    Width                   Description
====================  =====  ======================  ===========================================
clk                   in     1                       clock
rst_n                 in     1                       asynchronous reset, active low
s_axis_tdata          in     STREAMS x STREAM_BITS   ingress data
s_axis_tkeep          in     STREAMS x BEAT_BYTES    byte enables, not checked
s_axis_tvalid         in     STREAMS
s_axis_tready         out    STREAMS
s_axis_tlast          in     STREAMS
s_axis_tuser          in     STREAMS x 19            source port and length (section 4.1)
m_axis_tdata          out    STREAMS x STREAM_BITS   egress data
m_axis_tkeep          out    STREAMS x BEAT_BYTES    byte enables
m_axis_tvalid         out    STREAMS
m_axis_tready         in     STREAMS
m_axis_tlast          out    STREAMS
m_axis_tuser          out    STREAMS x 28            destination and length (section 4.4)
s_axil_awaddr         in     12                      byte address
s_axil_awprot         in     3                       ignored
s_axil_awvalid        in     1
s_axil_awready        out    1
s_axil_wdata          in     32
s_axil_wstrb          in     4                       byte enables of RW registers
s_axil_wvalid         in     1
s_axil_wready         out    1
s_axil_bresp          out    2                       OKAY, or SLVERR from CMD_PUSH
s_axil_bvalid         out    1
s_axil_bready         in     1
s_axil_araddr         in     12                      byte address
s_axil_arprot         in     3                       ignored
s_axil_arvalid        in     1
s_axil_arready        out    1
s_axil_rdata          out    32
s_axil_rresp          out    2                       always OKAY
s_axil_rvalid         out    1
s_axil_rready         in     1
irq                   out    1                       level, active high
====================  =====  ======================  ===========================================

Every ingress and egress stream follows AXI4-Stream on its own. On each
egress stream the data, keep, last and user signals stay stable while its
``m_axis_tvalid`` is high and its ``m_axis_tready`` is low. The AXI4-Lite
port handles one write and one read at a time. Address bits 1:0 are ignored,
and accesses to addresses outside the register map (section 13) read 0, are
ignored when written, and answer OKAY.


4  Packet Format
================

4.1  Ingress Framing
--------------------

A packet is one header beat followed by ``P = ceil(length / BEAT_BYTES)``
payload beats. The header is ``tdata[127:0]`` of the first beat, and the rest
of that beat is ignored. ``s_axis_tuser`` is sampled on the header beat only.
Its layout is given below.

=======  ========  =================================================
Bits     Field     Meaning
=======  ========  =================================================
18:11    src_port  switch port the packet came from
10:0     length    payload bytes, not counting the header beat
=======  ========  =================================================

``s_axis_tkeep`` is not checked. The declared length decides how many payload
beats the packet has, and ``tlast`` must be on beat ``P`` (section 10.1).

4.2  Aggregation Header
-----------------------

The header layout is the same on ingress and egress. Bit positions are those
of ``tdata``.

=======  =========  =====  ===============================================================
Bits     Field      Width  Values
=======  =========  =====  ===============================================================
3:0      version    4      1
7:4      opcode     4      0 SUM, 1 MIN, 2 MAX
11:8     dtype      4      0 FP32, 1 BF16, 2 FP16, 3 INT32, 4 FP8 E4M3, 5 FP8 E5M2
12       R          1      result going down from a parent
13       T          1      retransmission by a worker, copy or re-send by an engine
14       N          1      notification, set only by an engine
15       reserved   1      0
31:16    group      16     reduction group
47:32    epoch      16     group configuration the packet belongs to
79:48    seq        32     chunk sequence number
87:80    child      8      sender's child index at the receiving engine
95:88    status     8      notification reason (section 6.4), 0 otherwise
127:96   reserved   32     0 when sent, ignored on input
=======  =========  =====  ===============================================================

A group number, epoch and chunk sequence are the same at every engine of one
job's tree. The element size is 4 bytes for FP32 and INT32, 2 bytes for
BF16 and FP16, and 1 byte for FP8 E4M3 and E5M2, which are the OCP 8-bit
floating-point formats (section 7).

4.3  Payload and Lane Mapping
-----------------------------

Payload byte *b* of a packet is byte ``b mod BEAT_BYTES`` of payload beat
``b / BEAT_BYTES``. Elements are little-endian and packed from byte 0.
Payload beat *k* updates buffer row *k* of the slot, except for FP8, where one
beat carries two rows. The mapping of elements to buffer rows and accumulator
lanes is given below.

============  ============================================  ======================
Type          Element i of payload beat k                   Row and lane
============  ============================================  ======================
FP32, INT32   tdata[32i+31:32i], i below LANES/2            row k, lane i
BF16, FP16    tdata[16i+15:16i], i below LANES              row k, lane i
FP8           tdata[8i+7:8i], i below LANES (low half)      row 2k, lane i
FP8           tdata[8i+7:8i], i from LANES (high half)      row 2k+1, lane i-LANES
============  ============================================  ======================

Element *e* of a chunk is therefore in row ``e / LANES`` and lane
``e mod LANES`` for the 16-bit and FP8 types, and in row ``e / (LANES/2)`` and
lane ``e mod (LANES/2)`` for the 32-bit types. An FP8 packet of *n* bytes has
``ceil(n / LANES)`` rows and ``ceil(n / BEAT_BYTES)`` payload beats, so the
high half of its last beat carries no row when the row count is odd. Results
are packed with the same mapping. Lanes and bytes past the declared length
take part in no result.

4.4  Egress Framing
-------------------

A packet sent on ``m_axis`` is one header beat followed by ``P`` payload beats,
with ``tlast`` on the last beat. ``m_axis_tuser`` is constant over the packet.
Its layout is given below.

=======  ======  =========================================================
Bits     Field   Meaning
=======  ======  =========================================================
27       mcast   1: dest is a multicast group number. 0: dest is a port
26:11    dest    multicast group number, or port in bits 18:11 with 26:19 zero
10:0     length  payload bytes, 0 for a notification
=======  ======  =========================================================

The header beat has ``tkeep`` all ones and ``tdata`` zero above bit 127. A
payload beat has ``tkeep`` set for the bytes within the length, which is every
byte except possibly in the last beat. Bytes whose ``tkeep`` is low are
driven as zero. Once a packet's header beat is valid, ``m_axis_tvalid`` stays
high until its last beat has been accepted.


5  Groups
=========

5.1  Group Configuration
------------------------

Each group has an active and a pending copy of its configuration. A create
writes the active copy, and a modify writes the pending copy, which becomes
active at the epoch flip. The fields come from the command staging registers
(section 12.2) and are listed below.

===============  ==========  ==================  ==============================================
Field            Word bits   Range               Meaning
===============  ==========  ==================  ==============================================
epoch            CMD1 15:0   any                 epoch every packet of the group must carry
children         CMD1 22:16  1 to MAX_CHILDREN   number of children, indices 0 to children-1
window log2      CMD1 26:24  W <= MAX_WINDOW     window ``W = 1 << x`` in chunks
is_root          CMD1 27     0 or 1              1 at the root of the tree
child_order      CMD1 28     0 or 1              1 sums floating-point chunks in child order
                                                 (section 19)
parent_port      CMD2 7:0    any                 port of the parent engine (inner groups)
up_child         CMD2 13:8   0 to 63             this engine's child index at its parent
mcast_group      CMD2 31:16  any                 multicast group for results and notifications
acc_timeout      CMD3 15:0   0 to 65535 ticks    ACCUM and HOLD timeout (section 8.5)
wait_timeout     CMD3 31:16  0 to 65535 ticks    WAIT_PARENT timeout
resend_interval  CMD4 15:0   0 to 65535 ticks    least time between two upward re-sends
quota            CMD4 26:16  0 to 2047 slots     most slots the group may own
===============  ==========  ==================  ==============================================

A tick is ``TICK_DIV`` (256) cycles. The quota is kept across a modify and
changed only by create and set quota. At an inner group, ``wait_timeout``
must exceed the longest time the parent can take to complete a chunk after
this engine's partial has left, which is the parent's ``acc_timeout`` plus,
at an inner parent, its own ``wait_timeout``. Otherwise the children below
this engine can see an abort while the parent's other children receive a
result.

5.2  Group States
-----------------

A group is in one of the four states below. ``GRP_STATUS`` (section 13) shows
the state of the group selected by ``COUNTER_GROUP``.

=========  ====================================================================
State      Behaviour
=========  ====================================================================
FREE       Every packet of the group is dropped (GROUP_FREE).
ACTIVE     Chunks are allocated and reduced.
DRAINING   A modify or retire is running. No slot is allocated, and chunks that
           already own a slot finish or time out.
ABORTING   An abort is running. Every packet of the group is dropped
           (GROUP_ABORTING), and the group's slots are released.
=========  ====================================================================

A group's used count is the number of slots it owns. A slot is allocated only
while the group is ACTIVE and its used count is below its quota.


6  Reduction
============

6.1  Contributions
------------------

A contribution is a packet with R clear from child *c* of group *g* for chunk
*S*. The engine maps *S* to a slot through the group's window map (section
8.1). The first contribution of a chunk allocates a free slot, its values are
stored as the running result, and its operation, data type and length become
those of the chunk. Every further contribution from a child that has not yet
contributed is combined with the stored values, in the order in which the
header beats were accepted on ``s_axis`` (across two streams as in section
20.1), or in child order for an ordered chunk of a child-order group (section
19). A contribution whose operation, data type or length differs from the
chunk's is dropped (MISMATCH). The chunk is complete when each child 0 to
``children - 1`` has contributed exactly once. A group with one child
completes a chunk at its first contribution.

6.2  Results
------------

At a root group the completed chunk is narrowed to its data type and sent
down to ``mcast_group`` as a downward result. At an inner group it is sent up
to ``parent_port`` as an upward partial, and the slot waits for the parent's
result. The parent's result, a packet with R set for the same chunk,
overwrites the slot and is then sent down to ``mcast_group`` in the same way.
A result leaves only after every row of it has been written and read back
with its check bits verified, and only after the framing of the packet that
completed the chunk has been checked.

6.3  Receipt
------------

The engine relies on one rule of the worker protocol: a worker sends chunk
``S + W`` only after it has received the result of chunk *S*. The
contribution for ``S + W`` from child *c* therefore proves that *c* received
the result of *S*. When every child has proved receipt, the slot of *S* is
released. Until then a child that retransmits *S* is answered with a unicast
copy of the stored result. An inner engine keeps the same rule towards its
parent without further care, because it can complete chunk ``S + W`` only
after its children have received the result of *S*.

6.4  Packets Sent
-----------------

The engine sends the packets listed below. Every header has version 1 and
carries the chunk's group, seq, opcode and dtype, and the epoch under which
the chunk was allocated. A late notification copies these fields from the
contribution it answers. Reserved bits are zero.

=================  =====  ========  ==========  =====================  ======
Packet             R T N  child     status      tuser destination      length
=================  =====  ========  ==========  =====================  ======
upward partial     0 0 0  up_child  0           port parent_port       chunk
upward re-send     0 1 0  up_child  0           port parent_port       chunk
downward result    1 0 0  0         0           mcast mcast_group      chunk
unicast copy       1 1 0  c         0           port src_port of c     chunk
notification       0 0 1  0         reason      mcast mcast_group      0
late notification  0 0 1  c         reason      port src_port of c     0
copy error         0 0 1  c         5 ECC_COPY  port src_port of c     0
=================  =====  ========  ==========  =====================  ======

The causes of each packet are listed below. Here *c* is the child index of the
contribution that caused the packet, and its ``src_port`` is taken from that
contribution's ``tuser``.

=================  ============================================================
Packet             Sent when
=================  ============================================================
upward partial     a chunk of an inner group completes
upward re-send     a contribution finds its slot in WAIT_PARENT and the resend
                   interval has passed (section 8.4)
downward result    a chunk of a root group completes, or the parent's result
                   has been written at an inner group
unicast copy       a contribution from child *c* finds its slot in HOLD before
                   *c* has proved receipt
notification       a chunk is aborted by a timeout, a poison or a framing error
late notification  a contribution finds its chunk released with an abort or
                   expiry mark (section 8.6), or is stale (section 8.1)
copy error         a word of a unicast copy is read with an uncorrectable error
=================  ============================================================

The payload of a result, partial, copy or re-send is the slot's FP32 values
narrowed to the chunk's data type (section 7), with the chunk's length. The
notification reasons are listed below.

====  =========  ===============================================================
Code  Reason     Cause
====  =========  ===============================================================
1     TIMEOUT    ACCUM or WAIT_PARENT deadline passed
2     POISON     uncorrectable ECC error in the chunk's data
3     FRAMING    framing error in an accepted packet of the chunk
4     EXPIRED    HOLD deadline passed before every child proved receipt
5     ECC_COPY   uncorrectable ECC error while reading a unicast copy
6     STALE      contribution of a chunk outside the age window, older than the
                 chunk at its map copy, or of another chunk in the same lap
====  =========  ===============================================================

Codes 4, 5 and 6 appear only in unicast notifications.


7  Arithmetic
=============

Every slot holds FP32 or INT32 words. BF16, FP16, E4M3 and E5M2 inputs are
widened exactly to FP32, one value per lane. Subnormal FP16, E4M3 and E5M2
inputs are normalized, E5M2 infinities stay infinities, and every NaN input
becomes the canonical quiet NaN ``0x7FC00000``. FP32 and
INT32 inputs are stored unchanged, except that every FP32 NaN is replaced by
``0x7FC00000``. The first contribution of a chunk overwrites the slot, and
every further one is combined with the stored value, so the result of a chunk
is ``((x1 op x2) op x3) ... op xn`` in arrival order (in child order for an
ordered chunk, section 19). The operations are defined below.

==============  ===================================================================
Operation       Definition
==============  ===================================================================
FP SUM          IEEE 754 binary32 addition, round to nearest even. Subnormal inputs
                and results are kept. Overflow gives infinity. +0 + -0 is +0 and
                -0 + -0 is -0. A NaN input, or infinity plus opposite infinity,
                gives ``0x7FC00000``.
FP MIN/MAX      IEEE ordering with -0 below +0. If either input is NaN the result
                is ``0x7FC00000``.
INT32 SUM       two's complement, wrapping modulo 2^32
INT32 MIN/MAX   signed comparison
==============  ===================================================================

Results of BF16 and FP16 chunks are narrowed from FP32 with round to nearest
even in every case. Overflow gives infinity of the same sign, subnormal
results are kept rather than flushed, underflow gives a zero of the same
sign, and every NaN becomes ``0x7FC0`` (BF16) or ``0x7E00`` (FP16). Every
NaN that leaves the engine is therefore canonical. An inner engine narrows
its partial before sending it up, and its parent widens it again, so every
level of a tree rounds once. A parent's result passes through an inner engine
unchanged apart from NaN canonicalization.

The two FP8 formats are listed below. Both have subnormals.

======  ====  ====================  ==============  =================  ===========
Format  Bias  Largest finite        Infinity        NaN codes          NaN sent
======  ====  ====================  ==============  =================  ===========
E4M3    7     448 (0x7E, 0xFE)      none            0x7F, 0xFF         0x7F
E5M2    15    57,344 (0x7B, 0xFB)   0x7C, 0xFC      0x7D to 0x7F,      0x7E
                                                    0xFD to 0xFF
======  ====  ====================  ==============  =================  ===========

Results of FP8 chunks are narrowed from FP32 with round to nearest even and do
not saturate. An E4M3 value that rounds above 448 in magnitude (above 464,
because the tie at 464 rounds to 448), and an infinity of either sign, become
NaN. An E5M2
value that rounds above 57,344 in magnitude (61,440 and above) becomes an
infinity of its sign. Subnormal results are kept and underflow gives a zero of
the same sign. Every NaN is sent as ``0x7F`` (E4M3) or ``0x7E`` (E5M2),
whatever its sign, so an inner engine that widens its parent's result and
narrows it again sends its workers the same bytes as the root sends its own.
Upward partials, upward re-sends, downward results and unicast copies are all
narrowed from the slot's FP32 words in this way.

The rows of a packet are combined with the slot in a read-modify-write loop
over a buffer of four banks, one row per cycle. An FP8 beat is presented to
the lanes on two consecutive cycles, low half first. Two accumulations of one
row are always a multiple of four cycles apart, and the write of an
accumulation reaches the buffer eight cycles after its read. An accumulation
four cycles behind another on the same row therefore takes its operand from
the adder output and ignores its own read data and check bits. An
accumulation eight or more cycles behind reads the stored word. A result row
is read only after the last write to it has reached the buffer. At two
streams every rule of this paragraph applies to datapath rows (section 20.2).


8  Slot Lifecycle
=================

8.1  Window Map
---------------

A group with window *W* maps chunk *S* as follows, with the sequence number
taken modulo 2^32:

* position ``p = S mod W``
* copy ``k = (S / W) mod 2``
* lap ``L = (S / 2W) mod 16``

Each position has two copies, so chunks *S* and ``S + W`` never share a copy,
and chunks *S* and ``S + 2W`` use the same copy in consecutive laps. A copy is
UNUSED, OWNED (slot and lap) or RELEASED (lap and mark). After reset, after a
create and after an epoch flip every copy of the group is UNUSED. An owned
slot holds the full 32-bit sequence of its chunk.

Each position of a group also keeps its newest chunk *N*. This is the newest
sequence, in serial-number order, for which a slot was allocated at that
position since the group's create or its last epoch flip. *N* is invalid after
reset, a create and a flip, and the first allocation at the position makes it
valid. Chunk *S* is older than *N* when ``(N - S) mod 2^32`` lies in
``[1, 2^31)``.

Before its copy is consulted, a header is checked against the age window of
its position. While *N* is valid, a header of chunk *S* with
``(N - S) mod 2^32`` in ``[2W, 2^31)`` is stale whatever its lap. A
contribution is then dropped as STALE_CHUNK and answered with a STALE late
notification, and a parent's result is dropped as RESULT_UNEXPECTED. No
correct child sends such a chunk, because a child sends ``S + W`` only after
it has received the result of *S*, and ``S + 2W`` is allocated only after
every child has contributed to ``S + W``. The window is kept per position
because the positions advance independently, so one position can wait for a
lost contribution while another runs many chunks ahead.

A header inside the age window then meets its own copy as listed below, where
``d = (L - Ls) mod 16`` and ``Ls`` is the lap stored in the copy. At an OWNED
copy with ``d = 0`` the header's sequence is compared with the slot's before
the slot state decides, so a header of another chunk never reaches the slot.

=========  ========  ========================================  ===================
Copy       d         Contribution (R clear)                    Parent's result
=========  ========  ========================================  ===================
UNUSED     any       allocate                                  RESULT_UNEXPECTED
OWNED      0, same   slot state decides (section 8.2)          slot state decides
           sequence
OWNED      0, other  STALE_CHUNK, and a STALE late             RESULT_UNEXPECTED
           sequence  notification
OWNED      1 to 7    NO_SLOT (previous chunk still held)       RESULT_UNEXPECTED
OWNED      8 to 15   STALE_CHUNK, and a STALE late             RESULT_UNEXPECTED
                     notification
RELEASED   0         STALE_CHUNK, and a late notification      RESULT_UNEXPECTED
                     if the copy has a mark
RELEASED   1 to 7    allocate                                  RESULT_UNEXPECTED
RELEASED   8 to 15   STALE_CHUNK, and a STALE late             RESULT_UNEXPECTED
                     notification
=========  ========  ========================================  ===================

A released copy opens for any newer lap, not only the next one, because an
engine below may abort a chunk and never send it up, and the parent's copy
must still open for the chunk after it. A contribution of an older lap is
answered with a STALE late notification, so a worker whose chunk was lost
after its copy had moved on learns that it can go on.

An allocation is refused with DRAINING when the group is DRAINING, and with
NO_SLOT when the used count has reached the quota or no slot is free. A
successful allocation takes a free slot, makes the copy OWNED with the slot
and lap, stores the chunk's sequence in the slot, increments the used count,
and puts the slot in ACCUM with the contribution's child recorded. It also
makes *S* the newest chunk of its position unless *N* is valid and newer.

8.2  Slot States
----------------

A slot passes through the states listed below.

===========  ===================================================  ===========================
State        Meaning                                              Left on
===========  ===================================================  ===========================
FREE         in the free list or in quarantine                    allocation
ACCUM        contributions arriving                               completion, timeout, poison,
                                                                  abort
COMPLETING   all contributions in, result being written,          "sent" op, poison, abort
             queued or leaving egress
WAIT_PARENT  inner group, partial sent, waiting for the parent    parent's result, timeout,
                                                                  poison, abort
HOLD         result sent down, waiting for receipts               last receipt, timeout,
                                                                  poison, abort
RELEASING    release decided, not yet executed                    release executed
===========  ===================================================  ===========================

A slot's bitmap holds one bit per child. In ACCUM it records the children
that have contributed. At completion every bit is set, and from then on a set
bit means that the child has not yet proved receipt. A "sent" op is issued
when the last beat of a new result (upward partial or downward result) has
left egress. It moves a root chunk, or an inner chunk that holds its parent's
result, from COMPLETING to HOLD, and an inner chunk's partial from COMPLETING
to WAIT_PARENT.

A header that reaches an owned slot is first compared with the chunk, and a
different opcode, dtype or length is dropped (MISMATCH). Otherwise the slot
state decides, as listed below.

===========  =================================  ===============================  ==========================
State        Contribution, child's bit clear    Contribution, child's bit set    Parent's result
===========  =================================  ===============================  ==========================
ACCUM        accumulated, completes the chunk   DUPLICATE                        RESULT_UNEXPECTED
             if it was the last one
COMPLETING   DUPLICATE                          DUPLICATE                        RESULT_UNEXPECTED
WAIT_PARENT  RETRANSMIT_ANSWERED, re-send if    RETRANSMIT_ANSWERED, re-send if  accepted, overwrites the
             the interval has passed            the interval has passed          slot, COMPLETING
HOLD         DUPLICATE                          RETRANSMIT_ANSWERED, unicast     RESULT_UNEXPECTED
                                                copy to the sender
RELEASING    STALE_CHUNK                        STALE_CHUNK                      RESULT_UNEXPECTED
===========  =================================  ===============================  ==========================

The T flag of an incoming header changes no decision. It is only counted.

8.3  Receipt and Release
------------------------

A contribution for chunk *S* from child *c* proves receipt of chunk ``S - W``
when the other copy at its position is OWNED and its slot holds exactly the
sequence ``S - W``. A slot of the same lap that holds another chunk is left
alone. The receipt then clears *c*'s bit in that slot if the slot is in COMPLETING or HOLD, and
has no effect in any other state. This happens also when the contribution
itself is dropped by a check after check 10 of section 9.2, so a
contribution dropped as NO_SLOT, DRAINING, DUPLICATE, STALE_CHUNK, MISMATCH
or RETRANSMIT_ANSWERED still proves receipt. A header rejected by checks 1 to
10, and every parent's result, proves nothing.

A slot in HOLD whose bitmap is all clear is released. Receipts that arrive
while the slot is still in COMPLETING are kept, so the slot is released by
the "sent" op if every bit is already clear by then. The parent's result at
an inner group sets every bit again.

A release makes the map copy RELEASED with the chunk's lap, decrements the
group's used count, changes the slot's generation, clears any pending result
of the slot, and returns the slot to the free list through a quarantine, 16
cycles after the release executes. At quiesce every slot is either free, in
quarantine or owned by exactly one OWNED copy, and ``FREE_SLOTS`` plus the
used counts of all groups equals ``SLOTS``.

8.4  Duplicates, Copies and Re-sends
------------------------------------

A contribution from a child that has already contributed to a chunk in ACCUM
or COMPLETING is a duplicate and is dropped, because the result is on its way.
A retransmission from a child whose bit is still set in HOLD is answered with
a unicast copy of the stored result to the ``src_port`` of the retransmission,
with T set and the child's index in the header.

At an inner group, a contribution that finds the slot in WAIT_PARENT causes an
upward re-send of the stored partial with T set, provided ``resend_interval``
ticks have passed since the slot entered WAIT_PARENT or since its last re-send.
A contribution less than ``(resend_interval - 1) x 256`` cycles after that
point never causes a re-send, and one more than ``resend_interval x 256``
cycles after it always does. An interval of 0 allows a re-send on every
retransmission.

Copies and re-sends go through the copy queue (section 11.2). Neither spawns a
"sent" op nor changes the slot's state or deadline. An upward re-send is
discarded without a count when its slot has accepted the parent's result
before the re-send's last row is read, because the result overwrites the rows
that the re-send would carry. A packet never leaves with rows of two
different sums.

8.5  Timeouts
-------------

Each owned slot has one deadline, set as listed below. A timeout of 0
disables the deadline.

================  ================  ====================================  =================================
Deadline          Timeout           Set when                              On expiry
================  ================  ====================================  =================================
ACCUM             acc_timeout       allocation only                       abort, TIMEOUT notification
WAIT_PARENT       wait_timeout      "sent" op enters WAIT_PARENT          abort, TIMEOUT notification
HOLD              acc_timeout       "sent" op enters HOLD                 quiet release, EXPIRED mark
================  ================  ====================================  =================================

COMPLETING never expires, because egress backpressure may hold a result for
any time. The timeouts used are those of the active configuration when the
deadline is set. A slot expires no earlier than ``(timeout - 1) x 256``
cycles and, while no walk is running, no later than
``timeout x 256 + SLOTS + 64`` cycles after the event that set its deadline.
Seen from the ports, the allocating contribution's header beat on
``s_axis`` or the last beat of the result on ``m_axis`` comes at most 32
cycles before that event, to which a header adds any time it waits for issue
behind other headers or ops (section 15.1). The same slack applies to the
re-send interval, counted from the last beat of the partial or from the
header beat of the retransmission that caused the last re-send. An expiry is
checked again when it executes, so a slot whose state or deadline has
changed in the meantime is not expired.

8.6  Aborts, Marks and Late Notifications
-----------------------------------------

A chunk is aborted by an ACCUM or WAIT_PARENT timeout, by a poison (section
10.2) or by a framing error (section 10.1), from any owned state except
RELEASING. The engine sends one notification with the reason to
``mcast_group``, clears any pending result, and releases the slot. The map
copy becomes RELEASED with a mark that holds the reason. A HOLD expiry
releases the slot without a notification and leaves the mark EXPIRED. A
release after the last receipt leaves no mark.

A later contribution for the same chunk (RELEASED copy, ``d = 0``) is dropped
as STALE_CHUNK. If the copy has a mark, the contribution is also answered with
a unicast late notification carrying the marked reason, so a worker that
missed the notification learns the outcome. The mark stays until the copy is
allocated in a newer lap or cleared by a walk. An aborted chunk cannot be
reopened in the same epoch, because its copy accepts only newer laps.

An abort command releases the group's slots without notifications, and its
marks are never seen because the group is cleared and freed.

8.7  Generation
---------------

Each slot has an 8-bit generation that changes when the slot is allocated and
when its release is executed. Every payload row, pending result, copy or
re-send request, release and expiry carries the generation under which it was
issued, and is ignored when it no longer matches the slot's. As a result, the
rows of a packet that paused mid-stream never land in a slot after it has been
released, and a completion row that arrives after a release never makes the
slot's result pending. The generation of the packet whose rows are being
written is compared on every cycle, not only when a row arrives, so once its
slot's generation has changed the rest of the packet is discarded, even if the
8-bit generation later returns to the same value. A result, copy or re-send
whose slot is released before its last row has been read is discarded without
a count.

A copy or re-send request also carries the group and the chunk sequence of its
chunk. When the result builder reads the slot, the request is discarded without
a count unless its group, sequence and generation all equal those of the
slot's current chunk. The comparison is made after the last row has been read,
so a request never reads another chunk however long it waited, including past
a wrap of the generation.


9  Header Decisions and Drops
=============================

9.1  Drop Reasons
-----------------

Every header is either accepted into a slot or dropped with one reason. The
payload of a dropped packet is discarded up to ``tlast``. The reasons and
their per-group counter are listed below. Every drop also increments
``DROP_COUNT[code]``.

====  ===================  ===========================================================  ===============
Code  Name                 Cause                                                        Group counter
====  ===================  ===========================================================  ===============
1     BAD_VERSION          version is not 1                                             none
2     BAD_OPCODE           opcode above 2                                               GRP_DROPS
3     BAD_DTYPE            dtype above 5                                                GRP_DROPS
4     BAD_LENGTH           length 0, above 1024 (above 512 for FP8), or not a           GRP_DROPS
                           multiple of the element size
5     BAD_FLAGS            N set, or bit 15 set                                         GRP_DROPS
6     GROUP_RANGE          group not below GROUPS                                       none
7     GROUP_FREE           group FREE                                                   none
8     BAD_CHILD            contribution with child not below children                   GRP_DROPS
9     STALE_EPOCH          epoch differs from the active epoch                          GRP_DROPS
10    NO_SLOT              quota reached, no free slot, or previous chunk still held    GRP_DROPS
11    DRAINING             allocation refused because the group is draining             GRP_DROPS
12    GROUP_ABORTING       group ABORTING                                               GRP_DROPS
13    DUPLICATE            child already seen (section 8.2)                             GRP_DROPS
14    STALE_CHUNK          chunk released, outside the age window, or not the chunk     GRP_DROPS
                           held at its copy
15    RESULT_AT_ROOT       R set at a root group                                        GRP_DROPS
16    RESULT_UNEXPECTED    R set and the chunk's slot is not in WAIT_PARENT             GRP_DROPS
17    MISMATCH             opcode, dtype or length differs from the chunk's             GRP_DROPS
18    RETRANSMIT_ANSWERED  retransmission answered by a copy, a re-send or the coming   GRP_RETRANSMITS
                           parent's result
====  ===================  ===========================================================  ===============

E4M3 and E5M2 are two data types, so a contribution in one FP8 format to a
chunk of the other is dropped as MISMATCH. A drop counts in ``GRP_DROPS`` of
the group named in the header when the
version is 1 and the group is below ``GROUPS`` and not FREE, and never for
RETRANSMIT_ANSWERED, which is a normal event. ``GRP_RETRANSMITS`` counts every
header of the group that has T set or is dropped as RETRANSMIT_ANSWERED, once
per header, under the same condition on version and group. ``GRP_PACKETS`` counts every header accepted into a slot,
contributions and parent's results alike.

9.2  Order of Checks
--------------------

When a header fails several checks, the first failing one in the order below
gives the reason.

1.  version (BAD_VERSION)
2.  opcode (BAD_OPCODE)
3.  dtype (BAD_DTYPE)
4.  length (BAD_LENGTH)
5.  flags (BAD_FLAGS)
6.  group range (GROUP_RANGE)
7.  group FREE (GROUP_FREE)
8.  group ABORTING (GROUP_ABORTING)
9.  epoch (STALE_EPOCH)
10. child, for contributions only (BAD_CHILD)
11. R at a root group (RESULT_AT_ROOT)
12. window map (section 8.1): the age window first, then the copy state and
    the sequence held in the slot (NO_SLOT, DRAINING, STALE_CHUNK or
    RESULT_UNEXPECTED)
13. chunk match (MISMATCH)
14. slot state (section 8.2): DUPLICATE, RETRANSMIT_ANSWERED, STALE_CHUNK or
    RESULT_UNEXPECTED

The child index of a parent's result belongs to the parent's numbering and is
not checked. An incoming notification is dropped as BAD_FLAGS, so an engine
never acts on its parent's notifications.


10  Framing and ECC Errors
==========================

10.1  Framing Errors
--------------------

Framing is checked for every packet whose header is accepted into a slot, on
the beat where its declared length ends (beat ``P``). A packet that has
``tlast`` there is well framed. Two errors are possible:

* No ``tlast`` on beat ``P``. The rows of beat ``P`` are written as poisoned
  rows, and beats after beat ``P`` are discarded up to and including
  ``tlast``.
* ``tlast`` before beat ``P``, including on the header beat. The rows of the
  missing beats are written as poisoned rows, and the next beat is a header.

Both cases are counted in beats, and an FP8 beat stands for its two rows (one
when it is the last beat of an odd row count). The packets that follow are
therefore taken in step whatever the type and row count of the packet in
error.

In both cases the chunk is aborted with a FRAMING notification and never
completes, ``FRAMING_ERRORS`` and the group's ``GRP_ERRORS`` are incremented,
and a FRAMING event is recorded. A packet that also reads an uncorrectable
word is aborted for POISON instead (section 10.2), and its framing error is
then not counted or recorded. The header's receipt (section 8.3) still
counts. A dropped packet is not checked, and its beats are discarded up to
``tlast`` wherever that falls.

10.2  ECC Errors
----------------

Every word of every buffer row that the engine reads is checked, including
lanes beyond the chunk's elements. The one exception is the unused high row of
a double row at two streams (section 20.2). Each word read with a single-bit
error is corrected, counted in ``ECC_CORRECTED`` and in the owning group's
``GRP_ERRORS``, recorded as an ECC_CORRECTED event and sets the interrupt bit
ECC_CORRECTED. A corrected word read by the accumulator is written back
correct. Each word read with an uncorrectable error is counted in
``ECC_UNCORRECTABLE`` and ``GRP_ERRORS``, recorded as an ECC_UNCORRECTABLE
event and sets the interrupt bit ECC_UNCORRECTABLE. The action depends on the
read, as listed below.

======================  =================================================================
Read                    Action on an uncorrectable word
======================  =================================================================
first contribution      none, and the word is not counted or recorded, because the read
                        data of an overwrite is not used
accumulation four       none, and the word is not counted or recorded, because the
cycles behind another   operand comes from the adder output (section 7)
on the same row
accumulation            the sum is poisoned and written back with a poison code, and the
                        chunk is aborted with a POISON notification
new result              the packet is discarded and the chunk is aborted with a POISON
                        notification
unicast copy            the copy is discarded, the requester gets a copy error
                        notification (ECC_COPY), and the slot stays in HOLD
upward re-send          the re-send is discarded, and the slot stays in WAIT_PARENT
======================  =================================================================

A poisoned sum stays poisoned through every later accumulation of the same
word, so a chunk with an uncorrectable error never produces a result. A POISON
abort is also recorded as a POISON_ABORT event and counted in ``GRP_ERRORS``.
A word written with the poison code reads as uncorrectable again, which
happens only for rows of the chunk that were already in flight when it was
aborted.

10.3  Error Injection
---------------------

``ERR_INJECT`` corrupts the codeword of one lane on the next datapath row that
the accumulator writes, in any slot. When armed, the written codeword of lane
``[20:14]`` has bit A (``[7:2]``) inverted, and also bit B (``[13:8]``) when
``[1]`` is set. Bits 0 to 31 are data bits and 32 to 38 check bits. Equal A
and B invert one bit. The arm bit clears when the write has been made. A lane
at or above ``DP_LANES`` or a bit above 38 corrupts nothing but still uses the
arm. At two streams lane ``LANES + i`` is lane *i* of the high row.

An accumulation four cycles behind another on the same row takes its operand
from the forwarding path and does not read the stored word (section 7), so
an error injected into that earlier write is neither seen nor counted by it.
Two packets to one row that are sent back to back on ``s_axis`` can reach the
accumulator four or eight cycles apart, so whether the second reads an error
injected into the write of the first is free. Tests that need the error read
must leave at least eight cycles between the two rows.


11  Egress
==========

The engine has three classes of output: new results (upward partials and
downward results), copies (unicast copies and upward re-sends) and
notifications (notifications, late notifications and copy errors). Packets
leave ``m_axis`` whole and in the order in which their class was decided.
Section 20.3 gives the rules for two egress streams.

11.1  Weighted Round Robin
--------------------------

A weighted round robin decides the class of each next packet. A new result or
a copy is decided when the result builder starts to read its slot, and a
notification when it leaves the notification queue. What the builder reads
next therefore follows the weights, and the weights can be seen on
``m_axis``. A class is backlogged while it has a pending result, a queued
copy request or a queued notification. Each backlogged class may take up to
its weight in decisions in turn, in the order results, copies, notifications,
and a class that is not backlogged when its turn comes is passed over. The
weights ``w_r``, ``w_c`` and ``w_n`` are in ``WRR_WEIGHTS``, and a weight of 0
counts as 1.

While all three classes stay backlogged, each round sends ``w_r`` results,
then ``w_c`` copies, then ``w_n`` notifications. The share of the packets that
each class then receives is given below. It holds exactly over any whole
number of rounds, and over any window of packets the count of each class is
within one round of its share.

=============  =========================
Class          Share of packets
=============  =========================
results        w_r / (w_r + w_c + w_n)
copies         w_c / (w_r + w_c + w_n)
notifications  w_n / (w_r + w_c + w_n)
=============  =========================

A pending result waits for at most ``w_c`` copies and ``w_n`` notifications
per round, however many retransmissions other groups send. A copy or re-send
that is discarded after its read (section 8.7) has used its turn and sends
nothing.

Pending results are picked in rotation over the slot numbers, starting after
the slot picked last. A slot whose result is pending is picked before more
than ``SLOTS - 1`` other new results are picked. Within that bound the order
of different slots is free.

11.2  Copy and Notification Queues
----------------------------------

Copies and notifications leave in the order of their requests. A pending new
result is one bit per slot, so it can never be lost or overflow. Copy requests
wait in a 16-entry copy queue that holds at most two entries per group. A
request for a (slot, port) pair that is already waiting is merged with it
without a count. A request that finds the queue full or its group at two
entries is dropped, counted in ``COPY_DROPS`` and recorded as a COPY_DROPPED
event.

A notification counts against the 32-entry notification queue from its
request until its beat has been accepted on ``m_axis``, including the time it
waits in egress after leaving the queue. A request that finds 32
notifications counted is dropped, counted in ``NOTIFY_DROPS`` and recorded as
a NOTIFY_DROPPED event. The place of a notification whose beat is accepted in
one cycle is free for a request from the next cycle on. With ``m_axis`` held
and no notification outstanding, the first 32 notifications requested are
kept and leave in request order when ``m_axis`` resumes.

11.3  Output Stage
------------------

Every ``m_axis`` output is driven from a register. A beat taken from the
packet buffers while ``m_axis`` stalls waits in a one-beat skid register, and
the packet buffers are read on registered state only, so ``m_axis_tready``
reaches no internal RAM in the cycle it arrives. While ``m_axis_tready`` is
held high, one beat is sent per cycle for as long as beats are ready,
including from one packet to the next. A beat is ready once its packet has
been read into a packet buffer and checked (section 6.2).

``s_axis_tready`` never depends on ``m_axis_tready``. When egress is held,
results stay pending in their slots, new contributions that need a slot are
dropped as NO_SLOT once the pool or quota is used up, and requests that find
their queue full are dropped and counted.


12  Commands
============

12.1  Issuing a Command
-----------------------

Software writes the command words into ``CMD0`` to ``CMD4`` and then writes
any value to ``CMD_PUSH``, which queues the five words as one command. The
staging registers keep their values, so a later command needs only the words
that change. ``CMD_PUSH`` answers SLVERR and queues nothing in three cases:

* initialization has not finished (``STATUS.init_done`` is 0)
* the command queue (16 entries) is full, which also sets the interrupt bit
  CMD_OVERFLOW
* the opcode is not 1 to 5

Every queued command produces exactly one completion word in the completion
queue (32 entries). A read of ``COMPL`` returns the oldest word and removes
it, and returns 0 when the queue is empty.

12.2  Command and Completion Words
----------------------------------

The command words are laid out as below. Bits not listed are ignored.

====  ======  ===============  =========================================================
Word  Bits    Field            Used by
====  ======  ===============  =========================================================
CMD0  3:0     opcode           all: 1 CREATE, 2 MODIFY, 3 RETIRE, 4 ABORT, 5 SET_QUOTA
CMD0  15:8    tag              all, returned in the completion
CMD0  31:16   group            all
CMD1  15:0    epoch            CREATE, MODIFY
CMD1  22:16   children         CREATE, MODIFY
CMD1  26:24   window log2      CREATE, MODIFY
CMD1  27      is_root          CREATE, MODIFY
CMD1  28      child_order      CREATE, MODIFY
CMD2  7:0     parent_port      CREATE, MODIFY
CMD2  13:8    up_child         CREATE, MODIFY
CMD2  31:16   mcast_group      CREATE, MODIFY
CMD3  15:0    acc_timeout      CREATE, MODIFY
CMD3  31:16   wait_timeout     CREATE, MODIFY
CMD4  15:0    resend_interval  CREATE, MODIFY
CMD4  26:16   quota            CREATE, SET_QUOTA
====  ======  ===============  =========================================================

The completion word is laid out as below.

======  ======  ===================================
Bits    Field   Meaning
======  ======  ===================================
15:0    group   group of the command
23:16   tag     tag of the command
27:24   opcode  opcode of the command, never 0
31:28   status  status code
======  ======  ===================================

The status codes are listed below.

====  ==========  ================================================================
Code  Status      Meaning
====  ==========  ================================================================
0     OK          command done
1     ABORTED     cancelled by an abort of its group
2     BUSY        the command had to park and the parking buffer was full
3     BAD_GROUP   group not below GROUPS
4     BAD_STATE   create of a group that is not FREE, another command of a FREE
                  group, or an abort of a group already ABORTING
5     BAD_ARG     children 0 or above MAX_CHILDREN, window above MAX_WINDOW, or a
                  modify with the active epoch
====  ==========  ================================================================

BAD_GROUP and BUSY are given as the command leaves the queue. BAD_STATE and
then BAD_ARG are checked when the command starts. A command with a bad status
changes nothing.

12.3  Command Effects
---------------------

The commands act as listed below.

==========  ===================================================================
Command     Effect
==========  ===================================================================
CREATE      Writes the active configuration and quota, sets the used count to
            0, clears the group's counters and makes the group ACTIVE.
            Completes at once.
MODIFY      Writes the pending configuration and makes the group DRAINING.
            When the used count is 0, at once if it already is, a clear walk
            sets every map copy of the group UNUSED, the epoch flips to the
            pending configuration in one cycle, the group becomes ACTIVE, and
            the command completes.
RETIRE      Makes the group DRAINING. When the used count is 0, a clear walk
            sets every map copy UNUSED, the group becomes FREE, and the command
            completes.
ABORT       Makes the group ABORTING, and completes the group's running modify
            or retire and then its parked commands with ABORTED. An abort walk
            visits every map copy of the group and releases every owned slot
            that is not already releasing. When the used count is 0, a clear
            walk sets every map copy UNUSED, the group becomes FREE, and the
            command completes.
SET_QUOTA   Writes the quota. Completes at once.
==========  ===================================================================

A quota cut below the used count takes no live slot. It only refuses
allocations until enough slots have been released. A drain ends when the
group's chunks have finished or timed out, so a drain of a group with a
disabled timeout can last until an abort.

12.4  Order, Parking and Contexts
---------------------------------

Commands leave the queue in push order. A group has at most one command
running. Up to 16 commands run at once, each in its own context. When no
context is free, the queue head waits. The queue head also waits while the
completion queue has no room for the completion of every command that has
left the queue and not completed.

A command whose group has a command running is handled as listed below. A
running MODIFY or RETIRE is draining once its first op has been answered with
OK, and a running ABORT is draining from the start.

====================================================  =======================
Group of the command at the queue head                Action
====================================================  =======================
has commands parked                                   parks
runs a draining MODIFY, RETIRE or ABORT               parks
runs a CREATE or SET_QUOTA                            waits at the queue head
runs a MODIFY or RETIRE whose first op is unanswered  waits at the queue head
====================================================  =======================

The parking buffer has 8 entries shared by all groups, so a long drain does
not hold up commands to other groups. A parked command keeps its entry until
it starts, and the group's parked commands start in push order when the
running one completes. A command that waits at the queue head is taken again
through the table once the first op of the running command has been answered,
and it starts if that command has completed. The wait is as long as that one
op, so the queue head never waits for a drain. A burst of commands to one
group that would each complete at once alone therefore completes in push
order, each with its own status, and none completes with BUSY however long
the burst.

Commands to one group complete in push order, with three exceptions:

* An abort does not park or wait at the queue head. Its group's running and
  parked commands complete with ABORTED when it starts, and the abort
  completes after its walks. Commands pushed after the abort park behind it.
* A command that must park while all 8 entries of the parking buffer are in
  use completes at once with BUSY. This is the only case of BUSY.
* An abort of a group that is already ABORTING completes at once with
  BAD_STATE.

Commands to different groups run in parallel, and the order of their
completions is free.

A command completes BUSY only when it has to wait behind an earlier command or
a drain of its group and the parking buffer is full. A command that would
complete at once alone (a set quota, or a command with a bad status) never
completes BUSY because an earlier command to its group is still in flight.
It waits and completes in push order with its own status.

12.5  Walks and the Abort Bound
-------------------------------

Walks and command ops are background ops. Background ops take the issue slots
that no header wants, and at least one issue slot in four whenever they wait,
whatever else waits. An issue slot is one cycle long. Among background ops,
walk ops go first, then other command ops, then expiries. An abort walk has
one op per map copy (``2 x MAX_WINDOW``), and a clear walk one op per map
position (``MAX_WINDOW``). Walks of all commands run one at a time.

An abort completes within ``14 x MAX_WINDOW + 44`` cycles, which is 268
cycles at the default ``MAX_WINDOW`` of 16. The bound is counted from the
write response of its ``CMD_PUSH`` to the completion being counted in
``COMPL_COUNT``, with the command queue otherwise empty and no other walk
running or waiting. It holds under any ingress traffic. It is made up of the
terms below.

===================================================  =================
Step                                                 Cycles
===================================================  =================
command leaves the queue, ABORT op marks the group   16
abort walk, 2 x MAX_WINDOW ops at 4 cycles           8 x MAX_WINDOW
releases spawned by the walk, 1 cycle each           2 x MAX_WINDOW
last release executed, used count zero seen          12
clear walk, MAX_WINDOW ops at 4 cycles               4 x MAX_WINDOW
final op and completion written                      16
===================================================  =================

Each walk that runs or waits ahead of the abort adds at most its own length
(``10 x MAX_WINDOW + 12`` cycles for an abort walk with its releases,
``4 x MAX_WINDOW`` for a clear walk). Section 20.5 gives the bound at two
streams.


13  Registers
=============

13.1  Register Map
------------------

The registers are 32 bits wide at byte addresses in a 4 KiB window. Access
types are RO (read only, writes ignored), RW (read and write), WO (write only,
reads return 0), RW1C (write 1 to clear) and RO/pop (a read removes the head
entry of a queue). Byte lanes with ``wstrb`` low are not written. A write to a
WO register acts whatever its data and strobes. The map is listed below.

=========  =================  =======  ==========  ================================================
Address    Name               Access   Reset       Content
=========  =================  =======  ==========  ================================================
0x000      ID                 RO       0x53425231  block identifier ("SBR1")
0x004      CFG0               RO       build       [15:0] SLOTS, [31:16] GROUPS
0x008      CFG1               RO       build       [7:0] MAX_CHILDREN, [15:8] MAX_WINDOW,
                                                   [31:16] STREAM_BITS
0x010      CTRL               RW       build       [0] ingress_enable of stream 0,
                                                   [1] ingress_enable of stream 1
0x014      STATUS             RO       build       [0] init_done, [1] cmd_queue_full,
                                                   [2] compl_nonempty, [3] event_nonempty,
                                                   [5:4] STREAMS - 1
0x018      WRR_WEIGHTS        RW       0x00010204  [7:0] results, [15:8] copies,
                                                   [23:16] notifications
0x01C      TICK_DIV           RO       0x00000100  cycles per timeout tick
0x020      INT_STATUS         RW1C     0x00000000  interrupt status (section 14.1)
0x024      INT_ENABLE         RW       0x00000000  interrupt enables, same bits
0x028      FREE_SLOTS         RO       0x00000000  [10:0] slots in the free list or quarantine
0x040      CMD0               RW       0x00000000  command word 0 (section 12.2)
0x044      CMD1               RW       0x00000000  command word 1
0x048      CMD2               RW       0x00000000  command word 2
0x04C      CMD3               RW       0x00000000  command word 3
0x050      CMD4               RW       0x00000000  command word 4
0x054      CMD_PUSH           WO       -           queues CMD0 to CMD4 as one command
0x058      CMD_FREE           RO       0x00000010  [4:0] free entries in the command queue
0x060      COMPL              RO/pop   0x00000000  oldest completion word, 0 when empty
0x064      COMPL_COUNT        RO       0x00000000  [5:0] completions waiting
0x070      EVENT0             RO       0x00000000  oldest event record: [7:0] code, [17:8] slot,
                                                   [27:18] group, 0 when empty
0x074      EVENT1             RO       0x00000000  oldest event record: chunk sequence
0x078      EVENT_POP          WO       -           removes the oldest event record
0x07C      EVENT2             RO       0x00000000  oldest event record: [15:0] destination,
                                                   [16] multicast
0x080      ERR_INJECT         RW       0x00000000  [0] arm, [1] two bits, [7:2] bit A,
                                                   [13:8] bit B, [20:14] lane
0x090      COUNTER_GROUP      RW       0x00000000  [15:0] group shown at 0x094 to 0x0A4
0x094      GRP_PACKETS        RO       0x00000000  headers accepted into a slot
0x098      GRP_DROPS          RO       0x00000000  headers dropped (section 9.1)
0x09C      GRP_RETRANSMITS    RO       0x00000000  retransmissions (section 9.1)
0x0A0      GRP_ERRORS         RO       0x00000000  aborts, expiries and ECC errors (section 14.2)
0x0A4      GRP_STATUS         RO       0x00000000  [10:0] used count, [13:12] state,
                                                   [14] child_order, [26:16] quota
0x100+4r   DROP_COUNT[r]      RO       0x00000000  drops with reason r, r = 1 to 18
0x180      ECC_CORRECTED      RO       0x00000000  words corrected
0x184      ECC_UNCORRECTABLE  RO       0x00000000  uncorrectable words read
0x188      FRAMING_ERRORS     RO       0x00000000  framing errors
0x18C      COPY_DROPS         RO       0x00000000  copy and re-send requests dropped
0x190      NOTIFY_DROPS       RO       0x00000000  notifications dropped
0x194      PACKETS_IN         RO       0x00000000  header beats accepted on stream 0 of s_axis
0x198      PACKETS_OUT        RO       0x00000000  packets whose last beat left on stream 0 of
                                                   m_axis
0x19C      PARKS              RO       0x00000000  contributions parked (section 19.5)
0x1A0      REPLAYS            RO       0x00000000  parked contributions replayed (section 19.5)
0x1A4      PACKETS_IN1        RO       0x00000000  header beats accepted on stream 1 of s_axis
0x1A8      PACKETS_OUT1       RO       0x00000000  packets whose last beat left on stream 1 of
                                                   m_axis
=========  =================  =======  ==========  ================================================

Bits that the map does not list read 0 and ignore writes, except in ``CMD0``
to ``CMD4``, which keep all 32 bits.

13.2  Register Notes
--------------------

``CTRL`` holds one ingress_enable bit per stream, bit *s* for stream *s*, and
reset sets every bit the build has, so it reads 0x00000001 at one stream and
0x00000003 at two. An ingress_enable bit at 0 holds ``s_axis_tready`` of its
stream low between packets. A packet in progress on that stream is accepted to
its end first, and the other stream is not affected. At one stream bit 1 is
not stored and reads 0.

Bits 5:4 of ``STATUS`` hold ``STREAMS - 1``, which is 0 at one stream and 1
at two.

``FREE_SLOTS`` reads ``SLOTS`` once initialization has finished and no group
owns a slot. ``GRP_STATUS`` shows the group in ``COUNTER_GROUP``. Its state
field reads 0 FREE, 1 ACTIVE, 2 DRAINING and 3 ABORTING. Its child_order bit
is that of the active configuration, so after a modify it shows the new value
from the epoch flip on. A FREE group keeps the quota and child_order bit that
it last had, also after a retire or an abort. When ``COUNTER_GROUP`` is not
below ``GROUPS``, the registers 0x094 to 0x0A4 read 0.

Every counter is 32 bits and wraps. Reset and the initialization sweep clear
every counter, including the per-group counters of every group, and CREATE
clears the per-group counters of its group. ``PACKETS_IN`` and
``PACKETS_IN1`` count header beats accepted on stream 0 and stream 1, whatever
their outcome. ``PACKETS_OUT`` and ``PACKETS_OUT1`` count the packets sent on
stream 0 and stream 1. The egress stream of a packet is free at two streams,
so only the sum of the two egress counters is fixed by the traffic. At one
stream ``PACKETS_IN1`` and ``PACKETS_OUT1`` read 0. Every other counter counts
the events of both streams together.


14  Interrupts and Events
=========================

14.1  Interrupts
----------------

The bits of ``INT_STATUS`` are listed below. A bit is set by its event and
cleared by writing 1. ``irq`` is high while any bit is set in both
``INT_STATUS`` and ``INT_ENABLE``. It is driven from a flop, so it follows a
change of either register one cycle later.

===  ==================  ===============================================
Bit  Name                Set when
===  ==================  ===============================================
0    COMPLETION          a completion word is written
1    EVENT               an event record is written
2    CMD_OVERFLOW        CMD_PUSH finds the command queue full
3    EVENT_OVERFLOW      an event record finds the event queue full
4    ECC_CORRECTED       a word is read with a single-bit error
5    ECC_UNCORRECTABLE   a word is read with an uncorrectable error
===  ==================  ===============================================

14.2  Event Records
-------------------

The event queue holds 32 records. A record that finds it full is dropped and
sets EVENT_OVERFLOW. ``EVENT0`` and ``EVENT1`` show the oldest record, and a
write to ``EVENT_POP`` removes it. The record codes are listed below, each
with the per-group counter it increments whether or not the record is kept.

====  ===================  ==================================================  ==========
Code  Name                 Recorded when                                       Counter
====  ===================  ==================================================  ==========
1     ECC_CORRECTED        a word is read with a single-bit error              GRP_ERRORS
2     ECC_UNCORRECTABLE    a word is read with an uncorrectable error          GRP_ERRORS
3     FRAMING              an accepted packet has a framing error              GRP_ERRORS
4     TIMEOUT              an ACCUM or WAIT_PARENT slot expires                GRP_ERRORS
5     EXPIRED              a HOLD slot expires                                 GRP_ERRORS
6     POISON_ABORT         a chunk is aborted for an uncorrectable error       GRP_ERRORS
7     COPY_DROPPED         a copy or re-send request is dropped                none
8     NOTIFY_DROPPED       a notification is dropped                           none
====  ===================  ==================================================  ==========

The order of the ECC_UNCORRECTABLE records of one error and the POISON_ABORT
record of its chunk is free.

The fields of the oldest record are listed below. All three registers read 0
when the queue is empty.

========  =====  ==============================================================
Register  Bits   Field
========  =====  ==============================================================
EVENT0    7:0    code
EVENT0    17:8   slot, 0 in a NOTIFY_DROPPED record
EVENT0    27:18  group
EVENT1    31:0   chunk sequence
EVENT2    15:0   destination of a NOTIFY_DROPPED record, 0 in other records
EVENT2    16     1 when that destination is a multicast group
========  =====  ==============================================================

A record holds the slot, group and chunk sequence concerned. A NOTIFY_DROPPED
record holds slot 0, because a notification request carries no slot. It
identifies the lost notification by its group, chunk sequence and destination
(the multicast group of a notification or the port of a late notification, as
``m_axis_tuser`` would have carried it).


15  Concurrent Requests
=======================

The outcome where two requests meet on one slot, group or queue is given
below. Where the order is free, either listed outcome is correct and the
testbench must accept both.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - two children on one slot in consecutive beats
     - Both are accumulated, in the order their headers were accepted,
       without a stall and without losing either update. This holds also for
       rows of two packets on the same row four cycles apart.
   * - two header beats of one chunk taken in the same cycle on the two
       streams
     - The header of stream 0 is decided first, and the sums follow that
       order (section 20.1).
   * - a packet paused mid-stream on one stream, its slot released and taken
       by another chunk, and a packet of that chunk on the other stream
     - The packet of the other stream is not held by the paused one (section
       20.2).
   * - a command and traffic on one group
     - A command takes effect at one point in the order of headers. A header
       accepted after the command's completion is counted in ``COMPL_COUNT``
       sees its effect, and a header accepted before the ``CMD_PUSH`` write
       does not. In between the order is free. A modify's flip splits the
       headers the same way into old and new epoch. A command waits until
       every header accepted before its ``CMD_PUSH`` write has been decided,
       at most the 8 headers of each stream that wait for issue, which are
       decided within the header decision lag (section 15.1, and 20.5 at two
       streams). With the command queue otherwise empty and no header waiting
       on any stream, a modify, retire or abort marks its group DRAINING or
       ABORTING within 64 cycles of the ``CMD_PUSH`` write response.
   * - two commands on one group
     - They run and complete in push order, with the exceptions of section
       12.4.
   * - a retransmission and a completion
     - A retransmission decided before the completion finds its own bit set in
       ACCUM, and one decided after finds COMPLETING, so both are dropped as
       DUPLICATE. Only a retransmission that finds HOLD gets a copy, which is
       never read before the result is written.
   * - an ack and a "sent" op
     - The order is free and the outcome the same. The slot is released once
       it is in HOLD with every bit clear.
   * - a release and a builder read
     - The packet is sent whole if its last row was read before the release
       executed, and discarded otherwise. A mixed or partial packet never
       leaves.
   * - an upward re-send and the parent's result on one slot
     - The re-send is sent with the partial if its last row was read before
       the result was accepted, and discarded without a count otherwise. The
       downward result always carries the parent's values.
   * - a parent's result and a WAIT_PARENT expiry
     - The first op decides. If the result is first the chunk completes. If
       the expiry is first the chunk is aborted and the result is dropped as
       RESULT_UNEXPECTED.
   * - an expiry and a renewed deadline
     - The expiry is checked again when it executes and does nothing if the
       deadline has moved.
   * - an abort walk and a release or expiry of the same slot
     - Whichever executes second finds a changed generation or a RELEASING
       slot and does nothing, so the slot is released once.
   * - a result read and a replay on the two spare banks
     - They never meet on a bank, because each holds one of the two result
       read offsets for its whole packet or replay (section 19.4). Which of
       them takes which offset is free. A result read waits at most 4 cycles
       for a free offset, and neither changes the words the other reads.
   * - two contributions to one ordered chunk in consecutive issue slots
     - They are decided in op order. A contribution decided after the fold of
       the child before it is folded at once, and one decided before that
       fold is parked and replayed. The result bits are the same either way.
   * - a replay and a release, expiry, poison or abort of its chunk
     - A replay that reaches stage A after the release is refused and changes
       nothing. Rows of an accepted replay taken after the chunk's generation
       has changed are discarded. Every parking slot is released exactly once
       in either case, by its replay or with its chunk.
   * - a framing error of a contribution, and a replay or fold that reads
       its poisoned rows before the abort executes
     - The chunk is aborted once, with FRAMING or with POISON.
   * - replays of different chunks
     - The order is free. Each chunk still sums in its own child order.
   * - a ``GRP_STATUS`` read and a modify that changes child_order
     - The read returns the old bit until the epoch flip and the new bit from
       the flip on.
   * - a register read and a counter update
     - The read returns the value before or after the update.
   * - ``CMD_PUSH`` and a full command queue
     - The push is refused with SLVERR and sets CMD_OVERFLOW. If an entry
       leaves in the same cycle the push may be accepted. Software that reads
       a nonzero ``CMD_FREE`` before each push is never refused.
   * - an event and a write of 1 to the same ``INT_STATUS`` bit
     - The bit stays set.
   * - a new record and ``EVENT_POP``, or a new completion and a ``COMPL``
       read
     - Both take effect.
   * - an AXI4-Lite read and write in flight together
     - The order is free. Software waits for the write response before a read
       that must see the write.

Ops spawned by a header (receipt acks, releases) take effect a few cycles
after it, so a header that follows closely can be decided before them. A
correct worker never depends on that order, because it waits for a result
before it sends the next chunk at the same position.

15.1  Header Decision Lag
-------------------------

Headers share the op pipeline with spawned ops (receipt acks, releases, sent
and poison ops), which are issued first, and with background ops. The
pipeline issues one op in every cycle. When it falls behind, ingress holds
``s_axis_tready`` low on a header beat while 8 accepted headers wait for
issue, so the lag of a header cannot grow with a long burst of short packets.

The lag of a header is counted from the clock edge at which ``s_axis`` takes
its header beat to the edge at which its decision is registered. It is 8
cycles when nothing waits, and at most 57 cycles while every accepted packet
spawns at most its receipt ack and one release and sent op, ``m_axis`` is not
held, and no background op waits. The bound is made up of the terms below.

==========================================================  ======
Term                                                        Cycles
==========================================================  ======
8 waiting headers, each with its ack, release and sent op   32
16 spawned ops already queued (the spawn queue depth)       16
issue and decision pipeline                                 9
==========================================================  ======

A backlog of sent ops after ``m_axis`` has been held, or the releases of an
abort walk, can hold a header longer, because spawned ops are issued first.
Ingress still admits no ninth waiting header in that case. Replays of
child-order groups also take issue slots ahead of headers, and section 19.6
gives the bound with them. Section 20.5 gives both bounds at two streams.


16  Reset and Initialization
============================

The block has one clock and one reset, so a reset always acts on the whole
block. Asserting ``rst_n`` at once clears all control state: group states and
configurations, window maps, slot states and generations, the free list,
every queue, every counter and every register, which returns to its reset
value. The buffer contents are kept but never used, because no word is read
before its chunk has written it. While ``rst_n`` is low every bit of
``s_axis_tready`` and ``m_axis_tvalid``, the AXI4-Lite ready and valid
outputs and ``irq`` are low. A packet in progress on any ingress or egress
stream is cut off, so a receiver of ``m_axis`` can see a packet that ends
without ``tlast``. The part of a packet that an ingress stream had received
is lost and leaves no count, because the counters are cleared with the rest.
After the reset every ingress stream takes its next beat as a header beat.
An AXI4-Lite transfer in progress is lost.

The deassertion of ``rst_n`` is synchronized by two flops, so the block leaves
reset on the second rising edge of ``clk`` after ``rst_n`` rises. From the
next cycle the AXI4-Lite port accepts reads and writes. An initialization
sweep then runs for ``max(GROUPS x MAX_WINDOW, SLOTS) + 1`` cycles (16,385 at
the default size), counted from the edge at which the block leaves reset to
the first edge after which ``s_axis_tready`` can be high. It sets every group
FREE, every map copy UNUSED and every slot FREE, clears the per-group counters
and fills the free list. During the sweep every bit of ``s_axis_tready`` and
``m_axis_tvalid`` stays low and ``CMD_PUSH`` answers SLVERR. When the sweep
ends, ``STATUS.init_done`` reads 1 and each ingress stream opens if its bit of
``CTRL.ingress_enable`` is set.


17  Performance Targets
=======================

The targets below are measured by the tests at the default build
(``make test``, modules ``test_traffic`` and ``test_header_lag``). They hold
for one-stream builds, and section 20.4 gives the targets at two streams.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Target
     - Condition
   * - ``s_axis_tready`` high on at least 97% of cycles while the source has
       data
     - 1 KiB BF16 contributions from 16 children in each of 64 active groups,
       no egress backpressure, window at most 8, quotas summing to at most
       ``SLOTS``
   * - at most 48 cycles from the last beat of the last contribution of a
       chunk to the first beat of its result
     - the same traffic, for every chunk
   * - FP8 elements taken at no less than 97% of the BF16 element rate, which
       is one 512-element packet per 9 cycles
     - 512-byte E4M3 contributions from 16 children in each of 64 active
       groups, otherwise as above
   * - at most 48 cycles from the last beat of the last contribution of a
       chunk to the first beat of its result
     - the same FP8 traffic, for every chunk
   * - at most 2% fewer contributions accepted per cycle, and no packet lost,
       in the untouched groups
     - the same traffic while 100 reconfiguration commands run on other
       groups
   * - every result bit-exact with the transaction model
     - all traffic, summed in the arrival order of section 6.1 or in the
       child order of section 19
   * - one-row packets back to back taken at one packet per 4 cycles, and at
       one packet per ``n`` cycles when that is longer
     - ``n`` is the number of ops per packet, which is its header plus its
       share of the receipt acks, releases and sent ops it causes
   * - header decision lag at most 57 cycles
     - the one-row traffic above, under the conditions of section 15.1

The datapath takes ``LANES`` elements per cycle for every type. A 512-byte
FP8 packet is five beats at 1,024 bits but eight rows, so FP8 traffic at full
rate is limited by the datapath, and ingress holds ``s_axis_tready`` low
until room for the next rows frees up. This is backpressure from the
datapath, not a wait for a slot, and no contribution is dropped for it. For
FP8 the rate target is therefore stated in elements rather than in
``s_axis_tready`` cycles. Ingress keeps no more rows waiting for the datapath
than at the BF16 rate, so the latency target holds for FP8 too, although the
last header of an FP8 chunk arrives only four beats before its last beat.

The latency and FP8 rate targets apply at the default 1,024-bit stream. At
``STREAM_BITS = 512`` a result has 16 rows, which the result builder reads one
per cycle, so the latency there is up to eight cycles higher. Both figures
are measured and reported at that width but not held to a target.

Groups are isolated from each other only while the quotas of the running
groups sum to at most ``SLOTS``. A group at full rate holds ``W + 1`` slots,
and up to ``2W`` while its workers are skewed.


18  Known Limits
================

* The lap is 4 bits. Older chunks are judged by the age window and the
  sequence held in the slot, so the lap only has to order chunks no more than
  8 laps (``16 W`` chunks) ahead of the newest chunk of its position. A
  correct child is never more than ``W`` chunks ahead of it. A contribution
  further ahead can allocate a slot and move the newest chunk of its position
  forward, after which the chunks of that position are dropped as STALE_CHUNK
  until the group's next epoch.
* A chunk that was aborted cannot be reopened in the same epoch.
* Notifications go down only. A parent is not told that an inner engine has
  aborted a chunk and ends that chunk by its own timeout.
* The count of uncorrectable words can exceed one per error when rows of the
  aborted chunk were in flight (section 10.2).


19  Child-Order Mode
====================

A group created or modified with ``child_order`` set (CMD1 bit 28) sums its
floating-point chunks in child order, whatever the order in which the
contributions arrive. The same inputs then give the same result bits on every
run and at every engine. A child-order group whose contributions arrive in
child order behaves and performs exactly as a normal group.

19.1  Ordered Chunks
--------------------

A chunk is ordered when the active configuration of its group has
``child_order`` set and the chunk's first contribution is a SUM of FP32, BF16,
FP16, E4M3 or E5M2. With the contributions ``x_0`` to ``x_(n-1)`` of its *n*
children widened to FP32 as in section 7, the result of an ordered chunk is

::

    r_0 = x_0
    r_k = r_(k-1) + x_k        for k = 1 to n - 1

where every add is the FP SUM of section 7. INT32 sums and every min and max
chunk of the group are combined on arrival as in section 6.1, because their
result does not depend on the order. Every other rule of sections 6 to 11
applies to ordered chunks unchanged.

The bit belongs to the configuration, so a modify changes it only at the epoch
flip, when the group holds no slot. No chunk changes mode during its life.

19.2  Fold, Park and Replay
---------------------------

Each ordered chunk has a cursor, which is the lowest child whose contribution
has not yet been added to the chunk slot. It starts at 0. A contribution from
child *c* to an ordered chunk that has not completed is handled as listed
below.

=============================  ================================================
Child *c*                      Action
=============================  ================================================
equal to the cursor            folded into the chunk slot (child 0 overwrites
                               it, every later child is added), and the cursor
                               moves to *c* + 1
above the cursor               parked, which means that its rows are written,
                               widened to FP32, into a parking slot taken from
                               the shared pool
below the cursor, or parked    dropped as DUPLICATE
=============================  ================================================

When the cursor reaches a child whose contribution is parked, the engine
replays it. The parked rows are added to the chunk slot through the same
read-modify-write path as a fold, the parking slot is released, and the cursor
moves on. A run of parked children is therefore replayed one child at a time,
in child order. The chunk completes when the cursor reaches *n*, by a fold or
by a replay, and from then on it follows section 8.2 as any complete chunk
does. A replay is not a packet. It is seen at the ports only in the
``REPLAYS`` counter and in the result.

A parked contribution holds one slot of the shared pool until its replay ends
or its chunk is released, and that slot counts in the group's used count
against its quota. A first contribution from child 0 takes one slot, as in
section 8.1. A first contribution from any other child takes two, the chunk
slot and a parking slot, and is dropped as NO_SLOT unless the used count is at
least 2 below the quota and two slots are free. A later contribution that has
to park is dropped as NO_SLOT unless the used count is below the quota and a
slot is free, and the child's retransmission brings it back. In reverse child
order one chunk holds up to *n* slots, so the quota of a child-order group
must allow ``(W + 1) x n`` slots to run at full rate in any order. A park in a
DRAINING group to a chunk that already owns a slot is allowed, because that
chunk must finish.

When an ordered chunk is released, by its last receipt, an expiry, a timeout,
a poison or an abort, every contribution still parked for it is released
with it, without a replay. Its parking slots return to the pool two at a
time, lowest child first, and the chunk slot follows them. A parking slot gets
a new generation when it is taken and when it is released. At quiesce
``FREE_SLOTS`` plus the used counts of all groups equals ``SLOTS``, parking
slots included.

A parked word is checked when its replay uses it. A corrected error is counted
as in section 10.2. An uncorrectable parked word poisons the fold and aborts
the chunk with a POISON notification, as an uncorrectable stored word does.
A parking read that is discarded and made again is not counted. Every
contribution proves receipt (section 8.3) whether it is folded, parked or
dropped.

19.3  Drops
-----------

A contribution to an ordered chunk that owns a slot and has not completed is
dropped for one of the reasons below. The checks 1 to 12 of section 9.2 come
first, then MISMATCH, then DUPLICATE, and NO_SLOT of a park comes last. Each
drop counts in ``DROP_COUNT`` and ``GRP_DROPS`` as in section 9.1.

=========  ====================================================================
Reason     Cause
=========  ====================================================================
MISMATCH   opcode, dtype or length differs from the chunk's first contribution
DUPLICATE  child below the cursor, or child already parked
NO_SLOT    a park finds the used count at the quota or no free slot, or a first
           contribution from a child other than 0 finds room for fewer than two
           slots
=========  ====================================================================

A new chunk in a DRAINING group is dropped as DRAINING, as in section 8.1. A
parent's result and every contribution to a complete ordered chunk follow
section 8.2.

19.4  Replays and the Buffer
----------------------------

A replay is an op of the slot-op pipeline, issued at the priority of spawned
ops. At most ``REPLAY_CREDITS`` (4) replays are outstanding at once, each from
its issue until the datapath has finished with it, and one chunk has at most
one replay outstanding. Chunks with a replay waiting are served in rotation
over the slot numbers. A replay's rows are taken one per cycle between the
packets of the datapath, so a parked contribution costs the datapath its rows
twice and nothing else.

Parked rows are read on the two banks that the read-modify-write loop leaves
free, the same banks that the result builder reads. The result builder and
the replay reader each hold one of the two result read offsets for a whole
packet or replay, as listed below, so no two accesses ever meet on a bank.

======  ===============  ==================================  ==================
Offset  Bank at phase φ  Result read starts at phase         Replay claims at
                                                             phase
======  ===============  ==================================  ==================
A       φ + 2            1                                   2
B       φ + 3            0                                   1
======  ===============  ==================================  ==================

A result read starts only on an offset that the replay reader does not hold,
and the replay reader claims only an offset that the builder does not hold
and holds at most one at a time. Each side sees the other's hold in the cycle
after it is taken, and the claim phases of one offset are one cycle apart, so
two claims never meet. With one offset held by the replay reader, a result
read waits at most 4 cycles for the start phase of the other, instead of 2.
While a replay waits for an offset, the builder starts packets only on
offset A, so offset B falls free and the replay takes an offset within 6
cycles, however the builder's packets follow each other.

19.5  Counters and Status
-------------------------

Two global counters count the mode's events. They are read and cleared like
the other global counters (section 13.2).

=======  =======  =============================================================
Address  Name     Counts
=======  =======  =============================================================
0x19C    PARKS    contributions parked, including a first contribution from a
                  child other than 0
0x1A0    REPLAYS  replays accepted, one for each parked contribution that is
                  folded into its chunk
=======  =======  =============================================================

A parked contribution counts once in ``GRP_PACKETS``, when it is parked. A
replay counts in no per-group counter. ``PARKS`` minus ``REPLAYS`` is the
number of parked contributions still parked or released with their chunk. At
quiesce it is 0 unless an ordered chunk with a parked contribution has been
aborted, has timed out or has been poisoned.

Bit 14 of ``GRP_STATUS`` reads the child-order bit of the active
configuration (section 13.2).

19.6  Latency, Header Lag and Abort Bounds
------------------------------------------

The bounds below are built from the terms listed here. Their values are given
for 1 KiB BF16 contributions at the default build, and section 20.5 gives
them at two streams.

==============  =====  ==========================================================
Term            Value  Meaning
==============  =====  ==========================================================
REPLAY_CREDITS  4      replays outstanding at most
N_r             8      rows of a replay, ``ceil(length / BEAT_BYTES)``, or
                       ``ceil(length / LANES)`` for FP8
D_r             8      datapath cycles of a replay, ``4 x ceil(N_r / 4)``
I               11     cycles from the decision that leaves a replay waiting to
                       the replay's own decision
L_0             48     latency target of section 17
==============  =====  ==========================================================

The issue term *I* is made up of 2 cycles for the rotating pick, at most 1
cycle for an issue slot and 8 cycles from issue to decision. It grows by 1
cycle for every spawned or background op issued ahead of the replay.

**Latency.** Let *k* be the number of replays of a chunk that are decided
after its last contribution. The first result beat leaves at most

::

    L_0 + REPLAY_CREDITS x D_r + k x (D_r + I)

cycles after the last beat of that contribution, which is ``80 + 19 k``
cycles at the default build. In words, the result may wait for the normal
latency, for the rows of the four replays of other chunks that can hold the
reserved decision entries, and then, for each of its own replays, for that
replay's rows at one per cycle and its issue through the slot-op pipeline.
The bound holds for the traffic of the latency target in section 17. Each
other chunk that has a replay waiting can put one replay ahead of each of the
chunk's own, and adds ``D_r + 1`` cycles to it.

**Header lag.** Replays and the parking releases that follow them take issue
slots ahead of the spawn queue and of headers, but after one of them the next
issue slot goes to the spawn queue or to a waiting header. Between two ops of
section 15.1 ahead of a header there is therefore at most one replay or
parking release, and the lag of a header is at most

::

    57 + 49 = 106

cycles under the conditions of section 15.1, whatever the length of the
replays.

**Abort.** Let *P* be the parked contributions of the group when the abort
starts and *C* the number of its chunks that have any. The parked slots are
released by a drainer that reads each such chunk's row of parking entries once
and then releases its entries two at a time, lowest child first. A chunk with
an odd number of entries releases one in its last step. Ops leave no cycle
free at one op per cycle, so the drainer asks op issue for an empty issue slot
at background priority for the row read and for every step. It waits at most 4
cycles for each step and 8 cycles for each row read, and every chunk adds 4
cycles more, 2 of them for the single entry of an odd last step. A replay of the group that stage
A has accepted before its chunk's release still ends in the datapath behind
the other decisions waiting there, and its parking release then crosses the
pipeline. The abort completes within

::

    14 x MAX_WINDOW + 44 + 2 x P + 12 x C + R

cycles, counted as in section 12.5, where ``R = DEC_QUEUE_DEPTH x (ROWS + 1)
+ I`` if such a replay exists and 0 otherwise. ``DEC_QUEUE_DEPTH`` is 36
(32 packet entries and the 4 replay entries), so the bound is
``268 + 2 x P + 12 x C`` cycles without a replay in flight and
``603 + 2 x P + 12 x C`` with one, at the default build. Every parked entry of
another group's chunk that is released ahead of the group's own adds 2
cycles. The replay term holds while the sources send each packet without
pauses. A packet that pauses on ``s_axis`` while its decision waits ahead of
the replay holds the abort for the length of the pause.


20  Two Streams
===============

A build with ``STREAMS = 2`` has two ingress and two egress streams, each
``STREAM_BITS`` wide. The streams share the slot-op pipeline, the group
table, the slot pool, the buffer and the result builder, so the children of a
group can send on either stream and any packet can target any group. Each
stream follows sections 4 to 19 as the stream of a one-stream build does,
apart from the rules of this section.

20.1  Arrival Order
-------------------

Each ingress stream has its own parser and checker, payload FIFO and header
queue. A stream holds its ``s_axis_tready`` low on a header beat while 8 of
its own accepted headers wait for issue, and its own bit of
``CTRL.ingress_enable`` (section 13.1) closes it between packets.

The headers of both streams are decided in the order in which their header
beats were taken at the ports. When both streams take a header beat in the
same cycle, the header of stream 0 is decided first. This is the arrival
order of section 6.1, so the contributions to one chunk are summed in that
order whichever stream they came on, and the contributions to an ordered
chunk are folded or parked in it (section 19.2). A command waits for the
headers that both streams accepted before its ``CMD_PUSH`` write (section 15).

20.2  Double Rows
-----------------

The accumulator takes one double row per cycle, rows ``2k`` and ``2k + 1``
of one packet across ``DP_LANES`` lanes, and a buffer word holds one double
row. Double row *k* of a slot is in bank ``k mod 4``. The rules of sections
7, 10.2, 10.3 and 19.4 apply with "row" read as datapath row: the four-phase
schedule, the forward to the accumulation four cycles behind, the read of the
stored word eight or more cycles behind, poison, SECDED on every word, and the
two read offsets of results and replays. An FP8 payload beat is one double
row (low half row ``2k``) and is presented to the lanes in one cycle. A replay
reads one double row of its parking slot per cycle.

A packet with an odd row count leaves the high row of its last double row
unused. That row belongs to no element of the chunk, because every
contribution to a chunk has the same length. Its words are not checked when
any unit reads them, so an error in them, injected or not, is never
corrected, counted or recorded and changes no result.

A packet starts in the accumulator only when its decision has been made and
every one of its rows is in its stream's payload FIFO. A packet that pauses
mid-stream therefore holds the later packets of its own stream. It holds a
packet of the other stream, and the packets behind that one, only when both
packets belong to one chunk that still owns its slot. A packet of another
chunk is not held, including one of a chunk that took the slot after the
paused packet's chunk was released.

20.3  Egress
------------

Results, copies and notifications leave on either egress stream. The stream
that carries a packet is free, and so is the order between packets on
different streams. On each stream, packets leave whole and in the order in
which their class was decided. A packet is bound to a stream only when it is
ready to leave, so a held egress stream never stops the other, and while one
stream is held every packet leaves on the other.

The rest of section 11 applies to both streams together. The class shares of
section 11.1 count the packets of both streams. A notification counts against
the notification queue until its beat has been accepted on either stream.
Egress is held in the sense of sections 11.2 and 11.3 only while both streams
are held. The "sent" op of a new result, and the deadline that it starts
(section 8.5), follow the last beat on whichever stream carried it.

20.4  Rates and Targets
-----------------------

The accumulator starts at most one packet in every four cycles for both
streams together. A packet of *D* double rows occupies ``4 x ceil(D / 4)``
cycles from its start. *D* is half the row count rounded up, and the number
of payload beats for FP8. The rates of back-to-back packets of one size on
both streams follow from it, as listed below. Each is also limited by the
ops of section 17, to one packet per ``n`` cycles for both streams together.

=========================  ==================================================
Packet                     Rate on both streams together
=========================  ==================================================
1 to 6 rows                one packet per 4 cycles
7 or 8 rows                every beat of both streams (1 KiB packets use 8
                           of every 9 accumulator cycles at 1,024 bits)
9 to 14 rows (512 bits)    one packet per 8 cycles
15 or 16 rows (512 bits)   every beat of both streams
FP8, 1 to 4 beats          one packet per 4 cycles
FP8, 5 to 8 beats          one packet per 8 cycles
=========================  ==================================================

FP8 traffic is therefore held by the datapath at two streams as well, with
the backpressure of section 17.

The targets at two streams are listed below. They are measured at the full
size with ``STREAMS = 2``. The figures of the 512-bit two-stream build are
reported beside them and are not held to the targets.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Target
     - Condition
   * - each stream's ``s_axis_tready`` high on at least 97% of cycles while
       its source has data
     - 1 KiB BF16 contributions from 16 children in each of 64 active groups,
       split evenly over both streams with the children of every chunk on
       both, no egress backpressure, window at most 8, quotas summing to at
       most ``SLOTS``
   * - at most 48 cycles from the last beat of the last contribution of a
       chunk, on either stream, to the first beat of its result, on either
       stream
     - the same traffic, for every chunk, also when the last children of all
       groups send back to back
   * - FP8 elements taken at no less than 97% of the two-stream BF16 element
       rate, which is two 512-element packets per 9 cycles
     - 512-byte E4M3 contributions, otherwise as above
   * - contribution beats taken on each stream at no less than 97% of the
       datapath bound, which is 72 beats per 124 cycles
     - 1 KiB BF16 contributions from 16 children of each child-order group,
       sent in reverse child order and split as above, with quotas summing to
       at most ``SLOTS``
   * - at most 2% fewer contributions accepted per cycle, and no packet lost,
       in the untouched groups
     - the BF16 traffic above while 100 reconfiguration commands run on other
       groups
   * - every result bit-exact with the transaction model
     - all traffic, summed in the arrival order of section 20.1 or in child
       order, including chunks whose contributions arrive on both streams in
       the same cycle
   * - one-row packets back to back taken at one packet per 4 cycles for
       both streams together, and at one packet per ``n`` cycles when that
       is longer
     - ``n`` as in section 17
   * - header decision lag within the bound of section 20.5
     - the one-row traffic above on both streams, under the conditions of
       section 15.1

In reverse child order 15 of every 16 contributions are parked and
replayed, so every chunk costs the accumulator 31 packets of 4 cycles while
each stream brings 8 packets of 9 beats, which gives the datapath bound.

20.5  Latency, Header Lag and Abort Bounds
------------------------------------------

The bounds of sections 12.5, 15.1 and 19.6 are built from the same terms at
two streams. Two kinds of term change. A header or a command can wait behind
the 8 waiting headers of each stream, and a replay occupies the accumulator
for half as many cycles, because it reads double rows. The issue and decision
pipeline, the spawn queue depth, the background share, the replay issue term
*I* and ``DEC_QUEUE_DEPTH`` are those of a one-stream build. The values below
are for 1 KiB BF16 contributions at the full size.

**Header lag.** The lag of a header is counted as in section 15.1, under its
conditions on both streams. It is made up of the terms below.

============================================================  ======
Term                                                          Cycles
============================================================  ======
16 waiting headers, 8 per stream, each with its ack, release  64
and sent op
16 spawned ops already queued (the spawn queue depth)         16
issue and decision pipeline                                   9
============================================================  ======

The lag is therefore at most 89 cycles. With replays, between two of the 80
ops counted ahead of a header there is at most one replay or parking release,
as in section 19.6, so the lag is at most ``89 + 81 = 170`` cycles.

**Latency.** ``N_r`` counts double rows at two streams, so a 1 KiB BF16 replay
has ``N_r = 4`` and ``D_r = 4``. With *k* replays of a chunk decided after
its last contribution, the first result beat leaves at most

::

    L_0 + REPLAY_CREDITS x D_r + k x (D_r + I)

cycles after the last beat of that contribution, which is ``64 + 15 k``
cycles. Each other chunk that has a replay waiting adds ``D_r + 1`` cycles to
each of the chunk's own replays, as in section 19.6.

**Abort.** The first step of section 12.5 takes up to 8 cycles more, because
the command also waits for the headers that the second stream accepted
before its ``CMD_PUSH`` write, at most 8 and one issue slot each. An abort
therefore completes within ``14 x MAX_WINDOW + 52`` cycles, which is 276
cycles at the default ``MAX_WINDOW`` of 16, counted and conditioned as in
section 12.5. The walk, release and completion terms are unchanged. With
parked entries the bound of section 19.6 becomes

::

    14 x MAX_WINDOW + 52 + 2 x P + 12 x C + R

with *R* as in section 19.6. A replay can now wait behind the packet entries
of both streams. The streams bring their packets side by side, and two
packets of any size take the accumulator no more than ``ROWS + 1`` cycles,
so *R* keeps its value. The bound is ``276 + 2 x P + 12 x C`` cycles without
a replay in flight and ``611 + 2 x P + 12 x C`` with one.
