Design review
=============

The plan was reviewed by engineers who had no part in it and who were given
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan and the
requirements added the cases R2-1 to R2-5, a review of the specification
against the requirements added R3-1 to R3-11, a review of the changed plan
added the R4 rows, the review of the stage-1 look-ahead added R5-1 and
R5-2, the review of iterative detection added R6-1 to R6-6, the review of
the sequence window and the time-out over dropped beats added R7-1 to R7-3,
the review of its stage 1 and reference metric under priors added R7-4
and R7-5, the review of eight receive antennas added R8-1 to R8-5, and the review of
the register readout and the unit layouts' constraints added R9-1 to R9-3.
Every row names the test or run that exercises it. Top-level
tests are ``+test=NAME`` of ``tb_top``, unit tests are the folders of
``dv/unit``, and the names in parentheses are phases of a unit test.

===== ======== ========================================== ============================================ =========================================
Id    Severity Failing case                               Fix                                          Covered by
===== ======== ========================================== ============================================ =========================================
DR-1  serious  64-QAM with b = [4 4 4 4] spends 48 of its A ranker beside the node pipeline scores     ``engine`` (stage 2 at 64- and 256-QAM
               40 stage-2 visits on scoring bit flips,     the bit flips; only kept candidates and      with nothing pruned, visits within T2),
               so the leaf level gets no counter path.    their extensions are visits.                 visit checker in ``dsd_top_checker``
DR-2  serious  Extended-alphabet results that finish      Only the vote window runs with the           ``intf_window``, ``intf_tie``,
               after their group's decision park forever. extended alphabet, later REs wait for the    ``intf_basic``, ``intf_abort_full``. A
                                                          decision (see R2-2), so no late result       result after its group's decision cannot
                                                          exists.                                      occur under the window rule, and the
                                                                                                       classifier's checker asserts that no park
                                                                                                       record reaches a decided group.
DR-3  serious  T1 = NT returns the SIC point, a counter   Magnitude max(μ - d_ML, 0) with the stage-1  ``t1_eq_nt``, ``engine`` (T1 = NT), sign
               path beats it and the LLR sign flips.      sign, non-erased magnitude 1 to 127.         checker in ``dsd_top_checker``
DR-4  serious  Erasures that skip tag allocation overtake Every group passes the QR unit and the       ``sigma0_sat``
               the REs before them.                       rotation in order and takes tags.
DR-5  serious  Voters park while erasures fill the        Vote window of the first N REs (N at most    ``intf_window`` (erasures in windows,
               reorder buffer, so later voters never get  64), erasures abstain.                       windows without votes),
               a tag.                                                                                  ``intf_abort_full`` (every reorder entry
                                                                                                       in use, parked count exact)
DR-6  serious  An all-zero column passes an absolute      Relative test r_kk² - σ²α² ≤ ILL·σ²α².       ``zero_column`` (three noise levels),
               ill-conditioning test at high noise.                                                    ``qr``
DR-7  serious  A lost TLAST lets one job swallow the next Start bit on both streams, sequence number    ``lost_tlast``, ``lost_packet``,
               job's packet, and every later job pairs    in the channel header and in the y start     ``input_buf``
               the wrong H and y.                         beat's TUSER.
DR-8  serious  Abort with every tag in use leaves stale   Abort flushes every unit, results carry a    ``abort_full``, ``rob``
               tags in the RE store and queues.           generation bit, completion waits for idle.
DR-9  minor    A reset of the block alone pairs stale     rst_n is the ARESETn of every interface.     ``reset_traffic``, ``job_proc``
               write data with a new address.
DR-10 minor    A long sink stall drops intake READY and   The time-out counts only cycles with READY   ``sink_stall``, ``input_buf``
               times out a healthy job.                   high and no beat offered.
DR-11 minor    Small groups in interference mode load     Interference throughput is measured and      ``target_intf_symbol`` reports the cycles
               every RE twice and leave no slack.         reported, not promised.                      of one 273-PRB symbol
DR-12 minor    Context state as a RAM macro puts a        Context and pipeline state are flops.        Synthesis report of the engine.
               synchronous read inside the 4-cycle loop.
R2-1  serious  A lost y packet shifts every later job's   The y start beat carries the job number in   ``lost_packet``
               y data by one job with good status.        TUSER. Older packets are dropped, a newer
                                                          one erases the current job and waits.
R2-2  serious  In interference mode an RE's LLRs depend   Only the vote window is searched with the    Every interference test under random
               on whether it was dispatched before or     extended alphabet; later REs are held until  backpressure, LLRs against the model,
               after the decision.                        the decision.                                which depends on RE positions only
R2-3  serious  Lmax applied to metrics not divided by σ²  Weights are r_kk²/σ², so metrics and Lmax    ``sigma_spread``
               clips each PRB at a different LLR.         are in LLR units on every PRB.
R2-4  serious  A tiny column next to a huge one saturates Every saturated QR or rotation value erases  ``tiny_column``, ``qr``, ``rotate``
               R̄ and gives confident wrong LLRs.          its group or RE (ERASE_NUMERIC).
R2-5  minor    An abort with no unreleased RE has no beat One beat with TKEEP = 0 and TLAST = 1 closes ``abort_closed``, ``packer``
               to carry TLAST.                            a packet that has sent beats.
R3-1  serious  A short y packet leaves zero samples in     A group leaves the input buffer only when    ``short_long``, ``input_buf``
               groups that are not erased.                its four samples are in, and a group with a
                                                          filler sample is erased whole.
R3-2  serious  A failed status write leaves the jobs      None yet: they are fetched again after the   Not covered; listed in the README.
               behind it to run a second time after the   restart, which the interface chapter now
               restart.                                   states. A retried status write is planned.
R3-3  serious  RING_BASE changed while a fetch is in      Ring registers change only with ENABLE = 0,  ``ring_change`` (legal moves between three
               flight sends a status to the new ring.     BUSY = 0 and RING_HEAD = RING_TAIL.          rings, with nothing in flight at the ports,
                                                                                                       fetches and statuses in the new ring only,
                                                                                                       RING_SIZE = 0), ``reg_meet``
                                                                                                       (RING_TAIL during a fetch)
R3-4  serious  A sender that finishes the channel packet  A channel FIFO lets the channel stream lead  ``input_buf`` (channel first per PRB, at
               before it starts the y packet stalls.      by two PRBs beyond the group whose samples   the channel lead, past the channel lead,
                                                          are awaited; both stream leads are exact in  sample lead, channel packet first), and
                                                          the interface chapter. A sender that holds   ``dsd_input_buf_checker`` in every test
                                                          its samples back for a longer channel packet (channel READY low past the lead and
                                                          still ends as INPUT_TIMEOUT, as specified.   high within it)
R3-5  serious  A job whose packet stalls for good holds   A time-out or a newer sequence number ends   ``input_timeout``, ``input_buf``
               the next job's input forever.              the job's input at once, and a second
                                                          expiry gives a drain up.
R3-6  serious  The thesis puts the desired layers in the  Settled: the desired layers take levels 0    Every interference test, against the
               first levels from the root; the plan puts  to NS-1 at the leaf side, which is the       model's level order (desired layers at
               them at the leaf.                          column order of the thesis's modified SQRD   levels 0 to NS-1)
                                                          (detection chapter, "Levels and grids").
R3-7  serious  The requirements abandon a branch whose    None: a path at or above d_ML + Lmax can     ``engine`` (pruned and unpruned runs)
               metric exceeds Lmax; the plan abandons at  only give an LLR at the clip, so the plan's
               d_ML + Lmax.                               rule never changes an LLR that the thesis
                                                          rule would keep.
R3-8  minor    The centre clamp to the grid understates   The clamp lies four spacings outside the     Model self-test (centres one to four
               an off-grid centre's metric.               edge points, so a centre outside the grid    spacings out at every modulation),
                                                          keeps its distance to them.                  ``engine``, ``ber``
R3-9  minor    ``perm`` is 0 for unused levels, so a      The reorder buffer only maps the NT levels   ``plain_random`` (NT 1 to 4), ``rob``
               naive inverse overwrites layer 0.          in use.
R3-10 minor    ``s2_cap_hit`` cannot be set while stage 1 None: re-runs in interference mode will      ``engine`` (tasks with a cap below
               and stage 2 keep to T1 and T2.             start stage 2 with less budget.              T1 + T2)
R3-11 minor    Several register requests that meet had    Added to the interface chapter.              ``reg_meet`` (every row but COUNTER_CTRL
               no stated outcome.                                                                      CLEAR, each meeting shown in the port
                                                                                                       trace), ``counters`` (CLEAR), ``job_proc``
                                                                                                       (ABORT at the last status acknowledge)
R4-1  serious  A 64-QAM level with r_kk² = 1.25σ²α²       The increment is computed as it stands,      Model self-test (levels just above the
               passes the ill-conditioning test and has   ((D·w) >> 7) plus the energy table, so it is limit at every modulation with centres
               c' = 5c, so c = (6, 0) gives c' = (30, 0). never negative. c' only orders the children, far out, every visit checked for a
               With c' clamped at four spacings the order and its range covers the largest factor that negative increment, and this case),
               puts (5, 1) ahead of the better (7, 7),    the test lets through.                       ``engine`` (the same level shapes against
               and an increment taken around c' gives the                                              the model, and a checker that no child
               child (7, 1) a negative value. Metrics                                                  metric falls below its parent)
               then fall along a path, and pruning and
               d_ML go wrong.
R4-2  serious  NS = 2, NI = 2, the second interferer's    The ill-conditioning erasure applies to      ``intf_zero_tiny`` (desired LLRs against
               column zero on some PRBs: the relative     desired levels only. A failing interferer    the model, no RE erased), ``intf_window``,
               test erases the whole group although the   level is dropped (symbol 0, no visits, no    ``qr`` (zero and tiny interferer columns)
               desired layers are at 20 dB, and without   energy term), its REs abstain from that
               the erasure the level factor is infinite.  interferer's vote, and it is counted.
R4-3  serious  An extended alphabet QPSK ∪ 16-QAM with    The energy term and the shifted centre are   Model self-test (the 16-QAM case, and
               the energy term per grid favours QPSK by   in symbol units, with E_max over the union   QPSK ∪ 16-QAM ∪ 64-QAM against exhaustive
               up to 0.8 LLR per interferer level, and    of the level's modulations, the same for     search), ``engine`` (every union),
               heads of the two grids compare in the      every candidate.                             ``target_classifier``, ``intf_two_sets``,
               wrong order. A shifted centre that mixes                                                ``intf_256_qpsk``
               grid and symbol units moves the first
               child (16-QAM, r_kk² = 2σ²α², c = 1.6: 1
               instead of 3).
R4-4  serious  With the channel stream a packet ahead,    None: both start beats already carry the job ``input_buf`` (abort with lead, lead
               job B's channel start beat is already      sequence number, so B's packets are older    time-out stale), ``lead_abort_stale``,
               taken while the y stream is still in job   than C's and are dropped as stale. The flush ``lead_timeout_stale``
               A. An abort drains A's y packet, and after also empties the channel FIFO, and the idle
               the restart with job C, B's late y packet  report waits for it. The same holds when A
               with its start bit could pass for C's      ends on a time-out instead of an abort.
               samples.
R5-1  serious  NS = NI = 2. A context's RE leaves a kept  A valid bit per kept sibling, cleared on     ``engine`` (stale-sibling, dropped-level,
               level-3 sibling of metric 0.9, and its     every load, resume and re-run and when the   NT = 2 after NT = 4, QPSK all-pass and
               next RE has interferer level 3 dropped.    sibling is visited, set only where the       R5-1 cases, four contexts filled with one
               After the first leaf the climb takes the   look-ahead found a next child, never at a    kind before the next, from a random
               stale sibling as known to pass: a visit at dropped level, the leaf or NT and above.     initial state), engine checker (a sibling
               a dropped level, a path metric 0.6 too     The climb reads valid entries only.          is read only while valid), model
               low and a false radius. A level whose last                                              self-test (look-ahead against the old
               child was visited, NT = 2 after NT = 4 and                                              rule), ``intf_zero_tiny``,
               unreset entries go wrong the same way.                                                  ``rand_init``
R5-2  minor    A 16-QAM leaf with r² = 100σ²: the child   Stage 1 returns the best leaf it visits, and Model self-test (the tie case of the
               order ties points 1 and 3 at a slightly    the detection chapter states the mismatch    detection chapter and the measured
               different centre than their metrics do, so and its measured size ("Order and value").   bound), ``engine`` (tie-region case),
               the look-ahead never visits the cheaper                                                 counter of counter paths below the
               leaf and an uncapped stage 1 no longer                                                  stage-1 metric in ``target_ber``
               returns the old result bit for bit.
R6-1  serious  64-QAM level, b_i = 4, w = 3, real centre  Stage 2 ranks each flip on its extrinsic     Top level: ``apri_basic``, which lists
               4.2: the path takes +3 only because L_A =  score, the distance plus the penalty change  cover point ``apri_sign_against_path``.
               100 on its middle bit agrees. Ranked on    less the flipped bit's own agreement, which  The directed case of ``engine`` and
               distance plus penalty, the flip of that    is the plain score when L_A = 0 (detection   ``llr`` and of the model self-test:
               bit (to +5) scores 97.6, fifth of six, and chapter, "Iterative detection").             planned.
               is not kept, so no counter path differs in
               that bit and the output is +32 where the
               extrinsic value is 97.6 - 100 = -2.4.
R6-2  serious  Two levels. Flipping the root bit moves    The extension takes the better by full       Top level: ``apri_basic``, which lists
               the leaf centre to -0.2 (w = 10) with L_A  metric of the nearest point and the a-priori cover point ``apri_point_taken``. The
               = 40 for +1. The greedy extension takes    point, which the two metric lanes evaluate   directed case of ``engine`` and of the
               the nearest point -1 at 6.4 + 40 = 46.4    in one slot. With L_A = 0 both are the       model self-test: planned.
               instead of +1 at 14.4, so the counter      nearest point.
               metric is 32 too high and a true extrinsic
               value of 5 leaves at the clip.
R6-3  serious  The requirements' sign invariant fails on  Not taken as proposed, because the decoder   The top-level checker, bound into every
               an extrinsic byte (R6-1 leaves -2.4        cannot take its own prior out of an L_D that test: L_D towards the ``best_label`` bit
               against a positive path bit), and the      is already clipped (32 - 100 = -68). The     (priors) or the stage-1 bit, every
               checker's magnitude 1 to the clip fails on sign invariant is checked on L_D inside the  iterative byte formed again from Δ, L_A
               an extrinsic value that rounds to 0.       LLR unit for every job, the clip and the     and the job's Lmax, and the clip and
               Delivering L_D instead was proposed.       magnitude on every output byte, and plain    magnitude on every byte; ``llr``.
                                                          jobs keep the sign check on the output
                                                          (interface chapter, "Iterative jobs").
R6-4  minor    RE capped at T1, a counter path 0.2 below  A non-erased L_E that rounds to 0 leaves as  ``apri_zero``: every byte 0 at an SNR
               d, every L_A = 0: a plain job sends ±1,    magnitude 1 with the sign of L_D.            that forces cap hits, byte for byte and
               while an iterative job would send 0 with                                                status against the same plain job; cover
               TUSER clear, so zero priors would not                                                   point ``apri_round_to_one``.
               reproduce the plain result.
R6-5  serious  Descriptor 10 has APRI set and b_3 = 9.    A FIELD_ERROR job with APRI set drains its   ``apri_field_error`` (a malformed
               Only its channel and sample packets are    a-priori packet. A stale a-priori packet, or iterative job and valid ones behind it),
               drained, so its a-priori packet stays at   one that arrives while a plain job takes     ``apri_stray`` (stray packets during
               the head of the stream, job 11 sees        input, is dropped and counted in             plain jobs, numbered SEQ, SEQ + 1 and
               sequence number 10 and is erased as        APRI_DROPPED_PACKETS and affects no job,     stale), ``apri_stale_age``, ``fuzz``
               FRAMING_ERROR, and the fault runs down an  while one numbered SEQ + 1 waits for the     (strays numbered SEQ or stale during
               iterative ring. A stray a-priori packet    next job.                                    plain jobs, APRI_SCALE = 0).
               during a plain job, taken as stale with
               erasures, would erase that plain job.
R6-6  minor    An a-priori byte of -128 is legal on the   -128 is taken as -127 and counted in         ``apri_clamp`` (-128 at every position of
               stream. An 8-bit absolute value wraps it   APRI_CLAMPED_BYTES.                          a beat and past the last LLR, against the
               to a negative penalty, which breaks A ≥ 0,                                              model and the counter), ``fuzz`` (bytes
               on which the climb on bounds relies.                                                    of -128 in a quarter of iterative jobs).
R7-1  serious  Job 5's sample packet is lost and job 6 is A start beat numbered SEQ + 1 to SEQ + W     ``lost_lead_full`` (samples lost with the
               in the table. Job 5's channel packet fills that the running job meets before its own    channel lead full, and the channel lost
               the lead, so channel READY is low, and job packet ends the job as FRAMING_ERROR,        with the y FIFO full, the next job's
               6's sample start beat is held with sample  without the time-out (interface chapter,     input within the chapter's bound),
               READY low. If no cycle counts toward the   "Input packets and jobs"). Job 5 ends and    ``lost_run``, ``input_buf``, model
               time-out, the block hangs.                 job 6 takes its packets. The same holds on   self-test. On the a-priori stream:
                                                          the a-priori stream.                         ``apri_lost_packet``.
R7-2  serious  INPUT_TIMEOUT 4,096, one-symbol jobs of    Dropped beats count as idle, but each stream ``timeout_tail`` (exactly this case, the
               273 PRBs. Job J's samples pause 5,000      keeps a drain allowance of the beats that a  late beats one every other cycle for
               cycles and J times out. If J's remaining   job ended early still owed, and dropped      longer than INPUT_TIMEOUT, the next jobs
               2,276 beats, dropped, count as idle for    beats within it neither count nor restart    OK), ``lost_run``, ``fuzz`` (lost runs),
               job J + 1, it times out behind them, and   the count (interface chapter, "Input packets ``input_buf``, model self-test (the
               so on down the ring.                       and jobs").                                  chapter's example cycle by cycle).
R7-3  serious  Job 5 iterative, job 6 plain, job 7        Sequence window W = 8: SEQ + 1 to SEQ + W is ``apri_plain_mix`` (1 to W - 1 plain jobs
               iterative, the a-priori packets of 5 and 7 held and ends a running job that still needs between two iterative ones, the a-priori
               back to back. The start beat of 7 arrives  its packet on that stream as FRAMING_ERROR.  packets sent from the start),
               while SEQ = 5, is neither SEQ nor SEQ + 1, On the a-priori stream a plain job goes on   ``apri_lost_packet`` (1, W - 1, W and W +
               and is dropped as stale, so job 7 fails    holding it, and only the plain job's own     1 a-priori packets lost in a row),
               although the host did everything right.    number belongs to no job. The window also    ``apri_stale_age`` (ages 1 to 65,528),
                                                          recovers up to W lost packets in a row on    model self-test (``apri_jobs``). The
                                                          any stream.                                  window on the other streams: ``lost_run``,
                                                                                                       ``stale_age``, ``seq_next``, ``fuzz``.
R7-4  serious  Stage 1 stops at its cap with the path bit For an RE with priors, L_D = μ - ν against a Model self-test (R7-4's two levels with
               0 at d = 50, L_A = -12, and stage 2        same-bit minimum ν that starts at d, not     exactly these values under every setting
               finishes a path with bit 1 at 35. The      clamped, and stage 1 starts with a greedy    of the rules, random tasks against a
               clamp max(μ - d, 0) gives L_D = 0 and L_E  start path whose visits lie beside S1        second implementation with the sign
               = +12, confident against the prior and the (detection chapter, "Start path" and "Stage  check), ``make apri-measure`` (I_E
               better path, where max-log over the paths  2 with a-priori values"). L_D's sign is that table). Engine, LLR unit and top-level
               found gives -3. Every bit where the better of the lowest-metric path of both stages.    cases: ``engine`` (``review_r7_4``, the
               path differs keeps this error, which grows REs without priors keep the clamp.           same values in RTL), ``llr``,
               with \|L_A\|.                                                                           ``apri_basic``.
R7-5  minor    A front end that sends job J + 1's channel Not taken: the two streams must be driven     The existing lead tests (``lead_ahead``,
               header before J's last sample beats is     independently (interface chapter, "Input     ``lead_bound``, ``lead_past``).
               stuck at the job boundary, because the     packets and jobs"), and the end of the lead
               channel lead does not reach into the next  at the job boundary stays a listed
               job.                                       limitation.
R8-1  serious  Job 9's descriptor says NR = 4 and the     Each stream's start beat carries the         ``nr8_mismatch`` (the NR bit wrong on the
               front end sends NR = 8 (1 symbol, 2 PRBs). sender's NR (sample tuser[17], channel       channel stream alone, the sample stream
               SEQ matches, so groups leave: block group  header bit 33), checked beside SEQ. A        alone and both, in both directions, every
               1 is rows 4 to 7 of matrix 0, block RE 1   mismatch erases every RE of the job before   RE erased with NR_MISMATCH and the next
               is antennas 4 to 7 of RE 0, and the REs    any group leaves, with status NR_MISMATCH,   job OK), ``nr8_ring_mix``, ``input_buf``,
               leave with confident LLRs, flagged only by and the packets drain (interface chapter,    ``job_proc``, model self-test, ``fuzz``.
               LENGTH_ERROR on the job. A mismatch on the "Input packets and jobs").
               sample stream alone shows only at TLAST.
R8-2  serious  Job 5 at NR = 8 with 12 REs: the sender    An RE enters the y FIFO whole, one wide      ``nr8_cut_start``, ``nr8_cut_tlast``,
               sends 13 beats, then job 6's start beat.   entry of eight antennas. A cut between an    ``nr8_cut_timeout``, ``nr8_cut_abort``
               With two narrow FIFO entries per RE, RE    RE's two beats discards the taken first      and ``nr8_cut_reset`` (each cut between
               6's first half sits in the y FIFO, fillers beat, and fillers are whole REs. The         an RE's two beats, followed by a job
               leave 25 entries for 24 reads, and job 6   rotation's checker asserts that every RE it  checked bit for bit), ``input_buf``, the
               and every later job read each RE one beat  takes is whole.                              rotation checker's assertion, ``fuzz``.
               late with status OK. TLAST after an odd
               beat count, or a time-out between the two
               beats, does the same.
R8-3  serious  Iterative NR = 8 job, n = 24: if the       The a-priori record pairs with its RE and is ``nr8_apri`` (iterative jobs at NR = 8
               a-priori record is taken in the handshake  taken once per RE, so the record FIFO sees   with backpressure on all three inputs,
               of each sample beat, RE k takes records 2k one push per RE at either NR.                against the model), ``input_apri``,
               and 2k + 1, the record FIFO fills after                                                 ``fuzz``.
               four REs, and the second half of the REs
               is erased while the first half carry wrong
               priors with status OK.
R8-4  serious  The NR = 8 slot as one job has 78,624      Every beat count is 17 bits, enough for the  ``nr8_long`` (a 14-symbol, 273-PRB job at
               sample and 81,900 channel beats, a         largest NR = 8 job that the descriptor       NR = 8), ``target_slot_nr8`` (the slot as
               14-symbol job 91,728 and 95,550. A 16-bit  allows.                                      one job), ``input_buf``.
               expected length, remaining count or lead
               beat number wraps, and the channel packet
               is judged long on a legal job.
R8-5  minor    NR code invalid, packets sent at NR = 8 (2 A job rejected for its NR code takes its     ``nr8_invalid_drain`` (exactly this case,
               x 273 PRBs, 13,104 sample beats), a time-  lengths at NR = 8 (interface chapter,        the next job OK), ``job_proc``, model
               out cuts the drain after 1,000 beats. If   "Descriptor layout").                        self-test.
               NR is taken as 4, the allowance covers
               5,552 of 12,104 late beats, the rest count
               as idle for the next job, and it times out
               at INPUT_TIMEOUT = 4,096.
R9-1  serious  One job, abort written as CTRL = 0x3 after The job processor reports aborting until the ``abort_poll`` (16 aborts, k = 5 to 40,
               5 to 40 sample beats, CTRL read every      cycle in which the register file clears      every read checked against irq),
               cycle. The read accepted in the cycle      ENABLE and sets ABORT_DONE, so the three     ``job_proc``.
               after the abort ends returns ABORT 0 and   change at one edge. The checkers assert it.
               ENABLE 1, and ABORT_DONE still 0. A driver
               that waits for ABORT = 0 takes the ring to
               be running.
R9-2  minor    A descriptor read ends with SLVERR.        HALTED is set from the registered bus-error  ``bus_error_poll`` (SLVERR and DECERR,
               STATUS.HALTED reads 1 a cycle before       event, in the same cycle as the ENABLE clear with the table empty and with a job),
               ENABLE reads 0 and BUS_ERROR reads 1.      and BUS_ERROR.                               ``job_proc``.
R9-3  serious  Unit layouts each take 1,000 ps of input   Per-signal port budgets with D + W + R =     ``make pnr``, ``make pnr-report`` (23
               and output delay. A driver may use 2,075   3,075 ps and a wire allowance, one table for layouts under the budgets),
               ps to its port and the receiver another    synthesis and layout, and one earliest       ``make pnr-ports``, ``llr``.
               2,075 ps, 4,150 ps against a 3,075 ps      change for hold. The LLR unit's readies come
               window, and both layouts pass. The LLR     from flops.
               unit's ready follows the engines' valids,
               a round trip no layout times.
===== ======== ========================================== ============================================ =========================================
