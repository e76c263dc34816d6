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
dsd_input_buf     input buffer            stream intake, framing, time-out, groups, y FIFO
dsd_qr            QR unit                 regularized sorted QR, filter, weights, flags
dsd_rotate        rotation                ȳ for four REs per group, tag allocation
dsd_dispatch      dispatcher              RE queue, engine choice, budgets, erasure bypass
dsd_engine        engine                  node pipeline, stage 1 and stage 2, four contexts
dsd_llr           LLR unit                result arbitration, scaling, saturation
dsd_rob           reorder buffer          128 tags, in-order release, abort flush
dsd_packer        output packer           16-LLR beats, TKEEP, TUSER, TLAST, job counts
================= ======================= ==================================================

Wrappers: ``dsd_fifo``, ``dsd_ram_1rw``, ``dsd_ram_1r1w``, ``dsd_reset_sync``.
Records are the packed structs of ``dsd_pkg``. Port names follow
``source_destination_meaning``.

Handshakes
----------

Every record moves on a valid/ready pair. Once valid is high, it stays high
with the record unchanged until ready is seen, and ready may depend on valid.
No unit drops a record while its consumer stalls.

Job table
---------

``jp_cfg[slot]`` holds the decoded descriptor of the job in that slot. It is
written before the job is offered to the input buffer and does not change until
the job's status has been written. Units look parameters up by the slot that
travels with every record, so two jobs can be in flight with different
parameters.

``jp_inbuf_valid`` with ``jp_inbuf_slot`` offers the next job to the input
buffer, which accepts it (``inbuf_jp_ready``) only after the previous job's
input has ended. ``inbuf_jp_done`` reports the end of a job's input with the
code from its packets (OK, LENGTH_ERROR, FRAMING_ERROR or INPUT_TIMEOUT). For a
rejected job it comes after both packets have been drained, and no record of
that job leaves the input buffer. ``pack_jp_done`` reports that a job's packet
has closed, with its RE counts. A job that is not rejected completes when both
have arrived. Status writes, RING_HEAD and interrupts follow ring order.

Group and RE flow
-----------------

A job that is not rejected yields exactly ``SYM_COUNT * PRB_COUNT * 3`` group
records, in RE order, the last one marked ``last``, and four ``rx_t`` records
per group in the same order. Filler groups for missing input carry an erasure
bit and zero samples, so the count never changes. A group leaves the input buffer only once its four
samples (or their fillers) are in the y FIFO, and a group with a filler sample
carries ``ERASE_MISSING``. Filler groups have σ² = 0 and zero channel entries.
``symbol`` and ``prb`` count from 0 within the job. The QR unit passes every
group through in order, erased or not. The rotation takes one QR group and its
four ``rx_t`` records, allocates four tags in RE order (the last RE of the job
marked ``last`` in its reorder-buffer metadata) and writes four ``re_t``
records to the dispatcher. Each carries its own ȳ and the group's R̄, weights
and level factors unchanged. An RE is erased when its group's erase bits are set
or its own ȳ saturates.

The rotation computes, for level k and antenna r,

``ȳ_k = sat16((Σ_r F_kr · y_r + h) >> s_k)``, with ``h = 2^(s_k - 1)``, or 0
when s_k is 0

with exact complex products, an arithmetic shift, and saturation to the signed
16-bit range. A saturated ȳ of a level in use erases the RE
(``ERASE_NUMERIC``). F and s come from the QR unit.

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
                   the next RE loaded while the current one runs
LLR unit           one RE every 2 cycles or better
reorder buffer     one RE every 2 cycles or better
packer             up to 16 LLRs per cycle
================== ==========================================================
