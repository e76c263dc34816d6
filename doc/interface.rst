Interface
=========

Doune-SD is seen through six bus interfaces and one interrupt line, all on one
clock. Software places 64-byte job descriptors in a ring in memory and moves
the ring tail forward. The block fetches each descriptor, takes one channel
packet and one received-sample packet per job from its input streams, and
sends one LLR packet per job on its output stream. An iterative job also takes
one a-priori packet on a third input stream. When a job's packet has
closed, the block writes the job's status into the descriptor and raises an
interrupt. Field widths and offsets below are also in ``rtl/dsd_pkg.sv`` and
``sw/dsd_regs.h``.

Clock and reset
---------------

============ ===== ==============================================================
Port         Dir   Description
============ ===== ==============================================================
``clk``      in    The only clock, 320 MHz.
``rst_n``    in    Active-low reset. It is asserted asynchronously and released
                   through a synchronizer, and it is the ARESETn of all six
                   interfaces.
``irq``      out   Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``.
============ ===== ==============================================================

While ``rst_n`` is low, and in the cycle it is sampled low, every READY and
VALID output of the block is low. Reset clears all control state: registers,
ring pointers, the job table, every FIFO, queue and engine context, the reorder
buffer pointers and the counters. RAM contents are not cleared and are never
read before they are written. AXI transactions in flight are abandoned, so the
memory and the stream peers must be reset together with the block. The first
clock edge after the synchronized reset releases can already accept an
AXI4-Lite request and a stream beat.

The a-priori stream is one of those streams, and its TREADY is low in reset
like the others. Because no job takes input before a descriptor has been
fetched after reset, a beat that the sender offers on the a-priori stream in
the first cycle after reset waits with the sender, and is judged by the
sequence rule of the first job that takes input. Reset empties the a-priori
FIFO and discards an a-priori beat that the block held, without counting it.

AXI4-Lite slave (``s_axil_*``)
------------------------------

32-bit data and 12-bit byte addresses, with the usual AW, W, B, AR and R
channels (``awaddr``, ``awprot``, ``wdata``, ``wstrb``, ``bresp``, ``araddr``,
``arprot``, ``rdata``, ``rresp``). One write and one read can be in progress
at once. A write completes when both its address and its data have been
accepted, in either order. Byte strobes are honoured for every writable field.
An access to an unmapped offset returns OKAY and reads as zero. When a read and
a write of the same register complete in the same cycle, the read returns the
value from before the write.

AXI4 master (``m_axi_*``)
-------------------------

32-bit addresses, 128-bit data, 4-bit IDs (always zero). The signals are those
of AXI4 without lock, QoS, region and user: ``awid``, ``awaddr``, ``awlen``,
``awsize``, ``awburst``, ``awcache``, ``awprot``, ``wdata``, ``wstrb``,
``wlast``, ``bid``, ``bresp``, and the same for the read channels.

* A descriptor is read as one INCR burst of four 16-byte beats
  (``arlen`` = 3, ``arsize`` = 4) at ``RING_BASE + 64 * index``.
* A status is written as one single-beat INCR write of 16 bytes
  (``awlen`` = 0, all strobes set) at ``RING_BASE + 64 * index + 48``.
* ``arcache`` and ``awcache`` are 0011, ``arprot`` and ``awprot`` are 000.
* At most two descriptor reads and one status write are outstanding.
* A SLVERR or DECERR response on any beat of a read, or on a write response,
  is a bus error (see `Errors`_).

Channel stream (``s_axis_chan_*``)
----------------------------------

128-bit AXI4-Stream slave with ``tvalid``, ``tready``, ``tdata``, ``tlast`` and
a 2-bit ``tuser``. For every symbol of the job, and within it every PRB in
increasing order, there is one header beat followed by three channel matrices
of NR beats each, one matrix per group of four subcarriers and one receive
antenna row per beat. A PRB therefore takes 1 + 3·NR beats (13 at NR = 4 and
25 at NR = 8), and a job's channel packet has ``SYM_COUNT * PRB_COUNT * (1 +
3 * NR)`` beats.

===================== ===========================================================
Field                 Meaning
===================== ===========================================================
``tuser[0]``          Start bit, set on the first beat of a job's packet only.
``tuser[1]``          Header bit, set on header beats only.
``tlast``             Set on the last beat of the packet only.
header ``[31:0]``     σ², the complex noise variance E|n|² per receive
                      antenna, unsigned integer in squared input LSBs.
header ``[32]``       Saturation flag for this PRB and symbol.
header ``[33]``       The sender's receive antenna count, 0 for four and 1 for
                      eight. Only the packet's first header is checked.
header ``[63:48]``    Job sequence number. Only the packet's first header is
                      checked.
matrix beat *r*       Receive antenna *r* (0 to NR - 1) of the group's matrix.
                      Entry *l* (layer 0 to 3) is in ``[32l+31:32l]``, with I in
                      the low half and Q in the high half, both signed 16-bit.
===================== ===========================================================

Entries of layers at or above NT are ignored. Other header bits are ignored.

Received-sample stream (``s_axis_rx_*``)
----------------------------------------

128-bit AXI4-Stream slave with ``tvalid``, ``tready``, ``tdata``, ``tlast`` and
an 18-bit ``tuser``. The REs come in RE order (symbol, then PRB, then
subcarrier), and each RE takes NR/4 beats: one beat at NR = 4, and two at
NR = 8, with antennas 0 to 3 in the first beat and 4 to 7 in the second. A
job's packet therefore has ``SYM_COUNT * PRB_COUNT * 3 * NR`` beats. Antenna
*r* is in ``[32q+31:32q]`` of its beat, with q = *r* mod 4, I low and Q high.

==================== ===========================================================
Field                Meaning
==================== ===========================================================
``tuser[0]``         Start bit, set on the first beat of a job's packet only.
``tuser[16:1]``      Job sequence number, on the first beat.
``tuser[17]``        The sender's receive antenna count on the first beat, 0 for
                     four and 1 for eight. Ignored on other beats.
``tlast``            Set on the last beat of the packet only.
==================== ===========================================================

A-priori stream (``s_axis_apri_*``)
-----------------------------------

128-bit AXI4-Stream slave with ``tvalid``, ``tready``, ``tdata``, ``tkeep``,
``tlast`` and a 17-bit ``tuser``. It carries one packet per iterative job (see
`Iterative jobs`_) and none for a plain job. The packet is packed exactly as
the job's own LLR packet on the LLR stream: the REs in RE order, within an
RE one LLR per bit of the desired layers in original layer order, and within a
layer the bits in mapping order (b0 first), sixteen LLRs to a beat without
gaps. A job of R REs with n LLRs per RE therefore has L = R·n a-priori LLRs in
⌈L/16⌉ beats.

==================== ===========================================================
Field                Meaning
==================== ===========================================================
``tuser[0]``         Start bit, set on the first beat of a job's packet only.
``tuser[16:1]``      Job sequence number, on the first beat.
``tdata[8i+7:8i]``   LLR *i* of the beat, a two's complement byte. A positive
                     value favours bit 0.
``tkeep``            All ones except on the last beat, where it marks the LLRs
                     from byte 0 upwards, as on the LLR stream. Not checked.
``tlast``            Set on the last beat of the packet only.
==================== ===========================================================

The block takes the packet's length from the descriptor, so it neither checks
TKEEP nor removes null bytes, and it ignores the bytes past the job's last LLR
on the last beat. A byte of -128 is taken as -127 and counted in
APRI_CLAMPED_BYTES, so its magnitude never wraps.

As an example, a job of one PRB in one symbol with NT = 2, layer 0 in 16-QAM
and layer 1 in 64-QAM has n = 10 and L = 120. Its packet has eight beats, and
the last one has ``tkeep`` = 0x00FF. RE 1 takes bytes 10 to 15 of the first
beat and bytes 0 to 3 of the second, where bytes 10 to 13 are b0 to b3 of
layer 0 and the next six bytes are b0 to b5 of layer 1.

LLR stream (``m_axis_llr_*``)
-----------------------------

128-bit AXI4-Stream master with ``tvalid``, ``tready``, ``tdata``, ``tkeep``,
``tlast`` and a 16-bit ``tuser``. A job that is not rejected sends exactly one
packet. The packet holds the LLRs of the job's REs in RE order, packed without
gaps, sixteen 8-bit LLRs per beat with LLR *i* of the beat in
``[8i+7:8i]``. Within an RE the LLRs come in original layer order, and within
a layer in the bit order of the TS 38.211 modulation mapping (b0 first), so an
RE carries 2 to 32 LLRs. In interference mode (NI > 0) only the desired layers
0 to NS-1 are sent, so an RE carries one LLR per bit of mod[0] to mod[NS-1],
and an erased RE sends as many zeros. ``tkeep`` is all ones except on the last
beat of a packet, where it marks the valid bytes from byte 0 upwards.
``tuser[i]`` is set when LLR *i* belongs to an erased RE. ``tlast`` is set on
the packet's last beat.

An LLR is a two's complement byte. A positive value favours bit 0. Every LLR
of an RE that is not erased has a magnitude from 1 to 127. Every LLR of an
erased RE is 0. The value -128 never occurs.

In an iterative job the bytes are extrinsic values, and their sign need not
follow the stage-1 path (see `Iterative jobs`_). The magnitude rules above hold
for every job.

Registers
---------

All registers are 32 bits wide. Reserved bits read as zero and ignore writes.

=========== ================= ====== ========================================================
Offset      Name              Access Fields
=========== ================= ====== ========================================================
0x000       ID                RO     0x4453_4401.
0x004       CTRL              RW     [0] ENABLE: fetch descriptors. [1] ABORT: write 1 to
                                     abort, reads 1 until the abort completes.
0x008       STATUS            RO     [0] BUSY (a job is in the table). [1] HALTED (the ring
                                     stopped on a bus error). [2] ABORTING. [7:4] code of the
                                     last completed job. [9:8] jobs in the table.
0x00C       IRQ_STATUS        W1C    [0] JOB_DONE. [1] JOB_ERROR (a job completed with a code
                                     other than OK). [2] BUS_ERROR. [3] ABORT_DONE.
0x010       IRQ_ENABLE        RW     [3:0] one enable per IRQ_STATUS bit.
0x014       RING_BASE         RW     [31:6] descriptor ring base address, 64-byte aligned.
0x018       RING_SIZE         RW     [15:0] number of descriptors in the ring, 1 to 65535.
0x01C       RING_HEAD         RO     [15:0] index of the oldest descriptor not yet completed.
0x020       RING_TAIL         RW     [15:0] index one past the newest descriptor written by
                                     software.
0x024       ILL_COND          RW     [15:0] ill-conditioning threshold, unsigned Q8.8.
                                     Reset value 0x0010.
0x028       INPUT_TIMEOUT     RW     [23:0] input time-out in cycles. Reset value 0x01_0000.
                                     Zero is taken as 2^24.
0x02C       COUNTER_CTRL      RW     [0] CLEAR: write 1 to clear every health counter.
                                     Reads as zero.
0x100-0x1FF COUNTERS          RO     Health counters, see `Health counters`_.
=========== ================= ====== ========================================================

RING_BASE, RING_SIZE, ILL_COND and INPUT_TIMEOUT may only be changed while
CTRL.ENABLE is 0, STATUS.BUSY is 0 and RING_HEAD equals RING_TAIL. Then no job
is in the table and no descriptor fetch is in flight, because the block only
fetches descriptors between RING_HEAD and RING_TAIL. RING_SIZE = 0 is taken as
65,536 descriptors. Software must keep RING_TAIL below RING_SIZE, and must give
each descriptor the SEQ of the one before it plus 1, modulo 2^16, because the
input streams tell stale packets from lost ones by that order. The register
address is decoded from bits [11:2], so the two low address bits are ignored.
A write of CTRL.ABORT = 1 while an abort runs is ignored. Software should write
CTRL.ABORT as 0 when it only changes CTRL.ENABLE, because CTRL.ABORT reads 1
during an abort. RING_BASE, RING_SIZE, RING_HEAD, RING_TAIL, CTRL and
IRQ_ENABLE reset to 0. A write of CTRL.ENABLE in the cycle the block clears it
(bus error, end of abort) loses. An EXOKAY response counts as OKAY. The job
table, the descriptor decoded ahead and the reads in flight hold at most three
jobs together.

An IRQ_STATUS bit reads 1 from the second cycle after the handshake of its
event. For JOB_DONE and JOB_ERROR that is the B of the status write, and for
BUS_ERROR the B with the error or the last read beat of a descriptor with an
error on any beat. ABORT_DONE reads 1 from the cycle in which CTRL.ABORT reads
0. ``irq`` follows in the same cycle.

Descriptor ring
---------------

The block owns the descriptors from RING_HEAD up to, not including, RING_TAIL,
modulo RING_SIZE. While CTRL.ENABLE is 1 and the ring is not halted, it fetches
each descriptor in turn, one or two ahead of the job that is running, so that
back-to-back jobs leave no gap. A job completes when its status has been
written and the write has been acknowledged with OKAY. RING_HEAD then moves on
by one and IRQ_STATUS.JOB_DONE is set, with JOB_ERROR as well when the code is
not OK. Jobs complete in ring order.

A descriptor is taken when its fetch is issued. A write of RING_TAIL during a
fetch never changes the descriptor being fetched. The new value is seen when
the next fetch is decided, so a descriptor beyond the old tail is fetched one
cycle after the write at the earliest. Software must not write a descriptor
between RING_HEAD and the old tail.

Descriptor layout
-----------------

Little-endian, 32-bit words at byte offset ``4w``.

==== ========== ============== ===================================================================
Word Bits       Field          Meaning and check
==== ========== ============== ===================================================================
0    [15:0]     SEQ            Job sequence number, matched against the job's input packets.
0    [16]       APRI           1: iterative job, which also takes an a-priori packet. 0: plain
                               job.
1    [2:0]      NT             Layers, 1 to 4.
1    [6:4]      NS             Desired layers (layers 0 to NS-1), 1 to NT.
1    [9:8]      NI             Interfering layers (layers NS to NT-1), 0 to 2, NS + NI = NT.
1    [11:10]    NR             Receive antennas: 0 for four, 1 for eight. 2 and 3 are rejected.
1    [12]       ORDER          0: standard sorted order. 1: modified order. Ignored when NI > 0,
                               where the modified order is always used.
1    [23:16]    MOD            Two bits per layer, layer *l* at [17+2l:16+2l]: 0 QPSK,
                               1 16-QAM, 2 64-QAM, 3 256-QAM. Interferer entries are unused.
1    [31:24]    CAND           Candidate modulation sets of interferer 0 ([27:24]) and 1
                               ([31:28]), bit m for the modulation coded m in MOD. Two to four
                               bits set for each interferer i < NI. Ignored for i ≥ NI.
2    [3:0]      SYM_FIRST      First OFDM symbol, 0 to 13.
2    [7:4]      SYM_COUNT      Symbols, 1 to 14, SYM_FIRST + SYM_COUNT at most 14.
2    [16:8]     PRB_FIRST      First PRB, 0 to 272.
2    [25:17]    PRB_COUNT      PRBs, 1 to 273, PRB_FIRST + PRB_COUNT at most 273.
3    [7:0]      T1             Stage-1 node cap, NT to 255. With NI > 0, T1 + T2 is also at
                               least 2·NT.
3    [23:8]     B              Four 4-bit counter-hypothesis counts b_1 (root, [11:8]) to
                               b_4 ([23:20]), each 1 to 8 for the counter levels: i = 1 to NT
                               when NI = 0, i = NI + 1 to NT when NI > 0. Others are ignored.
3    [31:24]    LLR_SCALE      Output scale, unsigned Q4.4, nonzero.
4    [15:0]     LMAX           LLR clip in LLR units, unsigned Q10.6, nonzero.
4    [23:16]    N              Vote window in REs, 1 to 64 (interference mode only).
4    [31:24]    VBIAS          Vote bias, unsigned, any value (interference mode only).
5    [8:0]      G              PRBs per classification group, 1 to 273 (interference mode only).
5    [23:16]    APRI_SCALE     Metric units per a-priori LSB, unsigned Q2.6, nonzero (iterative
                               jobs only).
12   [3:0]      status code    Written by the block, see `Status record`_.
==== ========== ============== ===================================================================

Other bits of words 0 to 11 are reserved and ignored. A descriptor that fails
any check in the table is rejected with FIELD_ERROR, and one with NI greater
than 0 that passes them runs in interference mode. The stage-2 cap is
T2 = Σ b_i (NT + 1 - i) over the counter levels (i = 1 to NT, or only the
desired levels i = NI + 1 to NT when NI > 0), and the node budget of every RE
is T1 + T2. In interference mode NT is at least 2, because NS is at least 1.
MOD entries of interferer layers and ORDER are not checked there. The budget
check keeps room for a voting RE's two first descents (see the detection
chapter, "Interference mode").

NR sets the number of receive antennas of the job's input packets, and no
other check depends on it. NT is at most 4 at either NR, so the detection of
an RE after the rotation is the same for both. Jobs of both NR can follow each
other in the ring in any order. An NR code of 2 or 3 is rejected with
FIELD_ERROR, and the packets of such a job are drained at the lengths of
NR = 8 (see `Input packets and jobs`_).

Status record
-------------

One 16-byte write to descriptor bytes 48 to 63.

======= ============= ==========================================================
Bits    Field         Meaning
======= ============= ==========================================================
[3:0]   CODE          Completion code, see below.
[8]     DONE          Always 1.
[31:16] SEQ           SEQ of the descriptor.
[63:32] OUTPUT_RES    REs sent in the job's LLR packet.
[95:64] ERASED_RES    Of those, REs sent as erasures.
======= ============= ==========================================================

Bits not in the table are written as 0.

==== ============== ================================================================
Code Name           Meaning
==== ============== ================================================================
0    OK             Every RE detected or erased for a reason in its own input.
1    FIELD_ERROR    Descriptor rejected. No LLR packet. Input packets drained.
2    BUS_ERROR      Not written (the bus failed). Reported through IRQ and STATUS.
3    LENGTH_ERROR   An input packet was short, long or misframed.
4    FRAMING_ERROR  An input packet carried the wrong job sequence number.
5    INPUT_TIMEOUT  An input packet stalled for INPUT_TIMEOUT cycles.
6    ABORTED        The job was in the table when CTRL.ABORT was written.
7    NR_MISMATCH    An input packet was sent for the other receive antenna count.
==== ============== ================================================================

When several errors hit one job, the code is the first error detected, and
ties in one cycle take the lowest code.

Input packets and jobs
----------------------

Jobs take their input packets in ring order, one job at a time. A job's input
starts when the previous job's input has ended and every group of the previous
job but the last has left the input buffer. A job's input has ended when both
packets are complete, when the job ended early (short packet, time-out, the
next job's sequence number, an NR mismatch), or when it was rejected and its
packets drained. Stream READY is low while no job is taking input, apart from a
first beat that the block holds, so packets that arrive early wait with the
sender. The one exception is the drop after a failed status write (see
`Errors`_). While the QR unit keeps up, each group of the previous job that is
still in the input buffer delays the next job's input by up to one QR interval
(16 cycles).

The two streams are independent, and the sender must drive them so. Either
stream may lead the other by a fixed amount. Past it, the block holds that
stream's READY low until the other stream catches up.

The channel stream may lead by two PRBs beyond the group whose samples are
awaited at NR = 4, and by one PRB at NR = 8. Count the job's channel beats
from 1 at its start beat, headers included, and let r be the number of the
job's REs whose samples the block has counted, so that group g = ⌊r/4⌋ (from
0) is the one awaited. The block takes channel beat n only while

===== =====================================================
NR    Channel beat n is taken while
===== =====================================================
4     ``n ≤ 13 · ⌊g/3⌋ + 4 · (g mod 3) + 31``
8     ``n ≤ 25 · ⌊g/3⌋ + 8 · (g mod 3) + 34``
===== =====================================================

which is every beat up to the end of group g and one lead more, 26 beats at
NR = 4 and 25 beats at NR = 8. For example, at NR = 4 the block takes beats 1
to 31 before any sample (PRB 0, PRB 1, and the header and first group of PRB
2), and beat 32 waits for the fourth RE. At NR = 8 it takes beats 1 to 34
before any sample (PRB 0, and the header and first group of PRB 1), and beat 35
waits for the fourth RE, which is the eighth sample beat. Once REs 0 to 19 have
counted at NR = 8, group 5 (the last group of PRB 1, ending at beat 50) is
awaited and the block takes beats up to 75, the end of PRB 2. An RE counts from
the second cycle after the cycle in which the block takes its last sample beat,
and later while the y FIFO is full. The lead ends when the job's sample packet
ends (at its TLAST or a start bit inside it) or the job's input is cut short by
a time-out or the next job's sequence number, and from then on the rest of the
channel packet is taken as fast as the block can use it. The lead does not
reach into the next job: the next job's channel packet waits with the sender
until that job's input starts, apart from its first beat, which the block
takes and holds when it comes right behind this job's last beat. Within the
lead, READY stays high as long as the QR unit keeps up with the groups; a QR
unit that falls behind can fill the channel FIFO and hold READY low earlier.

The samples may lead by the y FIFO. At either NR the block holds at most 257
REs that the rotation has not taken, 256 in the y FIFO and one in the intake.
Each y FIFO entry holds a whole RE of up to eight antennas, and at NR = 8 an
RE enters the FIFO only once both of its beats are in. While the y FIFO is
full and the intake holds a whole RE, the sample READY is low, and the block
takes the next sample beat in the cycle after the rotation takes an RE. The
rotation takes a group's four REs together with the group's QR result, so at
the ports the sample stream can lead the channel stream by 257 REs (257·NR/4
beats) plus those of the groups that have left the input buffer and not yet
reached the rotation.

Cycles in which the block holds a stream's READY low never count toward the
time-out, but the other stream's idle cycles do (see below). A sender that
sends the whole channel packet before the first sample therefore ends as
INPUT_TIMEOUT when the packet is longer than the lead before the first RE, 31
beats at NR = 4 and 34 at NR = 8. That is any job with SYM_COUNT × PRB_COUNT
above 2 at NR = 4, and above 1 at NR = 8. A sender that sends every PRB's
channel beats before that PRB's samples never reaches the lead.

The first beat of a job's packet on each stream must have the start bit, and
the packet's sequence number is compared with SEQ modulo 2^16. Let d be the
packet's number minus SEQ, modulo 2^16, and W = 8 the sequence window
(``SEQ_WINDOW``).

* d = 0: the packet belongs to this job.
* d from 1 to W: the packet belongs to job SEQ + d. Its first beat is taken
  into the block and held for that job, and the rest stays with the sender.
  If the running job has not yet taken its own packet on that stream, that
  packet was lost, and the job ends as FRAMING_ERROR with every RE erased.
  Each job from SEQ + 1 to SEQ + d - 1 judges the held beat in the same way
  when its input starts, so it ends as FRAMING_ERROR at once, and job SEQ + d
  takes the packet. A job that has already taken its own packet is not
  affected.
* Any other d: the packet is stale. It is dropped up to its TLAST and counted
  in STALE_PACKETS, and the stream waits for the next packet. The job is not
  affected.

So a packet is only ever taken for the running job or held for one of the W
jobs behind it. A stale packet is taken for a later job only when it is 2^16 -
W to 2^16 - 1 jobs old, because its number then lies 1 to W ahead of SEQ, and a
packet of any other age is dropped. For example, with SEQ = 40000 a packet
numbered 7233 (32,767 jobs old), 7232 (32,768 old), 39999 or 40009 is dropped,
and a packet numbered 40001 to 40008 ends the job as FRAMING_ERROR and is held,
whether it belongs to a later job or is 65,528 to 65,535 jobs old.

A start beat that the block takes after the running job has seen the TLAST
of its own packet on that stream is judged by the next job, when that job's
input starts, because the running job can no longer lose that packet. This
differs from judging it at once only for d = W + 1, which the next job holds
instead of dropping.

Beats without a start bit that arrive while a job waits for its packet are
dropped without an error code. No group of a job leaves the input buffer
before both of its packets have passed the sequence check, so a FRAMING_ERROR
job never sends an RE that is not erased.

The start beat of the job's own packet (d = 0) on the channel and sample
streams also carries the NR that the sender used (header bit [33] and
``tuser[17]``). The block compares it with the descriptor's NR in the cycle it
takes the beat. When they differ, the job ends as NR_MISMATCH with every RE
erased, as for FRAMING_ERROR. It takes no beat from the second cycle after the
mismatched start beat on, and the rest of both of its packets is drained like
that of any job that ended early. The NR check is part of the check that lets
groups leave the input buffer, so an NR_MISMATCH job never sends an RE that is
not erased. A held start beat is checked by the job that takes it, and a stale
one is not checked. The check is also made for a rejected descriptor, with NR
codes 2 and 3 taken as eight antennas. Its code stays FIELD_ERROR, and a
mismatch ends its drain at that beat. As an example, job 9 has NR = 4, one
symbol and two PRBs (26 channel and 24 sample beats), and the front end sends
its packets at NR = 8 (50 and 48 beats). The job ends at the first of the two
start beats that the block takes, say the channel one, and sends 24 erased REs
with code NR_MISMATCH. The channel stream's drain allowance grows by the 49
beats after the start beat and the sample stream's by 48. The sample packet, which starts after the job has ended,
is dropped as stale by job 10. The drain allowance of a job that ends as
NR_MISMATCH is counted at the lengths of NR = 8 on both streams, whatever the
descriptor says, so every late beat of a sender at NR = 8 lies within it. An
allowance that is too large for a sender at NR = 4 does no harm, because it is
cleared when the next job takes its own packet.

A packet that ends before its length is short: every group of four with a
missing RE leaves as erasures (LENGTH_ERROR). Beats after the expected length
up to TLAST are dropped (LENGTH_ERROR). A start bit inside a packet ends the
packet as short at that point, and the beat with the start bit begins the next
packet. A channel beat whose header bit does not match its position in the PRB
is misframed: the rest of the packet is dropped and the job ends as short.

At NR = 8 an RE enters the block whole. When the sample packet is cut between
the two beats of an RE, the first beat, which the block has taken, is
discarded, and that RE and every RE after it are missing, as in a short
packet. The cut can be a TLAST on the RE's first beat, a start bit on the beat
after it, a time-out, an abort or a reset. A half RE never pairs with a beat
of the next packet. As an example, a job at NR = 8 with 12 REs (24 beats)
receives 13 beats and then the start beat of the next job's packet. REs 0 to
5 are taken, the 13th beat is discarded, REs 6 to 11 are missing, and REs 4 to
11 leave as erasures. The job ends as LENGTH_ERROR. The next job takes its
packet from that start beat.

The time-out counter of the running job counts every cycle in which at least
one stream still owes the job beats, the block holds that stream's READY high,
and that stream gives the job no beat that the job takes. A beat that is
dropped, such as a beat of a stale packet or a beat without a start bit while
the job waits for its packet, is an idle cycle, so no traffic on a stream can
hold a job. Every beat that the job takes restarts the counter. Two kinds of
cycle neither count nor restart it:

* cycles in which the block holds READY low on every stream that still owes
  the job beats;
* cycles in which a stream delivers a dropped beat while its drain allowance
  is above zero. The beat uses up one of the allowance.

The drain allowance covers the late rest of the packets of jobs that ended
early, so that one late packet never times out the jobs behind it. Each stream
keeps one. When a job's input ends before the job has seen the end (TLAST) of
its own packet on a stream (time-out, abort, FRAMING_ERROR, NR_MISMATCH, a
packet cut by a start bit, or a rejected descriptor whose drain ends early),
the stream's allowance grows by the beats still missing to the expected length,
and it saturates at 2^20 - 1. A first beat of an RE that was discarded at a cut
counts as taken. A packet that ends short at its TLAST adds nothing, because no
rest of it can follow. During an abort the beats drained for the job count as
its own. The allowance is cleared when a job takes its own packet on that
stream (a start beat with d = 0) and by reset. For a rejected descriptor the
expected lengths come from its raw SYM_COUNT, PRB_COUNT, NR, NS and MOD fields
as for a valid one, with NS above 4 taken as 4 and an NR code of 2 or 3 taken
as NR = 8, so a zero count gives 0. An oversized allowance lasts only until a
job takes its own packet on that stream, which clears it. Beats past the
allowance count as idle. As an example, with INPUT_TIMEOUT = 4,096 and
one-symbol jobs of 273 PRBs (3,276 sample beats), job J's samples pause after
1,000 beats and J times out. The stream's allowance becomes 2,276, so job J + 1
does not count the 2,276 late beats of J when they arrive, and takes its own
packet behind them.

When the counter reaches INPUT_TIMEOUT, the job ends as short with code
INPUT_TIMEOUT, and the rest of its packets is dropped up to TLAST when it
arrives, or as a stale packet. With the job's last beat taken in cycle c and
every later cycle counting, a beat offered in cycle c + INPUT_TIMEOUT is still
taken, and from cycle c + INPUT_TIMEOUT + 1 on the job takes none.

The expected length on a stream is the packet's beat count given with the
stream above, at the NR of the job's descriptor:
``SYM_COUNT * PRB_COUNT * (1 + 3 * NR)`` channel beats, NR/4 sample beats per
RE and ⌈L/16⌉ a-priori beats.

Packet lengths, length errors, the leads and the drain allowance count beats
at the job's own NR, whereas the sequence window counts jobs and the time-out
counts cycles. The largest job at NR = 8 (14 symbols of 273 PRBs) has 91,728
sample and 95,550 channel beats, and every beat count of the block is 17 bits
wide (``BEAT_COUNT_W``) to hold them.

A rejected descriptor's packets are drained by the same rules, and produce no
output. A rejected descriptor with SYM_COUNT or PRB_COUNT 0 needs no packet. A
packet sent for it is drained to its TLAST unless its input ends first, and
without one its input ends at the start beat of a later job (d from 1 to W),
or at the input time-out when none comes. Until then a stream without its
packet counts toward the time-out as one that still owes the job beats. On
the a-priori stream of such a descriptor with APRI = 1 only the a-priori
packet of a later iterative job sends that start beat, also when the host
sends it early as `Taking the packet`_ allows. So once the descriptor has
taken its own channel and sample packets, it waits for the time-out unless
such a start beat comes first.

Lost packets
~~~~~~~~~~~~

A front end that loses packets on one stream and keeps sending gets back in
step by itself as long as no more than W packets in a row are lost. Say the
packets of jobs J to J + k - 1 are lost on the sample stream, the sender sends
on with job J + k, and the other streams are complete.

=========== ===================================================================
k           What the host sees
=========== ===================================================================
1 to W      Jobs J to J + k - 1 end as FRAMING_ERROR with every RE erased, and
            job J + k and every later job run normally. Job J takes no beat
            from the second cycle after it judges the start beat of J + k on,
            and each job from J + 1 on none from the second cycle after its
            input starts. Each of them ends once its groups have left the
            input buffer as erasures, at one QR interval (16 cycles) a
            group while the QR unit and the rotation keep up. Their channel packets are dropped,
            as the rest of a job that ended early or as stale packets, within
            the drain allowance.
W + 1 or    The start beat of J + k is stale for job J, and so is every later
more        packet while job J runs. Job J ends as INPUT_TIMEOUT after
            INPUT_TIMEOUT idle cycles, at most INPUT_TIMEOUT cycles plus the
            drain allowance after the last beat it takes. The
            next job judges the packets that arrive after that by its own SEQ,
            so the block is back in step when the sender's next start beat is
            within W of it, and otherwise every job ends as INPUT_TIMEOUT in
            the same way.
=========== ===================================================================

Where the window is not enough, the host gets the block back in step on that
stream without a reset. When it sees a job J end as INPUT_TIMEOUT and its own
packets on that stream are ahead of the block's, it sends next the packet of
job J + W on that stream, followed by the later jobs in ring order, and
leaves out the packets between J + 1 and J + W - 1. Jobs J + 1 to J + W - 1
then end as FRAMING_ERROR, or as INPUT_TIMEOUT for the one that runs while
the host reacts, and job J + W runs normally. This holds as long as the packet
of J + W starts within (W - 2) · INPUT_TIMEOUT cycles of the end of job J,
because the running job is then at most J + W - 1. The host sends the other
streams' packets as before.

On the a-priori stream, with each packet sent by the rule of `Taking the
packet`_, a job whose a-priori packet was lost ends as FRAMING_ERROR when the
start beat of the next a-priori packet reaches the block before the job's input
has ended, and as INPUT_TIMEOUT otherwise. Every other job runs normally.

Erasures
--------

An erased RE has every LLR 0 and its ``tuser`` bits set. REs are erased, with
the job code unchanged, when their PRB header has σ² = 0 or the saturation flag
set, when their group is ill-conditioned (see the detection chapter) or when
the QR or rotation arithmetic saturates a value the search uses. REs are erased
with an error code when input is missing or mismatched, as above, and on abort.
A saturated ȳ sets ERASE_NUMERIC, and counts in NUMERIC_ERASED_RES, also when
the RE is erased for another reason, such as an ill-conditioned group.

Iterative jobs
--------------

A job with APRI = 1 is iterative. It detects its REs again with a-priori LLRs
L_A that the channel decoder feeds back, and it sends extrinsic LLRs. The host
issues the job again with the same channel and sample packets and adds an
a-priori packet, in which LLR *i* belongs to the same bit as LLR *i* of the
job's LLR packet. Everything that this section does not change is as for a
plain job, and nothing here changes a plain job.

An a-priori byte *a* stands for ``|L_A| = |a| · APRI_SCALE`` in metric units
(2^-6 LLR), exactly, so at most 127 · 255 = 32,385. Its sign is the byte's
sign. For example, a decoder whose bytes carry 4·L_A sets APRI_SCALE = 0x10
(0.25). The descriptor check rejects APRI = 1 with APRI_SCALE = 0 as
FIELD_ERROR, and APRI_SCALE is ignored when APRI = 0.

Output
~~~~~~

Each LLR byte of an iterative job carries the extrinsic value
L_E = L_D - L_A of the detection chapter ("Iterative detection"), clipped to
±Lmax, scaled by LLR_SCALE and saturated to ±127 as for a plain job. L_D is the
a-posteriori value. Its sign is that of the bit in the lowest-metric path that
the search finished, which for an RE whose a-priori bytes are all 0 is the
stage-1 path, and an extrinsic byte can have the opposite sign. When the magnitude of a non-erased
L_E rounds to 0, the byte is sent as magnitude 1 with the sign of L_D, so 0
still means erasure only. Erased REs, ``tkeep``, ``tuser``, ``tlast`` and the
status record follow the plain rules. With every a-priori byte 0, the LLR
packet and the status record are those of the same job run as a plain job.

Taking the packet
~~~~~~~~~~~~~~~~~

The a-priori stream follows the sequence rule and the drop rules of the sample
stream (see `Input packets and jobs`_), with two changes. Stale packets are
counted in APRI_DROPPED_PACKETS instead of STALE_PACKETS, and the stream keeps
taking beats while a plain job takes input, as described below. An iterative
job's input has ended when all three of its packets have ended, or when the job
ends early. No group of an iterative job leaves the input buffer before all
three packets have passed the sequence check, so a FRAMING_ERROR job never
sends an RE that is not erased.

A plain job takes no a-priori packet. While it takes input, the block still
takes a-priori beats, so that a packet meant for no job can never hold the
stream. A start beat is then judged by its sequence number.

* d = 0: the packet carries the plain job's own number and belongs to no
  job. It is dropped up to its TLAST and counted in APRI_DROPPED_PACKETS.
* d from 1 to W: the packet belongs to a later job. Its first beat is taken
  and held, and the plain job is not affected. Later plain jobs go on holding
  it, and an iterative job between the plain job and job SEQ + d, which has
  lost its own a-priori packet, ends as FRAMING_ERROR when it judges the beat.
* Any other d: the packet is stale, dropped up to its TLAST and counted in
  APRI_DROPPED_PACKETS.

So a host can send an iterative job's a-priori packet once the job that takes
input is no more than W jobs before it. As an example, job 5 is iterative, job
6 plain and job 7 iterative, and the host sends the a-priori packets of jobs 5
and 7 back to back. Job 5 takes its own packet, and the start beat of job 7's
packet (d = 2) is held through jobs 5 and 6 and taken by job 7.

A rejected descriptor with APRI = 1 has its a-priori packet drained by the
same rules as its other two packets. A rejected descriptor with APRI = 0 is
treated as a plain job on the a-priori stream.

A start beat is judged by the job whose input is running in the cycle it is
taken, except that a start beat taken in the same cycle as the job's last
input beat on another stream, or after the job's own a-priori packet has ended,
is judged by the next job. The last input beat is the beat that ends the job's
input, which on the channel and sample streams is the later of its last channel
beat and its last sample beat. So a start beat taken with the last sample beat
while the channel packet still runs is judged by the running job. As an
example, plain job 7 takes its last sample beat, after its last channel beat,
in the same cycle as an a-priori start beat, and job 8 is iterative. Job 8
judges the beat when its input starts. Numbered 8, the beat is taken by job 8.
Numbered 9, it is held, and job 8, which has then lost its own a-priori packet,
ends as FRAMING_ERROR, and job 9 takes the packet. Numbered 7, it is stale for
job 8 and is dropped and counted.

Missing and extra a-priori input
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The errors of the a-priori packet are those of the sample packet, with the same
codes. The a-priori input is checked RE by RE, not by group as the samples
are.

* A packet that ends (at TLAST or at a start bit inside it) before ⌈L/16⌉
  beats is short, with code LENGTH_ERROR. The beat with the start bit begins
  the next packet.
* Beats after the first ⌈L/16⌉ up to TLAST are dropped, with code
  LENGTH_ERROR.
* The a-priori stream of an iterative job counts toward the input time-out as
  a stream that still owes beats.
* When the a-priori packet ends short, or the job's input is cut by a
  time-out or by the next job's sequence number, each RE that has not received
  all its n a-priori LLRs is erased. After a cut the rest of the a-priori
  packet is dropped up to its TLAST, as on the other streams.

The a-priori LLRs of an RE whose group is erased play no part, and an RE that
is erased for missing a-priori input counts in ERASED_RES like any erasure.

Lead between the streams
~~~~~~~~~~~~~~~~~~~~~~~~

The a-priori stream and the sample stream may lead each other, and the
channel lead of `Input packets and jobs`_ depends on the samples alone. The
samples may lead by the y FIFO, as stated there. The a-priori stream may lead
by the a-priori FIFO: the block holds at most 516 a-priori beats that the
rotation has not used up, and takes the next a-priori beat in the cycle after
the rotation uses one up. A beat is used up when the rotation has taken every
RE with an LLR in it, and a job's last beat when the rotation has taken the
job's last RE. Beats that the block drops are never held.

The a-priori packet is the same at both NR and carries no NR bit. The block
pairs an RE's a-priori LLRs with the whole RE and takes them once per RE, so at
NR = 8 the a-priori FIFO is used up at the same rate in REs as at NR = 4. The
516 beats hold the a-priori LLRs of at least 257 REs at the largest n of 32, as
many REs as the block holds samples at either NR. So a sender that sends an
RE's a-priori LLRs together with its sample always finds the sample stream held
first, and a time-out never finds an RE with its sample taken and its a-priori
LLRs held back by the block. As on the other streams, cycles in which the block
holds the a-priori READY low never count toward the time-out, but idle cycles
on another stream do.

Counters
~~~~~~~~

ITERATIVE_RES and APRI_CLAMPED_BYTES belong to iterative jobs, and plain jobs
never change them (see `Health counters`_). APRI_CLAMPED_BYTES counts the
bytes of -128 among the job's L LLRs in every a-priori beat that the block
keeps for the job, so it can grow by 16 in one cycle. Beats that are dropped
or drained, and bytes past the job's last LLR, are not counted. So a packet
cut short (by a start bit, the next job's number or a time-out) counts the
beats that the job kept before the cut, and the beats that an abort drains
are not counted. A first beat that the block holds for the next job counts
when that job takes it, and not at all when it is discarded.
APRI_DROPPED_PACKETS counts the a-priori packets that STALE_PACKETS would
count on the sample stream, by the same rules, together with the packets
dropped as belonging to no job.

Abort and failed status writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An abort treats the a-priori stream as the other two (see `Abort`_, step 1).
A packet that the block is dropping as stale or as belonging to no job goes on
being dropped.

After a halt in which a status write failed, the block lets go of the
a-priori stream in the same way as the other two (see `Errors`_). It discards
an a-priori start beat that it holds, and then takes and drops every a-priori
beat without counting it until CTRL.ENABLE is written 1. The host then sends
the a-priori packets of the iterative jobs from RING_HEAD on again, together
with their other packets.

Abort
-----

Writing CTRL.ABORT = 1 while a job is in the table starts an abort. It is
ignored when the table is empty. The table is looked at on both sides of the
clock edge that completes the CTRL write, so a job that enters or leaves the
table at that edge counts. During an abort:

1. No descriptor is fetched. The input intake stops taking new groups. A packet
   that has started on either stream is drained to its TLAST (or until the
   time-out). Packets that have not started are left with the sender. A first
   beat that the block holds stays held, and the first job to take input after
   the abort judges it by the sequence rule, so an aborted job's packet is
   dropped as stale and a later job's is taken for its job.
2. Every RE already admitted to the reorder buffer and not yet released leaves
   as an erasure, in order, whether or not its result has arrived.
3. The open LLR packet closes. If LLRs of it are still held, they leave with
   TLAST. If beats of the packet have been sent and nothing is held, one beat
   with ``tkeep`` = 0, ``tuser`` = 0 and ``tlast`` = 1 closes it. A full beat
   counts as sent once its sixteenth LLR is in, so a packet whose LLRs end on a
   beat boundary is closed by the empty beat. A job that has sent no beat and
   has no admitted RE sends no packet.
4. When every unit is empty, each job in the table completes in ring order with
   code ABORTED. Then CTRL.ENABLE, CTRL.ABORT and STATUS.ABORTING read 0 and
   ABORT_DONE reads 1, all from the same cycle. A job keeps its own code when its packet closed (or, for a rejected
   job, its input was drained) in or before the cycle of the abort. The status
   counts are those of the packet as sent, and zero for a job that sent none.

The drain of step 1 belongs to the running job, also past its expected length,
so it adds nothing to the drain allowance, and a start bit ends it and is left
for a later job to judge. Jobs behind the running job in the table have taken
no input and add nothing to the allowance either, so the late packets of the
aborted jobs are dropped as stale by the jobs after the abort and count toward
their time-out like any stale packet. No job takes input between the end of
the drains and the end of the abort, so no cycle there counts toward a
time-out.

Errors
------

==================================== ================================================
Case                                 Result
==================================== ================================================
Descriptor field check fails         FIELD_ERROR, no packet, inputs drained
SLVERR or DECERR on a fetch          The ring halts (STATUS.HALTED, BUS_ERROR irq).
                                     The failed descriptor is not started and
                                     RING_HEAD stays on it. Jobs in the table finish.
SLVERR or DECERR on a status write   The ring halts as above. The job is not counted
                                     as completed and RING_HEAD stays on it.
Short, long or misframed packet      LENGTH_ERROR, groups with a missing RE erased
Sequence number SEQ + 1 to SEQ + W   FRAMING_ERROR, every RE of the job erased,
before the job's own packet          packet held for its job
Own start beat with the other NR     NR_MISMATCH, every RE of the job erased,
                                     packets drained
Any other sequence number            Packet dropped and counted, job unaffected
Input time-out                       INPUT_TIMEOUT, groups with a missing RE erased
σ² = 0 or saturation flag            REs of that PRB and symbol erased, code OK
Ill-conditioned group                The group's REs erased, code OK
Saturated QR or rotation value       The group's or RE's REs erased, code OK
Abort                                ABORTED, see `Abort`_
Short, long or misframed a-priori    LENGTH_ERROR, REs without all their a-priori
packet                               LLRs erased
A-priori packet while a plain job    Dropped and counted unless it is numbered
takes input                          SEQ + 1 to SEQ + W, job unaffected
A-priori byte of -128                Taken as -127 and counted, code unchanged
==================================== ================================================

A bus error also clears CTRL.ENABLE. ENABLE reads 0 from the cycle in which
BUS_ERROR reads 1, and after a fetch error STATUS.HALTED reads 1 from that
cycle too. A halted ring restarts when software writes CTRL.ENABLE = 1 again:
once the job table is empty, STATUS.HALTED clears and fetching resumes from RING_HEAD. Descriptors that were fetched but not yet
in the table when the ring halted (or when an abort started) are discarded and
fetched again later. A job that was in the table when a status write failed
still runs to the end of its packet, but it leaves without a status write, a
RING_HEAD move or an interrupt. After the restart it is fetched again, so its
input packets must be sent again.

After a failed status write the host must send every job from RING_HEAD on
again, so the block lets go of all input for later jobs. Once the job table has
become empty after a halt in which a status write failed, the block discards a
start beat that it holds on either stream, and then takes and drops every beat
offered on both streams, without counting them, until CTRL.ENABLE is written
1. The host completes any packet it had started before it writes CTRL.ENABLE =
1, and from then on sends the packets of every job from RING_HEAD on, in ring
order. Each re-sent job then runs as it did the first time, with status OK
when its input is complete. As an example, the status write of job 10 fails
while job 11 runs and the first beat of job 12's sample packet is held. Job 11
finishes without a status write, the held beat is discarded, the rest of job
12's sample packet is dropped as the host completes it, and after the restart
the host sends the packets of jobs 10, 11, 12 and on. After a halt on a failed
descriptor fetch alone nothing is discarded, because the failed descriptor's
packets are still owed once.

The held start beats are discarded in the first cycle in which the table is
empty and no abort runs (STATUS.BUSY and STATUS.ABORTING read 0). From that
cycle on READY stays high on both streams, and it falls again in the first
cycle in which CTRL.ENABLE reads 1, which is the cycle after the edge that
accepts the write. If software wrote CTRL.ENABLE = 1 before the table became
empty, the held beats are still discarded in that cycle, but no beat is taken
and dropped. CTRL.ABORT written during the drop is ignored like any abort with
an empty table, and one written at the edge where the last job leaves runs
first, so the drop starts when it is done. A reset ends the drop and clears the
held beats, as it does at any time.

Health counters
---------------

The block counts events of its data path and of its jobs in read-only
registers. Each counter is an unsigned register of HEALTH_COUNT_W bits (a
parameter of ``dsd_top`` from 1 to 32, 32 by default) and reads zero-extended
to 32 bits. A counter stops at 2^HEALTH_COUNT_W - 1 and holds that value, so it
never wraps. Writing 1 to COUNTER_CTRL.CLEAR clears every counter, and a reset
clears them too. A read returns one counter as one coherent 32-bit value.

================ ==================== =================================================
Offset           Name                 Counts
================ ==================== =================================================
0x100            S1_CAP_HITS          Engine results with ``s1_cap_hit`` set.
0x104            S2_CAP_HITS          Engine results with ``s2_cap_hit`` set.
0x108            PRUNES               Abandoned counter paths, the sum of the results'
                                      prune counts.
0x10C            COUNTER_BEAT_ML      Engine results with ``counter_beat_ml`` set.
0x110            LLR_SATURATIONS      LLR magnitudes cut to 127 by the LLR unit.
0x114            ILL_COND_GROUPS      Groups that leave the QR unit with ERASE_ILL_COND
                                      set.
0x118            NUMERIC_ERASED_RES   REs that the LLR unit takes as erasures with
                                      ERASE_NUMERIC set.
0x11C            SIGMA0_PRBS          PRB headers with σ² = 0 taken into a job.
0x120            SATURATED_PRBS       PRB headers with the saturation flag set taken
                                      into a job.
0x124            ERASED_RES           REs released to the packer as erasures, those of
                                      an abort included.
0x128            DETECTED_RES         Engine results, one per RE that was searched.
0x12C            NODE_VISITS          Node visits, the sum of the results' visit counts.
0x130 + 4c       JOBS_BY_CODE[c]      Jobs completed with status code c, for c = 0 (OK)
                                      to 6 (ABORTED).
0x14C + 4(4i+m)  VOTES[i][m]          Votes of interferer i (0 or 1) for modulation m
                                      (0 QPSK to 3 256-QAM).
0x16C            RERUNS               Parked REs re-run with stage 1.
0x170            RESUMES              Parked REs resumed in stage 2.
0x174            DROPPED_LEVELS       Interferer levels dropped by the ill-conditioning
                                      test.
0x178            STALE_PACKETS        Packets dropped as stale on the channel and
                                      sample streams, counted at their start beat.
0x17C            ITERATIVE_RES        Engine results of iterative jobs, counted with
                                      DETECTED_RES.
0x180            APRI_DROPPED_PACKETS A-priori packets dropped as stale or as belonging
                                      to no job, counted at their start beat.
0x184            APRI_CLAMPED_BYTES   A-priori bytes of -128 taken as -127.
0x188            NR_MISMATCH_JOBS     Jobs completed with status code 7 (NR_MISMATCH).
0x18C-0x1FC      reserved             Read as zero.
================ ==================== =================================================

VOTES, RERUNS, RESUMES and DROPPED_LEVELS belong to interference mode, and
jobs with NI = 0 never change them.

A stale packet counts when the running job drops its start beat, at the
earliest in the cycle after the block takes that beat, and a rejected job's
drain counts as well. No start beat is judged while an abort drains the
streams, so a packet left over from an abort counts only when a later job drops
it. Packets dropped after a failed status write and the rest of a packet whose
start beat came before a reset are never counted.

Engine results and their flags, prunes and visits (the fields of the detection
chapter's engine result) count when the LLR unit takes the result from an
engine, and NUMERIC_ERASED_RES counts when the LLR unit takes the erasure from
the dispatcher. While an abort flushes the LLR unit, it takes and drops what it
is offered, and those records are not counted. LLR_SATURATIONS counts the
magnitudes cut to 127 in every RE that the LLR unit hands to the reorder
buffer.

A PRB header is counted once, when the first group of its PRB (subcarriers 0
to 3) leaves the input buffer carrying that header's σ² and saturation flag.
Filler groups for missing input carry neither, so a PRB whose first group is a
filler is not counted, even when its header beat arrived (for example in a
channel packet that ends right after a header). Headers of rejected jobs and of
stale or drained packets make no group and are never counted, and neither is a
group that an abort discards inside the input buffer. As an example, a
complete job of two symbols of ten PRBs in which every header of the second
symbol has σ² = 0 adds 10 to SIGMA0_PRBS and 120 to ERASED_RES.

A job counts in JOBS_BY_CODE when its status write is acknowledged with OKAY
(or EXOKAY), under the code of that status. BUS_ERROR (c = 2) counts every
failed status write and every failed descriptor fetch, once per descriptor
however many of its beats carry an error. A fetch whose data was discarded (the
ring halted or an abort started while it was in flight) is not counted, and
neither is a job that leaves without a status write after a failed one.
JOBS_BY_CODE has no word for code 7, and NR_MISMATCH_JOBS counts the jobs
completed with code NR_MISMATCH by the same rule.

Outside aborts every RE of an LLR packet counts exactly once, in DETECTED_RES
or in ERASED_RES, and ERASED_RES grows by the ERASED_RES of the job's status.
An RE whose result the LLR unit took before an abort and which the abort then
flushes counts in both.

Every event reaches its counter two cycles after its handshake, so a read
whose address is accepted two or more cycles after the handshake includes it.
Votes, re-runs and resumes take one cycle more: they reach their counters
three cycles after the classifier adds the vote or the dispatcher hands the
task to an engine. So do the bytes of APRI_CLAMPED_BYTES, three cycles after
the handshake of their beat, because the block knows whether it keeps a beat
for the job only in the cycle after it takes it (for a held first beat, the
cycle after the next job takes it).
The clear takes effect with the write of COUNTER_CTRL, in the cycle in which
the later of its address and data is accepted. Every event whose handshake
comes in that cycle or earlier is cleared or dropped, and every event after it
is counted. A read whose address is accepted in the cycle after the write
already returns 0, and a read in the write's own cycle returns the old value.
In the first cycle after a reset every counter reads 0.

Requests that meet
------------------

================================================ =================================================
Case                                             Outcome
================================================ =================================================
CTRL.ENABLE = 1 written in the cycle the block   The clear wins, ENABLE reads 0 afterwards.
clears it (bus error, end of an abort)
CTRL.ABORT in the cycle the last job's status    The abort runs (flush, ENABLE cleared,
write completes                                  ABORT_DONE) with no job left to abort.
CTRL.ABORT = 1 during an abort                   Ignored.
IRQ_STATUS write of 1 accepted before the bit    The bit stays set, see `Registers`_.
that an event sets reads 1
COUNTER_CTRL.CLEAR in the cycle a counter        The counter reads 0 afterwards; that event is
increments                                       not counted. Events from the next cycle on
                                                 are counted, see `Health counters`_.
CTRL.ABORT in the cycle a job's status write     That job completes with its own code; the
is acknowledged                                  others are aborted.
RING_TAIL written during a fetch                 See `Descriptor ring`_.
AXI4-Lite read and write of one register in one  The read returns the old value.
cycle
An a-priori beat and a channel or sample beat in Both are taken when their READYs are high. The
one cycle                                        streams share nothing at the ports, and the order
                                                 is free.
An a-priori start beat in the cycle in which a   The next job judges the beat, see
job's last input beat on another stream is taken `Iterative jobs`_.
CTRL.ABORT in the cycle an a-priori start beat   The beat is judged as before the abort. A packet
is taken                                         that it starts for the running job is drained to
                                                 TLAST.
A stray a-priori packet and the a-priori packet  The stream carries one packet at a time. The
of the next iterative job                        stray is dropped to its TLAST, then the job's
                                                 packet is judged.
================================================ =================================================
