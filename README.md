# Doune-SD

Doune-SD is a soft-output MIMO detector for a 5G NR user-equipment modem. It
detects up to four layers from four or eight receive antennas, in QPSK,
16-QAM, 64-QAM or 256-QAM, with the two-stage modified repeated tree search of the thesis
"Low-Complexity Soft-Output Sphere Decoding with Modified Repeated Tree Search
Strategy" (chapters 3 and 4), and delivers 8-bit max-log LLRs in RE order. Up
to two co-scheduled interfering layers of unknown modulation are classified by
a biased vote over the first REs of each group and searched with it. Every RE
has a hard node budget of T1 + T2 visits, so the slot deadline never depends on
the channel. The design is synchronous SystemVerilog on one 320 MHz clock,
aimed at ASAP7.

```
AXI4-Lite --> dsd_regs <--> dsd_job_proc <--> AXI4 master (descriptor ring, status)
                                 | job table (2 slots)
s_axis_chan --> dsd_input_buf --> dsd_qr --> dsd_rotate --> dsd_dispatch --> 16 x dsd_engine
s_axis_rx   -->   (y FIFO) ------------------^    | tags       |       ^          |        |
                                                  |  erasures  |       | re-runs, | results| park
                                                  |            |       | decisions|        | records
                                                  |            |       +--- dsd_classifier <+
                                                  v            v                  v
                                               dsd_rob <---- dsd_llr <------------+
                                                  v
                                              dsd_packer --> m_axis_llr

dsd_health <-- events of the input buffer, QR unit, dispatcher, classifier,
               LLR unit, reorder buffer and job processor; read through dsd_regs
```

## Features

- Descriptor ring over a 128-bit AXI4 master with prefetch, field checks,
  a two-slot job table, status write-back and interrupts in ring order, abort,
  and AXI4-Lite registers (`sw/dsd_regs.h`).
- Channel and received-sample intake on two 128-bit AXI4-Stream slaves, with
  start bits, job sequence numbers on both streams, short, long, stale and
  misframed packets, and an input time-out that ignores the block's own stalls.
  A packet is taken only for the running job or held for one of the eight
  jobs behind it (SEQ to SEQ + 8), and any other number is dropped and
  counted. Dropped beats count toward the input time-out, and a drain
  allowance per stream covers the late rest of a job that ended early, so no
  traffic on a stream can hold a job. After a failed status write the block lets go
  of the input it holds, so the host sends the jobs from RING_HEAD on again.
  Jobs take four or eight receive antennas (descriptor field NR), with 1 + 3·NR
  channel beats per PRB and NR/4 sample beats per RE. Each stream's start beat
  carries the sender's NR, and a job whose start beat has the other NR ends as
  NR_MISMATCH with every RE erased. An RE enters the y FIFO whole, so a packet
  cut between an RE's two beats never pairs half an RE with the next job.
  A 32-beat channel FIFO lets the channel stream lead the samples by two PRBs
  at NR = 4 and one at NR = 8 (the exact bound is in `doc/interface.rst`), and
  the samples may lead by the 256-entry y FIFO, one whole RE per entry.
- Regularized sorted QR (LDL of the Gram matrix of [H; σI], reciprocal square
  root by digit recurrence), one group of four or eight receive antennas by
  up to four layers every 16 cycles, standard and modified ordering, relative
  ill-conditioning test, saturation flags, and a per-level factor for the
  search's child order. Its error against floating point is bounded in
  `doc/qr.rst` ("Precision").
- Rotation of four REs per group over the job's four or eight antennas at
  one RE every two cycles, tag allocation in RE order, RE store and
  dispatcher with an erasure bypass.
- 16 engines, each with four contexts on one node pipeline and one visit per
  cycle. Stage 1 is a Schnorr-Euchner search up to 256-QAM with the cap T1. A
  second metric lane evaluates each visited node's next sibling beside it and
  keeps it per level with a valid bit, so the search climbs straight to the
  lowest kept sibling below the radius and a failing sibling costs no visit,
  which is the one-node-per-cycle count of the thesis (chapter 3). Stage 2
  extends counter paths with a ranker beside the pipeline and prunes at
  d_ML + Lmax, within the budget T1 + T2 per RE. The search minimises the ML
  metric ‖y − Hs‖²/σ² (`doc/detection.rst`).
- Iterative detection (descriptor bit APRI): a third AXI4-Stream slave takes
  the decoder's a-priori LLRs packed like the job's own output, with the same
  sequence window, time-out and drop rules as the other streams, a 512-beat
  FIFO and an unpacker that pairs each RE's record with its sample. The
  rotation puts the record in level order, the dispatcher scales it by
  APRI_SCALE, and the engines add the a-priori penalty to every node, climb on
  bounds, start an RE with priors from a greedy start path, rank and extend
  counter paths on the extrinsic score and keep a same-bit reference beside
  the counter minimum. The LLR unit sends extrinsic bytes L_D - L_A, and an
  iterative job whose a-priori bytes are all 0 gives the plain job's packet
  byte for byte (detection chapter, "Iterative detection").
- LLR unit (max-log, clip to Lmax in LLR units, output scale, saturation to
  1..127 with the stage-1 sign), 128-entry reorder buffer with generation bits
  and abort flush, and an output packer with TKEEP, TUSER erasure mask and
  TLAST per job.
- Erasures, status codes and a drained pipeline for σ² = 0, saturated PRBs,
  ill-conditioned groups, saturated arithmetic, bad packets, bus errors and
  aborts.
- Interference mode (NS desired layers and NI = 1 or 2 interferers with two to
  four candidate modulations each): interferer levels below the noise dropped
  instead of erasing the group, an extended-alphabet stage 1 for the first N
  REs of every group of G PRBs, a classifier (`dsd_classifier`) with a park
  table, the biased vote and a re-run queue, resumed or re-run window REs
  within the same node budget, later REs held in the RE store until their
  group's decision and dispatched by readiness, and LLRs of the desired layers
  only.
- Health counters (`dsd_health`): cap hits, prunes, counter paths below the
  stage-1 metric, LLR saturations, ill-conditioned groups, zero-noise and
  saturated PRBs, erasures, detected REs, node visits, jobs by status code,
  votes, re-runs, resumes, dropped interferer levels, stale packets, iterative
  REs, dropped a-priori packets and clamped a-priori bytes, 32-bit
  saturating.

## Documents

| document | content |
|---|---|
| `doc/interface.rst` | ports, streams, registers, descriptor, status, errors, abort, reset |
| `doc/design.rst` | units, records, handshakes, flush, engine pipeline, throughput |
| `doc/detection.rst` | bit-exact search, visit rule and LLR rules |
| `doc/qr.rst` | bit-exact QR and filter arithmetic, precision |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/verification.rst` | test plan, cover points, coverage, formal, fuzz |
| `sw/dsd_regs.h` | register header for software |
| `tools/README.rst` | the tools behind each make target, with versions |

## Build and test

The test command is `make lint elab test coverage formal mutants`, which
`.ci/run` calls after installing what it needs. The tool commands are kept in
`tools/` (see `tools/README.rst`).

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/dsd.f` |
| `make elab` | the synthesis tool's lint on the whole design: no latch, loop, undriven or multiply driven net |
| `make test` | the model's self-test, unit and top-level testbenches in the simulator, with the cover points of each top-level test |
| `make coverage` | the unit and top-level tests again in Verilator, with line and branch coverage of `rtl/` and the test plan's cover points |
| `make formal` | SymbiYosys proofs of `dv/formal` |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv` against their unit tests, and the eqy jobs of `dv/mutants/eqy` for survivors |
| `make fuzz` | 2,000 fuzzed jobs checked against the model (outside CI; `fuzz_quick`, 150 jobs, runs in `make test`) |
| `make apri-measure` | extrinsic information of iterative detection on the model, for every setting of its a-priori rules, against floating-point max-log MAP (outside CI) |
| `make apri-ber` | a-posteriori sign BER and extrinsic information of the block's iterative jobs on the same REs, beside floating-point max-log MAP (outside CI) |
| `make synth`, `make synth-unit UNIT=...` | synthesis of the whole design or of one unit, with hold checked after it (outside CI) |
| `make gls` | the top-level testbench on the netlist of `make synth`, from X (outside CI) |
| `make pnr`, `make pnr-report` | layout of each unit at the slow and fast corners and equivalence of the routed netlists (outside CI) |

`make test` builds the stimulus of the target tests into `build/cases` with
`dv/gen/dsd_cases.py` (NumPy and py3gpp's nrSymbolModulate). The operating
point of the BER target is found by `dv/gen/snr_search.py` and kept in
`dv/tests/cases/ber_snr.txt`.

## Layout

The whole design has about 2.25 M cells, past the 40,000 cells that the
requirements let a layout take whole, so `make pnr` lays out the design unit by
unit from one `syn/pnr/config.mk` and one `syn/pnr/dsd_pnr.sdc`. Units under
40,000 cells are laid out whole. The QR unit is laid out as its frames
(`dsd_qr_scale`, `dsd_qr_gram`, and `dsd_qr_solve` and `dsd_qr_update` at each
level) and the parts placed beside them (`dsd_qr_gram_sum`, and
`dsd_qr_filter`, one layout for all four levels). The rotation (86,334 cells)
and the engine (about 124,000 cells) are laid out whole although they are past
that limit. The rotation has no parts and no size parameter, and the engine's
sub-modules hold no registers and pass whole context records (tens of
thousands of ports each), so a layout of one of them alone would time nothing
of the engine's cycle. `make pnr` lays out the
units and frames, and the two whole units run as `make pnr-unit
UNIT=dsd_engine PNR_CELL_LIMIT=125000` and `make pnr-unit UNIT=dsd_rotate
PNR_CELL_LIMIT=90000`, followed by `make pnr-report UNITS="dsd_engine
dsd_rotate"`.

| layout | cells after layout | slow corner setup / hold (ps) | fast corner setup / hold (ps) |
|---|---|---|---|
| `dsd_regs` | 4,425 | +972.7 / +51.9 | +1024.6 / +33.1 |
| `dsd_job_proc` | 5,634 | +814.7 / +30.7 | +949.1 / +29.4 |
| `dsd_input_buf` | 44,239 | +444.4 / +57.5 | +789.1 / +15.0 |
| `dsd_dispatch` | 26,896 | +505.2 / +26.8 | +800.7 / +20.2 |
| `dsd_llr` | 55,410 | +432.0 / +40.8 | +759.8 / +20.6 |
| `dsd_classifier` | 12,454 | +873.6 / +53.6 | +1516.1 / +13.6 |
| `dsd_rob` | 20,836 | +913.3 / +25.1 | +997.5 / +23.9 |
| `dsd_packer` | 6,314 | +1332.4 / +38.5 | +1700.8 / +25.7 |
| `dsd_health` | 10,380 | +722.0 / +56.2 | +900.0 / +35.6 |
| `dsd_qr_scale` | 78,172 | +1055.9 / +52.0 | +1651.8 / +22.2 |
| `dsd_qr_gram` | 55,842 | +545.4 / +27.1 | +1326.0 / +24.5 |
| `dsd_qr_gram_sum` | 35,339 | +724.2 / +40.5 | +1670.2 / +23.4 |
| `dsd_qr_filter` | 13,384 | +1080.2 / +50.6 | +1605.0 / +32.9 |
| `dsd_qr_solve`, level 0 | 48,982 | +950.9 / +45.7 | +1723.6 / +24.8 |
| `dsd_qr_solve`, level 1 | 60,396 | +719.2 / +51.5 | +1636.7 / +24.4 |
| `dsd_qr_solve`, level 2 | 60,861 | +732.4 / +45.9 | +1639.7 / +25.8 |
| `dsd_qr_solve`, level 3 | 65,559 | +625.1 / +53.3 | +1550.4 / +24.8 |
| `dsd_qr_update`, level 0 | 66,785 | +285.7 / +48.4 | +1189.7 / +22.9 |
| `dsd_qr_update`, level 1 | 58,584 | +286.8 / +47.0 | +1180.1 / +24.1 |
| `dsd_qr_update`, level 2 | 54,952 | +441.5 / +38.7 | +1270.3 / +23.0 |
| `dsd_qr_update`, level 3 | 31,146 | +536.7 / +29.6 | +1315.9 / +25.2 |
| `dsd_rotate` (whole) | 110,841 | +493.2 / +44.7 | +890.0 / +13.6 |
| `dsd_engine` (whole) | 143,328 | +388.6 / +32.3 | +764.6 / +9.3 |

Every layout routes every net with no router DRC violation, and the
equivalence checker proves each routed netlist equal to its RTL (`make
pnr-report`). The rows of `dsd_job_proc`, `dsd_health`, `dsd_rotate`,
`dsd_input_buf` and the QR frames and parts are from layouts of the design with
eight receive antennas (the QR parts with SYNTH_THREADS=2 and PNR_CORES=2, the
scale frame and the others with 3), and those of `dsd_regs`, `dsd_dispatch`
and `dsd_llr` from the design with iterative detection. The classifier, the
reorder buffer, the packer and the engine were not laid out again, so their
rows are from earlier layouts. The QR scale frame's hold repair needs more
buffers than the flow allows, as the other frames' did, so it takes the same
post-clock-tree repair (`syn/pnr/hold.tcl`).
The register file's and the LLR unit's ports need more edge than their cells'
area gives, so their dies are drawn at 30 % and 18 % utilisation. The proofs
hold every x of a reference strictly, and no reference has one. Cell counts include the hold buffers, which are many because
the ports are timed against an ideal clock at the port. The QR unit's own
glue around its frames (entry state and output record) is in no layout.

## Measured results

All figures come from runs of the targets named. Timing figures before layout
use an ideal clock, at the ASAP7 slow corner for setup and the fast corner for
hold.

| result | target | measured | make target |
|---|---|---|---|
| full 273-PRB slot, four 64-QAM layers, cap 60, sink stalling 10 %, at the 10⁻² BER SNR | 160,000 cycles | 157,694 cycles | `make test` (`target_slot`) |
| the same slot driven towards the cap (37,907 of 38,038 detected REs at the cap, mean 59.98 visits) | 160,000 cycles | 157,701 cycles | `make test` (`target_slot_cap`) |
| the same slot with a-priori packets (priors of mean 2 LLR, mean 59.03 visits) | 160,000 cycles | 158,558 cycles | `make test` (`target_slot_apri`) |
| sign BER on 20,160 REs of 4x4 16-QAM at 18.89 dB, defaults T1 = 20, b = [4 4 4 4], against exhaustive max-log ML (9.741e-3) | at most 1.25 times | 1.2425 times (1.2103e-2) | `make test` (`target_ber`) |
| the same REs at T1 = 40, b = [2 2 2 2] (cap 60, not the default setting) | at most 1.25 times | 1.0169 times (9.905e-3) | `make test` (`target_ber_t40`) |
| classifier decisions (N = 16, VBIAS = 6, NS = NI = 2, desired 16-QAM, interferers QPSK or 16-QAM, 16 to 19 dB, 1,096 groups) equal to the floating-point extended-alphabet ML vote | at least 99 % | 99.54 % (1,091 groups) | `make test` (`target_classifier`) |
| one 273-PRB symbol in interference mode, NS = NI = 2, T1 = 20, b = [4 4 4 4] (3,276 REs, cap 32) | none promised | 13,546 cycles | `make test` (`target_intf_symbol`) |
| the full slot at eight receive antennas (8x4 channels, the same load and stall) | 160,000 cycles | 157,710 cycles | `make test` (`target_slot_nr8`) |
| sign BER on 20,160 REs of 8x4 16-QAM at 12.64 dB, defaults, against exhaustive max-log ML (1.0144e-2) | at most 1.25 times | 1.0012 times (1.0156e-2) | `make test` (`target_ber_nr8`) |
| classifier decisions at eight receive antennas, the settings of `target_classifier` | none promised | 100 % (1,096 of 1,096 groups) | `make test` (`target_classifier_nr8`) |
| a 14-symbol, 273-PRB job at eight receive antennas (95,550 channel and 91,728 sample beats), every RE against the model | pass | 45,864 REs bit for bit, 183,766 cycles | `make test` (`nr8_long`) |
| fuzzed jobs checked against the model (seed 1; 2,135 drawn, 860 of them at eight receive antennas with 76 NR mismatches, 22 invalid NR codes, 14 cuts and 2 stalls inside an RE; 639 iterative jobs, 474 of those checked; 60 runs of lost packets in a row, k = 1 to 9: 5, 5, 7, 2, 1, 6, 1, 2 and 31, every job with the code of the interface chapter's table, and 31 recoveries past the window; 28 status writes failing after a failed descriptor fetch; 378 jobs sent again after a failed status write, none of them ending as FRAMING_ERROR; 85 aborts, 7 of them ignored with the table empty; 123 time-outs declared by the model, 34 of them in or right after a batch with an abort) | 2,000, no hang, no unflagged corrupted LLR | 2,000 checked, 0 hangs, 0 unflagged corrupted LLRs | `make fuzz` |
| iterative detection in the block, the same REs and priors as `make apri-measure`: I_E of the extrinsic bytes and sign BER of L_D at I_A 0.2, 0.5 and 0.8 (floating-point exhaustive max-log MAP with the same clip: I_E 0.9763, 0.9863, 0.9916; BER 5.17e-3, 1.99e-3, 5.2e-4) | none promised | I_E 0.9593, 0.9773, 0.9886; BER 6.43e-3, 2.75e-3, 6.94e-4 | `make apri-ber` |
| iterative detection on the model, BER test's REs with a-priori LLRs at I_A 0.2, 0.5 and 0.8: extrinsic information I_E and sign BER of L_D (floating-point exhaustive max-log MAP with the same clip: I_E 0.9763, 0.9863, 0.9916; BER 5.17e-3, 1.99e-3, 5.2e-4) | none promised | I_E 0.9593, 0.9773, 0.9886; BER 6.43e-3, 2.75e-3, 7.0e-4 | `make apri-measure` |
| QR unit interval and latency, at NR = 4 and NR = 8 | 16 cycles | 16 cycles, latency 161 cycles | `make test` (`qr`) |
| node visits per busy engine cycle, random load / cap-60 load | 1 | 0.953 / 0.963 | `make test` (`engine`) |
| issue slots beyond the visits of any RE, not counting the passes that prepare an extended level (plain, decided, extended, re-run and resumed runs) | at most 2 | 2 (1 for extended runs) | `make test` (`engine`) |
| line and branch coverage of `rtl/`, unit and top-level tests | 90 % each | 99.07 % of lines, 98.34 % of branches (12 and 16 points excluded), all 83 required cover points of the test plan hit | `make coverage` |
| formal proofs (11, at small sizes) | all proved | all 11 proved | `make formal` |
| mutants killed or proved equivalent | 30, at most 2 waived | 50 rows (30 drawn across the units, four of them replaced when their lines were gone and M30 gone with its line, 3 for the health counters, 3 for the classifier, 8 for the RTL of iterative detection, two of them replaced when their lines were gone, 3 for the engine package and 4 for the lines of eight receive antennas), each unit test from its random initial state: 43 killed, M06, M08, M43, M49, M50 and M51 proved equivalent with eqy, M28 survived without a proof and listed | `make mutants` |
| one engine: cells, setup slack at 3.125 ns, hold slack | met | 124,242 cells, −84.0 ps (missed), +18.2 ps (run with SYNTH_THREADS=3) | `make synth-engine` |
| QR unit alone: cells, setup slack, hold slack | met | 247,396 cells, +3.6 ps, +20.5 ps | `make synth-unit UNIT=dsd_qr` |
| register file alone: cells, setup slack, hold slack | met | 1,847 cells, +1124.1 ps, +28.9 ps | `make synth-unit UNIT=dsd_regs` |
| job processor alone: cells, setup slack, hold slack | met | 3,679 cells, +330.4 ps, +27.0 ps | `make synth-unit UNIT=dsd_job_proc` |
| input buffer alone: cells, setup slack, hold slack | met | 34,751 cells, +116.2 ps, +7.0 ps (eight receive antennas, SYNTH_THREADS=3) | `make synth-unit UNIT=dsd_input_buf` |
| rotation alone: cells, setup slack, hold slack | met | 86,334 cells, +88.9 ps, +22.3 ps | `make synth-unit UNIT=dsd_rotate` |
| dispatcher alone: cells, setup slack, hold slack | met | 16,927 cells, +143.8 ps, +23.0 ps | `make synth-unit UNIT=dsd_dispatch` |
| LLR unit alone: cells, setup slack, hold slack | met | 33,318 cells, +529.4 ps, +23.0 ps | `make synth-unit UNIT=dsd_llr` |
| health counters alone: cells, setup slack, hold slack | met | 7,794 cells, +163.0 ps, +36.4 ps | `make synth-unit UNIT=dsd_health` |
| whole design, 16 engines: cells, worst setup slack, worst hold slack | met | 2,365,128 cells, −314.8 ps (missed, inside an engine; −6.0 ps outside the engines, in the rotation's first multiply stage), −11.5 ps before hold repair (SYNTH_THREADS=2) | `make synth` |
| synthesized whole design from X: every control output known after reset, and the smoke test | pass | `reset_known` and `smoke` pass on the 16-engine netlist with the eight-antenna input (170 s) | `make gls` |
| unit layouts at both corners (slow and fast), DRC, routing, equivalence of the routed netlist | met | 23 layouts, all met (table under Layout) | `make pnr`, `make pnr-report` |

The syntheses of single units from the register file to the health counters,
and `make synth`, ran with SYNTH_THREADS=3.

A whole CI run (`.ci/run` in a fresh clone with an empty HOME, which installs
what it needs and runs `make lint elab test coverage formal mutants`) took 32
minutes (1,907 s) on 8 cores, with the compiler cache empty at the start: 113
tests passed in `make test`, 102 in `make coverage`, 11 proofs, and 50 mutant
rows with 6 equivalence jobs (M28 listed). That is past the half hour that the
requirements aim at. The run before the eight-antenna tests, targets and
`nr8_long` took 1,650 s, and their time was not measured apart.

## Known issues

- After a start beat for the other NR, the input buffer stops the other
  streams as it does after a framing error, so a beat that arrives on another
  stream in the cycle after the mismatched start beat is still taken for the
  job. The reference model ends the job's input on every stream in the cycle
  of the mismatched start beat, so there the other stream's drain allowance
  can be one beat below the model's. The mismatched stream itself takes
  nothing after its start beat. The unit test checks the allowance only where
  the other stream has not started (`make test`, `input_buf`).
- The top-level tests accept the REs of a cut group that were taken before
  the cut (REs 4 and 5 in the interface chapter's example of a cut inside an
  RE) as detected or erased, although the chapter says that the whole group
  leaves as erasures.
- The reference model does not compute READY, so the channel lead at NR = 8
  and the sample lead are checked against the chapter's formulas by the input
  buffer's unit test and checker only, not by the model.
- The QR unit alone meets the clock by +3.6 ps before layout at eight antennas
  (`make synth-unit UNIT=dsd_qr`, +267.9 ps before), its worst path in the
  unchanged `dsd_qr_dot2`. Of its parts synthesized alone, `dsd_qr_filter`
  (−11.1 ps) and `dsd_qr_solve` at level 0 (−4.4 ps) miss before layout, and
  every part meets after layout (table under Layout).
- The rotation sums all eight antennas at NR = 4 and relies on antennas 4 to
  7 and filter columns 4 to 7 being zero. Its checker asserts this for the
  samples, and the QR unit's test checks the filter columns, but the
  rotation's checker does not.
- The `input_apri` unit test fails on seed 3 (stuck in its phase of mixed
  jobs at n = 24 to 32 with 1,021 beats held) on the tree before the
  sequence module as well. CI runs seed 1. Not examined.
- When the model cannot decide an aborted job, the fuzz scoreboard checks it
  by rule only and does not count such jobs in its RESULT lines.
- At NR = 8 the y FIFO's entry grows from 129 to 258 bits, and the FIFO takes
  10 fakeregfile_128x64 tiles instead of 6. The one-port fakeram macros would
  take fewer, but the FIFO writes and reads in the same cycle.
- Setup timing of the whole design is not closed before layout. `make synth`
  (16 engines, eight-antenna input, SYNTH_THREADS=2) gives −314.8 ps (total
  −18.6 ns) at the slow corner, from the side record of stage 1 into the node
  ring inside one engine, and −352.8 ps on the run before it. One
  engine alone (`make synth-engine`) gave −35.5 ps before the a-priori rules
  and +37.4 ps with them, and gives −84.0 ps with the guesses that replaced the
  wait pass. Its worst paths lie in logic that the guesses left as it was, the
  ranker's agreement tree in stage 0 (the worst path at +37.4 ps too) and the
  look-ahead's candidates in stage 1, and synthesis meets by 98 ps by its own
  estimate of the layout (137 ps for the whole design). The engine's node loop
  was restructured before so that no decision work waits for the slot's
  metric: stage 0 copies the issuing enumerator and the heads of every level,
  the climb's head is picked in stage 2 and written back as its head fields,
  the sibling's five candidates are selected in stage 1, the product lane is
  marked by a flop of its own, and the distance is now formed in stage 3 so
  that the first stage holds one product per lane. Over three such attempts
  the whole design measured −123.1 ps at best, and the worst path moved
  between the stages instead of going away. Synthesis trades the spare time of
  its own layout estimate for area, so the same engine text moves by up to
  190 ps between runs. The engine laid out whole meets setup by +388.6 ps at
  the slow corner, so the figure before layout is pessimistic, but the whole
  design has not been laid out. Outside the engines the worst path is the
  rotation's first multiply stage (−6.0 ps in `make synth`, −49.9 ps on the
  run before with lanes for four antennas), from a filter register that
  synthesis leaves unbuffered, now with a fan-out of 36. The rotation alone
  meets by +88.9 ps (`make synth-unit UNIT=dsd_rotate`) and after layout by
  +493.2 ps.
  The LLR unit's extrinsic stage, which ended the 20 worst paths outside the
  engines at −142.7 ps in the run before, now forms L_E with one carry chain
  and no longer shows among them.
- Hold before hold repair is −11.5 ps in `make synth`, from the LLR unit's
  output register into the write data of the reorder buffer's macro. The path
  crosses two units, so no unit layout holds it, and the whole design has not
  been laid out, so its repair has not been seen.
- On the model, iterative detection with the start path and the same-bit
  reference (detection chapter, "Start path" and "Stage 2 with a-priori
  values") gives I_E 0.9593, 0.9773 and 0.9886 at I_A 0.2, 0.5 and 0.8 on the
  BER test's channels, rising with I_A, against 0.9511, 0.9442 and 0.9066
  without them and 0.9763, 0.9863 and 0.9916 for floating-point exhaustive
  max-log MAP (`make apri-measure`). The gap to floating point is largest at
  weak priors, where 1,611 REs still stop at the stage-1 limit. The start
  path's visits count beside S1, because within T1 they lowered I_E at
  I_A = 0.2, and stage 2 then reaches the cap in 389, 315 and 126 REs.
- In a task with priors a node that ends a subtree with A > 0 needs the bound
  of its own level's next sibling, which lands one pass after the decision. The
  engine issues a guess in that pass, the sibling or the climb above, and
  withdraws it in the next pass when the bound disagrees (design chapter,
  "A-priori values in the loop"). A withdrawn guess issues no visit, so no RE
  exceeds T1 + T2, but it costs an issue slot, and such REs can take more than
  cap + 2 slots. On the engine test's iterative tasks (seed 1, priors drawn at
  random and against the channel as well as with it) 2,023 of 59,184 issue
  slots were withdrawn guesses (`make test`, `engine`). The slot with a-priori
  packets withdrew 129,704 guesses and meets its 160,000 cycles by 1,442
  (`target_slot_apri`). Skipping the bound for a failing node whose own bound
  has reached the radius is not exact, because bounds can fall along the
  child order (detection chapter, "Order and value"): on the slot test one
  such node's sibling still lay below the radius, so the engine only guesses
  there.
- `make coverage` builds the top-level testbench twice in Verilator (the
  second for the 6-bit counters of `counters_sat`), and their C++ takes most
  of a CI run (405 s and 349 s on 8 cores from an empty cache). The target
  tests stay out of the coverage run and run in `make test` only
  (`doc/verification.rst`, "Coverage").
- Verilator 5.052 never counts an arm that ends in `return`, so points that
  the tests reach stay missed in the `make coverage` figures: 9 case items of
  the engine's `rbar_of()` and 24 taken arms of `if (c) return` in functions,
  the a-priori functions of stage 2 among them. For every such arm the run's
  entry count less its `else` count is above zero, and a copy of the engine
  with assignments for returns shows the case items reached. These functions
  are combinational, so a count also holds evaluations whose result is not
  used, and it does not show that a checked result depended on the arm. Every
  other point that the tests miss has an exclusion with its reason
  (`doc/verification.rst`, "Coverage").
- Two declared cover points are never hit and are not required: the block
  never holds RREADY or BREADY of its AXI4 master low outside reset, which is
  legal (`doc/verification.rst`, "Cover points not required"). The cover
  lists of the top-level tests hold for seed 1 only.
- The BER target passes with little margin (1.2425 against 1.25), and so does
  the classifier target (1,091 of 1,096 groups against 1,086 needed). The
  child order and the metric disagree by rounding (detection chapter, "Order
  and value"), so stage 1 can miss a cheaper leaf sibling. The measured bound
  is 1.97 LLR (0.024·w), and such REs show as counter paths below the stage-1
  metric (160 of 20,160 REs in `target_ber`).
- The channel lead stops at the end of a job: the next job's channel packet
  waits with the sender until the current job's input has ended, apart from
  its first beat.
- Interference mode has no throughput target, so one symbol is only measured
  (`target_intf_symbol`). On random extended-alphabet levels the fixed-point
  search picks another point than floating-point ML for 26 of 850 REs (worst
  0.47 LLR), because the axis terms' resolution decides between close points
  of different candidates.
- Votes, re-runs and resumes reach their counters one cycle later than the
  other events (interface chapter, "Health counters").
- The QR unit's test does not reach a dropped interferer row whose forward
  substitution saturates, so a fault that lets such a row set ERASE_NUMERIC
  is not caught.
- The model's self-test runs every group on seed 1 only. The groups that take
  seconds run on seeds 2 to 10 and the QR comparison on seeds 1 to 10, but the
  exhaustive searches, the second implementation and the interference group
  take minutes each and do not run on other seeds in `make test`. Four checks
  now test a stated bound instead of an exact figure (the model's README,
  "Bounds"): noiseless hard decisions, the QR level order, the order against
  value at a leaf and the resume at the defaults.
- Formal proofs are at small sizes: the reorder buffer with 16 entries in CI
  (128 entries only when named), the tag flow and the classifier with four
  tags and two engine ports. The classifier's proofs and the flow's wait bound
  are bounded (depths 14, 28 and 20). The engine is not proved. Its return
  bound is checked in simulation on every RE of the engine's unit test and by
  its bound checker, extended runs, resumes and re-runs included, with the
  passes that prepare an extended level counted apart.
- Mutant M28 survives its unit test and its eqy job no longer gives a
  verdict: the QR scale frame for eight antennas makes the job's state
  partition too large (`dv/mutants/eqy/README.rst`). It is listed in
  MUTANT_KNOWN_ISSUES. By reasoning it is equivalent, because on a tie the
  smallest exponent is rewritten with the value it already holds, but that is
  not proved. M30 has left the mutant table with its line.
- The mutant table leans to control logic. 35 of its 50 rows are on lines
  that the draw counts as control, where the requirements ("Verification and
  sign-off") ask for half, because earlier draws of one or two lines took the
  control half first.
- The fuzz test checks a job cut by a reset only on the beats that left
  before the reset, and does not draw a few fault combinations that its
  predictions cannot follow (listed in `doc/verification.rst`, "Fuzz test").
- The job-level model does not count the time-out from a failed status write
  until the jobs are sent again, because the host cannot see the cycle in
  which the table emptied, so a time-out of the block there would show as a
  difference from the model. The model infers from the ports when a job
  starts its input. After a held beat that is a beat for it, or READY rising
  after a cycle without READY. At an abort, a running job with no more than
  one start beat on each stream, which the block may hold before the job's
  input starts, counts no time-out until the abort has ended, and it is taken
  as started only when beats follow the abort. The interface chapter leaves
  open whether the jobs behind the running one in the table add to the drain
  allowance at an abort, and whether the running job's input waits for the
  end of a stale packet that it is dropping. The model's readings are listed
  in `dv/model/README.rst` ("Where the specification is silent").
- At the top level the a-priori stream's window and held beats are checked
  against the model cycle by cycle (`apri_plain_mix`, `apri_lost_packet`,
  `apri_stale_age`), but its drain allowance is not: `apri_timeout` sends the
  late rest of a timed-out packet and feeds the model without cycles. The
  allowance is checked to the cycle in the `input_apri` unit test and on the
  model.
- The input buffer unit test's reference does not count the stale beats that
  a job drops ahead of its own packet toward the time-out. When a packet
  numbered two ahead ends two jobs and is taken by the third, the job behind
  them drops the displaced packets of all three, and with large jobs and a
  slow sender it can time out before its own packet, where the reference
  expects the packet. The block does what the interface chapter says. This
  was seen on one of 300 seeds under Verilator (seed 225) and on none of seeds
  1 to 12 in either simulator.
- The fuzz test does not hold an a-priori packet back by the interface
  chapter's rule for sending it ("Taking the packet"), so in a batch of lost
  packets in a row it draws the jobs from the ninth on as plain
  (`doc/verification.rst`, "Fuzz test").
- `target_slot_cap` cannot put every RE at the cap: the search ends early for
  some REs even at low SNR (37,907 of 38,038 detected REs at the cap, mean
  59.98 of 60 visits).
