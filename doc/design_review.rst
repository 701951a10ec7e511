Design review
=============

The architecture plan was reviewed before design work started, by reviewers
who had only the requirements and the plan. Each row below is a fault that
was shown with a concrete case, together with the fix taken into the
specification and the test or run that covers it. Later reviews of the plan
and of changes to fth_llr follow in their own tables. Test names are those
of the testbenches today, and each make target is that of the group or unit
test that runs the case. Where a test does not reach the exact case of the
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
     - Not fixed in the RTL. The read turn and the write rules bound a
       load of an AL 8 or AL 16 candidate to 137 cycles (design notes,
       "Load time bound"), above the 61 cycles that the top-level latency
       budget leaves (900 - 879 + 40), so the case stays open and is a
       known issue of the release. Read priority by load age bounds only
       the oldest load, and a bounded proof did not reach a useful depth.
     - The write-clash phase (48 cycles at most), turn-order phase (45) and
       random four-load phase of ``make test-llr``, which hold every load
       to 61 cycles, a budget and not a bound. ``perf_load_contention`` of
       ``make test-top_load``. Pass on seeds 1 to 8.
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
