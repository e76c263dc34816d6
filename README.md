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

The whole design has about 2.37 M cells, past the 40,000 cells that the
requirements let a layout take whole, so `make pnr` lays out the design unit by
unit from one `syn/pnr/config.mk` and one `syn/pnr/dsd_pnr.sdc`. Units under
40,000 cells are laid out whole. The QR unit is laid out as its frames
(`dsd_qr_scale`, `dsd_qr_gram`, and `dsd_qr_solve` and `dsd_qr_update` at each
level) and the parts placed beside them (`dsd_qr_gram_sum`, and
`dsd_qr_filter`, one layout for all four levels). The rotation (86,008 cells)
and the engine (123,864 cells) are laid out whole although they are past
that limit. The rotation has no parts and no size parameter, and the engine's
sub-modules hold no registers and pass whole context records (tens of
thousands of ports each), so a layout of one of them alone would time nothing
of the engine's cycle. `make pnr` lays out the
units and frames, and the two whole units run as `make pnr-unit
UNIT=dsd_engine PNR_CELL_LIMIT=150000` and `make pnr-unit UNIT=dsd_rotate
PNR_CELL_LIMIT=120000`, followed by `make pnr-report UNITS="dsd_engine
dsd_rotate"`.

### Port budgets

Each unit is timed alone, so its ports carry budgets that add up across every
interface (`syn/pnr/budgets.tcl`, sourced by the layout SDC and by
`syn/dsd_unit.sdc`, so that a unit's synthesis sees the same figures). Every
signal between two layouts has a launch figure D, from its launching flop to
the driver's port, and a capture figure R, from the receiver's port to its
capturing flop, with D + 225 ps + R = 3,075 ps (the period less the setup
uncertainty). The 225 ps are an allowance for the wire between the two
layouts. The driver's port gets an output delay of 225 ps + R and the
receiver's an input delay of D + 225 ps, so units that meet their own layouts
also meet the cycle together, within that allowance. A signal that passes
through a unit (the dispatcher's `disp_eng_valid`, which follows the engines'
`eng_disp_ready` in the same cycle, or the rotation's two readies, each of
which follows the other stream's valid) adds the unit's share to both
neighbours' figures, so the whole chain fits one cycle. Signals not listed
take D = R = 1,425 ps, and the listed ones take their D from the port delays
that `make pnr-ports UNIT=...` reports on the unit's synthesized netlist. For
hold, every unit must keep its outputs until 100 ps after the edge, and every
unit assumes no earlier change at its inputs. The block's own ports keep the
1,000 ps of `syn/dsd_top.sdc` for the outside world.

The LLR unit's readies to the engines and to the dispatcher's erasure queue
come from flops, so the result handshake has no combinational path back into
the engines.

### Results

| layout | cells after layout | slow corner setup / hold (ps) | fast corner setup / hold (ps) |
|---|---|---|---|
| `dsd_regs` | 4,555 | +336.8 / +36.4 | +472.1 / +10.6 |
| `dsd_job_proc` | 5,602 | +85.5 / +19.8 | +131.2 / +5.9 |
| `dsd_input_buf` | 43,572 | +135.2 / +46.7 | +236.2 / +15.7 |
| `dsd_dispatch` | 29,775 | +228.7 / +34.8 | +378.6 / +29.7 |
| `dsd_llr` | 57,108 | +261.3 / +44.4 | +416.9 / +21.0 |
| `dsd_classifier` | 12,368 | +328.0 / +34.7 | +460.6 / +14.2 |
| `dsd_rob` | 18,524 | +218.9 / +11.3 | +405.2 / +18.6 |
| `dsd_packer` | 6,321 | +1029.5 / +24.3 | +1231.5 / +8.8 |
| `dsd_health` | 10,400 | +675.7 / +22.9 | +779.4 / +22.6 |
| `dsd_qr_scale` | 73,676 | +56.3 / +53.2 | +213.5 / +25.4 |
| `dsd_qr_gram` | 56,125 | +67.2 / +36.8 | +222.1 / +24.4 |
| `dsd_qr_gram_sum` | 34,801 | +774.2 / +35.9 | +1251.5 / +22.7 |
| `dsd_qr_filter` | 13,501 | +605.4 / +21.4 | +1015.3 / +24.9 |
| `dsd_qr_solve`, level 0 | 51,656 | +69.5 / +48.0 | +217.3 / +24.6 |
| `dsd_qr_solve`, level 1 | 62,840 | +47.9 / +46.9 | +208.0 / +23.5 |
| `dsd_qr_solve`, level 2 | 61,086 | +54.4 / +55.0 | +219.9 / +24.7 |
| `dsd_qr_solve`, level 3 | 60,359 | +60.2 / +43.4 | +220.6 / +23.1 |
| `dsd_qr_update`, level 0 | 65,820 | +52.6 / +44.3 | +212.8 / +20.3 |
| `dsd_qr_update`, level 1 | 56,102 | +66.1 / +43.1 | +221.7 / +20.9 |
| `dsd_qr_update`, level 2 | 56,857 | +59.6 / +45.0 | +215.4 / +24.7 |
| `dsd_qr_update`, level 3 | 34,310 | +94.0 / +40.2 | +233.6 / +20.5 |
| `dsd_rotate` (whole) | 111,514 | +41.0 / +52.2 | +99.5 / +16.6 |
| `dsd_engine` (whole) | 142,074 | +242.4 / +28.0 | +312.9 / +6.6 |

Every layout routes every net with no router DRC violation, and the
equivalence checker proves each routed netlist equal to its RTL (`make
pnr-report`). All 23 rows come from one set of layouts of the current RTL under
the port budgets above, each unit with PNR_CORES=3. The QR frames' hold repair
needs more buffers than the flow allows, so they take a post-clock-tree repair
(`syn/pnr/hold.tcl`). The register file's and the LLR unit's ports need more
edge than their cells' area gives, so their dies are drawn at 30 % and 18 %
utilisation. The proofs hold every x of a reference strictly, and no reference
has one. Cell counts include the hold buffers. The worst setup figures sit on
port paths, where the budgets leave the least: the rotation's join of the
a-priori valid into the sample ready (+41.0 ps) and the QR frames' `out_valid`
(+47.9 to +94.0 ps), whose launch share is mostly taken by the frame's own
clock tree.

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
| one 273-PRB symbol in interference mode, NS = NI = 2, T1 = 20, b = [4 4 4 4] (3,276 REs, cap 32) | none promised | 13,547 cycles | `make test` (`target_intf_symbol`) |
| the full slot at eight receive antennas (8x4 channels, the same load and stall) | 160,000 cycles | 157,710 cycles | `make test` (`target_slot_nr8`) |
| sign BER on 20,160 REs of 8x4 16-QAM at 12.64 dB, defaults, against exhaustive max-log ML (1.0144e-2) | at most 1.25 times | 1.0012 times (1.0156e-2) | `make test` (`target_ber_nr8`) |
| classifier decisions at eight receive antennas, the settings of `target_classifier` | none promised | 100 % (1,096 of 1,096 groups) | `make test` (`target_classifier_nr8`) |
| a 14-symbol, 273-PRB job at eight receive antennas (95,550 channel and 91,728 sample beats), every RE against the model | pass | 45,864 REs bit for bit, 183,767 cycles | `make test` (`nr8_long`) |
| fuzzed jobs checked against the model (seed 1; 2,135 drawn, 860 of them at eight receive antennas with 76 NR mismatches, 22 invalid NR codes, 14 cuts and 2 stalls inside an RE; 639 iterative jobs, 474 of those checked; 60 runs of lost packets in a row, k = 1 to 9: 5, 5, 7, 2, 1, 6, 1, 2 and 31, every job with the code of the interface chapter's table, and 31 recoveries past the window; 28 status writes failing after a failed descriptor fetch; 378 jobs sent again after a failed status write, none of them ending as FRAMING_ERROR; 85 aborts, 7 of them ignored with the table empty; 121 time-outs declared by the model, 32 of them in or right after a batch with an abort) | 2,000, no hang, no unflagged corrupted LLR | 2,000 checked, 0 hangs, 0 unflagged corrupted LLRs | `make fuzz` |
| iterative detection in the block, the same REs and priors as `make apri-measure`: I_E of the extrinsic bytes and sign BER of L_D at I_A 0.2, 0.5 and 0.8 (floating-point exhaustive max-log MAP with the same clip: I_E 0.9763, 0.9863, 0.9916; BER 5.17e-3, 1.99e-3, 5.2e-4) | none promised | I_E 0.9593, 0.9773, 0.9886; BER 6.43e-3, 2.75e-3, 6.94e-4 | `make apri-ber` |
| iterative detection on the model, BER test's REs with a-priori LLRs at I_A 0.2, 0.5 and 0.8: extrinsic information I_E and sign BER of L_D (floating-point exhaustive max-log MAP with the same clip: I_E 0.9763, 0.9863, 0.9916; BER 5.17e-3, 1.99e-3, 5.2e-4) | none promised | I_E 0.9593, 0.9773, 0.9886; BER 6.43e-3, 2.75e-3, 7.0e-4 | `make apri-measure` |
| QR unit interval and latency, at NR = 4 and NR = 8 | 16 cycles | 16 cycles, latency 161 cycles | `make test` (`qr`) |
| node visits per busy engine cycle, random load / cap-60 load | 1 | 0.953 / 0.963 | `make test` (`engine`) |
| issue slots beyond the visits of any RE, not counting the passes that prepare an extended level (plain, decided, extended, re-run and resumed runs) | at most 2 | 2 (1 for extended runs) | `make test` (`engine`) |
| line and branch coverage of `rtl/`, unit and top-level tests | 90 % each | 99.08 % of lines, 98.34 % of branches (12 and 16 points excluded), all 83 required cover points of the test plan hit | `make coverage` |
| formal proofs (11, at small sizes) | all proved | all 11 proved | `make formal` |
| mutants killed or proved equivalent | 30, at most 2 waived | 50 rows (30 drawn across the units, five of them replaced when their lines were gone and M30 gone with its line, 3 for the health counters, 3 for the classifier, 8 for the RTL of iterative detection, two of them replaced when their lines were gone, 3 for the engine package and 4 for the lines of eight receive antennas), each unit test from its random initial state: 43 killed, M06, M08, M43, M49, M50 and M51 proved equivalent with eqy, M28 survived without a proof and listed | `make mutants` |
| one engine: cells, setup slack at 3.125 ns, hold slack before hold repair | met (setup) | 123,864 cells, −41.2 ps (missed, between the engine's own flops), −64.7 ps | `make synth-engine` |
| QR unit alone: cells, setup slack, hold slack before hold repair | met (setup) | 247,459 cells, −18.0 ps (missed, in `dsd_qr_dot2` of the level-2 update frame), −64.7 ps | `make synth-unit UNIT=dsd_qr` |
| register file alone: cells, setup slack, hold slack before hold repair | met (setup) | 1,865 cells, +467.8 ps, −61.5 ps | `make synth-unit UNIT=dsd_regs` |
| job processor alone: cells, setup slack, hold slack before hold repair | met (setup) | 3,660 cells, +47.9 ps, −61.5 ps | `make synth-unit UNIT=dsd_job_proc` |
| input buffer alone: cells, setup slack, hold slack before hold repair | met (setup) | 34,090 cells, +136.2 ps, −64.7 ps | `make synth-unit UNIT=dsd_input_buf` |
| rotation alone: cells, setup slack, hold slack before hold repair | met (setup) | 86,008 cells, +97.6 ps, −58.0 ps | `make synth-unit UNIT=dsd_rotate` |
| dispatcher alone: cells, setup slack, hold slack before hold repair | met (setup) | 17,069 cells, +165.4 ps, −64.7 ps | `make synth-unit UNIT=dsd_dispatch` |
| LLR unit alone: cells, setup slack, hold slack before hold repair | met (setup) | 33,722 cells, +374.2 ps, −64.7 ps | `make synth-unit UNIT=dsd_llr` |
| health counters alone: cells, setup slack, hold slack before hold repair | met (setup) | 7,754 cells, +263.5 ps, −55.5 ps | `make synth-unit UNIT=dsd_health` |
| whole design, 16 engines: cells, worst setup slack, worst hold slack | met | 2,372,116 cells, −171.3 ps (missed, inside an engine; +14.8 ps outside the engines, in the rotation's first multiply stage), −11.5 ps before hold repair (SYNTH_THREADS=3) | `make synth` |
| synthesized whole design from X: every control output known after reset, and the smoke test | pass | `reset_known` and `smoke` pass on the 16-engine netlist of the current RTL (17 s) | `make gls` |
| unit layouts at both corners (slow and fast), DRC, routing, equivalence of the routed netlist, under port budgets that add up across each interface | met | 23 layouts, all met (table under Layout); the wires between units and the top's clock tree are not laid out (known issues) | `make pnr`, `make pnr-report` |

The syntheses of single units ran with SYNTH_THREADS=2 and the port budgets
of `syn/pnr/budgets.tcl`, whose hold figure makes every output hold until 100
ps after the edge, so hold before repair is negative at the output ports and
is repaired in the layouts. `make synth` and `make synth-engine` ran with
SYNTH_THREADS=3.

A whole CI run (`.ci/run` in a fresh clone with an empty HOME, which installs
what it needs and runs `make lint elab test coverage formal mutants`) took 17
minutes (1,028 s) on 8 cores, with the compiler cache empty at the start and
`make fuzz` and single-unit syntheses running beside it for part of the time:
115 tests passed in `make test`, 104 in `make coverage`, 11 proofs, and 50
mutant rows with 6 equivalence jobs (M28 listed).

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
- The QR unit synthesized whole misses the clock by −18.0 ps before layout
  (`make synth-unit UNIT=dsd_qr`), between two registers in `dsd_qr_dot2` of
  the level-2 update frame. Its frames and parts synthesized for layout
  meet before layout (the filter by the least, +40.2 ps) and after layout
  (table under Layout), and the QR unit is laid out only as its frames and
  parts.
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
  (16 engines, SYNTH_THREADS=3) gives −171.3 ps (total −15.0 ns) at the slow
  corner, from the side record of stage 1 into the next stage inside one
  engine. The engine's node loop was restructured before so that no decision
  work waits for the slot's metric (stage 0 copies the issuing enumerator and
  the heads of every level, the climb's head is picked in stage 2, the
  sibling's candidates are selected in stage 1, the product lane is marked by
  a flop of its own, and the distance is formed in stage 3), and over three
  such attempts the worst path moved between the stages instead of going
  away. Synthesis trades the spare time of its own layout estimate for area,
  so the same engine text moves by up to 190 ps between runs, and it meets by
  93 ps by its own estimate of the layout. The engine laid out whole meets
  setup by +242.4 ps at the slow corner under the port budgets, so the figure
  before layout is pessimistic, but the whole design has not been laid out.
  Outside the engines the worst path is the rotation's first multiply stage
  (+14.8 ps), from a filter register that synthesis leaves unbuffered.
- Hold before hold repair is −11.5 ps in `make synth`, from the LLR unit's
  output register into the write data of the reorder buffer's macro. The
  port budgets make the LLR unit's layout hold its outputs until 100 ps
  after the edge and the reorder buffer's layout assume no earlier change,
  and both meet hold at the fast corner, but the repair has not been seen
  in one layout of the two.
- The unit layouts meet budgets, not the top. The wire between two units is
  an allowance of 225 ps in each budget, and no layout holds it. The few
  gates in `dsd_top` and `dsd_qr` outside every layout (the idle products,
  the health taps on handshakes, and the QR unit's entry logic, frame
  advance, ready, idle and output record) have their share inside the
  budgets of their neighbours but are timed by no layout. Every unit is
  timed with an ideal clock at its own clock port, so the budgets assume
  that the top's clock tree reaches every unit at the same time within the
  uncertainty of 50 ps, which is not checked. The QR frames' budgets are
  set by module, one figure for all four levels.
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
- The job-level model ends a rejected descriptor with a zero count too early
  when its channel packet is left out and the next job's channel start beat
  is taken before the descriptor's input starts. A sample start beat of the
  descriptor's own that the block then takes in the descriptor's first input
  cycle is its own packet to the block (STALE_PACKETS 0), and stale to the
  model (1). This was seen in a top-level test of the case that is not in the
  suite, at NR = 4, with that beat held back by 2 to 16 cycles behind the
  previous job's last beat; the mirror case, with the channel beat late,
  passes. No
  test in the suite reaches a zero-count rejected descriptor without a
  packet, at NR = 8, or with APRI = 1.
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
- Three assertions of the input buffer's checkers restate how the RTL forms
  a signal, so only a fault that changes that construction fires them:
  `assert_stale_popped` and the a-priori checker's `assert_dropped_popped`
  (the sequence module derives a stale packet from its pop) and
  `assert_idle_chan_fifo` (idle already requires an empty channel FIFO). The
  checker's channel and sample lead checks skip rejected jobs, which write no
  REs to the y FIFO, although the block applies the lead to them too.
