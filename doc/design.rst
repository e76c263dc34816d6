Design
======

Doune-SD is a chain of units joined by valid/ready handshakes. The job
processor fetches descriptors and keeps a two-slot job table that every unit
reads. The input buffer turns the two input streams into channel groups of four
subcarriers and received-sample records. The QR unit triangularises each group,
the rotation applies the result to the group's four REs and allocates their
reorder-buffer tags, and the dispatcher hands REs to sixteen engines. Results
come back out of order through the LLR unit to the reorder buffer, which
releases them in tag order to the output packer.

Units
-----

================= ======================= ==================================================
Module            Unit                    Work
================= ======================= ==================================================
dsd_regs          register file           AXI4-Lite slave, CTRL, IRQ, ring registers
dsd_job_proc      job processor           ring fetch, field checks, job table, status, abort
dsd_input_buf     input buffer            stream intake, framing, time-out, drain allowance,
                                          FIFOs, groups
dsd_qr            QR unit                 regularized sorted QR, filter, weights, flags
dsd_rotate        rotation                ȳ for four REs per group, tag allocation
dsd_dispatch      dispatcher              RE queue, engine choice, budgets, erasure bypass
dsd_engine        engine                  node pipeline, stage 1 and stage 2, four contexts
dsd_llr           LLR unit                result arbitration, extrinsic values, scaling,
                                          saturation
dsd_classifier    classifier              park table, votes, decision, re-run queue
dsd_rob           reorder buffer          128 tags, in-order release, abort flush
dsd_packer        output packer           16-LLR beats, TKEEP, TUSER, TLAST, job counts
dsd_health        health counters         event taps, saturating counters, counter window
================= ======================= ==================================================

Wrappers: ``dsd_fifo``, ``dsd_ram_1rw``, ``dsd_ram_1r1w``, ``dsd_reset_sync``.
Records are the packed structs of ``dsd_pkg``. Port names follow
``source_destination_meaning``.

``dsd_ram_1rw`` gives read data in the cycle after ``en`` with ``wr_en`` low and
holds it until the next read. After a write, ``rd_data`` is not defined until
the next read, because the macros return the old word on a write and the
simulation array keeps the last read.

Handshakes
----------

Every record moves on a valid/ready pair. Once valid is high, it stays high
with the record unchanged until ready is seen or a flush withdraws it. Ready
may depend on valid, apart from the LLR unit's readies towards the engines
and the dispatcher, which are flops (see "LLR unit"). No unit drops a record
while its consumer stalls.

Job table
---------

``jp_cfg[slot]`` holds the decoded descriptor of the job in that slot. It is
written before the job is offered to the input buffer and does not change until
the job's status has been written. Units look parameters up by the slot that
travels with every record, so two jobs can be in flight with different
parameters.

The decode takes NR from word 1 bits 11:10. Codes 2 and 3 fail the field
check, and ``nr8`` is set for codes 1, 2 and 3, because the input buffer drains
a rejected job with an invalid code at the lengths of NR = 8. The input buffer
takes the job's shape from ``jp_cfg[slot].nr8`` and hands it on in every group
and RE record (``nr8``). The units after the rotation never see it.

``jp_inbuf_valid`` with ``jp_inbuf_slot`` offers the next job to the input
buffer, which accepts it (``inbuf_jp_ready``) only after the previous job's
input has ended. ``inbuf_jp_done`` reports the end of a job's input with the
code from its packets (OK, LENGTH_ERROR, FRAMING_ERROR, INPUT_TIMEOUT or
NR_MISMATCH). For a rejected job it comes after both packets have been drained,
and no record of that job leaves the input buffer. ``pack_jp_done`` reports
that a job's packet has closed, with its RE counts. A job that is not rejected
completes when both have arrived. Status writes, RING_HEAD and interrupts
follow ring order.

After a failed status write the job processor lets go of the input (interface
chapter, "Errors"). ``jp_inbuf_discard`` is high while the halted table is
empty outside an abort, and it clears the holding registers of both intakes.
``jp_inbuf_drop`` is the same signal gated by CTRL.ENABLE = 0, and while it is
high both intakes hold READY high and drop every beat. Both are combinational
from job processor registers, so the discard comes in the first cycle in which
the table is empty. The a-priori intake follows both signals in the same way.
Every start beat that an intake drops as stale raises its bit of
``inbuf_health_stale`` for one cycle, which feeds STALE_PACKETS.

Group and RE flow
-----------------

A job that is not rejected yields exactly ``SYM_COUNT * PRB_COUNT * 3`` group
records, in RE order, the last one marked ``last``, and four ``rx_t`` records
per group in the same order. Filler groups for missing input carry an erasure
bit and zero samples, so the count never changes. ``symbol`` and ``prb`` count
from 0 within the job.

In the input buffer the channel intake checks the framing and writes the job's
beats to a 32-word channel FIFO, from which the group builder reads them. The
intake's lead counter starts at 31 beats, loses one for every beat placed in
the packet and gains four for every group of samples written to the y FIFO
(five at the end of a PRB, for the next header). Channel READY is held low
while the next beat would take it below zero, which gives the channel lead of
the interface chapter, and the lead stops applying once the sample packet has
ended. When the builder waits for a group's samples at the lead, the FIFO holds
at most 27 words, so only a QR unit stall can fill it. A group leaves the input
buffer only once its four samples (or their fillers) are in the y FIFO, and a
group with a filler sample carries ``ERASE_MISSING``. After a time-out, the
first group without all its samples and every group after it leave as fillers,
whatever the FIFO still holds, so the result does not depend on how far the
channel led. Filler groups have σ² = 0 and zero channel entries. The FIFO is
emptied when the builder turns to fillers, after a framing error and on a
flush, and ``inbuf_idle`` stays low until it is empty.

Each intake judges a packet's first beat in its holding register by d, the
packet's number minus the job's SEQ modulo 2^16. With d = 0 the beat is taken,
with d from 1 to ``SEQ_WINDOW`` it stays in the register, and any other beat
is dropped as stale. A held beat ends a job that is still waiting for its own
packet on that stream as FRAMING_ERROR, and the next job judges it again with
its own SEQ, in the first cycle of its input. A start beat that lands in the
register after the job's packet has ended at its TLAST, or after a time-out,
waits for the next job. One that lands before, because it cut the packet or
came in the cycle after a framing error, is judged by the job in the done
state, so d = W + 1 is stale at once (``judge_done_q``). On a framing error or
a time-out both intakes stop taking the job's beats two cycles later, and the
rest of its packets is left to the jobs behind, which drop it. The job's
input is reported ended once its filler groups and samples have been built,
the last group in the output register, so the next job starts after them,
four cycles per group (one per filler sample) when the QR unit and the
rotation keep up.

The three intakes (``dsd_input_chan``, ``dsd_input_rx`` and ``dsd_input_apri``)
share this logic in ``dsd_input_seq``, so a change to the sequence rule is made
in one place. The module holds the beat, works out d, runs the framing state
(``intake_state_e`` in ``dsd_pkg``) and gives the job events, the time-out view
and the drain allowance events described below. The intake packs what it keeps
of a beat into the held data, with the sequence number at ``SEQ_LSB``, and
tells the module whether the held beat is the packet's final one, whether it is
out of its place (a channel header where a row is due, or the reverse) and
whether it can be written now. Positions, lengths and the FIFO write stay in
the intake, so a new count of beats per job only changes what the intake
feeds in. The a-priori intake sets ``ctrl_seq_plain`` for a plain job, which
then takes no start beat, holds one of the window without a framing error and
owes no beats to the time-out. The remaining differences between the streams
are parameters.

===================== ======= ======= ======== =============================================
Parameter             Channel Samples A-priori Effect
===================== ======= ======= ======== =============================================
``SEQ_LSB``           48      128     128      Sequence number in the held data (TDATA for
                                               the channel, TUSER above TDATA otherwise)
``STALE_REJUDGE``     0       0       1        A start beat that ends a stale packet is
                                               judged a cycle later, from the waiting state
``DROP_BY_BEAT``      1       0       1        Beats drain in the drop state outside a flush
``ABANDON_ENDS_DROP`` 1       1       0        A framing error or time-out also ends a drain
===================== ======= ======= ======== =============================================

The other files of the input buffer are ``dsd_input_group`` (group builder),
``dsd_input_drain`` (one drain allowance per stream) and, on the a-priori path,
``dsd_input_apri_path`` and ``dsd_input_unpack``.

The time-out counter judges each cycle one cycle late, when the beat taken in
that cycle sits in the holding register and its fate is known. A beat that the
job takes restarts the count, a dropped beat within its stream's drain
allowance holds it, and any other cycle with READY high on a stream that still
owes the job beats counts. During a flush every beat taken restarts the count,
as the drain runs to TLAST or until the time-out. ``dsd_input_drain`` keeps
one allowance per stream (``DRAIN_W`` bits, saturating). It counts the beats of
the job's packet still to come, loaded at the job's acceptance from SYM_COUNT ×
PRB_COUNT, and when the job's input ends without that packet's TLAST it adds
them to the allowance in the next cycle. Every dropped beat uses one up, and
the job's own start beat (d = 0) clears it. For example, a job of 480 samples
that times out after 40 of them leaves 440, and the next job drops the 440
late beats without counting them.

At NR = 8 the intakes count beats at the job's own NR, which the input buffer
takes from ``nr8`` of the job's configuration. The channel intake expects
1 + 3·NR beats per PRB, and the group builder keeps up to seven rows in flops
and sends the group with its last row, row 3 or row 7. Rows 4 to 7 of an NR = 4
group are zero, and every group and sample carries the job's ``nr8``. The lead
counter starts at 34 beats and gains eight per group of samples (nine at the
end of a PRB), so the channel stream leads by one PRB. When the builder waits
at the lead, the channel FIFO holds at most 26 words, so the 32 words of NR = 4
still cover it.

The sample intake keeps the first beat of an RE in a half register and writes
the whole RE, antennas 0 to 3 from that register and 4 to 7 from the second
beat, to the y FIFO. Only the second beat needs room in the FIFO, so with the
FIFO full the intake still holds one whole RE (the half register and the
holding register) and the block holds 257 REs at either NR. A cut between the
two beats (TLAST on the first, a start bit on the second, a time-out, a flush
or a reset) leaves the half register unread, and the RE count, which advances
only on whole REs, gives the fillers. As an example, a job of 12 REs at NR = 8
that takes 13 beats and then a start bit writes REs 0 to 5, discards beat 13,
and fills REs 6 to 11, so groups 1 and 2 are erased.

The NR check sits in ``dsd_input_seq`` beside the sequence check. The intake
says whether the held beat carries an NR (always on the sample stream, only
with the header bit on the channel stream) and whether it differs from the
job's. A mismatch on the job's own start beat (d = 0) sends the intake straight
to its done state, so the stream takes nothing after that beat, and raises
``framed_q`` in the same edge as the stream's started flag. The job then ends
as a FRAMING_ERROR job does: the other intakes stop two cycles later, groups
leave only as fillers with ``ERASE_FRAMING``, and the code is NR_MISMATCH unless
another error came first (or in the same cycle with a lower code). Because groups wait for both started flags
and ``framed_q`` is set with them, no group of a mismatched job leaves with
data. The drain allowance of such a job is counted at the lengths of NR = 8,
so for a job at NR = 4 each stream's count grows by 12 beats per PRB and symbol
at the mismatch. Lengths take 18 bits, one more than ``BEAT_COUNT_W``, because
a rejected descriptor's raw counts (up to 15 × 511 × 25) can exceed the
largest valid job.

=================== =============== ============================ ================
Array               Words × bits    Macros                       Before NR = 8
=================== =============== ============================ ================
y FIFO              256 × 258       10 × fakeregfile_128x64      256 × 129 on 6
channel FIFO        32 × 128        flops (4,096 bits)           the same
a-priori FIFO       512 × 128       8 × fakeregfile_128x64       the same
=================== =============== ============================ ================

The y FIFO entry is ``rx_t``: the slot, ``nr8`` and eight antennas. The
fakeram macros would hold it in fewer tiles but have one port, and the FIFO
writes and reads in the same cycle. ``make synth-unit UNIT=dsd_input_buf``
gives 34,751 cells and 18 macros with +116.2 ps of setup slack at the slow
corner and +7.0 ps of hold slack at the fast corner (ideal clock).

The QR unit passes every group through in order, erased or not. The rotation
takes one QR group and its four ``rx_t`` records, allocates four tags in RE
order (the last RE of the job marked ``last`` in its reorder-buffer metadata)
and writes four ``re_t`` records to the dispatcher. Each carries its own ȳ and
the group's R̄, weights and level factors unchanged. An RE is erased when its
group's erase bits are set or its own ȳ saturates.

The rotation computes, for level k and antenna r,

``ȳ_k = sat16((Σ_{r<NR} F_kr · y_r + h) >> s_k)``, with ``h = 2^(s_k - 1)``, or 0
when s_k is 0

with exact complex products, an exact sum over the job's NR antennas (36 bits
with the sign at NR = 8), an arithmetic shift, and saturation to the signed
16-bit range. A saturated ȳ of a level in use erases the RE
(``ERASE_NUMERIC``). F and s come from the QR unit.

In hardware every level is summed over all eight antennas at either NR. An RE
passes twice through an eight-stage pipeline, two levels per pass, so 64
multipliers (two levels, eight antennas, four real products) give one RE every
two cycles. The stages hold the operands, the real products, the complex terms,
the sums of two and of four antennas, the whole sum with the rounding term, the
rounding add with the shift, and the saturation, so no stage holds more than
one 16x16 product or one add in series. At NR = 4 antennas 4 to 7 of the
samples and of the filter are zero and add nothing. The group register holds
the full 4 x 8 filter of an NR = 8 group. The rotation's checker asserts that
every RE it takes is whole, that is, it has its group's NR and at NR = 4 its
antennas 4 to 7 are zero.

The dispatcher sends erased REs to the LLR unit as ``erasure_t`` and all others
to an engine as ``task_t`` with the job's T1, b, cap and Lmax. Engines return a
``result_t`` per RE, the LLR unit turns it into ``llr_out_t``, and the reorder
buffer releases ``release_t`` records to the packer in tag order.

Tags
----

The rotation allocates tags through ``rot_rob_alloc_*``: ``rob_rot_alloc_tag``
is the tag that the next allocation receives, and ``rob_rot_alloc_ready`` is
low while 128 REs are in flight. A tag carries a generation bit that flips each
time its index wraps. The reorder buffer accepts a result only for an allocated
entry with a matching generation that has not been flushed, and drops anything
else.

Abort and flush
---------------

On an abort the job processor raises ``jp_flush`` and holds it until every unit
reports idle. While it is high:

* the input buffer drains the packets that have started, emits no new record,
  and discards what it holds;
* the QR unit, the rotation, the dispatcher, the engines and the LLR unit
  discard their contents and accept nothing new, apart from draining their
  pipelines;
* the reorder buffer releases every allocated entry as an erasure in tag order,
  ignores results, and once its upstream is idle and it is empty, sends one
  release record with ``close`` set;
* the packer passes released REs through as usual. On the close record it ends
  the open packet as the interface chapter says and then reports idle.

``*_idle`` is high when a unit holds no record and has nothing in progress.
The job processor only looks at it during a flush. Tag pointers keep counting
across a flush.

Engine
------

An engine holds four contexts, one RE each, which circulate through a
four-stage node pipeline in fixed rotation. A context passes stage 0 once every
four cycles and issues at most one node visit there, so the engine issues one
visit per cycle when all four are busy. A task waits in the next-RE slot until
a context comes round free, and a finished context waits in stage 0 until the
result register (or the park register, after an extended run) takes its
result. The context record carries the whole search state: the path, the
per-level centres and metrics, the frontier of every level, the best path and
the stage-2 minima.

Two metric lanes run through the pipeline. The main lane computes the metric
of the issued node. The sibling lane computes, beside every stage-1 visit of a
node x at a level k above the leaf, the metric of x's look-ahead sibling, the
child that follows x in level k's order (detection chapter, "Stage 1"). In an
iterative job it also serves the leaf, and it evaluates a node's a-priori
alternative in the node's own slot (see "A-priori values in the loop" below).

===== ============================================ ===============================================
Stage Main lane                                    Sibling lane
===== ============================================ ===============================================
0     issue, ``(D·w) >> 7`` from the node's        ``(D·w) >> 7`` of the previous visit's sibling
      distance, ``PM + E + A``, ``diff - E - A``   or of the node's a-priori alternative, and
      and ``diff - E``, R·X products for the       ``PM + E`` and the margin of its level beside
      centre below and R·step for the              it (with A for the alternative)
      alternative's, order terms of the level
      entered in the last pass, copies of the
      issuing level's enumerators and of every
      level's head
1     ``m = (PM + E + A) + ((D·w) >> 7)`` and      ``m = (PM + E) + ((D·w) >> 7)`` of the
      the radius tests of the metric and of the    previous visit's sibling and its radius test,
      bound, the centre's sum and                  written to the kept entry of its level, or
      clamp and the alternative's, row pointers    the alternative's
      and head candidates of the issuing           metric, radius test and compare with the main
      enumerator, offsets of every level's head    lane; the issuing enumerator's cell of every
                                                   row and the smallest head of the level's
                                                   other enumerators, with their offsets
2     next head of that enumerator, decision       the sibling: the new head, or that smallest
      (descend, climb, guess, end) and the head    head when it comes first
      it climbs to, a guess kept or withdrawn,
      ``c·f`` and the zigzags of the
      entered level, offsets of a prepared or
      resumed first node
3     frontier of the entered level, offsets of    squares of the sibling's offsets and their
      its nearest point, squares of the next       sum D, or those of the entered level's
      node's offsets and their sum D, the next     a-priori point
      node of a climb, the lane mark of the next
      node
===== ============================================ ===============================================

No stage after the first reads a frontier record by level and modulation.
Stage 0 copies, from the record as it arrives, the enumerator that issues in
the pass (with the order terms it fills in the same stage), the heads of the
level's other enumerators, and the head point of every level (the head of the
enumerator that the level's lead names). The later stages work on these
copies. They stay current for the whole pass, because only the issuing
enumerator changes its pointers and head in stages 1 and 2, and a climb or a
prepared level's first child always issues at another level than the one that
moved. A guessed own sibling issues at that level and takes its point from the
look-ahead instead (see "A-priori values in the loop"). Stage 2 writes a new head
back as its four head fields and the row pointers alone. The
engine checker compares every copy with the record where it is read. A
decision that climbs selects the head point of the level it picks, so stage 3
only forms its coordinates. The lane mark that tells stage 0 which product
lane takes the issued node's coordinates is a flop of its own, so neither the
context's state nor the node's level fans out in front of the multipliers.

Every path through a stage of either lane passes at most one 16x16 multiply
and one add. The squares of the fourth stage give the axis terms t_re and
t_im, and the same stage sums them into the distance D = t_re + t_im saturated
at 2^16 - 1, so the first stage forms ``(D·w) >> 7`` as one product of two
registers. Beside the multiplier, on paths of their own, it adds the node's
energy term E and penalty A to the parent metric and subtracts them from the
margin ``diff`` that the radius leaves. Both sums take the two axis energies and
the eight penalty terms as one carry-save add. The
second stage adds the two halves and saturates the metric at 2^24 - 1. The
increment ``inc = ((D·w) >> 7) + E`` is never formed as a number, so the
radius test ``inc < diff`` is made as ``(D·w) >> 7 < diff - E``, which fails
whenever E alone reaches diff. Both inputs of each multiplier come straight
from registers filled in earlier stages, so no select sits in front of it.

The sibling's metric lands in the context in stage 1 of the pass
after the visit. Each context keeps, per level, the 24-bit kept metric and a
valid bit, and the valid bits are flops with a reset beside the context's
state. The first decision that can read the entry is that of the next visit,
one pass later, in stage 2. It reads only levels above the one it decides on,
and every level below the current one has been written again on the way down,
so an entry is never read before its own visit's metric has landed. A load
clears all valid bits, the lane writes the bit of its level with whether it
found a next child, and a climb clears the bit of the level it steps to. The
lane only runs for stage-1 visits above the leaf (and at the leaf in an
iterative task), so the leaf of a plain task, a dropped level, a level at or
above NT, every level of a resume and every level during a start path keep
their bits clear.

A stage-1 decision descends after a passing node above the leaf. After a leaf
or a failing first child it climbs: it compares the kept metric of every level
above with the radius (the leaf's own metric when the leaf has just passed),
and takes the lowest valid level below the radius. The three comparisons and
the priority select fit beside the radius test, and the climb can cross any
number of levels in one decision. The level's head is that sibling, so the
fourth stage issues it as the next node, and the main lane computes the same
metric again, which passes. With no level left, stage 1 ends. Neither the lane
nor the end takes an issue slot, so an RE takes at most cap + 2 issue slots,
two more for each level with b = 0 (its ranking passes), the preparation
passes of extended or mapped levels described below, and in a task with
priors the withdrawn guesses described under "A-priori values in the loop". The engine unit test
and the engine checker check this on every RE, extended runs, resumes and
re-runs included, and check that one entry takes at most one preparation pass
per modulation of the level's alphabet plus one. A resume takes none.

The fourth stage holds at most one subtract ahead of each square. For the
nearest point of a level on its own grid the subtract only touches the bits
above the fraction, and the offsets of a head, of a prepared enumerator's
nearest point and of a resume's parked point are formed from registers one or
two stages earlier. A head's offsets are selected one stage after they are
formed, because synthesis otherwise shares one subtract behind the selection. An
entry's and a head's offsets are squared apart and only the terms are
selected, because the action that decides between them fans out widely in
that stage.

The sibling lane forms its candidates and their offsets in stage 1, from the
copies of stage 0: each row's next cell, and the smallest head of the other
enumerators, already selected. Stage 2 only compares every row's head
candidate with that best beside the pick of the new head, and then picks one
of five. The R·X products of a centre take their
coordinates and their row of R from registers that stage 3 fills, so no table
sits in front of those multipliers either.

An engine runs each task as the detection chapter's budget table says, from
the task's run, alphabets, S1 and u. A level with a single modulation on its
own grid, which covers every level of a plain job, is entered as above and
issues its nearest point in the next pass. A level whose alphabet holds only a
lower-order modulation takes one pass more, which maps the shifted centre with
μ and builds the enumerator. A level with several modulations takes one such
pass per lower-order modulation, then a pass in which the last enumerator gets
its head and one that takes the smallest head as the level's first child.
These passes issue no visit. Each context keeps the lower-order enumerators in
two banks of three, one per interferer, beside its own frontier.

A-priori values in the loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An iterative task's a-priori values stay in the context, masked at load to the
desired levels' bits, and come back unchanged in the result. Two context bits
follow from them: ``priors`` (some L_A is not 0) and ``start``. A task whose
masked values are all 0 runs every pass of a plain task, so an all-zero
iterative job gives the plain job's visits and values.

The penalty A is formed from the bits, not from tables. In the first stage the
node's level selects its eight values, the node's label bits are compared with
their signs, and the magnitudes of the bits that disagree join ``PM + E`` and
``diff - E`` as eight more inputs of the same carry-save sums, beside the
multiplier. The radius test then holds the full metric, and the look-ahead lane
keeps adding no A, so its kept entry is the bound. A third sum beside them,
``diff - E`` without the penalty, gives the node's bound a radius test of its
own in the second stage.

A node that ends a subtree with A > 0 may be followed by its own next sibling,
whose bound only lands in stage 1 of the next pass. Its decision checks the
limit as before and then, when the sibling exists, issues a guess rather than
wait for that bound. The guess is one of two nodes:

=============== ============================================ ======================================
Guess           Taken by                                     Kept as a visit when the bound
=============== ============================================ ======================================
own sibling     a leaf that passes, and a failing node whose lies below the radius
                own bound lies below the radius or that has
                no level to climb to
climb above     a failing node whose own bound is at or      does not lie below the radius
                above the radius
=============== ============================================ ======================================

The own sibling is the level's new head and the look-ahead that the same
decision sends down the second lane, so the fourth stage takes its point and
offsets from the look-ahead. A climb above is an
ordinary climb from the level above the node. Bounds rarely fall along the
child order (detection chapter, "Order and value"), so a node whose own bound
has reached the radius almost always ends its level.

In the next pass the lane lands the sibling's bound in stage 1 with a radius
test. A look-ahead takes the margin of its own level, which the fourth stage
copies from the record beside the sibling, so the test says exactly whether the
bound lies below the radius. When it agrees with the guess, stage 2 decides on
the guessed node as on any visit (an own sibling also clears its level's kept
entry, as a climb to it would). Otherwise stage 2 withdraws the node: it takes
the visit back and writes no pointer, head, path, metric or radius, and starts
no look-ahead. A guessed node therefore moves its row pointers in stage 2 with
the head, not in stage 1, and a withdrawn climb sets its kept entry valid again.
The pass then takes the lowest level from the guessing node's level up whose
kept bound lies below the radius, with the same comparators as a climb and one
more at the leaf level. This is what a pass that waited for the bound would
choose, so every visit, result and count stays that of the detection chapter,
and a withdrawn guess costs one issue slot and no visit. The leaf keeps a
look-ahead in an iterative task for this reason.

For example, a leaf with A > 0 passes and lowers the radius, and its next
sibling exists. Its decision issues that sibling at once. If the sibling's
bound lies below the new radius, the sibling is visited one pass after the
leaf. If not, the next pass withdraws it and climbs from the leaf level up, as
if it had waited. On the slot test with a-priori packets, 261,063 guesses
were kept (193,370 own siblings and 67,693 climbs) and 129,704 withdrawn, one of
them a climb above a failing node whose sibling's bound lay below its own, and
the slot took 158,558 cycles (``make test``, ``target_slot_apri``). When every
such node waited, 390,767 wait passes made the slot 174,951 cycles, measured
before the LLR unit's readies were registered.

The second lane gives a node its a-priori alternative. When a counter path, or
the start path of a task with priors, enters a desired level, stage 3 forms the
level's a-priori point from the nearest point's label and the signs of the
level's L_A, squares its offsets and sends it down the second lane with the
same parent metric. In stage 1 the lane gives its metric with A and its radius
test, and one carry-save compare of the four halves says whether it is strictly
below the main lane's metric. If so, the node continues as that point. The
centre below it differs from the nearest point's by R times the step between the
two points, half a difference of odd values and so five bits per axis, and the
first stage forms these four small products beside the R·X products, so the
second stage sums both centres and selects one.

The start path is a descent with the radius test off. Its levels take the
better of the two lanes, an interferer level its first child, and no kept
entry is written. At its leaf the decision records the path and its metric
as the first radius and, unless the limit is reached, enters the top level
again with the leaf's entry computed in the same pass. The limit of a task with
priors is kept at load as S1 + L own visits and cap, or cap - NT in an extended
run.

Stage 2 gives each branch its threshold when it picks the candidate, as
``min(d + Lmax + reach, 2^24 - 1)``. The ranker forms the reach of every bit of
the level it ranks in its first two stages, from the agreement of the stage-1
path's bits with their signs and a compare tree over the levels below, and a
new counter level keeps the eight values. Each bit holds Δ as an 18-bit
saturated value and a touched bit. For a plain task Δ is ``μ - d``. For a task
with priors one of μ and ν always equals the lowest metric m* found so far,
and m* is kept per context, so a finished path at m updates every bit from
``m - m*``, its sign and whether the path keeps the bit, with one add and one
compare per bit, and exactly within the 18-bit range. The path that lowers m*
gives ``best_label``.

The costs are the 512 bits of a-priori values per context, the registers of
the guess, the start path, the reach, the minima and the second lane's
alternative (one engine grew from 25,513 to 30,494 registers and from 95,923 to
124,242 cells in ``make synth-engine``), and one issue slot per withdrawn guess.
The engine unit test counts the withdrawn guesses (verification chapter,
"Directed cases"), and the port-level return bound of a task with priors allows
S1 + NT of them.

An extended run ends in the park register instead of the result register, and
the record leaves on ``eng_cls_park_*`` under the usual handshake rules. A
resume enters every level of the parked path and visits the parked point there,
without a radius test and without a sibling, and then runs stage 2.

LLR unit
--------

The LLR unit takes one record per cycle from 17 requesters, the 16 engines'
result registers (``eng_llr_*``) and the dispatcher's erasure queue
(``disp_llr_erase_*``), which is the last in the round robin. Its readies
``llr_eng_ready`` and ``llr_disp_erase_ready`` come straight from flops, so
no path runs from an input port of the unit to them. An engine's decision to
load its result register, which needs the ready, therefore starts from a
flop of the LLR unit and not from the other engines' valids.

In each cycle the round robin picks from this cycle's requests which ready to
set for the next cycle. A record moves when its valid meets its ready. A
request that moves in a cycle is left out of that cycle's pick while another
request waits, because the unit cannot know yet whether the source will have
another record. When no other request waits, the source keeps its ready, so
a single engine or the erasure queue can still send one record per cycle. A
ready that meets no valid costs nothing.

A skid register in front of stage 0 takes a record that moves while stage 0
is stalled. A ready is only set when the skid register will be empty in the
next cycle, which the unit knows from its stage flags and ``rob_llr_ready``
in the current cycle. Every record that moves therefore has a place. Stage 0
takes the skid register's record before a new one, which keeps the order.
While stage 0 drains, records go straight into it, one per cycle. After a
stall, stage 0 takes the skid register's record in the cycle in which the
unit sets no ready, so stage 0 still loads in every cycle.

================ ====== =====================================================
Register         Bits   Meaning
================ ====== =====================================================
``ready_q``      17     readies of the engines and the erasure queue, at most
                        one set
``grant_mask_q`` 17     requesters above the last grant, searched first
``skid_valid_q`` 1      the skid register holds a record
``skid_q``       1,177  the record, as stage 0 holds it (``pick_t``)
================ ====== =====================================================

As an example, an engine whose result register is loaded at edge n offers
from cycle n. With no other request, its ready is set at edge n + 1, the
record moves in cycle n + 1, and it is in stage 0 after edge n + 2. The
engine can load its next result at edge n + 2, and because it keeps its ready,
that record moves in cycle n + 2.

Both sources withdraw their offers in a flush. The engine gates
``eng_llr_valid`` with ``jp_flush`` and clears its result register, and the
dispatcher gates ``disp_llr_erase_valid`` and clears its erasure queue. The
unit takes nothing during a flush, sets no ready for the cycle after it, and
clears the skid register and its stages. A ready set before the flush can
still be high in the flush's first cycle, where it meets no valid.

Static timing of the netlist that ``make synth-unit UNIT=dsd_llr`` writes
finds no path from an input port to either ready. A ready leaves its flop
through buffers only, because the same flop selects the record.

The bound checker ``dsd_llr_checker`` asserts that at most one ready is high
outside a flush, that a ready is only set for a requester that asked in the
cycle before, that no record moves while the skid register is full, and that
the records held in the skid register and the stages equal those taken and
not yet left.

Classification
--------------

In an interference job the REs after a group's vote window wait for the
group's decision, so the dispatcher can no longer hand REs out strictly in
arrival order. Four units take part. The rotation marks each RE's group and
window position, the dispatcher keeps waiting REs in the RE store and
dispatches by readiness, the engines park the window's results at the
classifier (``dsd_classifier``), and the classifier counts the votes, decides,
and queues the window's REs for their second run. The rules are in the
detection chapter ("Interference mode"). This section covers the flow. REs of
jobs with NI = 0 take none of these paths.

Window tracking
~~~~~~~~~~~~~~~

The rotation follows the job's REs in stream order. It opens a classification
group at the job's first RE, at the first RE of every symbol, and at the first
RE whose PRB lies G PRBs past the open group's first PRB p. The group takes the
next 4-bit group number, which rolls over at 16 and keeps counting across
jobs and flushes (the first group after a reset takes 0). Its window size
W = min(N, 12·min(G, PRB_COUNT - p)) is known when it opens, so the first W
REs of the group are marked as window REs without waiting for the group's end.
Only comparisons, a subtraction and a multiply by 12 are needed, and no
division. A job's first RE is the first one after reset, after a flush or after
the RE marked ``last``. Every opening falls on the first RE of a channel group,
so the rotation tracks groups once per QR record. The tracking state moves on
when the channel group's last RE issues, so a flush that cuts the opening
channel group earlier leaves its number to the next group. No RE with that
number survives the flush. Only the group's first RE carries the open bit and
W, and the other REs carry W = 0.

Sixteen numbers are enough. A group has at least 12 REs and is live while
one of its REs holds a tag or more of its REs are still to come. The 128 tags
in flight touch at most 12 groups, and the group being filled may be one more,
so at most 13 groups are live and a number is never reused while its group is
live.

Dispatcher
~~~~~~~~~~

When the dispatcher writes an RE of an interference job into the RE store, it
sends the classifier an intake record if the RE opens its group or abstains.
The record's first tag and W are 0 unless its open bit is set.
The RE is then handled as below when it reaches the head of the arrival
queue.

================================= ============================================
RE                                Handling
================================= ============================================
erased                            erasure path as usual, and an abstention
                                  when it is a window RE
window RE, every interferer       abstention, then a decided task at once
level dropped
window RE, otherwise (voter)      extended task
after the window, group decided   decided task
after the window, not decided     held
================================= ============================================

The arrival queue keeps its order. When its head is an RE that must be held,
the dispatcher sets the RE's bit in the held set (one bit per tag, in flops)
and moves on, so the REs behind it are never blocked, whether they belong to
the next group's window, are erasures, or belong to the other job. Every tag
also keeps its group number in flops. When a decision record arrives, every
held RE of that group moves to the released set in the same cycle, found by
comparing the group numbers of all 128 tags. An RE that reaches the head in
the cycle its group's decision arrives must see the decision, so no RE is
ever held once its group has decided (an assertion checks this).

The dispatcher keeps its own copy of every group's decision (16 entries of a
decided bit and two modulations), written by the decision record and cleared
when the group number is opened again. It builds a decided task's alphabets
from it. An interferer level that is dropped, a desired level and an unused
level all take the one-hot of the RE's ``level_mod``, so a plain task is
unchanged.

The next task is taken in this order of priority:

1. the head of the re-run queue,
2. a released RE, the one closest to the oldest tag first,
3. the head of the arrival queue.

The tags in flight lie in the 128 tags before the next one to be allocated, so
the oldest released RE is the first one found searching upwards, with wrap,
from one past the newest tag written to the RE store. The search runs on the
released set's flops one cycle ahead of the store read. It finds the first
group of eight tags with a released RE and then the first RE in that group,
because a plain scan over all 128 tags left almost no slack in the whole
design's synthesis.

The order among ready REs changes no result, because every run depends only
on its own RE and its group's decision. The dispatcher computes each task's
stage-1 limit S1 and starting visit count u from the run's row in the
detection chapter's budget table. For a resume or a re-run it reads the RE
store at the record's tag. Both carry the record's path, visits (as u) and
``s1_cap_hit``, and other tasks carry zeros there. A resume has no stage-1
search and carries S1 = 0.

Classifier
~~~~~~~~~~

The group table has 16 entries in flops, one per group number:

=============== ======= =====================================================
Field           Bits    Meaning
=============== ======= =====================================================
valid           1       the number is in use, from the group's open until
                        the number is opened again
slot            1       job slot
first           7       tag index of the group's first RE
size            7       window size W
count           7       window REs parked or abstained
votes           2×4×7   V_i(m), interferer i, modulation m
decided         1       the decision has been taken
decision        2×2     d_i per interferer
walk            1       the walker still has to visit the window
parked          1       a park record of the group has arrived
first_gen       1       generation bit of the window's tags, from its park records
=============== ======= =====================================================

The park table holds one record per tag index, 128 entries of 48 bits in a
``dsd_ram_1r1w`` (6,144 bits, so a macro): the path as two 4-bit axis indices
per level, the vote of each interferer (a valid bit and a modulation), the
visits u and ``s1_cap_hit``. A parked bit per tag in flops tells which entries
hold a record, and an entry is never read without it.

Parking. An engine sends a park record on ``eng_cls_park_*`` when an extended
run ends. A round-robin arbiter over the 16 engines accepts one record per
cycle. The classifier writes the park table at the record's tag, sets the
parked bit, adds the record's votes to its group's counters and increments
count. Intake records arrive from the dispatcher at one per cycle, and an
abstention increments count too, so count can grow by two in one cycle.

Decision. When an open group is not decided and count equals W, the
classifier compares the votes (V_i(l) + VBIAS < V_i(m) for at most three m per
interferer, 9-bit sums), registers the decision, sends the decision record to
the dispatcher and sets the group's walk bit.

One group is decided per cycle, and when several are complete the oldest goes
first. We find it as the walker does. Numbers are opened in turn, so the
numbers above the newest open one are older than those at or below it, and
within each of these two runs the lower number is older. For example, with
groups 14, 15 and 0 opened in that order, where 14 and 0 complete in the same
cycle and 15 one cycle later, the decisions come out as 14, 15 and 0. Several
groups can be complete at once, because a park record and an abstention can
complete two groups in the same cycle. A complete group then waits at most one
cycle for each older group.

The order changes no result. A decision depends only on its own window's
votes and the job's settings (detection chapter, "Groups and windows"), every
run depends only on its RE and its group's decision, and the reorder buffer
releases results in tag order.

Walker. The walker serves one group with its walk bit set at a time, the
oldest first, and visits the tags of its window, first to first + W - 1, one
per cycle. For a tag with its parked bit set it reads the park table, clears
the bit, compares the record's votes with the decision (a voter agrees when
every valid vote equals d_i), and pushes a re-run record, marked resume or
re-run, into the re-run queue. The re-run queue is a 4-entry ``dsd_fifo``,
and the walker waits while it is full. When the walk ends, the group's walk
bit clears. The walker takes one window RE per cycle. The walker takes a parked
tag only when its generation matches the group's ``first_gen``. Without that,
an RE 128 tags later can park at the index of a window RE that abstained and
has already left the reorder buffer, and the walker would judge it against
the wrong group's decision.

A park record that reaches the classifier after its group's decision is
judged at once: it is parked as usual and sets the group's walk bit
again, so the walker queues it against the decision already taken. Because
the decision waits for every voter, this cannot happen under the window rule,
and the classifier's checker asserts that it does not.

Progress
~~~~~~~~

The oldest RE in flight can always make progress, so no circular wait forms,
even with all 128 tags allocated and REs parked and held.

* If it is a window RE, its whole window lies within the 64 tags that start
  at it, all of which the rotation can allocate. Every voter then runs and
  parks, the group decides, and the RE either runs or is queued.
* If it is held, the window of its group is older and has left the reorder
  buffer. A voter only leaves after its second run, and an abstaining RE
  counts when it is written, so the decision was taken and the RE cannot
  still be held.
* Engines hold only running REs, and the re-run queue and the released set
  hold only REs that can run. The re-run queue's priority cannot starve the
  others, because each voter enters it once.

Abort and reset
~~~~~~~~~~~~~~~

While ``jp_flush`` is high, the classifier clears its group table, its parked
bits, its walker and the re-run queue, and accepts and drops park and intake
records. The dispatcher clears the held and released sets and its decision
copies along with its arrival queue, and ignores decision records. The
rotation restarts window tracking with the next job's first RE.
``cls_idle`` is high when the group table, the parked bits and the re-run
queue are empty, the walker is idle and no record waits in the classifier's
input registers, which holds once the flush has cleared them. The
abort completes only when it is high, together with the other units' idle
signals. A reset clears the same state. The park table's contents are not
reset, and the parked bits keep stale entries from being read.

Records
~~~~~~~

The records below extend those of ``dsd_pkg``. Widths are in bits.

=================== ======================== ====================================================
Record              From, to                 Fields
=================== ======================== ====================================================
``qr_out_t``        QR unit, rotation        adds ``drop`` (1 per level)
``re_t``            rotation, dispatcher     adds ``drop`` (1 per level), ``ns`` (3), the
                                             interferer of each level (``level_interferer``
                                             and ``level_index``, 1 each per level), group
                                             number (4), window bit, open bit and W (7, on
                                             the group's first RE). ``level_mod`` of an
                                             interferer level holds its grid modulation
``task_t``          dispatcher, engine       adds the run (2: decided, extended, resume), an
                                             alphabet per level (4, bit m for modulation m),
                                             ``drop``, ``ns``, S1 (8), u (9), the resume path
                                             (8 per level) and its ``s1_cap_hit``, the group
                                             number and each level's interferer
park record         engine, classifier       tag (8), slot, group number, path (8 per level),
                                             vote per interferer (valid and modulation, 3
                                             each), visits (9), ``s1_cap_hit``
intake record       dispatcher, classifier   group number, slot, open bit with first tag and
                                             W, abstention bit
decision record     classifier, dispatcher   group number, ``d_i`` (2 per interferer)
re-run record       classifier, dispatcher   tag, slot, group number, resume bit, path (8 per
                                             level), visits (9), ``s1_cap_hit``
``result_t``        engine, LLR unit         adds ``ns`` (3): the LLR unit writes no byte for
                                             levels at or above it
``rob_meta_t``,     rotation, reorder        add ``ns`` (3): the packer sends layers 0 to
``release_t``       buffer, packer           ns - 1 only
=================== ======================== ====================================================

With NI = 0, ``ns`` equals NT, every alphabet holds the level's own
modulation, and the run is decided, so plain jobs see no change. Votes,
resumes and re-runs are counted (interface chapter, "Health counters"): a vote
when the classifier adds it, a resume or a re-run when the dispatcher hands
its task to an engine.

Interference mode has no throughput figure. Every voter is loaded twice, and
a resume spends up to NT more visits on its path, so its rate is measured and
reported rather than promised.

Iterative detection
-------------------

An iterative job carries one a-priori record per RE, the RE's a-priori LLRs
in the lanes of ``apri_t`` (four layers or levels of eight bits, each LLR a
sign and a 7-bit magnitude). We unpack the record from the a-priori stream in
the input buffer, hold it beside the RE's sample until the rotation takes the
RE, and from then on it travels inside the RE's own records: the RE store, the
task, the engine context and the engine result, up to the LLR unit, which
forms the extrinsic output from it. The input buffer gains the a-priori path
for this, ``dsd_input_apri_path``, which holds the intake ``dsd_input_apri``,
the a-priori FIFO, the unpacker ``dsd_input_unpack`` and a third
``dsd_input_drain`` for the stream's drain allowance, and the records of the
later units grow. Plain jobs leave every field of this section at zero, and no unit
waits for a-priori input on their behalf.

Descriptor and job table
~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor decode (``dsd_job_decode``) reads APRI from word 0 bit 16 and
APRI_SCALE from word 5 bits 23:16 (``DESC_APRI_BIT``,
``DESC_APRI_SCALE_LSB``). APRI = 1 with APRI_SCALE = 0 fails the field check
like any other field, so the job is rejected with FIELD_ERROR. The decode
writes an ``apri_cfg_t`` beside ``job_cfg_t``. Its ``iterative`` bit is APRI,
for a rejected descriptor as well, because the input buffer must drain the
a-priori packet of a rejected iterative job. Its ``scale`` is APRI_SCALE for an
iterative job and 0 for a plain one, whose APRI_SCALE is not looked at. The
fetch unit's pending entry carries the record, and the job processor keeps it
per slot, filled and held exactly like ``jp_cfg``.

=============== ===================== ======================= ====================================
Signal          From, to              Type                    Meaning
=============== ===================== ======================= ====================================
``jp_apri_cfg`` job processor, input  ``apri_cfg_t``          ``iterative`` and ``scale`` of the
                buffer and dispatcher ``[NUM_SLOTS]``         job in each slot, valid while
                                                              ``jp_cfg`` of that slot is
=============== ===================== ======================= ====================================

Intake
~~~~~~

``dsd_input_apri`` sits beside the sample intake and applies the same framing
and sequence checks through its own ``dsd_input_seq``, with the plain-job rule
of the interface chapter added.
It converts every byte to ``apri_byte_t`` as it takes the beat: -128 becomes
sign 1 and magnitude 127, a byte of 0 has sign 0 (so no later record holds a
magnitude of 0 with sign 1), and the bytes so clamped within the job's L LLRs go
to the counter as one step of up to 16. It writes the beats that it keeps for
the job, converted, to the a-priori FIFO, and tells the unpacker, per job
slot, how many beats it has kept and whether the job's a-priori input has
ended. Stale packets, stray packets of plain jobs, drained packets and the
extra beats of a long packet never reach the FIFO.

The intake judges a beat in its holding register one cycle after taking it, as
the sample intake does. While a plain job takes input it keeps its state
machine in the waiting state, so READY stays high and every start beat is
judged, until both intakes of the other streams have ended the job's packets.
From then on the plain job judges nothing, READY falls, and a beat in the
register waits for the next job. A start beat taken in the same cycle as the
later of the job's last channel and sample beats already belongs to the next
job, so a plain job
judges a start beat only once the channel and sample intakes have decided every
beat that they held when the start beat was first held (``others_busy`` in
``dsd_input_buf``). That view comes from registers of the other intakes, so
nothing of the other streams reaches the a-priori READY in the same cycle. For
example, plain job 7 takes its last sample beat in cycle 100 together with an
a-priori start beat. In cycle 101 the sample intake writes that beat and ends
its packet, while the a-priori start beat waits unjudged, and in cycle 102 the
job's input has ended, so the beat is left to job 8. The wait holds the
a-priori READY low for a cycle, or longer while a full FIFO stalls the other
intake, and only during a plain job, which owes the stream nothing. An iterative job judges every start beat
taken before it has seen its own packet's TLAST, also the one that cuts the
packet short or that sits in the register when another stream's sequence
number ends the job. Outside the window that beat is stale. A beat taken
after the TLAST, or after a time-out, waits for the next job. A start beat with d = 0 or outside the window is dropped to its TLAST
and counted, and one with d from 1 to W stays in the register, which holds
READY low until a later job judges it. An iterative job that meets such a
beat ends its a-priori input with FRAMING_ERROR. The packet's length, ⌈L/16⌉
beats, is worked out at the accept from SYM_COUNT × PRB_COUNT and the pairs of
LLRs per RE, Σ (MOD[l] + 1) over the layers below NS, as ⌈3 · units · pairs /
2⌉. The last beat holds 8 LLRs when that product is odd and 16 otherwise,
which bounds the bytes that the clamp count looks at.

The time-out sees the stream as it sees the other two. The intake reports a
cycle with READY high while an iterative job (or a flush's drain) is owed
beats, a fresh beat that the job takes, and a fresh dropped beat that the
stream's allowance covers. The allowance is loaded in the cycle after the
accept with ⌈L/16⌉ for an iterative job, a rejected one included, and with 0
for a plain job, so a plain job leaves nothing to cover.

READY comes from a count of held beats rather than from the FIFO level. The
count goes up for every beat written to the FIFO and down for every beat that
the rotation uses up, and READY is high while the count, with the beat being
written in that cycle, is below 516 (``APRI_HELD_BEATS``). The count equals the
FIFO level plus the unpacker's window, at most 512 + 3, and the beat that READY
takes lands in the intake register, so the block holds at most 516 beats and
takes the next one in the cycle after the rotation uses one up. For that the
unpacker refills its window from the FIFO in the cycle a beat is used up, so
the FIFO has room for the intake register's beat in the next cycle.

The a-priori path's ports on the input buffer are these.

============================== ===== ==================================================
Port                           Dir   Meaning
============================== ===== ==================================================
``s_axis_apri_*``              in    The a-priori stream of the interface chapter
``jp_apri_cfg``                in    ``apri_cfg_t`` per job slot, beside ``jp_cfg``
``inbuf_rot_apri_valid``       out   A record is offered to the rotation
``rot_inbuf_apri_ready``       in    The rotation takes it, in the same handshake as
                                     the RE's sample
``inbuf_rot_apri``             out   ``apri_rec_t``: slot, ``missing`` and the LLRs in
                                     layer order
``inbuf_health_apri_dropped``  out   High for one cycle per a-priori packet dropped as
                                     stale or as belonging to no job, in the cycle its
                                     start beat is judged
``inbuf_health_apri_clamped``  out   Bytes of -128 among the job's LLRs in the beat
                                     written to the FIFO in that cycle, 0 to 16
============================== ===== ==================================================

In ``dsd_top`` the records go to the rotation's record port. The job
processor does not decode APRI yet, so the top ties ``jp_apri_cfg`` to zero and
every job runs plain there, and the two health events wait for the health
counters' a-priori counters.

A beat is written to the FIFO one cycle after it is taken at the port, and a
first beat that the intake held for a later job is written when that job takes
it, so the clamp count follows the beat into the job that keeps it. Beats that
are dropped, drained or discarded after a failed status write never count.

A-priori FIFO
~~~~~~~~~~~~~

The FIFO is a ``dsd_fifo`` of 512 words of 128 bits, so it sits on eight
fakeregfile_128x64 tiles (four rows of two). It keeps beats, not records. A
beat carries up to eight REs at QPSK, and one record per cycle into the FIFO
would hold the stream to two beats in 16 cycles there, whereas beats go in at
one per cycle for every modulation.

The depth follows from the y FIFO. The block holds up to 257 samples that
the rotation has not taken, and at the largest record of 32 LLRs their records
fill 514 beats. With 516 held beats the records of at least 257 REs are in
the block even when the oldest beat is partly used up (a beat can carry up to
14 LLRs of an RE that has left). Two things follow. When the sample stream
leads by the whole y FIFO, every sample in it can be paired with its record
without waiting for the rotation. And a sender that keeps both streams in
step is always held on the sample stream first, so the a-priori FIFO never
throttles the intake. At line rate neither FIFO comes near its limit: a sample
waits for its group's QR result, some 200 cycles with the QR unit's latency of
161, so the y FIFO holds about 50 samples and the a-priori FIFO about 100
beats at 32 LLRs per RE.

A single-port fakeram7_256x256 holding two beats per word would take the 512
beats in one macro instead of eight tiles. Writes and reads would then
alternate, with a pair register on each side and a half-filled word at the end
of every packet of odd length. We keep the two-port tiles, which take the
existing FIFO as it is, and leave the single-port macro as an option if the
area matters.

Unpacker
~~~~~~~~

``dsd_input_unpack`` reads the FIFO and hands the rotation one record per RE
of an iterative job, in RE order. Every modulation carries an even number of
bits, so n and every record boundary are even, and the unpacker works on pairs
of LLRs. It keeps a window of three beats (24 pairs) and the pair
offset of the next record in the oldest beat, 0 to 7. A record of n LLRs at
offset o ends at most at LLR 2o + n - 1 = 45 of the window, inside the third
beat.

The record is cut in two steps: a shift by the offset selects 16 pairs from
the window, and each pair of lanes of ``apri_t`` then takes its pair counted from
its layer's start in the record. A layer starts 0 to 12 pairs in, fixed for
the whole job by its MOD and NS. Lanes of the layers at or above NS and bits beyond a
layer's modulation are zero. As an example, with n = 10 (layer 0 in 16-QAM,
layer 1 in 64-QAM), RE 1 starts at pair 5 of the first beat. Layer 0's lanes
take pairs 5 and 6, layer 1's take pairs 7 to 9, and pairs 8 and 9 lie in the
second beat. Once the rotation has taken the record, the offset moves on by
n/2 pairs, and each beat that the offset leaves is dropped from the window and
reported to the intake as used up.

The unpacker follows the iterative jobs in the order in which the input buffer
accepts them, in a queue of two job slots, and takes the job's layout from
``jp_cfg`` of the slot at the head. It reads the intake's kept count and end
flag of that slot, so the beats of one job are told from those of the next
by count alone. The window loads a beat whenever it has room, also one of the
next job behind the current job's last beats, which keeps the FIFO's head
moving at job boundaries.

The unpacker offers a record as soon as the window holds all its LLRs, so it
can offer one per cycle, and with the FIFO's one beat per cycle it delivers
one record every two cycles at n = 32, which is the rotation's rate. A job's
last beat is dropped when its last record has been taken, and the next job
starts at offset 0 with a new beat.

When the job's a-priori input has ended and the intake's kept beats cannot
complete a record, that record and every later one of the job are fillers:
``missing`` set and every lane zero. The first filler waits until the job's
last kept beats are in the window, so the job's last record drops them all.
Fillers take no beat and no cycle beyond the handshake. A job whose a-priori packet never started (a sequence number
from SEQ + 1 to SEQ + W, a time-out before its first beat) gets fillers only.

Rotation
~~~~~~~~

For an iterative job the rotation takes a record together with each of the
group's four samples, under the same handshake. The records do not ride
through the rotation's eight pipeline stages. They wait in a record FIFO of
eight ``apri_rec_t`` entries (``APRI_ROTATE_DEPTH``, 2,064 bits in flops). A
record is pushed when its sample is taken and popped when its RE takes its tag
at the head of the output FIFO and moves into the two-entry buffer towards the
dispatcher. In between, the RE holds one of the rotation's eight output
credits, so the record FIFO can never be full when a sample is taken.
Popping at the dispatcher's handshake instead would let the two-entry buffer
hold two more records.

The popped record is permuted into level order and travels in ``re_t``. Level
k takes the lanes of layer ``perm[k]`` for k below NS, up to the bits of the
level's modulation. Every other lane is zero, whatever the record holds there:
the interferer levels (dropped or not), the levels at or above NT and the bits
beyond a level's modulation. A filler's ``missing`` bit erases the RE with
ERASE_MISSING, on top of any erase bit of its group. Carrying 256 more bits in
the pipeline would cost 2,048 flops per stage, and the eight-word output FIFO,
exactly 4,096 bits, would move onto RAM tiles. For the same reason the RE does
not carry its job's ``iterative`` bit through the pipeline. The rotation looks
it up in ``jp_apri_cfg`` by the RE's slot when it takes the group and again at
the head of the output FIFO, which is safe because a slot's entry does not
change while the job has REs in flight.

========================== ====== ===================================================
Port                       Dir    Meaning
========================== ====== ===================================================
``jp_apri_cfg``            in     ``apri_cfg_t`` per job slot, from the job processor
``inbuf_rot_apri_valid``   in     a record is offered
``rot_inbuf_apri_ready``   out    the record is taken
``inbuf_rot_apri``         in     ``apri_rec_t``, in layer order
========================== ====== ===================================================

While a group of an iterative job issues, ``rot_inbuf_ready`` waits for
``inbuf_rot_apri_valid`` and ``rot_inbuf_apri_ready`` waits for
``inbuf_rot_valid``, so a sample and its record are taken in the same cycle.
Neither valid may depend on either ready, or the two form a loop. For a plain
job the record port's ready stays low and the samples are taken as before, so
the next iterative job's first record can wait on the port. During a flush
both readies are high, anything offered is dropped and the record FIFO is
cleared. ``rot_idle`` also waits for the record FIFO to be empty.

RE store, task and context
~~~~~~~~~~~~~~~~~~~~~~~~~~

``re_t`` gains the level-order ``apri_t``, so an RE store word grows from
502 to 758 bits. The store stays on fakeregfile_128x64 tiles, twelve columns
instead of eight, with 10 bits spare. Because resumes and re-runs read the
store at their tag like a first run, every run of an RE gets the same record.
Park and re-run records carry none.

The dispatcher scales the record when it builds the task. Each magnitude is
multiplied by the job's APRI_SCALE, a 7 × 8-bit product, and the task carries
the result as ``apri_scaled_t`` (a sign and a 15-bit magnitude per LLR, in
metric units) together with an ``iterative`` bit. The sign is copied as it is,
so a magnitude of 0 keeps its sign bit, which the intake never sets for a zero
byte. We scale here and only here because the dispatcher builds at most one
task per cycle, whereas the 16 engines would each need the 32 products, and
the LLR unit needs the scaled values as well. For a plain job the dispatcher
sends zeros and a clear ``iterative`` bit.

The products sit between the store's output and the task register, in the
cycle that already builds the task, so they add no stage. APRI_SCALE and the
``iterative`` bit come from a copy of ``jp_apri_cfg`` in flops, one cycle
behind the job table like the stage-1 limits, so no input port lies on that
path. The path from the store through the products meets with about 600 ps to
spare (``make synth-unit UNIT=dsd_dispatch``).

An engine context keeps its task's ``apri_scaled_t``, 512 bits in flops, or
2,048 per engine and 32,768 over the 64 contexts. How the node loop forms A(x)
from it belongs to the engine section. The context hands the same 512 bits
back in the result.

Result and LLR unit
~~~~~~~~~~~~~~~~~~~

The result of an iterative job differs in three ways. It carries the context's
``apri_scaled_t`` and the ``iterative`` bit. Its Δ is L_D in the direction of
the stage-1 bit, not clipped and signed (``RESULT_DELTA_W``, 18 bits), because
the same-bit reference of the detection chapter lets a counter path below d
turn it negative. A finished counter path stays below d + Lmax plus the largest
agreement, so Δ stays below 65,535 + 32,385 = 97,920 in metric units, and a
value below -97,920 gives the same clipped output as -97,920. And a flag per
bit (``missing``) marks a bit for which no counter path finished. Every result
also carries ``best_label``, the bits of the lowest-metric path of both stages,
which only the bound checkers read. Plain jobs keep their clipped Δ, so their
values do not change in the wider field, and their ``best_label`` is the
stage-1 label.

The LLR unit has four stages behind its skid register, and every record
passes all four, so the unit still takes one record per cycle. The new stage
forms the extrinsic value of each lane of an iterative result. With s = +1 for a
stage-1 bit of 0 and -1 for a bit of 1, L_D = s · Δ, and L_A is the lane of
``apri`` with its sign (sign 1 favours bit 1, so L_A is then negative). The
stage subtracts L_E = L_D - L_A as a 19-bit signed value and clips it to ±Lmax
of the job, read from ``jp_cfg`` by the result's slot. It keeps three things
per lane for the stages behind it: the clipped magnitude (16 bits, because
Lmax is at most 65,535), the sign of the byte (the sign of L_E), and the sign
of L_D, which is s for Δ ≥ 0 and -s for Δ < 0. A flagged bit takes Lmax with
the sign s for both, and its Δ is not read. The multiply, the rounding and the
saturation to 127 are those of a plain result, and a lane whose rounded
magnitude is 0 leaves as magnitude 1 with the sign of L_D.

A plain result passes through the new stage unchanged: its magnitude is Δ
(the low 16 bits), its sign and the sign for a zero magnitude are s, and it is
not clipped, because the engine has already clipped it to Lmax. Its bytes
therefore do not depend on the unit's own Lmax and are those of the
three-stage unit, which ``tb_llr`` checks against the model's plain rule.

As an example, take a bit whose stage-1 value is 1 (s = -1) at LLR_SCALE = 16
(1.0) and Lmax = 2048. With Δ = 300 and L_A = -280, L_D = -300 and
L_E = -20, which rounds to 0 ((20 · 16 + 512) >> 10 = 0), so the byte is -1,
the sign of L_D. With Δ = -10 (a counter path below the same-bit reference)
and L_A = +5, L_D = +10 and L_E = +5, which also rounds to 0, and the byte is
+1, against the stage-1 bit. With Δ = -300 and L_A = -280, L_E = 580 and the
byte is +9.

The new stage holds 625 flops, and the chosen record grows by the 512 bits
of ``apri`` and the wider Δ. ``make synth-unit UNIT=dsd_llr`` gives the unit
33,722 cells with 3,864 registers (1,177 of them in the skid register) and an
area of 4,789 µm². Under the port budgets of the unit layouts it meets the
320 MHz clock with a setup slack of +374.2 ps at the slow corner before
layout.

The unit raises ``llr_health_iterative`` together with
``llr_health_result_valid``, one cycle after it takes an iterative result, and
results that a flush takes are not counted, as for DETECTED_RES. The reorder
buffer and the packer see ordinary bytes, so their records and macros do not
change.

The bound checker ``dsd_llr_checker`` checks the sign of L_D on every result
as it is taken. Δ must be at least 0 in every lane in use of a plain RE and of
an iterative RE whose L_A are all 0 (L_D has the stage-1 sign). In an RE with
priors, Δ must be at most 0 where ``best_label`` differs from the stage-1
label and at least 0 where it agrees, so Δ = 0, a tie, passes either way.
Flagged bits are skipped. On every record that leaves, the checker bounds each
byte in use by the job's clip, 1 ≤ \|byte\| ≤ max(1, min(127, (Lmax · S +
2^9) >> 10)). For a plain RE the bound holds because the engine clips Δ, so
the top-level tests check the engine's clip through it. The stage-1 sign of
every byte is checked for plain REs and REs without priors, and the
ITERATIVE_RES event against the iterative results taken.

Records and RAMs
~~~~~~~~~~~~~~~~

=================== ======================= ======= ======= ================================
Record              From, to                Before  After   Change
=================== ======================= ======= ======= ================================
a-priori beat       intake, a-priori FIFO           128     ``apri_byte_t`` per LLR
``apri_rec_t``      unpacker, rotation              258     slot, ``missing``, ``apri_t`` in
                                                            layer order
``re_t``            rotation, dispatcher    502     758     ``apri_t`` in level order
``task_t``          dispatcher, engine      604     1,117   ``apri_scaled_t``, ``iterative``
context             engine                          +512    ``apri_scaled_t``
``result_t``        engine, LLR unit        588     1,229   ``apri_scaled_t``, ``iterative``,
                                                            signed Δ of 18 bits, 32 flags,
                                                            ``best_label``
``llr_out_t``,      LLR unit, reorder       265,    265,    none
``release_t``       buffer, packer          274     274
=================== ======================= ======= ======= ================================

All arrays over 4,096 bits sit on fakeregfile_128x64 tiles, a listed shape,
before and after.

=================== =============== =============== ===================
Array               Words × bits    Tiles before    Tiles after
=================== =============== =============== ===================
y FIFO              256 × 129       6               6
a-priori FIFO       512 × 128                       8
RE store            128 × 758       8               12
park table          128 × 48        1               1
reorder buffer      128 × 256       4               4
=================== =============== =============== ===================

Counters
~~~~~~~~

The health unit has three more counters, ITERATIVE_RES, APRI_DROPPED_PACKETS
and APRI_CLAMPED_BYTES, in words 31 to 33 of a counter window of 64 words
(``HEALTH_WORDS_ITERATIVE``). The register file decodes 0x100 to 0x1FF as that
window, and words 35 to 63 read zero. The new counters saturate and clear like
the others. Their events come in on three ports.

============================== ===================== ====== =============================================
Port                           From                  Width  Event
============================== ===================== ====== =============================================
``llr_health_iterative``       LLR unit              1      ITERATIVE_RES, counted only with
                                                            ``llr_health_result_valid``, one cycle after
                                                            the LLR unit takes the result
``inbuf_health_apri_dropped``  input buffer,         1      APRI_DROPPED_PACKETS, high for one cycle in
                               a-priori intake              the cycle in which the intake drops the start
                                                            beat of a stale packet or of a packet that
                                                            belongs to no job
``inbuf_health_apri_clamped``  input buffer,         5      APRI_CLAMPED_BYTES, the number of bytes of
                               a-priori intake              -128 among the job's LLRs in a beat that the
                                                            intake keeps, 0 to 16, given in the cycle
                                                            after the intake takes the beat
============================== ===================== ====== =============================================

The two intake ports are taps like ``inbuf_health_stale``, and the health unit
registers them once. A dropped packet therefore reaches its counter two cycles
after the handshake of its start beat. The intake only knows whether it keeps
a beat for the job in the cycle after it takes it, so it gives the clamped
count one cycle later, and the count reaches its counter three cycles after
the beat's handshake, as the interface chapter requires. A first beat that the
intake holds for the next job counts when that job takes it. Until the
a-priori intake drives them, ``dsd_top`` ties both to 0.

Word 34 holds NR_MISMATCH_JOBS. It takes the same job event as JOBS_BY_CODE
(``jp_health_job_valid`` with ``jp_health_job_code``, from the acknowledged
status write), counted when the code is 7, so it needs no port of its own.

Throughput
~~~~~~~~~~

An RE needs at most two a-priori beats, against 4.07 cycles per RE at line
rate. The intake takes one beat per cycle and the FIFO writes and reads one
per cycle, so the a-priori path delivers records at least at the rotation's
rate of one RE every two cycles, and the rotation takes a group's records in
the cycles in which it takes its samples. Every later unit passes the record
along with its RE at the rate it already has. The dispatcher's products add
neither cycles nor latency, and the LLR unit's subtract adds latency only.

Flush and reset
~~~~~~~~~~~~~~~

While ``jp_flush`` is high the a-priori intake drains a packet that has
started and keeps no beat, and the FIFO, the unpacker's window and job queue,
the held-beat count and the rotation's record FIFO are cleared. The intake's
per-slot counts start again at the next accept of that slot. ``inbuf_idle`` also waits
for the a-priori FIFO to be empty. Reset clears the same state, the held-beat
count included. The FIFO's RAM contents are not reset and are never read
before they are written.

Reset
-----

One reset, synchronised by ``dsd_reset_sync``, resets all control state. Every
READY output is low while reset is asserted, because it is a flop or is
qualified by one.

Throughput
----------

================== ==========================================================
Unit               Rate
================== ==========================================================
input buffer       one beat per cycle on each stream
QR unit            one group every 16 cycles
rotation           one RE every 2 cycles or better
dispatcher         one RE per cycle to the engines
engine             one node visit per cycle, four contexts in fixed rotation,
                   the next RE loaded while the current one runs, at most
                   cap + 2 issue slots per RE beside ranking and preparation
                   passes
LLR unit           one RE every 2 cycles or better
reorder buffer     one RE every 2 cycles or better
packer             up to 16 LLRs per cycle
================== ==========================================================
