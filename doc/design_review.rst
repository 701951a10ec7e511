Design review
=============

The architecture plan was reviewed before design work started, and again
later by reading the plan against the requirements. Each row is a fault that
was shown with a concrete case, the fix taken into the specification, and the
test or run that covers it. A covering test marked "not yet written" does not
exist in the repository yet.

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
       A memory error or watchdog expiry fails only its hypothesis, whose
       record, log entry and interrupt post within 2,000 cycles.
     - ``tb_top`` tests ``ras_mem_flips``, ``ras_watchdog`` and
       ``ras_axi_errors`` (``make test-top_ras``): pass on seeds 1 to 3,
       every error posted within 388 cycles (387 on seed 1).
   * - 2
     - A batch that fails validation or its candidate-table read while its
       LLRs stream either stalls the port or lends its LLRs to the next
       batch.
     - high
     - Beats carry the batch sequence number and every batch that closes
       early has its beats dropped (see also row B2).
     - ``tb_top`` tests ``illegal`` and ``decerr``: pass.
   * - 3
     - A hung frame fails the other frame of the same engine, which saw no
       fault.
     - medium
     - Only the expired frame fails. The other frame's hypothesis is
       dispatched again after the restart.
     - ``tb_top`` test ``ras_watchdog`` and the ``restart`` test of
       ``tb_engine``: pass.
   * - 4
     - A failed status write leaves the old status in its slot, so software
       misreads it or every later status is off by one.
     - medium
     - Statuses carry the ring index and phase. The producer index advances
       and the status enters the error log.
     - ``tb_dma`` failed status write case; ``tb_top`` test
       ``ras_axi_errors``: passes.
   * - 5
     - The plan both held PREADY low during the scrub and accepted APB in the
       first cycle after reset.
     - low
     - PREADY is low only during reset. Doorbells written during the scrub
       are kept.
     - ``tb_csr`` first-cycle access: passes. ``tb_top`` tests ``reset`` and
       ``ras_reset``: pass, with SCRUB_BUSY set for 2,048 cycles.
   * - 6
     - With two open batches, a result for hypothesis 1 cannot be placed and
       overwrites the older batch's record.
     - high
     - Dispatch, results and flushes carry the batch slot, and fth_srch keeps
       per-slot state.
     - ``tb_top`` test ``overlap``: passes.
   * - 7
     - When four paths keep both children and four die, the next write needs
       eight allocations from four free slots.
     - high
     - The lowest-index path sharing a slot keeps it, and the other k - 1
       allocate.
     - Pointer and slot SVA in fth_pe, ``tb_engine`` test ``pair_split``
       and ``tb_path`` all-pairs case; ``make formal`` proves slot
       ownership, free-list sufficiency and no read of a released slot at
       L = 4 and N = 16 by k-induction, and ``engine_proof`` runs the same
       properties as SVA on real decodes: pass.
   * - 8
     - A hypothesis on a busy engine's second frame takes about 1,300
       cycles, and sibling loads queue on one bank port.
     - medium
     - The 900-cycle target applies to an idle engine. Dispatch prefers idle
       engines and loads run four at once. Siblings shared one read until
       the sub-banks, and each load port now reads for itself (row D3).
     - ``tb_engine`` test ``latency`` and ``tb_top`` test ``perf_latency``
       (idle engine, 876 cycles); ``tb_top`` test ``perf_engine_bound``
       reports up to 1,326 cycles on a second frame.
   * - 9
     - Four engines near the leaves need about one instruction per cycle
       each from a one-port store.
     - medium
     - Wide store words and a prefetch FIFO per frame.
     - ``tb_frz`` supply test (0.977 words per cycle to one frame);
       ``tb_top`` test ``perf_supply`` (3.5 % of frame cycles stalled).
   * - 10
     - The latency budget was miscounted (split steps, leaf reads, fill).
     - high
     - Leaf work during the producing F or G, folded Comb, a two-cycle
       split loop. A cycle model precedes the engine RTL. PE regrouping
       while few paths live is not built, because the target is met
       without it.
     - ``tb_engine`` test ``latency``: 872 cycles measured, after the leaf
       pipeline registers of the timing fixes. ``make cycles`` models the
       same 872 cycles (design notes, "Latency budget").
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
     - ``tb_crc``; ``tb_engine`` tests ``early_stop`` and ``threshold``;
       ``make accuracy``: 2 of 1,000,000 noise-only hypotheses (200,000
       per level) reported as a DCI at the shipped thresholds, 3.8 expected.
   * - 13
     - At AL 16 most beats are read-modify-writes on a one-port bank, giving
       0.59 beats per cycle.
     - medium
     - Repeated LLRs are summed in a staging accumulator so each bank word is
       written once.
     - ``tb_llr`` ingest rate at every level with four engines loading
       (1.000 beats per cycle); ``tb_top`` test ``ingest_rate``
       (100 % of cycles in both batches at every level).

Second review
-------------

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
     - ``tb_engine`` test ``latency``: 872 cycles for N = 512, K = 164.
       ``make cycles`` gives the same figure.
   * - B2
     - With a 2-bit tag, batches 4 to 7 failing and batch 8 being accepted,
       batch 4's late LLRs are stored as batch 8's candidates.
     - high
     - TUSER carries a 16-bit batch sequence number, and beats behind the
       ingest pointer are dropped (interface specification, "LLR
       ingest").
     - ``tb_llr`` sequence rules; ``tb_top`` test ``late_llrs``: passes.
   * - B3
     - After isolated watchdog expiries quarantine all four engines, ready
       hypotheses never dispatch and the batch never completes.
     - high
     - The last working engine is never quarantined, and restart counts
       clear after GOOD_CLEAR good decodes (interface specification,
       "Errors").
     - ``tb_top`` test ``ras_quarantine`` and ``tb_ras``: pass.
   * - B4
     - With the error log full, a failed status write is lost from both the
       ring and the log.
     - medium
     - The failed status waits in a holding register and later statuses wait
       behind it (interface specification, "Statuses and ordering").
     - ``tb_csr`` log-full case.

Review of the bank split
------------------------

The LLR banks were later split by word parity into two one-port halves, so
that the drain of the staging accumulator and the engine loads no longer take
turns on one port (design notes, "fth_llr"). This change was reviewed from the
notes alone by a reviewer who had no part in it. The arbitration between
drain writes and load reads held in every case worked: the drain queue never
holds more than two words, a write waits at most one cycle and a load read
at most two, two words of one candidate always fall on opposite halves, a
load never meets a queued word of its own candidate, and the bank handover,
an abort with words queued, a reset in mid-operation and an uncorrectable
error in either half behave as the notes state. The faults below were shown.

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
       second load and most of the first take turns, and the first load
       ends after about 71 cycles instead of 40. On top of the 879 cycles of
       ``perf_latency`` this passes 900. With four engines on four
       candidates a load takes about 136 cycles. This was already so before
       the split.
     - high
     - The loads are fixed. Each bank is now eight one-macro sub-banks by
       word address, with the same 16 macros, and each load port reads
       ahead from a window of eight words, taking whichever of its next
       words sits in a free sub-bank (``design.rst``, fth_llr, Loads). The
       latency took two more fixes. With the loads as fast as a lone one,
       four engines started together gave 876 to 961 cycles, about 28
       cycles apart in dispatch order, because fth_srch_rec took one result
       at a time. It now has a result register per engine. While the bank
       fills, younger frames join the four engines, and a younger frame's
       macro beats held the older frame's beats. The older frame now has the
       macros and fth_path first (design notes, "Older frame first"). Fixed,
       at the cost of engine-bound throughput (9,513 cycles in
       perf_engine_bound, 9,220 before), which is listed in the README.
     - ``tb_llr`` four-loads phase, idle and while the bank fills: pass.
       ``tb_engine`` test ``older_latency``: 872 to 879 cycles.
       ``tb_top`` test ``perf_load_contention`` (``make test-top_load``):
       passes, 876 to 882 cycles in all three runs.
   * - C2
     - A batch in falling level order (AL 16, then AL 1, then another
       candidate) stalls ingest. The AL 1 candidate fills the second
       staging half in 7 cycles, while the AL 16 candidate still drains its
       32 words from the first, so the next candidate waits up to 25
       cycles. Rising order never stalls. This was already so before the
       split.
     - medium
     - Fixed. A beat that no later beat of its candidate adds to writes its
       word, or the sum, straight to the bank, so nothing is left to drain
       when a candidate ends and the next one never waits
       (design notes, "fth_llr", "Storage").
     - ``tb_llr`` level-order phase and ``tb_top`` test ``ingest_levels``
       (``make test-top_main``): pass, one beat per cycle.
   * - C3
     - The notes gave four sibling loads one cycle apart as 40 cycles each,
       which the stated rules cannot give.
     - low
     - The notes said 40 cycles at most, and why the later siblings take
       fewer. With the sub-banks each load port reads for itself, and the
       notes give 37 cycles at most.
     - ``tb_llr`` latency phase: pass, 37 cycles at most.
   * - C4
     - The notes gave the new bank macros as about 3 % of fth_top, which is
       their growth, not their share.
     - low
     - Corrected in the notes.
     - ``make synth DESIGN=fth_llr``.
   * - C5
     - The rule for two queued words leaves open what a load that wants the
       half of the second word does, and whether the placeholder of a bad
       candidate counts as a queued word. One reading gives a load three
       waits in a row, not two.
     - low
     - Not fixed in the notes of the halves. The sub-banks removed the
       drain queue with its rule and its assertions, so the case no longer
       arises. No assertion bounds the waits of a load (row D1).
     - ``tb_llr`` rate and bit-flip phases.

Review of the sub-banks
-----------------------

The fix of C1 and C2 replaced the halves and the drain queue with eight
sub-banks a bank, a read-ahead window in each load port and direct writes
of each finished word (design notes, "fth_llr"). It was reviewed from the
notes and the RTL of fth_llr by a reviewer who had no part in it, with a
cycle model of the read allocation that gives the notes' load times. Four
loads and an AL 16 ingest in one bank never collide, a load never reads a
word before its candidate's event, a close in mid-candidate lets no late
write land after the release, a bad candidate in the middle of an AL 16 sum
leaves nothing behind that a later candidate adds to, and ingest never waits
for the accumulator or the banks. One case was left open: a close in the
cycle of the beat that ends the same batch lets the end walk send
CAND_LLR_ERROR events after the close, and its handling in fth_srch was not
checked. The ``tb_top`` test ``ras_close_walk`` (``make test-top_ras``)
now moves SRCH_ABORT and the deadline across that beat. fth_srch gave every
hypothesis whose event came after the close HYP_ABORTED, with one record
each and one status, but CNT_LLR_ERR counted those candidates as well. The
end walk now sends no event once its bank is closed (in the close cycle
too), and the interface says that CNT_LLR_ERR counts the candidates
reported before the close, including those reported between an abort and
the close, whose hypotheses resolve as HYP_ABORTED. The test passes with
that rule. The faults below were shown.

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
       The writes take the sub-banks that the four windows want, and the
       rotating read order lets one load lose cycles that its window cannot
       win back, so it ends after 48 cycles, past the 46 that ``tb_llr``
       allows. No bound had been derived. The top level still holds
       (879 - 40 + 48 = 887 cycles).
     - medium
     - Not closed by a bound. The read order puts the latest load first
       (design notes, "Load time bound"), so a load that loses reads moves
       up the order, and the worst load found is 43 cycles. No bound is
       derived from the RTL, so the allocation is not shown to meet the 61
       cycles that the latency budget of the top level leaves
       (900 - 879 + 40), and the case stays open. ``a_load_bound`` holds
       every load to 61 cycles in every simulation, a budget and not a
       bound.
     - ``tb_llr`` write-clash phase (the case above) and turn-order phase,
       42 cycles at most each, and random four-load phase, all passing on
       seeds 1 to 8, ``a_load_bound`` in every simulation, and ``tb_top``
       test ``perf_load_contention``.
   * - D2
     - The notes said that an uncorrectable error in a bank word can touch
       four beats at N = 128. A word holds four sub-blocks there, but at
       most three beats take from one word (two at N = 256).
     - low
     - Corrected in the notes.
     - ``tb_llr`` bit-flip phase, which predicts the error beats from the
       model.
   * - D3
     - At N = 128 and 256 a load reads some bank words twice, and siblings
       no longer share reads, so one double flip in a word that four
       siblings load adds 8 to CNT_UNC_LLR. The interface did not say what
       is counted, so a model written from it would expect 1.
     - low
     - ``interface.rst`` now says that the counters count reads.
     - ``tb_top`` test ``ras_llr_reads`` (``make test-top_ras``): passes,
       CNT_UNC_LLR +8 for a double flip in word 2 of an AL 1 and of an AL 2
       candidate loaded by four siblings. The interface does not say which
       words are read twice, so the test holds the count between one and
       two per sibling load.

