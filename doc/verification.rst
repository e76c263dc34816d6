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
                                                    unit invariant, bound into every test
Mutants             ``dv/mutants``                  30 one-line faults, each against its unit's test
=================== =============================== ==================================================

Invariants
----------

The top-level checker (``dv/sva/dsd_top_checker.sv``) holds three invariants
on every test.

* No RE exceeds T1 + T2 node visits. The visit count of every engine result is
  compared with the cap of the task that carried the same tag.
* Every LLR of an RE that is not erased has the sign of the stage-1 path's bit
  and a magnitude from 1 to 127. The bytes leaving the LLR unit are compared
  with the engine result of the same tag.
* Every RE leaves exactly once and in order. Tags allocated by the rotation are
  matched against the records released by the reorder buffer.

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

Every unit test reports the events it must reach and fails when one is never
reached. The engine test draws its stage-1 cases from random tasks that the
model's trace shows reaching the event, and checks the event again for every
task it sends. The top-level tests reach each corner case of the requirements by
construction.

=========================================== =========================================
Cover point                                 Reached by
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
all-zero channel column                     ``zero_column``, ``qr``
tiny column beside a huge one               ``tiny_column``, ``qr``
σ² = 0 and saturation flag                  ``sigma0_sat``, ``input_buf``
lost TLAST, extra start bit                 ``lost_tlast``, ``input_buf``
lost packet on either stream                ``lost_packet``, ``input_buf``
input time-out                              ``input_timeout``, ``input_buf``
abort with every reorder entry in use       ``abort_full``, ``rob``
abort closing with an empty beat            ``abort_closed``, ``packer``
bus error on fetch and on status write      ``bus_error``, ``job_proc``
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
and time-out at random points
vote tie at V_I + V_b = V_II, one vote      ``intf_tie``
either side of it, three candidates
256-QAM beside a QPSK interferer            ``intf_256_qpsk``
interference 10 dB above the signal         ``intf_strong``
interferer column zero or tiny (dropped)    ``intf_zero_tiny``, ``intf_window``
two interferers with different candidates   ``intf_two_sets``
erasures inside a vote window               ``intf_window``
group that ends inside its window           ``intf_window``
window without votes                        ``intf_window``
voter re-run to the cap                     ``intf_rerun_cap``
abort with every reorder entry in use and   ``intf_abort_full``
REs parked and held
reset with interference jobs in flight      ``intf_reset``
every descriptor check with NI > 0          ``intf_fields``
=========================================== =========================================
