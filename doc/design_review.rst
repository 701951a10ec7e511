Design review
=============

The architecture plan was reviewed before design work started, by reviewers
who had only the requirements and the plan. Each row below is a fault that
was shown with a concrete case, together with the fix taken into the
specification and the test or run that covers it. Later reviews of the plan,
of changes to fth_llr and of PBCH combining follow in their own tables. Test
names are those of the testbenches today, except in the PBCH review, whose
tests are planned, and each make target is that of the group or unit test
that runs the case. Where a test does not reach the exact case of the
review, the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - A double error, watchdog expiry or descriptor SLVERR early in a long
       batch posts its error only when the batch ends, 13,600 to 20,000
       cycles later.
     - high
     - Statuses carry the ring index and phase and post in completion order.
       An AXI error fails its job. A memory error or watchdog expiry fails
       only its hypothesis, whose record, log entry and interrupt post
       within 2,000 cycles while the batch runs on.
     - ``ras_mem_flips``, ``ras_watchdog`` and ``ras_axi_errors``
       (``make test-top_ras``) measure each error from injection to posting
       against 2,000 cycles in batches of at most eight hypotheses and
       check the next job against the model, with 294 cycles at most on
       seed 1. ``ras_long_batch`` of the same target runs the failing case
       in a batch of 64 hypotheses of A = 140 at AL 8 and 16. A bit-memory
       double error and a watchdog expiry on hypothesis 0 post after 596
       and 11 cycles, and SLVERR on the next batch's descriptor read
       posts that batch's status after 17 cycles, each more than 8,000
       cycles before the long batch's status. The other hypotheses equal
       the model and the next job passes. All pass.
   * - 2
     - A batch that fails validation or its candidate-table read while its
       LLRs stream either stalls the port or lends its LLRs to the next
       batch.
     - high
     - Beats carry the batch sequence number, and every batch that closes
       early has its beats dropped (see also B2).
     - ``illegal`` and ``decerr`` (``make test-top_main``) stream each
       failed batch and follow it with a good one. Pass.
   * - 3
     - A hung frame fails the other frame of the same engine, which saw no
       fault.
     - medium
     - Only the expired frame fails. The other frame's hypothesis is
       dispatched again after the restart.
     - ``ras_watchdog`` (``make test-top_ras``) starves batch A's frame
       while batch B waits in the other frame, and checks B against the
       model. ``restart`` of ``make test-engine``. Pass.
   * - 4
     - A failed status write leaves the old status in its slot, so software
       misreads it or every later status is off by one.
     - medium
     - Statuses carry the ring index and phase. The producer index advances
       and the status enters the error log.
     - Failed-status phase of ``make test-dma``. ``ras_axi_errors``
       (``make test-top_ras``) gives SLVERR and DECERR on a status write,
       then checks the log entry and the next job. Pass.
   * - 5
     - The plan both held PREADY low during the scrub and accepted APB in the
       first cycle after reset.
     - low
     - PREADY is low only during reset. Doorbells written during the scrub
       are kept.
     - First-cycle access of ``make test-csr``. ``reset``
       (``make test-top_reset``) and ``ras_reset`` (``make test-top_ras``)
       read in the first cycle after reset and ring a doorbell during the
       scrub. Pass.
   * - 6
     - With two open batches, a result for hypothesis 1 cannot be placed and
       overwrites the older batch's record.
     - high
     - Dispatch, results and flushes carry the batch slot, and fth_srch keeps
       per-slot state.
     - ``overlap`` (``make test-top_main``) runs two batches back to back,
       then again with a deadline on the older one, and the scoreboard
       fails any missing, repeated or stray record. The first run also
       fails unless a hypothesis is dispatched while a hypothesis of the
       other batch slot has yet to return its result. Passes, with 7 such
       dispatches on seed 1.
   * - 7
     - When four paths keep both children and four die, the next write needs
       eight allocations from four free slots.
     - high
     - The lowest-index path sharing a slot keeps it, and the other k - 1
       allocate.
     - ``make formal`` proves slot ownership, free-list sufficiency and no
       read of a released slot at L = 4 and N = 16 by k-induction. The same
       properties run as SVA in ``make test-engine_proof``. ``pair_split``
       of ``make test-engine`` and the all-pairs phase of
       ``make test-path``. Pass.
   * - 8
     - A hypothesis on a busy engine's second frame takes about 1,300
       cycles, and sibling loads queue on one bank port.
     - medium
     - The 900-cycle target applies to an idle engine. Dispatch prefers idle
       engines and loads run four at once. Each load port now reads for
       itself (see D3).
     - ``latency`` of ``make test-engine`` and ``perf_latency`` of
       ``make test-top_perf`` check the idle engine against 900 cycles
       (872 and 876). ``perf_engine_bound`` of ``make test-top_perf``
       reports the loaded latency with no limit.
   * - 9
     - Four engines near the leaves need about one instruction per cycle
       each from a one-port store.
     - medium
     - Wide store words and a prefetch FIFO per frame.
     - The rate phase of ``make test-frz`` and ``perf_supply`` of
       ``make test-top_perf`` measure the supply (7.9 % of frame cycles
       stalled in the engine-bound run). Neither has a limit, because none
       is stated.
   * - 10
     - The latency budget was miscounted (split steps, leaf reads, fill).
     - high
     - Leaf work during the producing F or G, folded Comb, a two-cycle
       split loop. A cycle model came before the engine RTL. PE regrouping
       while few paths live is not built, because the target is met
       without it.
     - ``make cycles`` models 872 cycles for the worst code, and
       ``latency`` of ``make test-engine`` measures 872.
   * - 11
     - One wide RAM per frame and stage costs about seven times the macro
       area of its data.
     - medium
     - Stages 7 and 8 are wide macros shared by an engine's two frames, and
       stages 0 to 6 are flops.
     - ``make synth DESIGN=fth_pe_wide_mem``: the stage 7 and 8 banks of
       one engine in 16 macros, 27,083 um2 before placement.
   * - 12
     - Pruning failed paths lets the list refill with CRC-valid paths, so
       noise almost always passes.
     - high
     - A failing path is flagged and keeps its metric. The frame stops when
       every path is flagged.
     - The every-path-fails phase of ``make test-crc``, ``early_stop`` and
       ``threshold`` of ``make test-engine``. ``make accuracy`` reports 2
       of 1,000,000 noise-only hypotheses as a DCI at the shipped
       thresholds.
   * - 13
     - At AL 16 most beats are read-modify-writes on a one-port bank, giving
       0.59 beats per cycle.
     - medium
     - Repeated LLRs are summed in a staging accumulator, so each bank word
       is written once.
     - The rate phase of ``make test-llr`` (one beat per cycle at every
       level, four engines loading) and ``ingest_rate`` of
       ``make test-top_main``. Pass.
   * - 14
     - A batch can use 20 (AL, size) pairs, which looked like 20 programs.
     - note
     - AL 8 and AL 16 share a frozen set, so at most 16 programs are
       distinct and the program store has 16 slots.
     - The sweep phase of ``make test-frz`` checks that AL 16 takes the
       slot of AL 8. ``perf_mixed`` of ``make test-top_perf`` compiles 16
       programs from a cold store in one batch. Pass.

Second review
-------------

The plan was reviewed a second time, later, by reading it against the
requirements.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - B1
     - The plan's latency rows sum to 918 cycles, not 842, above the
       900-cycle target.
     - high
     - A cycle model of the real instruction lists set the budget before the
       engine RTL. The bit memory is split into even and odd leaves for a
       two-leaf traceback, and R0 metric updates overlap the next operation
       (design notes, "Latency budget").
     - ``latency`` of ``make test-engine``: 872 cycles for N = 512,
       K = 164. ``make cycles`` gives the same figure.
   * - B2
     - With a 2-bit tag, batches 4 to 7 failing and batch 8 being accepted,
       batch 4's late LLRs are stored as batch 8's candidates.
     - high
     - TUSER carries a 16-bit batch sequence number, and beats behind the
       ingest pointer are dropped (interface specification, "LLR
       ingest").
     - The sequence phase of ``make test-llr`` and ``late_llrs`` of
       ``make test-top_main``. Pass.
   * - B3
     - After isolated watchdog expiries quarantine all four engines, ready
       hypotheses never dispatch and the batch never completes.
     - high
     - The last working engine is never quarantined, and restart counts
       clear after GOOD_CLEAR good decodes (interface specification,
       "Errors").
     - ``ras_quarantine`` of ``make test-top_ras`` and the quarantine,
       last-engine and GOOD_CLEAR cases of ``make test-ras``. Pass.
   * - B4
     - With the error log full, a failed status write is lost from both the
       ring and the log.
     - medium
     - The failed status waits in a holding register and later statuses wait
       behind it (interface specification, "Statuses and ordering").
     - The log-full case of ``make test-csr`` and the failed-status phase
       of ``make test-dma``, which holds a failed status with the log full.
       Pass.

Review of the bank split
------------------------

The LLR banks were later split by word parity into two one-port halves, so
that the drain of the staging accumulator and the engine loads no longer took
turns on one port. This change was reviewed from the design notes alone by a
reviewer who had no part in it. The arbitration held in every case worked
(drain queue depth, write and read waits, the bank handover, an abort with
words queued, a reset in mid-operation, an uncorrectable error in either
half). The faults below were shown. The halves have since been replaced by
sub-banks (next section).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - C1
     - Two idle engines take hypotheses of two AL 8 candidates of one bank
       on consecutive cycles. The bank gives one load read a cycle, so the
       first load ends after about 71 cycles instead of 40, and on top of
       the 879 cycles of ``perf_latency`` the result passes 900. With four
       engines on four candidates a load takes about 136 cycles. This was
       already so before the split.
     - high
     - Each bank is now eight one-macro sub-banks, and each load port reads
       ahead from a window of eight words (design notes, "Loads"). fth_srch
       has a result register per engine, and the older frame of an engine
       has the macros and fth_path first (design notes, "Older frame
       first"). The cost is engine-bound throughput, which is a known issue
       of the release.
     - The four-loads phase of ``make test-llr``, idle and while the bank
       fills. ``older_latency`` of ``make test-engine`` (872 to 879
       cycles). ``perf_load_contention`` of ``make test-top_load`` (876 to
       882 cycles). Pass.
   * - C2
     - A batch in falling level order (AL 16, then AL 1, then another
       candidate) stalls ingest for up to 25 cycles while the AL 16
       candidate drains from the accumulator. This was already so before
       the split.
     - medium
     - A beat that no later beat of its candidate adds to writes its word,
       or the sum, straight to the bank, so nothing is left to drain
       (design notes, "Storage").
     - The level-order phase of ``make test-llr`` and ``ingest_levels`` of
       ``make test-top_main``. Pass, one beat per cycle.
   * - C3
     - The notes gave four sibling loads one cycle apart as 40 cycles each,
       which the stated rules cannot give.
     - low
     - With the sub-banks each load port reads for itself, and the notes
       give 37 cycles at most.
     - The load-alone phase of ``make test-llr`` checks four sibling loads
       against a lone load. Passes, 37 cycles at most.
   * - C4
     - The notes gave the new bank macros as about 3 % of fth_top, which is
       their growth, not their share.
     - low
     - Corrected in the notes.
     - ``make synth DESIGN=fth_llr``.
   * - C5
     - The rule for two queued words leaves open what a load that wants the
       half of the second word does. One reading gives a load three waits
       in a row, not two.
     - low
     - None in the notes of the halves. The sub-banks removed the drain
       queue and its rule, so the case no longer arises.
     - None needed. No assertion bounds the waits of a load (see D1).

Review of the sub-banks
-----------------------

The fix of C1 and C2 was reviewed from the design notes and the RTL of
fth_llr by a reviewer who had no part in it, with a cycle model of the read
allocation. Four loads and an AL 16 ingest in one bank never collide, a load
never reads a word before its candidate ends, a close in mid-candidate lets
no late write land after the release, and ingest never waits. One case was
left open and has since been checked: a close in the cycle of the beat that
ends the same batch let the end walk send CAND_LLR_ERROR events after the
close, and CNT_LLR_ERR counted those candidates. The end walk now sends no
event once its bank is closed, and the interface specification says what
CNT_LLR_ERR counts. ``ras_close_walk`` of ``make test-top_ras`` moves
SRCH_ABORT and the deadline across that beat and passes.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - D1
     - Four loads of four AL 16 candidates of one bank are asked by ports 0,
       3, 1 and 2 at cycles 6, 6, 7 and 10, while an AL 4 and then an AL 1
       candidate of the same batch stream into that bank with idle cycles.
       The writes take the sub-banks that the four windows want, and one
       load ends after 48 cycles. No bound had been derived. The top level
       still holds (879 - 40 + 48 = 887 cycles).
     - medium
     - Not closed by a bound. The read order puts the latest load first
       (design notes, "Load time bound"), so a load that loses reads moves
       up the order, and the worst load found is 43 cycles. No bound is
       derived from the RTL, so the allocation is not shown to meet the 61
       cycles that the latency budget of the top level leaves
       (900 - 879 + 40), and the case stays open as a known issue of the
       release. ``a_load_bound`` holds every load to 61 cycles in every
       simulation, a budget and not a bound.
     - The write-clash phase and turn-order phase of ``make test-llr``,
       42 cycles at most each, and its random four-load phase, all passing
       on seeds 1 to 8. ``a_load_bound`` in every simulation.
       ``perf_load_contention`` of ``make test-top_load``.
   * - D2
     - The notes said that an uncorrectable error in a bank word can touch
       four beats at N = 128. At most three beats take from one word (two
       at N = 256).
     - low
     - Corrected in the notes.
     - The bit-flip phase of ``make test-llr`` predicts the error beats
       from the model. Passes.
   * - D3
     - At N = 128 and 256 a load reads some bank words twice, and siblings
       no longer share reads, so one double flip in a word that four
       siblings load adds 8 to CNT_UNC_LLR. A model written from the
       interface would expect 1.
     - low
     - The interface specification now says that the counters count reads.
     - ``ras_llr_reads`` of ``make test-top_ras``. Passes, CNT_UNC_LLR +8.
       The interface does not say which words are read twice, so the test
       holds the count between one and two per sibling load.

Review of PBCH combining
------------------------

PBCH combining, the first later feature, changes the architecture and was
reviewed twice, each time by a reviewer who had no part in it. The first round
took the PBCH section of the plan with only the requirements and the plan
(rows P1 to P5). The second took the specification written from the fixed
plan, "PBCH combining", and worked concrete cases through it against the
interface specification and the design notes (rows Q1 to Q9). The second round
also listed statements that could be read two ways, and each of them has been
made definite in the specification. It found that a PBCH descriptor waiting in
ring order cannot deadlock the intake, and its recount of the other budgets
agreed with the specification.

The feature is not built. Each test below is a planned case of ``make
test-top_pbch``, a planned group of top-level tests, except ``perf_pbch``,
which is planned for ``make test-top_perf``. None of them is written yet.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - P1
     - Job A brings a new burst into slot 3 while job B, validated just after
       A was accepted, combines slot 3 as its newest burst. B reads the old
       burst, or half of each, and no error is raised.
     - high
     - At most one PBCH job is active, and the next is validated only once
       the first has handed over its status. Q1 tightens when a job becomes
       active.
     - ``pbch_store_order``, planned and not yet written: two PBCH jobs back
       to back over the same slots with a PDCCH batch between, each checked
       against the model.
   * - P2
     - A host abort, a deadline or a store error 50 cycles into combining
       posts the status and hands the bank to the next PDCCH batch while the
       combiner still writes candidates into it.
     - high
     - The mask generator and the combiner are running work of the job. They
       stop at a word boundary, and the status and the bank release wait for
       them (PBCH combining, "Aborts and errors").
     - ``pbch_stop_combine``, planned and not yet written: each of the three
       stops during combining, followed by a PDCCH batch on the same bank,
       checked against the model.
   * - P3
     - An abort during the write of a new burst, or a staging error in it,
       leaves its slot torn, or wrong with fresh check bits, and still valid.
     - medium
     - The slot's valid bit clears when the job starts and is set only at a
       clean end of the burst. NEW_STORED in the status tells whether the
       burst was stored.
     - ``pbch_torn_burst``, planned and not yet written: an abort in the
       middle of the burst and a staging error, each followed by a job that
       names the slot and must be illegal.
   * - P4
     - At L_max = 8 the half-frame bit is not known before decoding, so a
       check against a guessed bit rejects a correct decode, and with SSBs
       every 5 ms the frame distance itself depends on it.
     - medium
     - Distances are given in half-frames, and a hypothesis is the newest
       burst's position in its TTI in half-frames (0 to 15).
     - ``pbch_half_frame``, planned and not yet written: combining of SSBs
       every 5 ms and every 20 ms, with the half-frame bit 0 and 1.
   * - P5
     - The new burst landed as candidate 0, was dispatchable at its TLAST,
       and was later overwritten by the combined candidate of hypothesis 0.
     - medium
     - The new burst lands only in the store, and a PBCH hypothesis is ready
       only when the combiner has written its candidate.
     - ``pbch_raw_burst``, planned and not yet written: a job with
       hypothesis 0 selected, checked against the model.
   * - Q1
     - PDCCH batches hold both slots while the legal PBCH job C waits for
       one. Job D, which names C's NEW_SLOT as an older burst, is judged
       against the store before C starts, and later combines that slot while
       C's burst is written into it or after the burst failed.
     - high
     - A PBCH job is active from its legal verdict, and the verdict on a
       KIND 1 descriptor, with its store checks, waits while one is active
       (PBCH combining, "Ordering").
     - ``pbch_staged_verdict``, planned and not yet written: the case above
       with C's burst stored and with it failed, checking D's status,
       SLOT_VALID and records against the model.
   * - Q2
     - Under CAND_ET the first CRC pass of a single-burst job of 16
       hypotheses skipped the undispatched ones before the timing compare
       made it HYP_TIMING. The right ``p`` was skipped and the job detected
       nothing.
     - high
     - For PBCH the look-up takes the outcome after the timing compare, when
       the record's write request is first offered, and only HYP_DETECTED
       skips.
     - ``pbch_cand_et_timing``, planned and not yet written: that job with
       the right ``p`` at 9 and hypotheses waiting for engines, expecting
       one detection, for ``p`` = 9.
   * - Q3
     - A store error in word 0 to 3 of hypothesis ``h`` was reported before
       the event of hypothesis ``h`` - 1, which then never became ready, so
       the batch slot never resolved and no status posted.
     - high
     - ``o_fail_valid`` comes six cycles after the failing read, after the
       event of every hypothesis read in full before it, and names the
       hypothesis of that read (PBCH combining, "fth_pbch").
     - ``pbch_store_error_edge``, planned and not yet written: double flips
       through the backdoor in words 0 to 4 of hypotheses above 0. The
       status must post, hypothesis ``h`` - 1 must decode and ``h`` on must
       fail.
   * - Q4
     - A job without a new burst went to fth_llr as not bound, so it never
       got an end event and its slot was never released. Two such jobs stop
       the search path.
     - high
     - Every PBCH job is bound in fth_llr. One without a burst ends its
       ingest at the head of the outcome queue and gets its end event, and
       its bank is released as any other.
     - ``pbch_redecode_release``, planned and not yet written: three jobs
       without a new burst in a row and then a PDCCH batch, each status
       posted and both slots used again.
   * - Q5
     - Both the TLAST of candidate 0 and the burst outcome three cycles later
       ended ingest. A next batch sent without a gap moved the pointer twice
       and lost its beats, and a stray beat in between was logged or not
       depending on its timing.
     - medium
     - Ingest of a PBCH job ends once, at the first of the end of candidate
       0 (whole or malformed), an ahead beat and a close. Later beats of the
       job are dropped without a log entry (PBCH combining, "The new
       burst").
     - ``pbch_ingest_end``, planned and not yet written: a PDCCH batch right
       behind the burst, then stray beats of candidate 1 and a repeat of
       candidate 0, with counters, log and both batches checked.
   * - Q6
     - A deadline or abort during expansion stops the slot before the job
       starts in fth_pbch, and the specification said neither whether the
       combiner then runs on a stopped slot nor how the job ends.
     - medium
     - The job starts for every slot when fth_llr takes its bound outcome,
       with the stop in the same cycle when the slot stopped earlier. The
       start clears NEW_SLOT, and an owed burst ends as closed.
     - ``pbch_early_stop``, planned and not yet written: DEADLINE of 1 and
       SRCH_ABORT right after acceptance, with and without a new burst,
       checking the status, NEW_STORED, SLOT_VALID and the next batch on the
       bank.
   * - Q7
     - The scrambling masks were held only until fth_pbch finished its part,
       while records of a 16-hypothesis job are written up to about 1,800
       cycles later with a payload that needs them.
     - medium
     - fth_srch copies the masks into the slot when ``o_scramble_valid``
       pulses, once per job.
     - ``pbch_late_records``, planned and not yet written: a 16-hypothesis
       job on one enabled engine, so that most records come long after
       combining, with every payload checked against the model.
   * - Q8
     - HYP_TIMING (10) lies above HYP_ABORTED, so the error rule of fth_srch
       counts it, and a job with one detection and 15 timing mismatches
       ends with JOB_HYP_ERRORS.
     - low
     - Error outcomes are codes 5 to 9, and the rule of fth_srch is changed
       to match.
     - ``pbch_timing_count``, planned and not yet written: that job,
       expecting JOB_OK and an error count of 0.
   * - Q9
     - The budget compared hypothesis order with a word-major order of 512
       writes, but word-major writes ``32 H`` words, so in the target case
       both orders post at the same cycle.
     - low
     - Budget recomputed. Hypothesis order is kept because the
       16-hypothesis job posts about 370 cycles sooner (PBCH combining,
       "Cycle budget").
     - ``perf_pbch``, planned and not yet written: the four-burst target case
       and the 16-hypothesis job, measured against 5,000 cycles.
