Verification
============

Doune-SD is verified against one bit-accurate transaction-level model,
written from this specification in C++ and called from the testbenches
through DPI-C. The model gives every expected QR output, ȳ, search result, LLR
byte, LLR packet and status record. The testbenches never take an expected
value from the RTL. Where a unit test needs a rule that the model does not
cover (framing timing, ring handling, packing), the testbench carries its own
reference written from the specification.

Layers
------

=================== =============================== ==================================================
Layer               Where                           What it checks
=================== =============================== ==================================================
Model self-test     ``dv/model/test``               the model against the specification's own facts:
                                                    TS 38.211 constellations (against py3gpp's
                                                    nrSymbolModulate), the node metric and child order
                                                    written a second time, exhaustive search over the
                                                    child sets, floating-point exhaustive ML, directed
                                                    metric cases, T2 bounds, the QR chapter's worked
                                                    example, framing and erasure rules
Unit tests          ``dv/unit/<unit>``              one testbench per unit, random traffic on fixed
                                                    seeds, random backpressure, flush and reset in
                                                    mid-traffic; the QR unit, the engine and the LLR
                                                    unit bit for bit against the model
Top-level tests     ``dv/top``                      the whole block through its ports only, against the
                                                    job-level model, every port with random
                                                    backpressure
Bound checkers      ``dv/sva``                      concurrent assertions on every handshake, FIFO and
                                                    unit invariant, bound into every RTL test, and
                                                    the cover points
Formal proofs       ``dv/formal``                   SymbiYosys proofs of the FIFO, the reorder buffer,
                                                    the packer, the tag flow through the dispatcher
                                                    and the reorder buffer, and the classifier, at
                                                    small sizes, and the same properties as concurrent
                                                    assertions in the unit tests
Mutants             ``dv/mutants``                  one-line faults, each against its unit's test
                                                    (see "Mutants")
Gate-level tests    ``dv/top/gls.f``                the synthesized netlist of ``make synth`` through
                                                    the top-level testbench, from X, on the ASAP7 cell
                                                    models and the macro models: ``reset_known`` and
                                                    ``smoke`` (``make gls``, outside CI)
=================== =============================== ==================================================

Invariants
----------

The top-level checker (``dv/sva/dsd_top_checker.sv``) holds three invariants
on every test.

* No RE exceeds T1 + T2 node visits. The visit count of every engine result is
  compared with the cap of the task that carried the same tag.
* Every LLR of an RE that is not erased has the sign of the stage-1 path's bit
  and a magnitude from 1 to 127. The bytes leaving the LLR unit are compared
  with the engine result of the same tag. In an iterative job the byte is the
  extrinsic value and the sign is checked on L_D instead (see "Iterative
  detection"), and every byte of every job lies within the clip of its job.
* Every RE leaves exactly once and in order. Tags allocated by the rotation are
  matched against the records released by the reorder buffer.

The top-level testbench adds one more from the fourth cycle after every reset
release on: every READY, VALID and ``irq`` is known, the AXI4 burst controls
are known, and addresses, responses, TKEEP, TLAST and TUSER are known while
their VALID is high. A netlist that starts from X has only its resets to set
these, so the gate-level tests rely on the same check.

The input buffer's checker (``dsd_input_buf_checker``) runs in ``input_buf``
and every top-level test, and the a-priori path's checker
(``dsd_input_apri_checker``) in ``input_apri`` as well. Together they hold
these invariants.

* Groups, samples and a-priori records stay valid and unchanged until they are
  taken, unless a flush discards them. None is offered during a flush or while
  the input buffer is idle. The done report lasts one cycle and never follows a
  flush.
* The channel FIFO is written only with room and only by a running job that is
  not rejected, and read only when it holds a beat. It is empty when a job is
  accepted, after every job and flush, and while idle. The a-priori FIFO is
  empty after a flush.
* A finished job has sent exactly SYM_COUNT × PRB_COUNT × 3 groups with four
  REs each and the last flag on its final group, and a rejected job sends
  none. Records carry the job's NR, with zeros past antenna 3 at NR = 4, and at
  NR = 8 an RE is written only with its second beat.
* A start beat is judged against SEQ by the rules of the interface chapter
  ("Input packets and jobs"). A stale packet is counted only by a running job
  outside a flush and a drop, and its start beat leaves the holding register.
  Both streams stop owing beats 2 cycles after a framing error or an NR
  mismatch and within 4 cycles of a time-out.
* The input is released after a failed status write only between jobs, with
  every intake idle. The held beats go, every stream keeps READY high while
  the drop lasts, and no dropped beat is written or counted.
* The time-out holds in cycles with READY low on every stream that owes beats
  and on dropped beats within the drain allowance. The allowance never pays
  for a taken beat, drops by one for each dropped beat, and grows only in the
  cycle after a job's input ends.
* The channel READY is low for any beat past the channel lead of the
  interface chapter, and high within the lead whenever the holding register is
  empty or places its beat in that cycle.

Fuzz test
---------

The fuzz test (``fuzz``, and its first 150 jobs as ``fuzz_quick``) draws
batches of one to eight jobs with random descriptors, channels, stream faults
and events, and checks every job against the job-level model. At least a
quarter of the drawn jobs are legal interference-mode jobs: NI of 1 or 2,
candidate sets of two to four modulations, N from 1 to 64, VBIAS from 0 to
255, G from 1 to 273, and budgets down to T1 + T2 = 2·NT. Their packets are
compared byte for byte like those of every other job, and the run fails when
fewer than a quarter of the jobs were drawn so. A job that completes is
checked on its status record and its packet. Jobs that end in other ways are
checked by the rules below.

A reset abandons the jobs in flight without a status write or a closing beat,
so the interface chapter gives their packets no erasures. The model finishes
each such job on the beats that the block took before the reset and the beats
that the sender still held, as if no reset had come. Every LLR beat that the
block sent before the reset must equal the beat at the same place in that
job's packet, with the packets taken in ring order, complete ones in full and
the open one as a prefix. The jobs after the reset are checked in full. The
rule cannot check the status of a cut job, the REs that had not left, or a
job that had sent no beat. It also assumes that an RE depends only on input
that arrived before it, which a time-out breaks, so a time-out that was due
but not yet reached at the reset would be missing from the prediction.

A status write that receives SLVERR or DECERR is checked on the record it
carried and on the job's packet. The jobs behind it in the table finish their
packets without a status write, and those packets are checked against the
model. The sender keeps sending the later jobs' packets, so the first beat of
the next one is often held when the table empties. The host then follows the
interface chapter ("Errors"). It waits until the table is empty, completes the
packet it had started on each stream (a beat on show or a packet whose start
the block took) and sends nothing else, which the block takes and drops. The
host cannot see the cycle in which the table emptied, and by then the block
may have dropped a later job's whole packets, so the jobs that ran are told
by the LLR packets left once every run up to the failed one is checked. The model takes back any other job it completed, drops
every beat that the jobs that ran did not take, and the host writes
CTRL.ENABLE = 1 and sends the packets of every job from RING_HEAD on again. The
model gets the jobs that ran again in the same place. A job sent again that
ends as FRAMING_ERROR without a framing fault of its own fails the run, and
``make fuzz`` reports their number.

After any bus error the host waits until the job table is empty before it
writes CTRL.ENABLE = 1, because a job still in the table can fail its status
write after a failed descriptor fetch, and the interface chapter then wants the
restart of a failed status write. An abort that ends during that wait is
served there, so that CTRL is checked for ENABLE = 0 before the host sets it
again. In two of five batches with a failed fetch the status write of the job
before the failed descriptor fails as well, which puts that order of events in
the run.

The model follows the block's input cycle by cycle from the READYs at the
ports. It ends a job on a held start beat and declares a time-out by the
interface chapter's rule, with dropped beats counted as idle and the drain
allowance of each stream. So a stalled stream, a lost TLAST at the end of a
batch with no job behind it, and a run of lost packets past the window all end
as INPUT_TIMEOUT in the model by themselves. The model does not count from a
failed status write until the jobs are sent again.

The model follows an abort on every stream as well (the model's README,
"Abort"). The testbench gives it the cycle of the edge that completes the CTRL
write with ABORT = 1, seen at the AXI4-Lite ports, and, once ABORT_DONE is
served and before CTRL.ENABLE is written again, the first run without a status
write, which is the first that was not in the job table. An abort that the
block ignored is ended in the same way once CTRL has been read back. So the
time-out counts in and after batches with an abort like anywhere else, and
those batches draw stalls and a lost TLAST at their end too. The packets of
the aborted jobs that had not started are dropped as stale by the jobs after
the restart, and a stall inside such a packet can time out the job that drops
it. ``RESULT fuzz_abort`` gives the aborts, the ignored ones, all time-outs
that the model declared and those in a batch with an abort or the batch right
after it, and a run of 1,000 jobs or more fails when there is none of the
last.
Batches of lost packets in a row still never follow a batch with an abort.

Stale packets are drawn 1, 32,767, 32,768 or 65,527 (SEQ + W + 1) jobs old,
or at a random age from 2 to 65,500, on both streams, ahead of a job's own
packet or in its place. A packet one job old carries the previous job's
number, so it is drawn only where the previous job of the batch has no fault
on that stream and the batch has no abort. Otherwise that job could still be
looking for its own packet and take it. A copy of the packet one job ahead ends
the job as FRAMING_ERROR, and a copy of the packet two jobs ahead ends two
jobs, the second job behind taking the copy.

About 30 % of the jobs are drawn iterative, plain and interference jobs
alike, with APRI_SCALE of 1, 64, 255 or at random, and the run fails when fewer
than a fifth of the jobs were drawn so. Their a-priori bytes are consistent
Gaussian priors, the same with a fifth of the bits turned against the sent
bits, uniform bytes, or all zero, and a quarter of the jobs also get bytes of
-128, a few of them or every byte. About a third of the iterative jobs get one
fault on the a-priori packet, the kind drawn by turn: short at TLAST, long, cut
by a start bit with the job's own number, a stale copy ahead of it, the packet
lost, its start bit lost, or its own number made stale. A job whose packet is
lost waits for a later start beat or for the time-out, so the last three kinds
are drawn only where a later job of the batch follows and never at or behind
a failed status write. The kinds are drawn by turn from the short packet on,
so that ``fuzz_quick`` meets the short and long packets and the stale copy. One plain job in five gets a stray a-priori packet of one
to three beats, numbered with the job's own number or stale, and a tenth of the
malformed iterative descriptors get APRI_SCALE = 0. Stale a-priori packets are
1, 32,767 or 32,768 jobs old or of a random age from 16 to 65,500. The lowest
random age is 16 because an earlier job of the batch can judge the packet, and
to that job a smaller age can be a number within the window. SEQ + W + 1 is not
drawn on the a-priori stream, because its outcome after a plain job depends on
the cycle in which its start beat meets the job's last sample beat, which the
fuzz model does not follow and ``apri_meet`` sweeps instead. ``RESULT fuzz_apri``
gives the iterative jobs drawn and checked and the count of each a-priori fault
and data kind.

One batch in seven by turn, and 6 % of the others, loses k packets in a row on
one stream from its first, second or third job on, k drawn from 1 to W + 1,
with the sender sending on and no other fault or event in the batch. Each job
must end with the code of the interface chapter's table of lost packets, and
with its packet and status equal to the model's. For k = W + 1 the host waits
for the first job's INPUT_TIMEOUT and then sends the packet of J + W next and
the later jobs' packets again, and job J + 1, which runs while the host
reacts, may end as INPUT_TIMEOUT instead of FRAMING_ERROR. ``RESULT
fuzz_lost`` counts the runs by k and the recoveries.

``make fuzz`` (seed 1) drew 2,135 jobs, 639 of them iterative, and checked
2,000, 474 of them iterative, with no hang and no unflagged corrupted LLR. It
drew 60 runs of lost packets in a row (k = 1 to 9: 5, 5, 7, 2, 1, 6, 1, 2 and
31), every job of them ending with the code of the table, and the host
recovered past the window 31 times. 28 status writes failed after a failed
descriptor fetch, 378 jobs were sent again after a failed status write and none
of them ended as FRAMING_ERROR. Of 85 aborts, 7 were ignored with the table
empty. The model declared 123 time-outs, 34 of them in a batch with an abort
or in the batch right after it, and the block matched the model on every job
checked there. These figures are from the run with jobs at eight receive
antennas among them (see "Eight receive antennas").

Some combinations are not drawn, because the testbench could not predict them
from the stimulus alone. The failed job and the jobs behind it take no fault
that needs the next job's start bit, and that batch has no newer packet and
no stall. A lost TLAST at the end of a batch comes without a status-write
error in the batch. Outside the batches of lost packets, a job
that looks past its own packet for the next start bit (its packet or start bit
lost, or its own number made stale) is followed by a job whose packet on that
stream keeps its start beat, so that random faults never lose more than one
packet in a row. A packet 65,528 jobs old (SEQ + W) is not drawn, because the
job it is taken for lies outside a batch. In a batch of lost packets in a row
the jobs from the ninth on are plain. The job held up by the lost packets takes
the a-priori stream meanwhile, and the testbench sends every a-priori packet
without waiting, so the packet of an iterative job more than W jobs behind it
would break the interface chapter's rule for sending it ("Iterative jobs")
and could be dropped as stale.

Targets
-------

The targets are measured by the top-level testbench and reported as ``RESULT``
lines. ``make test`` runs them as ``target_slot``, ``target_slot_cap``,
``target_ber``, ``target_classifier`` and ``target_intf_symbol`` on stimulus
that ``dv/gen/dsd_cases.py`` writes, at the default budget of T1 = 20 and
b = [4 4 4 4]. ``target_ber_t40`` runs the BER test a second time on the same
REs at T1 = 40 and b = [2 2 2 2], which keeps the cap at 60. That setting is
not the default, so it does not stand for the target and is reported beside
it.

=========================================================== =====================================
Target                                                      Test
=========================================================== =====================================
A full 273-PRB slot of four 64-QAM layers at cap 60, sink   ``slot`` (at the 10⁻² BER SNR) and
stalling 10 %, within 160,000 cycles                        ``slot_cap`` (driven towards the cap)
20,000 REs of 4x4 16-QAM at the SNR where exhaustive        ``ber`` on ``build/cases/ber``; the
max-log ML gives 10⁻² uncoded BER: sign BER at most 1.25    same test on ``build/cases/ber_t40``
times that                                                  at T1 = 40, b = [2 2 2 2]
The same slot at NR = 8 (8x4 channels)                      ``slot`` on ``build/cases/slot_nr8``
The same BER criterion on 8x4 16-QAM at the SNR where       ``ber`` on ``build/cases/ber_nr8``
exhaustive max-log ML gives 10⁻² with 8x4 channels
With N = 16 and VBIAS = 6, the classifier's decisions equal ``classifier``
the floating-point rule on at least 99 % of groups
Over 2,000 fuzzed jobs, no hangs and no unflagged corrupted ``fuzz`` (``make fuzz``, outside CI)
LLRs
=========================================================== =====================================

The classifier target draws its groups in the setting of the thesis
"Low-Complexity Soft-Output Sphere Decoding with Modified Repeated Tree Search
Strategy" (section 4.2): two desired 16-QAM layers and two interferers of equal
power, each interferer QPSK or 16-QAM with equal probability, at 16 to 19 dB.
The floating-point rule (``dv/gen/classify_float.py``) finds the exhaustive ML
point of every window RE over the extended alphabet, on the same quantised
channel and samples, and applies the same vote. A group matches when both
interferers' decisions agree. The block's decisions are tied to the model's
through its LLRs, which must equal the model's byte for byte. Interference
mode has no throughput figure, so ``intf_symbol`` only reports the cycles of
one 273-PRB symbol with NS = NI = 2.

The SNR of the BER target is found by ``dv/gen/snr_search.py``, whose output is
committed in ``dv/tests/cases/``. The same BER can be measured on the model
alone with ``ber_case`` (see the model's README), which also runs the unit
functions with a larger T1. That separates the cost of the cap from that of
the metric.

Cover points
------------

A cover point is a ``cover property`` in one of the bound checkers of
``dv/sva``, written with the ``DSD_COVER`` macro of ``dv/sva/dsd_cover.svh``.
The macro declares the point by name in ``dsd_cover_pkg`` at time 0, and its
pass action adds one to the point's count on every cycle the expression holds,
so the 16 engine checkers, for example, add into one count. Each property is a
single clocked expression without sequence operators, so the simulator and
Verilator take the same code. A new point in a checker needs the include and
one line:

.. code-block:: systemverilog

   `include "dsd_cover.svh"
   ...
   `DSD_COVER(s1_cap_end, llr_health_result_valid && llr_health_result.s1_cap_hit)

At the end of every top-level test the testbench prints one ``COVER name
hits`` line per declared point, marked ``listed`` where the test is listed for
it, and fails the test when a listed point has no hit or was never declared.
The lists are in ``cover_plan`` in ``dv/top/tb_top.sv``, and ``+cover=a+b``
adds points for one run. A unit testbench can check a list of its own with
``dsd_cover_pkg::report`` in the same way. A point listed for a test below was seen hit by that
test on seed 1 in ``make test``.

=========================== ===================================================== ========================
Point                       Observed (checker: expression)                        Test
=========================== ===================================================== ========================
``cap_first_descent``       top: a result with ``s1_cap_hit`` whose task had      ``t1_eq_nt``
                            T1 = NT
``vote_tie``                classifier: a decision where V_i(l) + VBIAS = V_i(m)  ``intf_tie``
                            for the lowest candidate l and a higher m
``vote_tie_three``          classifier: such a tie on an interferer with three or ``intf_tie``
                            four candidates
``zero_column``             QR: a group without input erasure taken with a        ``zero_column``,
                            column below NT all zero                              ``intf_zero_tiny``
``zero_column_nr8``         QR: such a group at NR = 8, the column zero on all    ``qr``
                            eight rows
``nr_change``               QR: a group taken with another NR than the group      ``qr``
                            taken before it
``qam256_beside_qpsk``      dispatcher: a decided, resumed or re-run task with a  ``intf_256_qpsk``
                            desired 256-QAM level and an interferer level decided
                            QPSK
``abort_rob_full``          reorder buffer: first cycle of a flush with 128       ``abort_full``,
                            entries in use                                        ``intf_abort_full``
``level<k>_<mod>``          top: a task taken by an engine with level k < NT, not ``plain_random``
(16 points)                 dropped, of modulation qpsk, 16qam, 64qam or 256qam
``s1_cap_end``              LLR unit: a result taken with ``s1_cap_hit``          ``t1_eq_nt``,
                                                                                  ``random_caps``
``s2_cap_end``              LLR unit: a result taken with ``s2_cap_hit``          ``intf_rerun_cap``
``lmax_prune``              LLR unit: a result taken with a nonzero prune count   ``random_caps``
``counter_below_s1``        LLR unit: a result taken with ``counter_beat_ml``     ``random_caps``
``llr_saturation``          LLR unit: a magnitude cut to 127                      ``random_caps``
``erase_sigma0``            LLR unit: an erasure taken with ERASE_SIGMA0          ``sigma0_sat``,
                                                                                  ``intf_abort_full``
``erase_saturated``         LLR unit: an erasure taken with ERASE_SATURATED       ``sigma0_sat``
``erase_missing``           LLR unit: an erasure taken with ERASE_MISSING         ``lost_tlast``,
                                                                                  ``short_long``,
                                                                                  ``input_timeout``,
                                                                                  ``timeout_tail``
``erase_framing``           LLR unit: an erasure taken with ERASE_FRAMING         ``lost_packet``,
                                                                                  ``lost_lead_full``,
                                                                                  ``lost_run``,
                                                                                  ``seq_next``,
                                                                                  ``apri_lost_packet``,
                                                                                  ``apri_stale_age``
``erase_ill_cond``          LLR unit: an erasure taken with ERASE_ILL_COND        ``zero_column``,
                                                                                  ``tiny_column``
``erase_numeric``           LLR unit: an erasure taken with ERASE_NUMERIC         ``tiny_column``
``erase_abort``             reorder buffer: an erased release during a flush      ``abort_mid``,
                                                                                  ``abort_full``,
                                                                                  ``intf_abort_full``,
                                                                                  ``apri_abort``
``status_ok``               job processor: a status beat with code OK             ``smoke``
``status_field_error``      job processor: a status beat with FIELD_ERROR         ``field_error``,
                                                                                  ``apri_field_error``
``status_bus_error``        job processor: the BUS_ERROR interrupt, because that  ``bus_error``
                            code is never written
``status_length_error``     job processor: a status beat with LENGTH_ERROR        ``lost_tlast``,
                                                                                  ``short_long``,
                                                                                  ``apri_short_long``
``status_framing_error``    job processor: a status beat with FRAMING_ERROR       ``lost_packet``,
                                                                                  ``lost_lead_full``,
                                                                                  ``lost_run``,
                                                                                  ``seq_next``,
                                                                                  ``apri_lost_packet``,
                                                                                  ``apri_stale_age``
``status_input_timeout``    job processor: a status beat with INPUT_TIMEOUT       ``input_timeout``,
                                                                                  ``lost_run``,
                                                                                  ``timeout_tail``,
                                                                                  ``apri_timeout``
``status_aborted``          job processor: a status beat with ABORTED             ``abort_mid``,
                                                                                  ``abort_full``,
                                                                                  ``apri_abort``
``status_nr_mismatch``      job processor: a status beat with NR_MISMATCH         ``job_proc`` (unit test)
``stall_axil_aw``,          top: AWVALID and WVALID of the register port held     ``reset_traffic``
``stall_axil_w``            while its READY is low (a write in the first cycle
                            after reset)
``stall_axil_ar``           top: ARVALID held while ARREADY is low                ``reset_traffic``
``stall_axil_b``,           top: BVALID and RVALID held while the master's READY  ``registers``
``stall_axil_r``            is low (30 % response stalls)
``stall_axi_ar``,           top: ARVALID, AWVALID and WVALID of the AXI4 master   ``plain_random``
``stall_axi_aw``,           held while the memory's READY is low (50 % stalls)
``stall_axi_w``
``stall_chan``,             top: TVALID held while TREADY is low on the channel,  ``smoke``,
``stall_rx``,               sample and LLR streams                                ``plain_random``
``stall_llr``
``resume``                  dispatcher: a resume task taken                       ``intf_basic``,
                                                                                  ``intf_abort_full``
``rerun``                   dispatcher: a decided task with a nonzero starting    ``intf_basic``,
                            visit count taken                                     ``intf_rerun_cap``
``held_released``           dispatcher: a released RE taken from the store        ``intf_basic``,
                                                                                  ``intf_abort_full``
``counter_saturated``       health: a counter at 2^HEALTH_COUNT_W - 1             ``counters_sat``
``apri_sign_against_path``  LLR unit: an iterative byte whose sign differs from   ``apri_basic``
                            the stage-1 bit
``apri_round_to_one``       LLR unit: an iterative L_E that rounds to 0, sent as  ``apri_zero``
                            magnitude 1
``apri_no_counter``         LLR unit: an iterative bit without a counter path     ``apri_basic``
``llr_iterative``           LLR unit: an ITERATIVE_RES event                      ``apri_basic``
``apri_point_taken``        engine: a stage-2 extension that takes the a-priori   ``apri_basic``, ``engine``
                            point over the nearest point
``apri_straddle``           unpacker: a record taken from three beats             ``apri_basic``
``apri_filler``             unpacker: a filler record                             ``apri_short_long``,
                                                                                  ``apri_timeout``
``apri_clamped``            intake: a kept beat with a byte of -128               ``apri_clamp``
``apri_stray_dropped``      intake: a packet dropped while a plain job takes      ``apri_stray``,
                            input                                                 ``apri_stale_age``
``apri_stale_iterative``    intake: a stale packet dropped while an iterative job ``apri_stale_age``
                            takes input
``apri_held_next``          intake: a start beat numbered SEQ + 1 to SEQ + W held ``apri_stray``,
                            during a plain job                                    ``apri_stale_age``
``apri_lead_full``          intake: TVALID high with 516 beats held               ``apri_lead``
``stall_apri``              top: TVALID held while TREADY is low on the a-priori  ``apri_basic``
                            stream
``s1_climb_levels``         engine: a stage-1 decision that climbs more than one  ``random_caps``,
                            level                                                 ``engine``
``s1_stale_sibling``        engine: a kept sibling that fails the radius when the ``random_caps``,
                            climb reads it                                        ``engine``
``apri_own_kept``           engine: a guessed own sibling kept as a visit         ``engine``
``apri_own_withdrawn``      engine: a guessed own sibling withdrawn, its bound at ``engine``
                            or above the radius
``apri_above_kept``         engine: a guessed climb above kept as a visit         ``engine``
``apri_above_withdrawn``    engine: a guessed climb above withdrawn for the own   ``engine``
                            level's sibling
``apri_own_leaf``           engine: a leaf taken by the own level's rule, as a    ``engine``
                            kept guess or by the climb of a withdrawn one
``apri_start_leaf``         engine: a start path's leaf taken as the first radius ``engine``
``apri_start_point_taken``  engine: a start-path node that takes the a-priori     ``engine``
                            point over the nearest point
``apri_point_taken``        engine: a stage-2 extension that takes the a-priori   ``engine``
                            point over the nearest point
``apri_same_bit_below``     engine: a finished counter path below the lowest      ``engine``
                            metric so far in an RE with priors
=========================== ===================================================== ========================

The engine's rows are hit by the engine test, which also fails when one of
them is never hit.

``intf_abort_full`` checks the parked and held REs at the abort exactly. The
sink holds still from the start, so the reorder buffer fills and stays full,
and the test waits until no task, result or park record has moved for 4,000
cycles. The classifier's and the dispatcher's checkers then give the number of
parked tags and held REs, and again as the first cycle of the flush found
them. The model predicts both from the REs admitted: a group whose whole
window was admitted has decided, so its REs are neither parked nor held, and
the voters of a window that the full buffer cuts stay parked. The admitted
REs are the packet's length, since the packet holds the REs released before
the abort and then the 128 the abort erased. The job's groups are 4 PRBs with
N = 44 and PRBs 10 and 11 have σ² = 0, so the cut falls among abstaining REs
of group 2 for any packet of 128 to 139 REs, and the test fails outside that
range. In ``make test`` (seed 1) the packet holds 137 REs, 24 voters are
parked and none is held. No RE can be held at a quiet abort, because a held
RE's window is older and fully admitted, so the held count is checked against
zero here, and ``held_released`` shows REs being held during the run.

Cover points not required
-------------------------

These points are declared and counted in every top-level test, but no test
requires them.

=========================== ===================================================== ========================
Point                       Observed (checker: expression)                        Reason
=========================== ===================================================== ========================
``stall_axi_r``,            top: RVALID and BVALID held while the block's READY   The block holds RREADY
``stall_axi_b``             is low                                                and BREADY high outside
                                                                                  reset, so no stimulus
                                                                                  can reach them.
=========================== ===================================================== ========================

Directed cases
--------------

Every unit test reports the events it must reach and fails when one is never
reached. The engine test draws its stage-1 cases from random tasks that the
model's trace shows reaching the event, and checks the event again for every
task it sends. The top-level tests reach each corner case of the requirements by
construction.

The engine test compares every field of a result with the model. For a task
with priors it also checks ``best_label`` against the sign of every Δ (a bit
differs from the stage-1 bit where Δ < 0, agrees where Δ > 0 or no counter
path finished, and may do either at Δ = 0). The test also counts the guesses
that the engine withdraws (design chapter, "A-priori values in the loop"), as
issue slots without a visit. On seed 1 its 1,677
iterative tasks, with priors drawn at random and against the channel as well as
with it, took 59,184 issue slots for 51,378 visits, 2,023 of them withdrawn
guesses (``make test``, ``engine``).

=========================================== =========================================
Case                                        Reached by
=========================================== =========================================
cap hit on the first descent (T1 = NT)      ``t1_eq_nt``, ``engine``
counter path below the stage-1 metric       ``engine``
stage-1 climb over two and over three       ``engine``
levels in one step
kept sibling made stale by a radius drop    ``engine``
kept sibling in another row of the K×K set  ``engine``
look-ahead from another candidate's         ``engine``
enumerator at an extended level
QPSK level whose four children all pass     ``engine``
stage-1 limit on a climb, flag set          ``engine``
NT = 1, and NT = 2 behind NT = 4 in every   ``engine``
context
dropped interferer level behind an RE that  ``engine``
left that level's kept sibling valid
16-QAM leaf in the order-versus-value tie   ``engine``
stage-2 path abandoned at the clip          ``engine``
node failing with A > 0 whose level is not  ``engine``
exhausted, and a leaf with A > 0 followed
by a cheaper sibling
R6-1's 64-QAM level (the flip of b2 kept)   ``engine``
and R6-2's two levels (the extension takes
the a-priori point), against the model
start path at T1 = NT, with the limit       ``engine``
inside the search after it, and its leaf
reached again and failing at its metric
R7-4's two levels, and a counter path below ``engine``
d that lowers ν below d
priors against the channel, ±127 bytes at   ``engine``
APRI_SCALE 1 and 255, and every L_A = 0
against the same plain task, bit for bit
iterative and plain tasks and iterative     ``engine``
interference runs (extended, decided,
re-run, resume) in one engine
all-zero channel column                     ``zero_column``, ``qr``
tiny column beside a huge one               ``tiny_column``, ``qr``
σ² = 0 and saturation flag                  ``sigma0_sat``, ``input_buf``
lost TLAST, extra start bit                 ``lost_tlast``, ``input_buf``
lost TLAST with no job behind it            ``fuzz``, ``fuzz_quick``
legal interference jobs among random faults ``fuzz``, ``fuzz_quick``
lost packet on either stream                ``lost_packet``, ``input_buf``
stale packets 1, 32,767, 32,768 and         ``stale_age``, ``fuzz``
65,527 jobs old on both streams,
STALE_PACKETS exact
packet 65,528 jobs old (SEQ + W) ahead of a ``stale_age``
job's own on both streams: eight jobs end
as FRAMING_ERROR and the ninth takes it
job ended early on one stream, its own      ``stale_left``
packet on the other stream and one 32,767
jobs older left to the next job (32,768
old there), five jobs after it, on both
streams
packet with SEQ + 1 (FRAMING_ERROR, taken   ``seq_next``
by the next job), SEQ + 2 (two jobs end,
the second one behind takes it) and SEQ +
W + 1 (stale) on both streams
lost packet with the other stream held      ``lost_lead_full``
(channel lead full, y FIFO full): no hang,
next job OK (R7-1)
1, W - 1, W and W + 1 packets lost in a row ``lost_run``, ``fuzz``
on each stream with the sender sending on,
codes by the table of lost packets, cycle
bounds at the ports, the host's recovery
past the window
late tail longer than INPUT_TIMEOUT behind  ``timeout_tail``
a time-out of a 273-PRB job, within the
drain allowance (R7-2)
status write failing after a failed         ``fuzz``
descriptor fetch, before the table empties
failed status write with the next job's     ``write_error_held``, ``fuzz``
start beat held, the rest of its packet
dropped and every job from RING_HEAD sent
again, all with OK and no stale count
input time-out                              ``input_timeout``, ``input_buf``
every d from 0 to W + 1 and the stale ages  ``input_buf``
1, 32,767 and 2^16 - W on both streams,
ahead of the job's own packet and behind
it, codes and STALE_PACKETS from the
packet-level rule
1, W - 1, W and W + 1 sample packets lost   ``input_buf``
in a row with the sender sending on, and
the recovery past the window
held beat judged by several jobs in turn    ``input_buf``
packet cut by a start bit with d = 0, 1, W  ``input_buf``
and W + 1, judged by the job it cuts
channel framing corners: one-beat stale     ``input_buf``
packet, one-beat misframed start, misframed
last beat, misframed packet cut by a start
bit
streams stop within 4 cycles of a framing   ``input_buf``
error or a time-out
late tail longer than INPUT_TIMEOUT within  ``input_buf``
the drain allowance, next job OK
drain allowance cleared by a d = 0 start    ``input_buf``
and by reset, saturated at 2^20 - 1
READY low on both streams for longer than   ``input_buf``
INPUT_TIMEOUT
every phase above again at NR = 8, with     ``input_buf``
1 + 3·NR channel beats per PRB, NR/4
sample beats per RE and the lead of NR = 8
jobs of both NR mixed, clean and with       ``input_buf``
every error kind
start beat for the other NR on the channel  ``input_buf``
stream, the sample stream and both, in both
directions, with short packets and
rejected jobs beside it, the chapter's
example with its drain allowances, and a
held next-job beat at the other NR
sample packet cut between an RE's two       ``input_buf``
beats by TLAST, a start bit, a time-out, an
abort and a reset
14-symbol, 273-PRB job at NR = 8 whole and  ``input_buf``
cut by a time-out (allowance 90,727), and a
rejected 2 x 273 job at NR = 8 cut after
1,000 sample beats (allowance 12,104)
abort with every reorder entry in use       ``abort_full``, ``rob``
abort closing with an empty beat            ``abort_closed``, ``packer``
bus error on fetch and on status write      ``bus_error``, ``job_proc``
CTRL, STATUS and IRQ_STATUS read back to    ``abort_poll``
back around the end of an abort written as
0x3, after 5 to 40 sample beats
CTRL, STATUS, IRQ_STATUS, RING_HEAD and     ``bus_error_poll``
JOBS_BY_CODE[2] read back to back around a
failed descriptor fetch
reset in mid-traffic                        ``reset_traffic``, every unit test
every health counter against the model      ``counters``
counter read two cycles after its event     ``counters``
CLEAR with a read in its own cycle and in   ``counters``
the next one, and CLEAR in mid-traffic
counter saturation, no wrap                 ``counters_sat``
channel ahead of the samples in every PRB   ``lead_ahead``
channel lead at the bound, one beat past it ``lead_bound``, ``lead_past``
abort or time-out with the channel a whole  ``lead_abort_stale``,
packet ahead, stale y packet after it       ``lead_timeout_stale``
every register request that meets, at the   ``reg_meet``
meeting cycle and on either side of it
RING_TAIL written during a descriptor fetch ``reg_meet``
ring moved between rings, RING_SIZE = 0     ``ring_change``
every descriptor field out of range         ``fuzz``
every stream fault kind on both streams     ``fuzz``
abort, reset, fetch and status-write errors ``fuzz``, ``fuzz_quick``
(on any job of a batch) and time-out at
random points
vote tie at V_I + V_b = V_II, one vote      ``intf_tie``
either side of it, three candidates
256-QAM beside a QPSK interferer            ``intf_256_qpsk``
interference 10 dB above the signal         ``intf_strong``
interferer column zero or tiny (dropped)    ``intf_zero_tiny``, ``intf_window``
two interferers with different candidates   ``intf_two_sets``
erasures inside a vote window               ``intf_window``
group that ends inside its window           ``intf_window``
window without votes                        ``intf_window``
two groups complete in one cycle, the       ``classifier``
younger one with the lower number
voter re-run to the cap                     ``intf_rerun_cap``
abort with every reorder entry in use and   ``intf_abort_full``
voters parked, counts exact
reset with interference jobs in flight      ``intf_reset``
every descriptor check with NI > 0          ``intf_fields``
=========================================== =========================================

Iterative detection
-------------------

The top-level tests of iterative detection are in ``dv/top/tb_top_apri.svh``.
An iterative job carries an a-priori packet, built from the job's sent bits
with consistent Gaussian priors (L_A of mean μ towards the sent bit and
variance 2μ) or from bytes the test sets, and a third stream source sends it
with random gaps like the other two. The scoreboard predicts every RE through
the model's QR unit, rotation, engine and LLR unit (``dsd_model_llr_job``, which
takes the job's Lmax), with the task's ``iterative`` bit and ``apri_scaled_t``
formed by the testbench from the bytes of layer ``perm[k]``, -128 taken as
-127. Erasures that follow from the stimulus (an a-priori packet that ends
short or is cut) are marked by the testbench RE by RE. Most tests also feed
the job-level model with every descriptor and every beat the block takes on
the three streams, and check that the model allows the expected code and
erases only the REs that the testbench erases, with the same bytes on every
other RE. ``apri_plain_mix``, ``apri_lost_packet`` and ``apri_stale_age`` also
give the model the READYs of every cycle (``dsd_model_cycle``), so that it ends
a job on a held start beat anywhere in the window and counts the time-out
itself. ``apri_reset``, ``apri_abort``, ``apri_status_error`` and ``apri_meet``
do not feed the model.

The top-level checker forms every byte of an iterative result again from the
result's Δ, its ``missing`` flags and ``apri_scaled_t`` and the job's Lmax and
LLR_SCALE, and checks that L_D lies towards the ``best_label`` bit for an RE
with priors and towards the stage-1 bit otherwise (a zero Δ fits either).
Plain results keep the stage-1 sign and the magnitude of their Δ, and every
byte of every job must lie within the clip that Lmax and LLR_SCALE set. The
LLR unit's own checker makes the same sign and clip checks on the unit's ports
(design chapter, "Result and LLR unit"). The a-priori intake's checker bounds the
held a-priori beats by 516, and the rotation's checker checks that every RE of
an iterative job takes exactly one record, in order and of its own job slot.

====================== ===========================================================================
Test                   What it checks
====================== ===========================================================================
``apri_basic``         Ten iterative jobs, NT 1 to 4 with random modulations per layer and six
                       NT = 4 mixes (n from 8 to 32, records over two and three beats), a small
                       Lmax, LLR_SCALE = 64 and T1 = NT among them, 20 % gaps on every stream
                       and the sink
``apri_zero``          Four iterative jobs with every byte 0 at 4 to 13 dB with T1 close to NT,
                       one at LLR_SCALE = 1, each followed by the same job run plain: packets and
                       status records must be equal (R6-4)
``apri_plain_mix``     A ring of plain and iterative jobs, then rings of one iterative job, 1 to
                       W - 1 plain jobs and another iterative job, the two a-priori packets sent
                       back to back from the start (R7-3)
``apri_field_error``   An iterative job with b_3 = 9, one with APRI_SCALE = 0 and a rejected
                       plain job, each followed by valid iterative jobs; APRI_DROPPED_PACKETS 0
                       (R6-5)
``apri_stray``         A-priori packets while plain jobs take input, numbered SEQ, stale and
                       SEQ + 1 (dropped by the next plain job), and a stale stray ahead of an
                       iterative job's own packet; APRI_DROPPED_PACKETS exactly 4 and
                       STALE_PACKETS 0 (R6-5)
``apri_stale_age``     Packets 1, 32,767 and 65,527 (SEQ + W + 1) jobs old, dropped, and one
                       65,528 jobs old (SEQ + W), the packet of job P + 8 sent eight jobs early
                       and held for it, all judged by plain job P with its samples held back;
                       the three dropped ages again ahead of an iterative job's own packet;
                       then job K + 8's packet ahead of job K's own, which ends K and the
                       iterative jobs between that lost their packets as FRAMING_ERROR while
                       K + 8 takes it. APRI_DROPPED_PACKETS exact, against the cycle model
``apri_short_long``    A packet short at TLAST, one three beats long, one cut by the next job's
                       start bit, and one short by a beat so that a record is cut between beats
``apri_lost_packet``   A lost a-priori packet ended by the next job's start beat, the same with
                       the samples held back and the channel lead full (R7-1 on the a-priori
                       stream), and 1, W - 1, W and W + 1 packets lost in a row with the sender
                       sending on and the host's recovery of "Lost packets" beyond the window
``apri_timeout``       INPUT_TIMEOUT = 3,000 with the a-priori stream stopped, with the samples
                       and then the channel stopped and the a-priori packet behind them; the rest
                       arrives after the status and the next job must be OK
``apri_lead``          The a-priori stream at exactly 516 held beats with the samples held back,
                       the samples at exactly 257 with the a-priori stream held back, and both
                       streams in step at n = 32, where the a-priori READY must never fall while
                       the sample stream is not held
``apri_abort``         Abort with REs in the reorder buffer (the sink held still from the start
                       until the abort), with an a-priori packet started (drained) and one not
                       started, then with the next job's first beat held; each stale packet is
                       dropped and counted after the restart, and at least one group must be
                       taken into the reorder buffer before each abort (48 and 40 REs on seed 1)
``apri_status_error``  A failed status write with a-priori packets in flight: every beat is
                       dropped without a count until ENABLE, and the jobs sent again are OK
``apri_reset``         Reset in mid-packet on the a-priori stream, a beat offered in the first
                       cycle after reset and taken by the first job, and the counters at 0
``apri_clamp``         -128 at every byte position of a beat, at the last LLR and past it on the
                       last beat, a packet of -128 only, and a stray of them that is dropped;
                       APRI_CLAMPED_BYTES exact (R6-6)
``apri_intf``          Four interference jobs with APRI set, NS = 1 and 2, NI = 1 and 2, against the
                       composed model and the job-level model; voters must resume and re-run
``apri_meet``          Plain job P's last sample beat and an a-priori start beat numbered P + W + 1
                       offered -2 to +2 cycles apart, with the iterative job P + 1 behind it; the
                       expected code of P + 1 follows from the cycles seen. A-priori beats taken
                       with channel or sample beats in one cycle
``apri_counters``      ITERATIVE_RES exact, APRI_DROPPED_PACKETS, APRI_CLAMPED_BYTES, DETECTED_RES
                       and STALE_PACKETS against the model, and 0x188 to 0x1FC reading zero
``target_slot_apri``   The slot case of ``target_slot`` with priors of mean 2 LLR (n = 24, cap 60,
                       sink stalling 10 %), within 160,000 cycles
``apri_ber``           ``make apri-ber``: the BER test's REs at I_A 0.2, 0.5 and 0.8 (the cases of
                       ``make apri-measure``), the block's extrinsic bytes and a-posteriori signs
                       (read from the engine results) against floating-point max-log MAP with
                       the same clip. Measured, no target
====================== ===========================================================================

``make apri-ber`` gave these figures on seed 1. The block's I_E equals that of
the model in ``make apri-measure`` to four places, and the floating-point
figures are exhaustive max-log MAP with the same clip.

===== ============ ===================== =================== =========================
I_A   I_E, block   I_E, floating point   sign BER of L_D,    sign BER, floating point
                                         block
===== ============ ===================== =================== =========================
0.2   0.9593       0.9763                6.43e-3             5.17e-3
0.5   0.9773       0.9863                2.75e-3             1.99e-3
0.8   0.9886       0.9916                6.94e-4             5.2e-4
===== ============ ===================== =================== =========================

``target_slot_apri`` took 158,558 cycles against 160,000 in ``make test``.
``apri_meet`` passes at every offset from -2 to +2 (``make test``, seed 1).

The a-priori meeting row "CTRL.ABORT in the cycle an a-priori start beat is
taken" of the interface chapter is not swept by ``apri_meet``. ``apri_abort``
writes the abort with the packet started and with the first beat held, but not
at the cycle of the start beat.

These unit tests already cover the parts of iterative detection that are
built, and each fails when one of its cases is never reached.

====================== ===========================================================================
Unit test              Phase
====================== ===========================================================================
``llr``                Iterative results mixed with plain ones, every byte against the model
                       (``dsd_model_llr_job`` with the job's Lmax, ``dsd_model_llr`` for plain
                       results): L_A of ±127·255, negative L_D, flagged bits, L_E on both sides
                       of the clip, L_E that rounds to 0 with L_D of either sign, Lmax of 1 and
                       65,535 and LLR_SCALE of 1 and 255 in both slots, flushes and full-rate
                       throughput with iterative results, and the ITERATIVE_RES event. Iterative
                       results whose L_A are all 0 are also checked against the model's bytes of
                       the same RE as a plain job. The first two rounds send plain results only.
``job_proc``           APRI = 1 with APRI_SCALE = 0 rejected, APRI = 0 with any APRI_SCALE (0
                       included) and APRI = 1 with 1 to 255 accepted, ``jp_apri_cfg`` of every
                       job against the descriptor, and all 64 counter words and the word above
                       the window read through the register file
``health``             ITERATIVE_RES, APRI_DROPPED_PACKETS and APRI_CLAMPED_BYTES (steps up to
                       16) against the counter rules at widths 32, 7 and 1, each saturated at
                       width 7, cleared at every offset around a clear, and words 34 to 63
                       reading zero
====================== ===========================================================================

The a-priori path (``dsd_input_apri_path``) has a unit test of its own,
``input_apri``, which runs in ``make test``. Its testbench plays the input
buffer's part: it accepts jobs, counts the time-out from the path's terms and
two stand-in streams, cuts jobs, flushes and discards, and it takes records
with random backpressure. Expected values come from a reference in the
testbench written from the interface chapter. It walks the taken beats at
packet level, judging each by the job whose input runs in the cycle after the
beat was taken, and gives the kept beats, the codes, the dropped packets, the
clamped bytes and the drain allowance. Records are then cut from the kept
beats by LLR index, independently of the unpacker's pairs and window. The
time-out is checked to the cycle against the chapter's rule applied to the
port trace, and READY against the count of beats taken and not used up. The
bound checker ``dsd_input_apri_checker`` runs with it, and the test fails
unless the six intake and unpacker points of the planned table below
(``apri_straddle`` to ``apri_lead_full``) are hit, which that checker declares.

====================== ===========================================================================
Phase                  What it checks
====================== ===========================================================================
mix                    Iterative jobs of every n from 2 to 32, with odd packet lengths and TKEEP
                       on the last beat, bytes of -128 anywhere, short and long packets, a start
                       bit inside a packet, stale packets, and plain jobs with stray packets of
                       their own number or stale ones, each checked on records, fillers, codes and counts
window                 d = 0 during a plain job dropped and counted, d = 2 held through a plain
                       job and taken, d = W ending an iterative job as FRAMING_ERROR with the
                       jobs between judging the held beat in turn, d = W + 1 and 32,768 jobs old
                       stale, a rejected iterative job draining its packet, beats without a start
                       bit, a start beat after a plain job's other packets have ended, numbered
                       W + 1 past the plain job and so held for the next job, and one that cuts
                       an iterative job's packet, W + 1 past that job and so stale
time-out               Time-outs with dropped beats counted as idle, exact to the cycle, the late
                       rest of a packet dropped on the next jobs' allowance, a cut by another
                       stream's sequence number
lead                   READY against 516 held beats while the rotation stalls and then takes
                       records one at a time
flush                  A started packet drained to TLAST, a held first beat left and dropped as
                       stale after the flush, a stray packet still dropped, records of the jobs
                       in flight discarded
failed status write    A held start beat discarded and the beats offered meanwhile dropped
                       uncounted, then the packet sent again
reset                  Reset in mid-packet with records waiting, and a beat offered in the first
                       cycle after reset. Job events, records and health events must stay low in
                       every reset
====================== ===========================================================================

The rotation and dispatcher tests run these iterative phases today. The
testbenches drive ``jp_apri_cfg`` and the record port themselves, and they
take the expected level order and products from the model's ``apri_load`` and
``apri_metric`` through ``dv/unit/tb_apri_model.cpp``, each checked against
the rule written again in the testbench. Records never hold a zero magnitude
with sign 1, which the intake cannot produce and the model cannot represent.

==================== ==============================================================================
Unit test            Iterative phases
==================== ==============================================================================
``rotate``           Every order of NT layers for NT from 1 to 4, and every modulation mix of the
                     desired layers, in plain and interference jobs (7,056 groups). Junk in the
                     unused lanes of a record, which must come out zero on interferer levels and
                     beyond a level's bits. Fillers erased with ERASE_MISSING. The record FIFO full
                     under allocation stalls and empty while late records hold samples back.
                     Records offered during plain jobs and left on the port. Flushes with records
                     held. Iterative traffic at one RE every two cycles
``dispatch``         Plain and iterative jobs in the two slots, with flushes. APRI_SCALE 1 and
                     255 with magnitude 127 in every lane. Resumes and re-runs of iterative
                     interference jobs, which must carry the values of the first run. Zeros and a
                     clear ``iterative`` bit on plain tasks. One task per cycle at full rate with
                     iterative jobs. ``dispatch_macros`` runs the same test with the RE store on
                     twelve fakeregfile_128x64 tiles
==================== ==============================================================================

Their bound checkers hold the record handshake (a sample of an iterative job
only with its record, no record for a plain job), the record FIFO (never full
on a push, never empty when an iterative RE takes its tag, never more records
than REs holding a credit, cleared by a flush, records in the order taken),
and every task's ``iterative`` bit and scaled values against the RE as it was
written to the store.

The checkers of the iterative path declare these points, which the table under
"Cover points" requires for the tests named.

=========================== ============================================== ==========================
Point                       Observed (checker: expression)                 Test
=========================== ============================================== ==========================
``apri_sign_against_path``  LLR unit: an iterative byte whose sign differs ``apri_basic``
                            from the stage-1 bit
``apri_round_to_one``       LLR unit: an iterative L_E that rounds to 0,   ``apri_zero``
                            sent as magnitude 1
``apri_no_counter``         LLR unit: an iterative bit without a counter   ``apri_basic``
                            path
``apri_straddle``           unpacker: a record taken from three beats      ``apri_basic``
``apri_filler``             unpacker: a filler record                      ``apri_short_long``,
                                                                           ``apri_timeout``
``apri_clamped``            intake: a kept beat with a byte of -128        ``apri_clamp``
``apri_stray_dropped``      intake: a packet dropped while a plain job     ``apri_stray``,
                            takes input                                    ``apri_stale_age``
``apri_stale_iterative``    intake: a stale packet dropped while an        ``apri_stale_age``
                            iterative job takes input
``apri_held_next``          intake: a start beat numbered SEQ + 1 to       ``apri_stray``,
                            SEQ + W held during a plain job                ``apri_stale_age``
``apri_lead_full``          intake: TVALID high with 516 beats held        ``apri_lead``
``stall_apri``              top: TVALID held while TREADY is low on the    ``apri_basic``
                            a-priori stream
=========================== ============================================== ==========================

Eight receive antennas
----------------------

The top-level testbench builds a job at NR = 4 or NR = 8 from the same
generator. ``tb_job`` holds the antenna count of its data (``nr``), draws an
NR x NT Rayleigh channel and NR noise samples per RE, and builds the channel
packet at 1 + 3·NR beats per PRB and the sample packet at NR/4 beats per RE,
with the sender's NR bit on every header and on the first sample beat. The
descriptor's NR code and each stream's sender NR follow the data unless a test
sets them apart, which is how the mismatch cases and the invalid codes are
made. A stream sent at another NR than the data repeats or leaves out antenna
rows, because those REs are erased anyway. At NR = 4 the draws are made in the
same order as before, so every NR = 4 test keeps its stimulus. The scoreboard
hands the model's QR unit and rotation records with ``nr8`` set and rows 4 to 7
filled.

The tests below are in ``dv/top/tb_top_nr8.svh``. Each one runs with random
backpressure on the three input streams, the memory port and the sink, and
checks every job against the model, byte for byte and status by status, and
the job after every disturbance exactly.

===================== ================================================================== ===========
Test                  Case                                                               Review row
===================== ================================================================== ===========
``nr8_plain``         random plain jobs of one to four layers, and every modulation
                      on all four layers
``nr8_ring_mix``      NR = 4 and NR = 8 jobs in one ring, which must spend cycles
                      with two jobs of different NR in the table; then the channel
                      lead at each NR with the samples held at a job boundary of
                      each kind (the lead of job A, A's whole packet with at most B's
                      start beat, then B's own lead once A's last RE is in)
``nr8_mismatch``      the sender's NR against the descriptor's on the channel            R8-1
                      stream alone, the sample stream alone and both, in both
                      directions, with whole packets at the other NR, and two more
                      with only the start beat's bit wrong. Every RE is erased with
                      NR_MISMATCH, each next job is OK, and NR_MISMATCH_JOBS counts
                      the eight
``nr8_cut_start``     12 REs at NR = 8, 13 beats, then the next job's start beat:        R8-2
                      REs 6 to 11 missing, LENGTH_ERROR, the next two jobs exact
``nr8_cut_tlast``     the same with TLAST on the 13th beat                               R8-2
``nr8_cut_timeout``   INPUT_TIMEOUT 500 and a pause of 850 cycles before the 14th        R8-2
                      beat, the late rest within the drain allowance
``nr8_cut_abort``     CTRL.ABORT with 13 beats taken, once the first group has left,     R8-2
                      which is checked against the model; the next job exact
``nr8_cut_reset``     reset with 13 beats taken, the next job exact                      R8-2
``nr8_apri``          iterative jobs of NT 1 to 4 and one of 24 LLRs per RE, with        R8-3
                      backpressure on all three inputs, then with the samples slow
                      and the a-priori stream free; the job-level model fed from
                      the ports as well
``nr8_intf``          interference jobs at NR = 8, and a 256-QAM layer beside a
                      QPSK interferer
``nr8_zero_column``   an all-zero column over all eight rows, every RE erased
``nr8_sat_upper``     the saturation flag on a PRB whose clipped samples lie on
                      antennas 4 to 7 only, that PRB erased and the others exact
``nr8_sigma0``        σ² = 0 on two PRBs of five
``nr8_strong``        undeclared interference 10 dB above the signal with a tiny σ²,
                      and declared interferers 10 dB above in interference mode
``nr8_long``          one job of 14 symbols and 273 PRBs (91,728 sample and 95,550       R8-4
                      channel beats), every RE exact (``LONG_TESTS``, in ``make
                      test`` and outside coverage)
``nr8_invalid_drain`` NR code 2 with packets sent at NR = 8 (2 x 273 PRBs, 13,104        R8-5
                      sample beats), INPUT_TIMEOUT 4,096 and a pause of 6,000
                      cycles after 1,000 beats of each packet; FIELD_ERROR and the
                      next job OK
===================== ================================================================== ===========

``make test`` also runs three targets at NR = 8 on case folders of
``dv/gen/dsd_cases.py`` (``slot_nr8``, ``ber_nr8`` and ``classifier_nr8``).
``target_slot_nr8`` is the slot target with 8x4 channels, ``target_ber_nr8``
the BER target on 20,160 REs of 8x4 16-QAM at the SNR where exhaustive max-log
ML gives 10⁻², and ``target_classifier_nr8`` reports the classifier's agreement
with the floating-point rule in the classifier target's setting without a
limit, because the requirements give none at NR = 8. The operating point is in
``dv/tests/cases/ber_snr_nr8.txt``, written by ``dv/gen/snr_search.py --nr 8``.
``dv/gen/search_float.py --nr 8`` runs the floating-point search on the same
REs.

The fuzz test draws 40 % of its jobs at NR = 8, iterative and interference
jobs among them, and fails below 30 %. A job whose faults are free is given an
NR mismatch in 6 % of cases, on one stream or both and as whole packets or the
bit alone, and a malformed descriptor can carry an NR code of 2 or 3. At
NR = 8 every other cut of the sample packet by a start bit, a TLAST or a short
packet falls between the two beats of an RE, and so does half of the stalls.
A run of 1,000 jobs or more fails when one of these four kinds was never
drawn. ``RESULT fuzz_nr8`` gives
the jobs drawn and checked at NR = 8 and these counts. The NR draws changed the
fuzz test's stimulus for every seed, and with the new draws no reset of
``fuzz_quick`` on seed 1 fell inside an LLR packet. Every other reset drawn in
a batch therefore waits until an LLR packet is open, or until four times its
drawn time, so that a short run also checks a packet cut by a reset.

The top-level checker declares these points from the ports. A cut is judged
from the sender's NR bit on the start beat and the parity of the beats taken
since.

=========================== ============================================== ==========================
Point                       Observed (checker: expression)                 Test
=========================== ============================================== ==========================
``nr4_rx_start``,           top: a sample start beat taken with the NR bit ``nr8_ring_mix``,
``nr8_rx_start``            0 or 1                                         ``nr8_mismatch``
``nr4_chan_start``,         top: a channel start beat taken with header    ``nr8_ring_mix``,
``nr8_chan_start``          bit 33 at 0 or 1                               ``nr8_mismatch``
``status_nr_mismatch``      top: a status write with code NR_MISMATCH      ``nr8_mismatch``
``nr8_cut_start``           top: a start beat taken with an odd number of  ``nr8_cut_start``
                            beats of an NR = 8 packet taken
``nr8_cut_tlast``           top: TLAST on the first beat of an RE          ``nr8_cut_tlast``
``nr8_cut_timeout``         top: INPUT_TIMEOUT cycles without a channel or ``nr8_cut_timeout``
                            sample beat while half an RE is taken
``nr8_cut_abort``           top: CTRL.ABORT written while half an RE is    ``nr8_cut_abort``
                            taken
``nr8_cut_reset``           top: reset asserted while half an RE is taken  ``nr8_cut_reset``
=========================== ============================================== ==========================

Every point of this table was seen hit by the tests named on seed 1, run as
``make test`` runs them, and every eight-antenna test passed there. The
targets at NR = 8 gave these figures.

=========================== ============================================== =======================
Figure                      Value                                          Make target
=========================== ============================================== =======================
slot at NR = 8              157,710 cycles against 160,000                 ``make test``
                                                                           (``target_slot_nr8``)
sign BER of 8x4 16-QAM      0.010156 against 0.010144 for exhaustive ML,   ``make test``
                            ratio 1.0012 against 1.25, no RE erased        (``target_ber_nr8``)
classifier at NR = 8        1,096 of 1,096 groups equal to the             ``make test``
                            floating-point rule, no limit                  (``target_classifier_nr8``)
14 x 273 PRBs at NR = 8     183,767 cycles, 45,864 REs equal to the model  ``make test``
                                                                           (``top_nr8_long``)
=========================== ============================================== =======================

``make fuzz`` (seed 1) drew 860 of its 2,135 jobs at NR = 8, 356 of them in
interference mode and 191 iterative, and checked 698 of them. It drew 76 NR
mismatches (48 jobs ended as NR_MISMATCH), 22 invalid NR codes, 14 cuts inside
an RE by a start bit, a TLAST or a short packet (2, 6 and 6) and 2 stalls
inside an RE, with no hang and no unflagged corrupted LLR.

Coverage
--------

Line and branch coverage of ``rtl/`` is measured in Verilator, because the
simulator of ``tools/`` counts neither. ``make coverage`` runs the unit tests
and the top-level tests of ``make test`` a second time in Verilator, with
assertions on (``--assert``), the reference model linked in through DPI-C,
``--coverage-line`` and ``--coverage-user``. Every testbench is built once and
each test is picked by its plusarg, as in ``make test``.
``dv/coverage/run_verilator.py`` builds and runs the tests, and
``dv/coverage/report.py`` merges their coverage files with
``verilator_coverage``, keeps the points of ``rtl/`` and prints the figures.
The target fails when a test fails, when either figure is below 90 % or when a
required cover point is missed (see below).

Verilator 5.052 has two kinds of points, and the report gives one figure for
each. A point counts once over every instance, parameter set and testbench.

====== ===================================================================
Kind   Points
====== ===================================================================
line   every statement block, each arm of an ``if`` that has an ``else``,
       every case item (``default`` included)
branch both outcomes of an ``if`` without ``else``, both outcomes of every
       ``?:``
====== ===================================================================

Code that no configuration elaborates, such as a generate branch for a
parameter value that no test uses, has no point at all and so does not show in
the figures. A constant function that is only evaluated during elaboration
keeps its points, which no test can reach.

Verilator 5.052 never counts an arm that ends in ``return``. The taken outcome
of ``if (c) return x;`` in a function, and every item of a ``case`` whose items
return, stay at 0 however often they run. A small module shows it: the taken
arm of ``if (x > 5) return 1;`` over x = 0 to 9 counts 0 with its ``else`` at 6,
and the same arm written as an assignment counts 4. Such points stay in the
figures as missed. For an ``if`` the taken count still follows from the run,
as the function's entry count (its first line point) less the ``else`` count,
where the entry count is reduced by the taken arms of any earlier such ``if``.

The tests that the simulator starts from a random initial state are built with
``--x-initial unique`` and run with ``+verilator+rand+reset+2``. Verilator
randomizes the testbench's variables too, not only the unit's.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one source line with
its reason per line. An exclusion that matches no point fails the target. It
takes out every point of its line, so the outcome of a branch that was hit
leaves the figures together with the one that cannot be.
``dv/coverage/testbench.vlt`` switches off the line points of ``dv/``, which
are not counted, to shorten the build; it keeps the cover points and
covergroups.

The report prints how many SVA cover points (``cover property``) and covergroup
bins were hit and missed over all tests, and it requires every point of the
table under "Cover points" (``COVERAGE_PLAN``, which names this document). A
point is required when its row lists a test, so ``stall_axi_r`` and
``stall_axi_b``, listed for none, are counted but not required. A name such as
``level<k>_<mod>`` stands for every point it matches, and each of them must be
hit. The target fails on a required point that was never hit or is missing
from the coverage data.

Building the top-level testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator copies a module's task or function into every caller. With the
tests as tasks of ``tb_top``, the initial process held every test with all its
helpers and became one C++ function of 33 MB, which did not compile in useful
time. Every test is a class of its own with a static ``run`` task, and the
large shared helpers (scoreboard, ``submit``, register accesses, the fuzz
steps) are static class methods too, because a class method is compiled once
and called (``dv/top/README.rst``, "Writing a test"). The generated code is
split into files of about 20,000 statements and functions of about 2,000
(``--output-split``, ``--output-split-cfuncs``), compiled with ``-O1``
(``-O0`` for the code that runs once) through ``ccache`` when it is
installed, as in CI. Every test runs on one testbench build, picked by its
plusarg, except ``counters_sat``, which needs a second build for its 6-bit
counters.

``dv/coverage/run_verilator.py`` runs every conversion, C++ compile and test
under one make jobserver of ``JOBS`` slots, so a run never uses more than
``JOBS`` processors whatever builds are open, and it prints the conversion
time, the compile time and the largest generated function of every build.

The target tests (``slot``, ``slot_cap``, ``ber``, ``ber_t40``,
``classifier``, ``intf_symbol`` and those at eight antennas) and ``nr8_long``
stay out of the coverage run, because each of them alone runs for minutes in
the simulator. They run in ``make test``.

Figures
~~~~~~~

================================ ========== ========== =======================
Tests                            Line       Branch     Make target
================================ ========== ========== =======================
unit and top-level tests         99.08 %    98.34 %    ``make coverage``
================================ ========== ========== =======================

The CI run below missed 9 of 973 line points and 24 of 1,444
branch points (12 and 16 more are excluded), which
``build/coverage/missed.txt`` lists after a run.
Every required cover point of the plan was hit, and ``stall_axi_r`` and
``stall_axi_b`` were not.

====================== ===================================================================
Missed points          Status
====================== ===================================================================
``rbar_of()`` items    ``dsd_engine.sv`` 850 to 852 and 854 to 859, case items that each
                       return. On a copy of the engine with the items written as
                       assignments, the engine unit test reached all nine. Item 853 is
                       excluded.
``if (c) return`` arms Taken arms of ``if (c) return`` in the functions of the table below.
                       Verilator 5.052 counts no arm that ends in ``return``, and by the
                       entry count less the ``else`` count each was taken in the run.
====================== ===================================================================

The arms that return, by function:

=============================== ============================== =======================
File                            Function                       Lines
=============================== ============================== =======================
``dsd_dispatch.sv``             ``rerun_limit()``              190
``dsd_node_entry.sv``           ``shift_of()``                 63
``dsd_node_metric.sv``          ``clamp_centre()``             173, 176
``dsd_qr_dot2.sv``              ``wide_part()``,               46, 51
                                ``narrow_part()``
``dsd_qr_pkg.sv``               ``shift_signed()``,            139, 157, 158
                                ``saturate()``
``dsd_qr_solve.sv``             ``coef_part()``,               201, 207
                                ``operand_part()``
``dsd_rotate.sv``               ``saturate()``,                240, 244, 270
                                ``window_size()``
``dsd_s1_engine.sv``            ``pick_row()``                 87
``dsd_s2_engine.sv``            ``delta_sat()``                282, 285
``dsd_s2_engine.sv``            ``delta_next()``               305, 308, 311, 314, 323, 326
``dsd_s2_engine.sv``            ``pick_flip()``                349
=============================== ============================== =======================

Note that these functions sit in combinational logic, so their counts also
hold evaluations on records whose result is not used. A count above zero shows
that the arm ran, not that a checked result depended on it. For the clamps of
``delta_next()`` at ±(2^17 - 1) (lines 323 and 326) the engine test also
requires iterative results with a Δ at each clip (``iter_delta_clip_high`` and
``iter_delta_clip_low``), taken from the model's results.

Some points are reached only by directed cases of the unit tests:

===================================== ==================================================
Point                                 Directed case
===================================== ==================================================
read of RING_TAIL                     register file test
filter row whose shift passes 63      QR unit test, a zero channel under noise of 2^31
                                      and more at QPSK
counter level whose paths all end     engine test, event ``EV_SKIP_BELOW`` found by the
above a level with b = 0              model's trace
stage-2 branch threshold saturated at engine test, events ``EV_THR_SATURATED``
2^24 - 1 (``dsd_s2_engine.sv`` 405    (d + L_max alone passes it) and
and 407)                              ``EV_REACH_SATURATED`` (only the reach of the
                                      priors takes it past), on four far-off levels
                                      with large weights
a-priori intake: one-beat packets,    ``input_apri``, the phases after the last random
a stale packet and a drain cut by a   mix (``edges``, ``drain cut by a start beat``,
start beat, extra beats cut by a      ``start beat at a full FIFO``)
start beat, and a job's own start
beat held while the FIFO is full
===================================== ==================================================

The engine events are found by the model, which draws tasks until its trace
shows the event, and the task's result is checked against the model as usual.
For ``EV_REACH_SATURATED`` the event test recomputes the reach from the best
path's labels and the priors, and asks for d + L_max below 2^24 - 1 and no
cap hit in stage 2, so that every kept counter path was started. The a-priori
case at a full FIFO stops the rotation under a job of exactly 515 beats
(7 symbols of 7 PRBs at n = 14), which fills the FIFO and the unpacker's
window, and it fails when the next job's start beat is not held with 512 beats
in the FIFO. These cases run after the figures of their tests, so that those
figures stay as they were.

The points that cannot be reached are excluded in
``dv/coverage/exclusions.txt``, each with its reason: ``default`` items of
state encodings, guards of the QR update that its fixed sizes keep constant, a
``round_shift()`` test that its one constant amount rules out, a mantissa
clamp that the value widths rule out, an ``rbar_of()`` item for a next level of
3, which ``level_below()`` never gives, the input buffer's unreachable arms,
and the sequence module's final-beat test on a job's own start beat. No intake
can see its final beat there. The channel and sample intakes count their
packet position from 0 and the last beat of a PRB is number 12 or RE 11, and an
a-priori packet of a job that is not rejected has at least 2 beats, because
NS, SYM_COUNT and PRB_COUNT are at least 1. Exclusions name a line, so they
are checked against the line's text whenever the RTL moves.

We measured the run on a machine shared with other jobs (a load of 10 to 20
on 8 cores), with ``JOBS=3``, so its times are long against CI, which has the
8 cores to itself. The whole target took 17 minutes (1,046 s), with the unit
testbenches' C++ taken from the compiler cache of an earlier run. The
top-level testbench converts in about a minute (64 s) and gives 439 C++ files
of 104 MB in all, most of it the 16 engines, because Verilator writes the
clocked code of every instance out. Its C++ took 831 s, and 933 s for the
build with 6-bit counters. The largest generated function is 1.30 MB (the
clocked blocks of ``tb_top``), where the suite as tasks had given one of
33 MB, and with only the tests in classes the register meeting test alone
still gave one of 10.5 MB. The unit testbenches' largest functions are up to
6.25 MB (``tb_llr``), and without the cache their C++ took up to 13 minutes
(``tb_classifier``, 790 s) under a load of 45. The top-level tests run in 1
to 5 seconds each in Verilator, except ``counters`` (11 s), ``sink_stall``
(29 s), ``fuzz_quick`` (43 s) and ``reg_meet`` (58 s). In a CI run on 8
cores from an empty cache, the whole ``.ci/run`` took 1,028 s.

In the read-write case of ``reg_meet`` the register read returns on the
clock edge that the port monitor records it on. The two run in either order,
and Verilator runs the test first, so the test waits for the monitor's record
before it reads the trace. Its results in the simulator are the same with and
without the wait.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults. They
are deliberate test bugs. ``dv/mutants/mutants.py run`` applies each one to a
copy of ``rtl/`` and ``dv/`` in the build folder and runs the unit test named
in its row, so the product never carries one. A row gives the file, the line,
the old and the new text and the test. A mutant is killed when its test fails,
and the testbench's cycle watchdog counts as a failure. A build error or a
wall-clock time-out does not. The test output of each row is kept as
``test.log`` in its folder under ``build/mutants``.

Each row runs its unit test with the same options as ``make test``, so the
unit starts from the same random initial state. The script takes the specs
from ``UNIT_TESTS`` in the Makefile. ``make mutants`` passes them in, and a
run on its own asks make for them, so the two cannot drift apart.

``mutants.py draw`` picks the lines of one unit with ``shuf`` and a seed, and
applies one operator from a fixed list to each (comparisons, ``&&`` and
``||``, ``+`` and ``-``, single-bit constants, ``!`` and ``~``). Half of each
draw, rounded up, comes from lines that the script counts as control logic.
``--file`` limits a draw to one file of the unit, and ``--control`` sets how
many of its lines are control lines, which lets a later draw lean to data logic
when the table as a whole leans to control.
The table is committed before its new rows are run, and later draws only add
rows. A row leaves the table only when it does not build or its line is gone,
and a row whose line has moved is found again by its text. A survivor gets a
new check in its unit test, or an eqy job in ``dv/mutants/eqy`` that proves it
equivalent (``dv/mutants/eqy/README.rst``). At most two rows may be waived over
the whole table, each with its reason in the row.

``make mutants`` runs every row and then every eqy job. Chosen rows can be run
on their own, for example ``python3 dv/mutants/mutants.py run M21 M43`` with
``SIM_RUN`` set as in the Makefile.

=========== ======== ====================================== ========= ====================
Rows        Killed   Proved equivalent                      Waived    Make target
=========== ======== ====================================== ========= ====================
50          43       6 (M06, M08, M43, M49, M50, M51)       none      ``make mutants``
=========== ======== ====================================== ========= ====================

M28 survives as well and is listed in ``MUTANT_KNOWN_ISSUES``, because its
eqy job gives no verdict on the scale frame for eight antennas. M30 has left
the table, because the QR filter row now picks its operands a cycle ahead and
the line is gone. M29 moved with its line into ``dsd_qr_gram_lane`` and is
still killed. M24 left with its adder line when the rotation took eight
antennas, and M53 was drawn for the rotation in its place. The draw for the
eight-antenna lines added M54 and M55 in the sample intake, M56 in the Gram
lane and M57 in the filter row, and all four are killed::

    python3 dv/mutants/mutants.py draw --unit input_buf --file rtl/dsd_input_rx.sv \
        --count 2 --control 1 --seed 29
    python3 dv/mutants/mutants.py draw --unit qr --file rtl/dsd_qr_gram_lane.sv \
        --count 1 --control 0 --seed 29
    python3 dv/mutants/mutants.py draw --unit qr --file rtl/dsd_qr_filter.sv \
        --count 1 --control 1 --seed 29

The script counts M57, a product operand, as control.

An earlier draw added M40 to M47 for the RTL of iterative detection: three
rows in the a-priori path, one in the input buffer with its drain allowance
and window, one each in the LLR unit and the rotation, and two in the engine.
M40 survived at first. It sets the a-priori intake's started flag in reset,
and the unit test did not check that flag while reset was asserted. The test
``input_apri`` now requires every job event, record and health event of the
path to stay low in reset, which the mutant breaks. M43 resets a flag of the
intakes' sequence module that is written on entry to its only reading state,
and its eqy job proves it equivalent in the channel intake. M40 and M42 left
the table when the a-priori intake's framing moved into the sequence module,
and a draw for ``input_apri`` added M51 and M52 in their place. M52 is killed,
and M51, which resets a flag that is read only in the cycle after an accept,
is proved equivalent by its eqy job.

The latest draw added M48 to M50 in the engine package
(``rtl/dsd_engine_pkg.sv``), which holds the functions of the engine's datapath
and decisions and now belongs to the engine's pool. It took one control line
and two data lines, because the earlier draws leaned to control::

    python3 dv/mutants/mutants.py draw --unit engine --file rtl/dsd_engine_pkg.sv \
        --count 3 --control 1 --seed 1

With the two rows of the a-priori intake the table now holds 31 control rows
and 16 data rows. M48 keeps the nearest
point's I bit where a prior is non-zero when the a-priori point is formed, and
the engine test fails on the labels of iterative REs. M49 clamps the metric sum
at ``METRIC_MAX`` also when it equals ``METRIC_MAX``, and M50 widens an operand
cast in the order term's square. Neither changes a result, and eqy jobs prove
both functions equivalent (``dv/mutants/eqy/README.rst``). Every row kept its
result when the unit tests started from the random initial state of ``make
test``.
