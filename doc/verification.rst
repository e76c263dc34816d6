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
reached. The top-level tests reach each corner case of the requirements by
construction.

=========================================== =========================================
Cover point                                 Reached by
=========================================== =========================================
cap hit on the first descent (T1 = NT)      ``t1_eq_nt``, ``engine``
counter path below the stage-1 metric       ``engine``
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

Coverage
--------

Line and branch coverage of ``rtl/`` is measured in Verilator, because the
simulator of ``tools/`` counts neither. ``make coverage`` runs the unit and
top-level tests of ``make test`` a second time in Verilator, with assertions on
(``--assert``), the reference model linked in through DPI-C,
``--coverage-line`` and ``--coverage-user``. Every testbench is built once and
each test is picked by its plusarg, as in ``make test``.
``dv/coverage/run_verilator.py`` builds and runs the tests, and
``dv/coverage/report.py`` merges their coverage files with
``verilator_coverage``, keeps the points of ``rtl/`` and prints the figures.
The target fails when a test fails, when either figure is below 90 %, or when a
required cover point is missed.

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

The tests that the simulator starts from a random initial state are built with
``--x-initial unique`` and run with ``+verilator+rand+reset+2``. Verilator
randomizes the testbench's variables too, not only the unit's.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one source line with
its reason per line. An exclusion that matches no point fails the target.
``dv/coverage/testbench.vlt`` switches off the line points of ``dv/``, which
are not counted, to shorten the build; it keeps the cover points and
covergroups.

The report prints how many SVA cover points (``cover property``) and covergroup
bins were hit and missed over all tests. A cover point is required when its
label stands in double backquotes at the start of a row of the table under
"Cover points"; a required point that is missed, or absent from the coverage
data, fails the target.

Three measures keep the Verilator build of the top-level testbench short.
Verilator inlines every task and function at each of its calls, so with every
test in one build the testbench's initial process became a single C++ function
of 128 MB. The expectations of ``tb_top_expect_pkg`` are therefore static
methods of a class, which Verilator compiles once. That brought the function
down to 33 MB, which still had not compiled after 13 minutes of processor time
without optimization, so the coverage run builds the top-level testbench once per
test group (``TEST_GROUP``, set by the ``TB_TOP_TEST`` arms of ``run_test`` in
``dv/top/tb_top_tests.svh``) instead of once for every test. The largest group
is ``fuzz`` alone. ``make test`` builds every test in one testbench, as
``TEST_GROUP`` is -1 by default. The build also passes ``-fno-gate``, because
Verilator's gate optimization took most of the conversion time, and compiles
the generated C++ without optimization.

The six long target tests (``slot``, ``slot_cap``, ``ber``, ``ber_t40``,
``classifier`` and ``intf_symbol``) are left out of the coverage run, because
each of them alone runs for minutes in the simulator and would take the run
well past its time. Every other test of ``make test`` is in it.

================================ ========== ========== =======================
Tests                            Line       Branch     Make target
================================ ========== ========== =======================
unit tests                       98.95 %    97.34 %    ``make coverage
                                                       COVERAGE_TESTS='$(UNIT_TESTS)'``
unit and top-level tests         not yet measured      ``make coverage``
================================ ========== ========== =======================

The unit tests' run took 5 minutes 31 seconds on 8 cores of a machine shared
with other jobs (``JOBS=8``). It missed 9 line points and 32 branch points,
which ``build/coverage/missed.txt`` lists after a run; none of them has been
examined for a directed test yet.

The top-level tests have not yet run to the end in Verilator: the builds per
test group were started once on a loaded machine and stopped before the first
one had finished, so whether ``reset_traffic`` passes in Verilator is not
known, and neither are the figures of the whole run or its time.
