Fathom-SCL verification
=======================

Verification plan
-----------------

The block is checked at the top level by a class-based SystemVerilog
testbench around ``fth_top`` and by one transaction-level reference model.
Both are written from the Fathom-SCL interface specification and the decoder
arithmetic of the Fathom-SCL design notes, without reading the RTL. Expected
values come from the model, whose code tables are generated from py3gpp. A
quoted section title in the test tables below is one of the interface
specification, and a row (row 6, row B2) is one of the Design review.

Testbench
~~~~~~~~~

The testbench (``dv/tb/top``) connects every port of ``fth_top`` by name and
drives it from plain classes:

- an APB driver with random idle cycles and random ``PPROT``
- an AXI4 memory model with sparse memory, random AR, AW and W ready, random
  read latency, read data interleaved across IDs, SLVERR and DECERR by
  address range, and checks on WLAST, the eight-read limit and responses that
  wait too long for READY
- an LLR driver with random stalls, which sends each candidate as
  ``ceil(E / 16)`` beats with TUSER and the last TKEEP set as specified, and
  puts noise in lane bits 7:6 and in unkept lanes
- a coded-bit sink with random TREADY
- a host that writes descriptors and candidate tables into memory, rings
  doorbells over APB and polls the status ring by phase
- a scoreboard that matches each status to its job, reads the records and
  summary back and compares them with the model.

Concurrent assertions on the interfaces check handshake stability, the fixed
AXI attributes, 4 KB boundaries, contiguous TKEEP, first-phase PREADY and
quiet outputs in reset. Outputs are checked from the second reset cycle on,
because the reset is synchronous. Simulation starts from random initial
state, and every random choice is drawn from a generator seeded by
``+SEED``.

Unwritten memory reads back as random data, and each result buffer is filled
with random data before its batch. The scoreboard counts every write, so a
missing, repeated or stray record, summary beat or write to the buffer of an
illegal batch fails. It also checks that the status address handshake comes
after the last B response of the batch.

Reference model
~~~~~~~~~~~~~~~

The model in ``dv/model`` is three packages of plain classes:

- ``fth_model_pkg`` builds the code of a job (``fth_code``): mother code
  size, rate-matching mode, frozen and pre-frozen sets, parity-check
  positions, the DCI input interleaver and the coded-bit interleaver. It
  also encodes and rate matches (``fth_encoder``).
- The same package models PBCH combining. ``fth_pbch_code`` holds the
  payload interleaver, the scrambling sequence and the PBCH codewords in
  stored order, and ``fth_pbch_job`` gives a job's masks, the flip pattern
  of a burst under each hypothesis and each combined candidate.
  ``fth_pbch_store`` follows the valid bits and contents of the burst store,
  and ``fth_pbch_result`` post-processes a decoded payload into its record.
- ``fth_model_dec_pkg`` holds the bit-exact decoder (``fth_dec_model``). It
  recovers the rate, walks the code tree into the engine's instruction list
  and CRC table (``fth_dec_walk``), runs F, G, Comb and the leaf rules with
  the widths and saturation of ``fth_pkg``, checks the distributed CRC per
  path and makes the final choice.
- ``fth_model_srch_pkg`` models the search path, as below.

The reliability sequence, the sub-block interleaver pattern, the DCI input
interleaver and the CRC generators come from ``fth_tables_pkg``, which
``gen_tables.py`` writes from py3gpp 0.6.0 (``make vectors``). The RTL reads
the same package and the same widths in ``fth_pkg``, so an error in either
would be common to the model and the design. The vectors in
``dv/tests/cases``, made by ``gen_vectors.py`` from py3gpp and sionna-no-rt,
check the model's code construction and encoder apart from those tables
(``make test-vectors`` and ``make test-model``). Parity-check bits and the
24-ones DCI CRC prefix are in neither library, so they follow TS 38.212 as
the Standard sources document cites it and have no independent check.

Search model
~~~~~~~~~~~~

``fth_model_srch_pkg`` decodes descriptors and candidate tables, applies
every legality rule, expands hypotheses in candidate-major order and decodes
each one through the decoder model with the threshold of its aggregation
level. It builds the exact bytes of records and the ranked summary, and the
expected status fields.

Ingest is modelled by replaying the accepted LLR beats in port order against
the sequence-number rules. Beats behind the batch being filled are dropped,
and malformed, out-of-range and repeated candidates are handled as
specified. A beat ahead ends ingest of the earlier batches as soon as it
appears at the port, because the block ends the bound batch before it
accepts that beat. The demodulator sends in sequence order, so every earlier
beat has been accepted by then.

Where the specification leaves timing free, the model gives a set of allowed
outcomes per hypothesis. A sibling of a detected hypothesis may be
``HYP_SKIPPED`` under CAND_ET, and any hypothesis may be ``HYP_ABORTED`` once
a deadline, host abort or write error can reach its batch. The observed
records then fix the summary, the detection and error counts and the job code.

Beyond these timing freedoms the model takes no reading of its own. The
error outcomes, the summary and detection count, the zero reserved fields,
the outcome of a failed descriptor or table read and the first copy of a
repeated candidate are all stated in the interface specification.

Tests
~~~~~

Each test starts from a reset and is selected with ``+TEST`` (a comma list,
or ``all``). A test prints its counts, and the run ends with
``tb_top: N passed, M failed``. ``tb_srch_model`` checks the model alone on
hand-made descriptors, beats and decode results. The top-level tests run in
groups of one ``tb_top`` build:

=======================  ==========================================================
make target              tests
=======================  ==========================================================
``make test-top_main``   selfcheck, al_levels, dci_sizes, random, overlap, illegal,
                         decerr, late_llrs, llr_errors, abort, ingest_rate,
                         ingest_levels, throughput, llr_first_beat
``make test-top_reset``  reset, reset_one_edge
``make test-top_perf``   perf_engine_bound, perf_mixed, perf_latency, perf_supply
``make test-top_load``   perf_load_contention
``make test-top_enc``    the encoder tests of "Encoder path"
``make test-top_ras``    the recovery tests of "Recovery tests"
=======================  ==========================================================

Every group is in ``make test`` and in the coverage run of CI, on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 14 46 20 20

   * - test
     - what it checks
     - covers
     - status
   * - ``tb_srch_model``
     - Descriptor and table packing, each legality rule and its boundary
       values, expansion order, record layout, ranking with ties and
       duplicates, status fields, each ingest rule, malformed first beats,
       one noiseless decode.
     - "Memory formats", "Search batch legality", "LLR ingest"
     - passes, 95 checks (``make test-srch_model``)
   * - ``selfcheck``
     - APB driver, memory model, LLR driver and coded-bit sink against
       loopback partners, including read interleaving and error responses,
       and the traffic generator against the ingest and decoder models.
     - testbench
     - passes without RTL
   * - ``al_levels``
     - One batch with a candidate at each aggregation level and two sizes,
       noiseless. Every record, summary and status equals the model's.
     - search path end to end
     - passes
   * - ``dci_sizes``
     - 33 batches that carry every payload size from 12 to 140, each
       candidate also trying a neighbouring size.
     - search path end to end
     - passes
   * - ``random``
     - Random batches of up to 64 hypotheses, 4 sizes and 8 RNTIs with
       random masks, CAND_ET and thresholds, with noise, random stall and
       backpressure.
     - search path, early termination, thresholds
     - passes
   * - ``overlap``
     - Two open batches of 64 and 32 hypotheses streamed back to back, then
       again with a 3,000-cycle deadline on the older one. The first run
       fails unless some dispatch, seen by the engine probe of the
       performance tests, comes while a hypothesis of the other batch slot
       has yet to return its result.
     - row 6
     - passes, 7 such dispatches on seed 1
   * - ``illegal``
     - One illegal batch per rule, plus CAND_COUNT 0 and a misaligned
       RESULT_ADDR, each streamed and followed by a good batch. No record is
       written and CNT_LLR_DROP equals the beats sent.
     - row 2, legality
     - passes
   * - ``decerr``
     - A candidate-table DECERR and a descriptor SLVERR, each streamed and
       followed by a good batch.
     - row 2, errors
     - passes
   * - ``late_llrs``
     - Batches 4 to 7 fail, batch 8 with the same candidates is queued, and
       the stale LLRs of 4 to 7 arrive before batch 8's. They are all
       dropped and batch 8 equals the model.
     - row B2
     - passes
   * - ``llr_errors``
     - One batch with a short, a long, a wrong-TKEEP, a repeated, an
       out-of-range and a missing candidate, ended by the next batch's beats.
       Their hypotheses are ``HYP_LLR_ERROR`` and CNT_LLR_ERR counts them.
     - "LLR ingest"
     - passes
   * - ``llr_first_beat``
     - Malformed first beats. The smallest legal candidate is AL 1 in seven
       beats, so a one-beat candidate is always malformed. Batch X streams
       one-beat candidates at AL 1, 2 and 16 (last TKEEP right, one lane,
       all lanes), a first beat with lanes unkept followed by the rest of its
       candidate, a short first beat cut by the next index, a one-beat repeat
       of a good candidate, a one-beat first copy followed by a good copy,
       and one-beat and short out-of-range candidates, between good
       candidates of AL 1 to 4. X ends on a one-beat candidate and must
       complete with no later beat. Y and Z are bound first and sent at full
       rate, Y ending and Z starting on a one-beat candidate. Records and
       statuses are checked against the model, and CNT_LLR_ERR,
       CNT_LLR_DROP, IRQ_STATUS.ERROR and the LLR entries of the error log
       against the model's counts. Every good candidate, AL 1 ones included,
       is detected, and a batch after them is ``JOB_OK``.
     - "LLR ingest"
     - passes with 10 LLR errors and 49 dropped beats in X and 3 errors in
       Y and Z, and alone on seeds 2 to 8
   * - ``abort``
     - SRCH_ABORT while a 64-hypothesis batch decodes, then a good batch.
     - abort under load
     - passes
   * - ``abort_deadline``
     - Batches of three hypotheses with a deadline of 400 cycles and no
       LLRs, each with a CMD write aimed so that SRCH_ABORT acts one cycle
       before, in or one cycle after the cycle in which the deadline passes.
       The acceptance cycle is recovered from the status cycle count and the
       summary's B response, and the job code must be JOB_ABORTED when the
       abort acts no later than the deadline and JOB_DEADLINE otherwise. The
       test runs until all three cases have been hit.
     - "Errors", abort and deadline in one cycle
     - passes
   * - ``ingest_rate``
     - Two batches of 32 candidates at each of AL 1, 2, 4, 8 and 16 at full
       rate while the engines load from the bank being filled. Both batches
       of a level are bound before their beats are sent. Each batch's beats
       must be taken at 95 % of cycles or better.
     - row 13
     - passes, 100 % of cycles in both batches at every level
   * - ``ingest_levels``
     - Eight batches whose levels fall and rise within the batch: 16, 1,
       16, 2, 8, 1 repeated, AL 16 and seven AL 1 repeated, 1 up to 16 and
       back, 16 down to 1 repeated, two short batches and two random orders
       of 32 candidates. Each pair is bound before its beats go out at full
       rate while engines load from the bank being filled. After its first
       beat a batch must take a beat in every cycle, and each gap is
       reported with the candidate it falls in and the one before it.
     - "LLR ingest", row C2
     - passes, 1.000 beats per cycle and no gap in every batch
   * - ``reset``
     - Reset during a running batch, an ID read in the first cycle after
       reset, SCRUB_BUSY, a doorbell during the scrub, no descriptor fetch or
       LLR beat before the scrub ends, then a correct batch. STATUS must read
       0x7 through the scrub, doorbell or not. Two quiet resets follow. A
       STATUS read set up in the first must return 0x3, and in the second
       STATUS must read 0x7 in the first cycle after reset and 0x6 once the
       scrub has ended.
     - row 5, reset
     - passes
   * - ``reset_one_edge``
     - Resets in which ``i_rst_n`` is low at one edge only. A bound batch of
       three AL 8 candidates streams at full rate (E = 864 over N = 512, so
       beats 32 to 53 of each candidate carry repeated LLRs). One reset falls
       at each edge from the one that would take beat 31 of the middle
       candidate to six edges past its last beat, 30 resets in all, and the
       sweep must meet every count of taken beats from 31 to 54. Four more
       resets fall at random moments of mixed search and encode traffic.
       After each reset every register must read its reset value, STATUS
       must read 0x7 until SCRUB_BUSY clears 2,048 cycles after reset, no
       descriptor may be fetched before then, and a batch of one AL 8 and
       one AL 1 candidate rung during the scrub must equal the model, as
       must an encode job after each mixed reset.
     - "Reset"
     - passes, every count from 31 to 54 met, 129,703 cycles (plain
       build)
   * - ``throughput``
     - 64 hypotheses of A = 140 at AL 8 and 16 (N = 512) must finish within
       16,000 cycles of the last LLR. The latency of one such code from its
       last LLR to its record write is reported.
     - throughput target, row 8
     - passes, 4,791 cycles
   * - ``perf_engine_bound``
     - 64 hypotheses of A = 140 whose LLRs have all landed before the first
       dispatch (engines disabled until then), within 16,000 cycles of the
       last LLR. The loaded latency on a second frame is reported.
     - throughput target, row 8
     - passes, 9,513 cycles
   * - ``perf_mixed``
     - The worst mixed batch: four sizes over AL 1 to 16, 16 programs from a
       cold program store, 64 hypotheses, noiseless, within 16,000 cycles of
       the last LLR.
     - throughput target, compile time
     - passes, 7,294 cycles
   * - ``perf_latency``
     - Dispatch to result of A = 140 at AL 8 and 16 on an idle engine,
       measured from the engine handshakes through probes that never drive,
       at most 900 cycles.
     - latency target
     - passes, 876 cycles at each level
   * - ``perf_load_contention``
     - Four idle engines take the first four hypotheses of one batch, A =
       140 at AL 8 and 16 on four candidates of one bank, without early
       termination. In one run every LLR has landed before the engines are
       enabled, so the four loads start together. In two runs the bank is
       still being filled, once with the program compiled during the batch
       and once compiled beforehand, when each hypothesis goes out as its
       candidate ends. Each dispatch to result is measured as in
       ``perf_latency``, results are checked against the model, and each
       must be at most 900 cycles. Beside it the test prints the cycles from
       dispatch to the address handshake of the hypothesis's record write,
       with no limit of its own.
     - latency target, row C1
     - passes, 876 cycles for all four landed, 880 to 882 streaming and 878
       to 879 with the program compiled
   * - ``perf_supply``
     - Instruction-supply stall cycles of the engine-bound run, counted from
       the program queues of the frames through probes.
     - row 9
     - passes, 7.9 % of frame cycles

The figures of the status column are those of the coverage build of the last
whole ``make ci`` run, seed 1, each from the make target of its group. The
throughput figures are cycles from the last LLR to the last record. The
throughput test decodes while the LLRs arrive, and the engine-bound case
starts to decode only after the last LLR, so its figure is the larger.

Running
~~~~~~~

``make test-top`` builds the testbench with Verilator against
``rtl/fth_top.f`` and runs the tests of ``TOP_TEST`` with ``TOP_SEED``.
``TOP_TEST=all``, the default, runs the tests of ``test-top_main`` and
``test-top_reset`` except ``llr_first_beat``. ``make test-srch_model`` runs the
model self-test. The plusargs ``+BATCHES`` (random batches, 8 by default),
``+INGEST_MIN_PCT`` and ``+MAX_CYCLES`` adjust the random test, the ingest
threshold and the run watchdog. ``+ENGINES`` gives the engine count of a
build with fewer engines, which sets the reset value of ENGINE_EN that
``reset_one_edge`` expects.

Power-up state
~~~~~~~~~~~~~~

The RTL testbenches are built with ``--x-initial unique`` and run with
``+verilator+rand+reset+2``, so each variable without a reset starts from a
value drawn from ``+verilator+seed``. The stimulus of ``tb_top`` and
``tb_engine`` comes from their own generators, seeded by ``+SEED`` and
``+seed``. A new ``+verilator+seed`` with the same stimulus seed therefore
changes only the power-up state. In CI every run takes the same number for
both seeds.

``make test-powerup`` runs ``net_smoke`` and ``al_levels`` in one ``tb_top``
run for each power-up seed of ``POWERUP_SEEDS`` (1 to 8 by default), with
``+SEED`` fixed at ``POWERUP_STIMULUS_SEED`` (1). It fails if any run fails.
It is not part of CI. Logs are placed in ``$(BUILD)/powerup``.

Note that Verilator 5.052 gives every element of one unpacked array the same
value at power-up. Separate variables and separate instances get values of
their own, and a memory built from one wrapper instance per word differs
from word to word. The entries of one array never differ from each other.
``+verilator+rand+reset+0`` and ``+1`` start every such value at all zeros
and all ones instead.

We ran the sweeps below with the stimulus seed at 1 where the row names no
other. "Zeros" and "ones" are runs with ``+verilator+rand+reset+0`` and
``+1``.

============================  ========================  ==================================
run                           power-up                  result
============================  ========================  ==================================
``make test-powerup``         seeds 1 to 8              8 passed, 0 failed, with identical
                                                        logs
``tb_top`` net_smoke          seeds 1 to 32, zeros and  all 38 pass with identical logs,
                              ones on seeds 1 to 3      3,826 cycles in each
``tb_top``, ``+SEED`` 2 to 5  seeds 1 to 4 for each     net_smoke and al_levels pass in
                                                        all 16 runs, with identical logs
                                                        for each stimulus seed
``tb_top_trace`` net_smoke    seeds 1 to 16, zeros and  all 18 pass, port traces equal
                              ones on seed 1            as below
``tb_top`` reset              seeds 1 to 16, zeros and  all 18 pass with identical logs
                              ones on seed 1
``make test-top_main`` tests  seeds 1 to 3              13 of 13 pass in each, with
                                                        identical logs (selfcheck not
                                                        run)
``make test-top_enc`` tests   seeds 1 to 3              9 of 9 pass in each, with
                                                        identical logs
``make test-top_perf`` tests  seeds 1 to 3              4 of 4 pass in each, with
                                                        identical logs
``make test-top_ras`` tests   seeds 1 to 3              11 of 11 pass in each, with
                                                        identical logs
``tb_engine`` all tests       seeds 1 to 16, zeros and  all 18 pass with 1,247 checks
                              ones on seed 1            and identical logs
``tb_llr``                    seeds 1 to 8, zeros and   all 10 pass, 8,666 to 8,757
                              ones on seed 1            checks
============================  ========================  ==================================

Identical logs have the same counts, records, rates and cycle counts in
every line that the testbench prints.

``tb_top_trace`` is the one-engine build whose port trace ``make
netlist-test`` replays. We compared the trace of each run with that of seed
1 in the way the netlist replay compares outputs. In every cycle from the
second reset cycle on, the interrupt, PREADY, PSLVERR and every VALID and
READY output were equal. Addresses, data, strobes, TLAST and TUSER were
equal while their VALID was high, and PRDATA in both read access phases. The
inputs differed only in the payloads of the AXI responses and the LLR stream
while their VALID was low, because the testbench leaves those idle values as
they were at power-up.

``tb_llr`` shuffles its send order with ``order.shuffle()``, which draws
from ``+verilator+seed``, and its sweep changes the stimulus as well. Its
logs differ from the first completed candidate on, because the send order
differs. ``tb_path``, ``tb_crc``, ``tb_enc``, ``tb_frz`` and ``tb_rm`` draw
their stimulus from ``$urandom``, which the same seed starts. A power-up
sweep of those cannot be told apart from a stimulus sweep, and we did not
run one.

These runs complement the gate-level tests. Verilator has two states. A run
here shows whether a value drawn at power-up changes what the block does,
but it cannot show whether an X would spread. The gate-level replay of
``net_smoke`` showed X reaching AWVALID from the program word queue of an
idle engine frame and from never-written LLR chunk flops (see "Tracing the
X"). If the RTL acted on those values, a random parity error or a stale
program word would be expected to change the result, the error counters or
the timing in some of the power-up seeds. None of the runs above did, which
points to pessimism of the mapped logic on values that the RTL discards. It
does not prove it, because the sweep covers few stimuli and gives every
entry of an array the same value.

The sweeps ran on the RTL before the entries of ``fth_pe_fifo`` were
cleared at reset (see "Gate-level tests").

Encoder path
~~~~~~~~~~~~

The encoder path is checked at the top level, through the encode descriptor
ring, the AXI memory model and the coded-bit stream, against two references:
the UCI vector file, made from py3gpp and sionna-no-rt, and the encoder model
in ``dv/model``. No expected value comes from the design.

Vectors
^^^^^^^

``gen_vectors.py`` (``make vectors``) writes 867 UCI vectors. Besides 300
random legal (A, E) pairs, the file holds both sides of every rule that
changes the code:

- every mother code size from 32 to 1,024 with each rate-matching mode that is
  legal there (puncturing is never legal at N = 32), with the first and last
  (A, E) of each class and two drawn at random
- puncturing against shortening at K/E = 7/16, and E = N - 1, N and N + 1
- the 9/8 rule of the mother code size with K/E on either side of 9/16, the
  8K cap at K = 32/33, 64/65 and 128/129, and the n_max cap
- the minimum-weight parity-check bit at E - K + 3 = 192 and 193 for every A
  from 12 to 19, and CRC6 with parity checks against CRC11 without them at
  A = 19 and 20
- the limits A = 12, A = 1,012, E = 8,192, and A = 359 or 360 with E = 1,087
  or 1,088 where legal
- one vector at each of the 55 values of E where the clause and sionna-no-rt
  readings of the puncturing pre-freeze give different information sets for
  some legal A (the file header lists those vectors).

The generator keeps its cross-checks and stops on any difference it cannot
explain. For the codes with parity-check bits, which sionna-no-rt cannot
encode, it compares sionna's information set with ours built without the
parity-check bits. The last ``make vectors`` made 325 py3gpp chain checks,
571 sionna codeword checks and 190 of these set checks, and found the known
pre-freeze difference on 64 vectors. No legal DCI code (589 of them) is
affected by the difference.

``tb_vectors`` (``make test-vectors``) compares the model with every vector,
in 2,151 checks, so the model's code construction follows the clause reading
of the pre-freeze, as the vectors do. It also reads the PBCH combining cases
of ``pbch_vectors.txt`` (Standard sources, "Combining vectors") in 2,013
further checks, 4,164 in all, with the reference burst's codeword and the
record fields of each post-processed payload.

Testbench
^^^^^^^^^

An encode host (``tb_top_enc_host.svh``) sets up both encode rings, writes
descriptors and payloads into the memory model, rings the doorbell and
follows EDR_CONS. Payloads start at a random offset, some across a 4 KB
boundary, with random bits past A and random low address bits. It takes each
status from the bus as it is written, so a failed status write is still seen,
and it checks the statuses in job order:

- slot, phase, ring index, job type, TAG and the job code
- the search-only and reserved fields are zero (a reading of the
  specification)
- the cycle count is above zero, no longer than the time from the doorbell to
  the status write, and no shorter than the job's frame.

A monitor on the coded-bit port records every beat with the cycle it was first
offered and the cycle it was taken. A JOB_OK frame must carry the job's TAG on
every beat, ``ceil(E / 64)`` beats, the right valid-bit count in the last beat,
no abort flag, and exactly the expected coded bits. A cut frame must carry the
abort flag and a prefix of the expected bits. A frame left without a job, or a
job left without its status, fails the test.

Tests
^^^^^

``make test-top_enc`` runs every test below except ``enc_sweep``, which
``make enc-sweep`` runs outside CI. ``+UCI_VECTORS`` and ``+ENC_SWEEP_JOBS``
override the vector file and the sweep length. The seeds in the status column
were run with ``make test-top_enc TOP_SEED=<n>``.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - test
     - what it checks
     - status
   * - ``enc_selfcheck``
     - The vector reader against the model on every seventh vector, and the
       frame and status checks on hand-made frames with one fault each.
     - passes, no RTL involved
   * - ``enc_vectors``
     - Every UCI vector through the encode ring, with TREADY stalls and AXI
       backpressure redrawn every 48 jobs, each frame compared beat by beat.
       A vector file that cannot be read, or holds no vector, fails the
       test.
     - passes, seeds 1 to 4
   * - ``enc_illegal``
     - Fifteen descriptors just outside the legal set (A of 0, 11, 1,013 and
       1,023, E of 0, 8,193 and 16,383, K + n_PC one above E, and the two
       segmentation edges), each followed by the legal job across the edge.
       Each must give one JOB_ILLEGAL status and no frame.
     - passes, seeds 1 to 4
   * - ``enc_axi_err``
     - SLVERR and DECERR on the descriptor read, the payload read and the
       status write, each on a job running alone. Read errors give
       JOB_AXI_ERROR, no frame and one LOG_AXI entry with the ring index. A
       failed status write leaves the frame standing and puts the whole
       status in the error log. CNT_AXI_ERR counts each failed burst, and the
       next job must be JOB_OK.
     - passes, seeds 1 to 4
   * - ``enc_abort``
     - ENC_ABORT in mid-frame under TREADY stalls, in mid-fetch with the
       payload read in flight, with five jobs queued behind a running frame,
       at a random time over 20 short random job lists (``+ENC_ABORT_ROUNDS``),
       and with nothing running. Jobs end as whole frames, then at most one
       cut frame, then jobs without a frame, then whole frames of descriptors
       read ahead. The cut beat must be the first offered after the CMD write,
       within 4 cycles. The next job must be JOB_OK.
     - passes, seeds 1 to 4
   * - ``enc_with_search``
     - Six search batches and 40 random encode jobs at once, with every
       search status, record and summary checked by the search scoreboard.
     - passes, seeds 1 to 4
   * - ``enc_throughput``
     - Cycles from the doorbell to the last beat of one job with N = 1,024
       and E = 8,192, rung after the scrub, and the beats per cycle of 12
       such jobs back to back with TREADY held high, which must reach 0.25
       (16 coded bits per cycle).
     - passes, seeds 1 to 4
   * - ``enc_ring_full``
     - A two-entry status ring that software does not consume. One status
       is written and the other five jobs wait until ESR_CONS moves. No
       status may be written into a full ring in any test.
     - passes, seeds 1 to 4
   * - ``enc_status_wait``
     - Four jobs of A = 100 and E = 1,000 with TREADY high, rung after the
       scrub into a two-entry status ring that is not consumed for 8,000
       cycles. Each status cycle count may exceed the time from the job's
       doorbell to its last beat by at most 4 cycles. A second list puts a
       job whose payload read returns SLVERR behind the waiting status and
       holds its own status a further 8,000 cycles. Its count may exceed
       the time from its doorbell to the last beat of the job before it by
       at most 4 cycles.
     - passes, seeds 1 to 3
   * - ``enc_status_chain``
     - ESR_SIZE 1 and eight jobs rung two cycles apart with TREADY high:
       jobs 0 and 1 of A = 100 and E = 1,000, jobs 2 to 7 of A = 100 and
       E = 60 (JOB_ILLEGAL). ESR_CONS is held at 0 for 8,000 cycles. A
       second pass gives a random set of jobs 2 to 7, at least one of jobs
       4 to 7 among them, a failed payload read instead. Each job without a
       frame may count no more than the time from its doorbell to job 1's
       last beat, plus two cycles for each job without a frame ahead of it,
       plus 4 cycles. A failed read is settled at acceptance, and jobs are
       accepted in order, so it may count at most two cycles more than the
       job before it.
     - passes, seeds 1 to 3, four engines and one
   * - ``enc_abort_wait``
     - With ESR_SIZE 1 and job 1's status waiting for ring space, 16 jobs,
       5 illegal and 11 legal in random order, queue behind it, and
       ENC_ABORT is written 3,000 cycles later. The ring is released 4,000
       cycles after the abort. Codes follow the abort rules, and a job may
       run after the abort only if it is one of the two descriptors read
       ahead. A job without a frame may count no more than the later of the
       abort write and the bound of the job before it, plus 4 cycles, from
       its doorbell. Two more passes flip a payload word twice through the
       backdoor, on a job right behind the waiting status and on one behind
       a failed payload read. The flipped job must give JOB_MEM_ERROR with
       no frame, and its count may exceed the time from its doorbell to the
       first sign of the error at the ports (the CNT_ECC_UNCORR read, or the
       error beat of the failed read) by at most the 2,000-cycle posting
       limit. The ring is held 6,000 cycles after the error.
     - passes, seeds 1 to 3
   * - ``enc_disable``
     - ENC_EN is cleared while a long frame streams under TREADY stalls with
       four to nine jobs queued behind it. Two more doorbells are rung while
       it is clear, and then it is set again, three times over. From four
       cycles after the CTRL write no read address may fall in the
       descriptor ring, and EDR_CONS must hold. The frame in flight must
       finish whole with JOB_OK, and a job whose descriptor stayed in the
       ring may send no beat and no status until ENC_EN is set. Once no beat
       or status has moved for 3,000 cycles, every job whose descriptor was
       read must have its JOB_OK status and frame, and STATUS.ENC_IDLE must
       read 1. After ENC_EN is set again every job gives exactly one JOB_OK
       status with the model's frame. Ten short job lists then have ENC_EN
       cleared and set again 0 to 20 cycles apart at a random point, which
       can meet a descriptor read.
     - passes, seeds 1 to 3 (in the coverage build, run alone)
   * - ``enc_sweep``
     - 5,000 random legal (A, E) against the model, with stalls and
       backpressure redrawn every 100 jobs.
     - passes, seed 1

Results
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - measure
     - result
     - make target
   * - UCI vectors through ``fth_top``
     - 867 frames, 830,582 coded bits, all equal
     - ``test-top_enc``
   * - random sweep through ``fth_top``
     - 5,000 frames, 8,502,874 coded bits, all equal, in 536,382 cycles
     - ``enc-sweep``
   * - doorbell to last beat, N = 1,024, E = 8,192, TREADY high
     - 430 cycles on seed 1
     - ``test-top_enc``
   * - 12 back-to-back jobs of E = 8,192, TREADY high
     - 0.491 beats per cycle (31.4 coded bits per cycle), limit 0.25
     - ``test-top_enc``
   * - ``enc_abort``, queued case
     - one cut frame, two or three jobs without a frame, and the two
       descriptors read ahead run whole
     - ``test-top_enc``
   * - ``enc_abort``, random pulses (80 lists, seeds 1 to 4)
     - 183 whole frames, 21 cut frames and 107 jobs without a frame, every
       list in the allowed order
     - ``test-top_enc``

Acceptance is not visible at the ports, so some checks are weaker than the
rules behind them:

- The status cycle count is checked against bounds only.
- The mid-fetch abort cannot be aimed at a job that the encoder has taken. In
  every run the job had not been taken when the pulse came, so it ran whole
  as a new job, which the specification allows.
- ``enc_disable`` cannot tell which consumed descriptors count as read
  ahead, so the limit of two descriptors read ahead is not checked. It
  allows four cycles after the CTRL write before it checks for descriptor
  reads, so it cannot tell a read decided just before the write from one
  decided just after.

Uncorrectable errors in the encoder buffers and a reset in mid-frame are
checked by ``ras_enc_flips`` and ``ras_reset`` of the recovery tests. The TAG
of a job whose descriptor read failed is not checked, because the
specification does not say what it is.

Recovery tests
~~~~~~~~~~~~~~

The recovery tests run on the real ``fth_top`` in the top-level testbench and
check that a memory error, a watchdog expiry or an AXI error fails only the
work that owns it, posts within the specification's 2,000 cycles and leaves
the block ready for the next job without a reset. They live in
``dv/tb/top/tb_top_ras_tests.svh`` and run with ``make test-top_ras``.

Every test prints the cycles from the injection to the posted error and
fails above 2,000. After each fault the next job is a fresh batch, and it
must match the model with JOB_OK.

Fault injection
^^^^^^^^^^^^^^^

Faults reach the design from the testbench only. Nothing in the RTL is
switched for a test.

- Bit flips go through the ``flip_bit`` functions of the macro models and
  flop wrappers, by hierarchical path from ``tb_top_ras_door.svh``. A double
  flip puts both bits in one macro column of one word, so SECDED sees a
  double error. Flop arrays take a single flip, which parity sees.
- Because the testbench cannot see which word a unit reads next, a flip
  covers every word of the target that may hold live data: both LLR banks,
  the staging accumulator, the whole program store, the DMA landing buffer, or
  the memories of the one engine frame that is running. Engine memories are
  flipped only for the frame that holds the victim hypothesis. Stages 7 and 8
  are shared by both frames, so only the victim frame's half of their words
  is flipped.
- The memory cases enable engine 0 alone, so that the victim's frame is
  known from the dispatch port of ``fth_pe``.
- A stuck engine is made by holding both VALID and READY of its program
  stream low (``i_prog_valid`` and ``o_prog_ready`` of one ``fth_pe``).
  Neither side sees a transfer, so the frames of that engine wait for words
  and the stream resumes cleanly when the force is released after the
  watchdog limit. The LLR load VALID alone is not held, because the load
  stream has no READY and ``fth_llr`` would count beats that the engine
  never saw.
- AXI errors come from error ranges of the memory model, on the descriptor,
  candidate table, record, summary or status address of one job.
- A CRC entry is flipped through ``flip_bit`` of the entry buffer of one
  frame in ``fth_crc``. The flip is made on the falling clock edge, so it
  never meets the buffer's own update. The flipped entry lies between the
  pending pop and the entry count, so a leaf update has yet to read it. Its
  frame decodes a noiseless hypothesis of the sent size, which never stops
  early, so that update is sure to come. Every other started frame has one
  slot above its count flipped at the same time. Such a slot is written
  before it is read and must do no harm.
- ENC_ABORT in the soak waits until a frame of the round has taken its first
  beat and still has at least 32 beats to send, because a pulse with no
  encode job open tests nothing. When every job of the round ends without
  such a frame, a job with E of at least 4,096 is rung. SRCH_ABORT keeps its
  random time, so in those rounds the two commands are written separately.

A flip that no read meets before the data is rewritten leaves no trace, so a
memory case is tried up to four times at later points, and it fails when no
attempt lands. The log of each attempt gives the flips made and the outcome.

Checks
^^^^^^

For an uncorrectable error the test checks the following, except in the
compiler's flop arrays, where the compile is tried again and the test checks
that the count moved, that every hypothesis equals the model and that nothing
is logged:

- The failed hypothesis has HYP_MEM_ERROR, or HYP_PROG_ERROR for the
  program store and compiler buffers, and is never reported as a detection.
  For the frame memories it must be the hypothesis that ran in the flipped
  frame.
- Every other hypothesis equals the model, and the status carries
  JOB_HYP_ERRORS.
- One error log entry of kind ECC names each failed hypothesis and its batch
  sequence number, and the ERROR interrupt is raised.
- CNT_ECC_UNCORR grew, the counter of the memory kind grew by the same
  amount, and no other CNT_UNC counter moved.

For a single flip, CNT_ECC_CORR grows, nothing is logged, CNT_ECC_UNCORR
stays, and every record equals the model (the corrected bit may be set). A
candidate-table error in the landing buffer gives JOB_MEM_ERROR with no
record, like a failed read.

The time to the posted error runs from the flip, the watchdog limit or the
error response, to the later of the record's B response and the interrupt,
or to the status for a failed job.

The scoreboard checks records of a batch with a failed record or summary write
from the data the block sent, so the status counts can be checked as well.

The encode host expects JOB_OK of every legal job. Over the victim of
``ras_enc_flips``, which runs alone, the host is kept quiet and only the
failures that JOB_MEM_ERROR explains are taken back (one for the code, one
more for a cut frame). Any other failure of the host on that job still fails
the test, but its text is not printed. The cut frame's beats before its last
are compared with the model, and its last beat is not, because the
specification does not say what a beat cut by a memory error carries.

Tests
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 16 48 16 20

   * - test
     - what it checks
     - covers
     - status
   * - ``ras_mem_flips``
     - Double and single flips in the LLR banks, the staging accumulator,
       stages 7 and 8, the bit memory, the program store and the search
       landing buffer, and a parity error in the engine stage flops and the
       compiler's flop arrays, each during a running batch. Flips in held
       error log entries, read back through ERRLOG_DATA, count in
       CNT_UNC_LOG.
     - row 1
     - passes
   * - ``ras_winner_bits``
     - A noiseless hypothesis that the model detects has its frame's bit
       memory flipped late in the decode, after the winning path's leaves
       are written and before traceback. It must give HYP_MEM_ERROR and no
       detection.
     - requirements corner case
     - passes
   * - ``ras_watchdog``
     - Engine 0 alone, batch A's hypothesis starved, batch B's hypothesis in
       the other frame. A gets HYP_ENGINE_ERROR no earlier than the limit,
       B is requeued once and matches the model, CNT_WDOG and CNT_RESTART
       move by one, one watchdog log entry.
     - rows 1 and 3
     - passes
   * - ``ras_axi_errors``
     - SLVERR and DECERR on the descriptor, candidate-table, record, summary
       and status accesses of one batch each. A failed status is taken from
       the error log, and the ring goes on at the next slot. SLVERR on the
       last hypothesis's record during a deadline abort gives JOB_AXI_ERROR.
     - rows 1 and 4, requirements corner case
     - passes
   * - ``ras_quarantine``
     - With RESTART_LIMIT 1, every engine starves until three are
       quarantined. The batch finishes on the last engine, the next batch
       runs on it alone, and clearing and setting ENGINE_EN brings each
       engine back. With GOOD_CLEAR 2, two good decodes between restarts keep
       engine 0 in service and two restarts in a row quarantine it.
     - row B3
     - passes
   * - ``ras_reset``
     - Reset with a batch writing records and an encode frame streaming
       under TREADY stalls. An ID read set up on the release edge and an LLR
       beat on the port from the first cycle after it. SCRUB_BUSY reads 1 for
       the stated 2,048 cycles, TREADY stays low and no read address is
       issued meanwhile, and a doorbell written during the scrub runs its
       batch after it. The encode jobs open at the reset are abandoned with
       no status, and the next encode job gives JOB_OK with the model's
       frame.
     - row 5
     - passes
   * - ``ras_soak``
     - Rounds of two batches with random stalls and backpressure, each
       round with one of: a failed read, a failed record write, a host abort,
       a deadline, a double flip in an LLR bank, a double or single flip in
       an engine frame, or nothing. One to four random legal encode jobs run
       on the encode ring in every round, and half of the host-abort rounds
       also pulse ENC_ABORT. The job whose frame was open at ENC_ABORT must
       end JOB_ABORTED with a cut frame that carries the abort flag, and the
       jobs of the round must keep the order that ``enc_abort`` checks. The
       scoreboard checks one status per job and every allowed record, the
       encode host checks every encode status and frame against the model,
       and the RTL assertions run throughout.
     - invariants
     - passes
   * - ``ras_enc_flips``
     - Double and single flips in both payload RAMs of ``fth_enc`` after the
       payload's last beat, and in the frame buffer of ``fth_rm`` while the
       frame streams, each on a job running alone. A double flip gives
       JOB_MEM_ERROR, with no frame for the payload and no frame or a cut
       frame with the abort flag for the frame buffer, CNT_UNC_ENC and
       CNT_ECC_UNCORR move by the same amount, no other CNT_UNC counter moves
       and nothing is logged. A single flip counts in CNT_ECC_CORR and the job
       gives JOB_OK with the model's frame. The next random legal job gives
       JOB_OK.
     - requirements
     - passes
   * - ``ras_crc_flips``
     - One bit of an unread CRC entry is flipped in a running frame, six
       times with every engine enabled and once with each engine alone, so
       that the flipped frame shares its engine with a busy frame. In every
       other case the victim batch waits behind a batch of 24 hypotheses and
       takes the other batch slot, and that batch must end JOB_OK. Only the
       flipped frame's hypothesis gets HYP_MEM_ERROR, and the status carries
       JOB_HYP_ERRORS with one error outcome. CNT_ECC_UNCORR and CNT_UNC_CRC
       move by one and no other error counter moves. The engine gives one
       PE_ERR_CRC pulse on ``o_err_uncorr``, and no other engine or kind
       pulses. Nothing is restarted or requeued. One ECC log entry names the
       engine, batch slot, hypothesis and sequence number, and the ERROR
       interrupt is raised.
     - requirements
     - passes, seeds 1 to 3
   * - ``ras_llr_reads``
     - A double flip in word 2 of candidate 0, at N = 128 (AL 1) and N = 256
       (AL 2). Four sizes are enabled on the candidate, so four sibling
       loads read the word, and a second candidate with the same sizes must
       not fail. The batch lands with every engine disabled, the word is
       flipped in both banks, and the engines are then enabled together.
       Every hypothesis of the candidate gives HYP_MEM_ERROR with one ECC
       log entry, the status carries JOB_HYP_ERRORS, CNT_ECC_UNCORR and
       CNT_UNC_LLR move by the same amount and no other CNT_UNC counter
       moves. The interface counts every read and says that some words are
       read twice at these sizes, but not which, so CNT_UNC_LLR is held
       between one and two counts per sibling load and the count is printed.
     - row D3
     - passes on seeds 1 to 3, CNT_UNC_LLR +8 for four loads at both sizes
   * - ``ras_close_walk``
     - Batch X has 12 AL 1 candidates: three good, one a beat short, one
       cut off after three beats and seven never sent. The first beat of
       an illegal batch behind it ends X's ingest, so the cut and missing
       candidates fail in the end walk unless X closes first. SRCH_ABORT is
       written from 4 cycles before to 22 cycles after that beat is queued,
       and in a second series the deadline falls from 5 cycles before to 5
       after it. Every batch has one status and every hypothesis one
       record, with HYP_ABORTED or an outcome the model allows, both
       hypotheses of a walked candidate agree, a candidate that takes
       HYP_LLR_ERROR does so from an event sent before the close, no walk
       event comes after the close cycle, X's only log entry is the short
       candidate's and none appears after X's status, CNT_LLR_ERR equals
       the logged candidate plus the walked candidates reported, and the
       next batch gives JOB_OK. The close and the candidate events are seen
       on the search interface of fth_llr through probes.
     - Design review, "Review of the sub-banks"
     - passes on seed 1
   * - ``ras_long_batch``
     - Three batches of 64 hypotheses of A = 140 at AL 8 and AL 16
       (N = 512). In the first, hypothesis 0 takes a double flip in its
       frame's bit memory. In the second, its engine's program stream is
       held until its watchdog expires. Engine 0 alone is enabled until it
       takes hypothesis 0, and all four after that. Only hypothesis 0
       fails, with one log entry that names it, the error posts within
       2,000 cycles, every other hypothesis equals the model, and the batch
       writes records after the error has posted. In the third, once the
       long batch has written a record, the next batch's descriptor read
       returns SLVERR. That batch's JOB_AXI_ERROR status must post within
       2,000 cycles and before the long batch's status, and the long batch
       ends JOB_OK. The next job matches the model after each case.
     - row 1
     - passes on seed 1, and run alone on seeds 2 and 3. On seed 1 the bit
       memory error posts after 596 cycles, the watchdog expiry after 11
       and the SLVERR after 17, and the test takes 37,815 cycles (about
       37 s of wall time when run alone)
   * - ``ras_engine_off``
     - A batch of 32 hypotheses on every engine. Once records are written,
       the ENGINE_EN bits of two engines that ENGINE_STATE shows busy are
       cleared, and ENGINE_STATE is read back to back until the batch ends.
       Their busy bits must fall and stay 0, records must still be written
       after both have fallen, every record must match the model with no
       HYP_ABORTED or engine error, and CNT_WDOG, CNT_RESTART and the error
       log must not move. After ENGINE_EN is set again, both engines must
       show busy in the next batch. A second case holds engine 0's program
       stream, so its frame expires after its bit is cleared. That frame
       alone gets HYP_ENGINE_ERROR, CNT_WDOG and CNT_RESTART move by one, one
       watchdog entry names engine 0, and the engine is not quarantined.
     - "Registers", ENGINE_EN
     - passes
   * - ``ras_wdog_result``
     - Batches of one or two AL 16 candidates of A = 140 (N = 512, K = 164),
       each carrying a DCI for RNTI value 0 at an Es/N0 of 9 dB. WDOG_SCALE
       is 0 and WDOG_BASE steps from 866 to 884, one batch for each value,
       so that the limit crosses the decode time and at some value the
       expiry falls in the cycle in which the search unit takes the result.
       The sweeps run with four engines and with engine 0 alone at
       RESTART_LIMIT 200 and GOOD_CLEAR 16, and with engines 0 and 1 at
       RESTART_LIMIT 0 and GOOD_CLEAR 1. Every frame must either fail whole
       (HYP_ENGINE_ERROR, one watchdog entry that names its hypothesis, one
       count in each of CNT_WDOG and CNT_RESTART) or stand whole (the
       model's record, no entry and no count). At RESTART_LIMIT 0 a batch
       with a watchdog entry must leave exactly one engine quarantined, one
       that the log names, and any other batch must leave none. ENGINE_EN is
       then cleared and set, so that no restart count carries over to the
       next value. After each sweep a batch at the reset WDOG_CFG must give
       JOB_OK.
     - "Errors", watchdog expiry and quarantine
     - passes on seeds 1 and 2. Up to WDOG_BASE 875 every frame fails, and
       from 876 every frame that runs alone on its engine stands. With
       engine 0 alone and two hypotheses one of the two fails from 876 on.
       The test takes 155,000 cycles (56 s of wall time run alone)

Results
^^^^^^^

Measured on seed 1 with ``make test-top_ras``. Seeds 2 and 3 give the same
outcomes, and their worst times to the posted error are 349 and 388 cycles.
The time to the posted error is the figure that each test checks against
2,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - fault
     - cycles to the posted error
     - note
   * - LLR bank, double flip
     - 25
     - six hypotheses failed, single flips corrected
   * - LLR staging accumulator, double flip
     - 136
     - two hypotheses of the AL 16 candidates failed
   * - engine stage flops, parity
     - 146
     - only the hypothesis of the flipped frame failed
   * - stages 7 and 8, double flip
     - 20
     - only the hypothesis of the flipped frame failed
   * - bit memory, double flip
     - 387
     - only the hypothesis of the flipped frame failed
   * - program store, double flip
     - 163
     - every hypothesis that streamed the store afterwards gets HYP_PROG_ERROR
   * - search landing buffer, double flip
     - 15
     - JOB_MEM_ERROR with no record
   * - winning path's bit memory
     - 101
     - flipped at 85 % of a 742-cycle decode, HYP_MEM_ERROR, no detection
   * - watchdog expiry
     - 27
     - from the limit of 1,280 cycles (N = 256), the requeued hypothesis
       matches the model
   * - descriptor and table read errors
     - 13 to 21
     -
   * - record and summary write errors
     - 13 to 71
     -
   * - status write error
     - 4
     - status read from the error log
   * - SLVERR on the last record during a deadline abort
     - 45
     - JOB_AXI_ERROR
   * - encoder payload buffer, double flip
     - 136
     - JOB_MEM_ERROR with no frame
   * - rate matcher frame buffer, double flip
     - 216
     - JOB_MEM_ERROR with a frame cut at 1,472 of 8,192 bits, abort flag set
   * - LLR bank word loaded by four siblings, double flip
     - 36 (N = 128), 37 (N = 256)
     - from the engine enable, 31 to 52 on seeds 2 and 3 run alone. The four
       siblings failed and CNT_UNC_LLR moved by 8 at each size.
   * - CRC entry, one flipped bit
     - 95 (163 at most on seeds 1 to 3)
     - only the hypothesis of the flipped frame failed, on all four
       engines, both frames and both batch slots

The scrub reads as busy until cycle 2,046 after reset and as clear from cycle
2,048, within one APB access of the stated 2,048 cycles. In the quarantine
test engines 0 to 2 are quarantined and engine 3 keeps the batch running. The
soak runs 16 rounds, every fault kind at least once, with no scoreboard or
assertion failure. Run alone on seeds 1 to 3, the soak pulses ENC_ABORT in
four rounds (two, one and one), and each pulse cuts the open frame and ends
its job JOB_ABORTED.

In ``ras_close_walk`` on seed 1 no walk event comes after a close. Closes 8,
12 and 16 cycles after the ending beat give 1, 5 and 8 reported candidates,
of which 0, 3 and 7 end HYP_LLR_ERROR, and CNT_LLR_ERR moves by 2, 6 and 9.
Closes up to the ending beat's cycle give no walk, and every hypothesis of
the cut and missing candidates ends HYP_ABORTED. An event sent in the cycle
before the close may still end HYP_ABORTED, which the ordering rule allows.

``ras_crc_flips`` flips entries of noiseless hypotheses of the sent size only,
so entries of frames that stop early are not targeted. It finds the entries
through internal signals of fth_crc and fth_pe (``crc_started``,
``count_r``), not through ports.

Running
^^^^^^^

``make test-top_ras`` runs the fourteen tests in one ``tb_top`` run. The
plusarg ``+RAS_ROUNDS`` sets the soak length (16 by default). The whole group
runs about 590,000 cycles on seed 1 (200 seconds of wall time in the plain
build beside a layout run), of which ``ras_wdog_result`` takes about 155,000
and ``ras_close_walk`` about 63,000.

Unit testbenches
----------------

Each unit that is hard to reach from the top level has its own testbench in
``dv/tb/<unit>``, run by ``make test-<unit>``. Expected values come from the
reference model or from the specification's rules coded in the testbench.
Every test below is in ``make test`` and in the coverage run of CI.

============  =====================================================================
test          what it checks
============  =====================================================================
mem           SECDED and parity wrappers at every macro tiling used, backdoor
              single and double flips, the scrub after reset and after a reset in
              traffic
vectors       the model's encoder against every DCI and UCI vector
model         the model's decoder on every noiseless DCI vector, and the CRC order
              property of every legal code
model_proof   codes of N = 16 against a separate encoder, and the model's list
              decoder against an exhaustive maximum-likelihood decoder
frz           every legal DCI program against the model, slot reuse, supply to
              four engines, store errors, encode masks of every code size and
              mode, the PC boundaries, random legal encode codes against the
              model, decode and encode requests meeting, answer buffer errors,
              reset during masks, shortened codes whose E is not a multiple of
              N / 32 (``odd_e``)
llr           rate recovery of every legal K against the model, sequence rules,
              malformed candidates, one-beat and unkept first beats and beats
              ahead with no batch queued (``first_beat``), ingest rate, load
              time, bank errors
path          split selection, tie-break, saturation and SPC rules
path_proof    the same at the proof size, and 70 codes of N = 16 decoded leaf by
              leaf against the testbench's own list decoder (every noiseless code
              at metric 0, split counts from the node and list rules)
crc           syndromes, RNTI masks, flags and the final choice, a flipped bit in
              a queued entry (error at its update, HYP_MEM_ERROR finals) and in a
              free slot (no effect)
crc_proof     the same at the proof size, and 17 CRC6 code cases of N = 16:
              detection on path 0 and on another path, threshold, CRC failure at
              the last leaf and early stop
engine        noiseless and noisy frames, equal metrics, all-pairs splits, early
              stop, threshold, two frames, latency, the older frame's latency
              with a younger decode joining it (``older_latency``), flush (a
              result waiting behind the other frame's among them), memory and
              program errors (a flipped CRC entry and leaves that no F or G
              produced among them), restarts at every point of a frame with the
              program uses checked, all against the model
engine_proof  the same tests at the proof size except the two latency tests,
              flush, restart and memory errors, plus codes sent with E = 16,
              all against the model, with the pointer-safety checkers bound
csr           register access, reset values, interrupt coalescing, the error
              log, every counter with its sums and saturation, fth_top_cnt alone,
              and a full log popped with a port entry offered in the pop's
              access phase, which takes the freed place, then again with a
              failed status held, which takes it while the port entry is
              dropped and counted
dma           prefetch, 4 KB splits, eight reads, status ring full, failed status
              writes, reset in traffic
srch          validation, expansion, dispatch order, records, ranking, duplicates
              (``dup_crc`` among them), deadline, abort, early termination,
              requeued results with their program uses, a host abort in the
              cycle of a dispatch
enc           CRC, parity-check bits and codewords of every N against the model,
              illegal edges, AXI, payload and mask errors, aborts at every stage,
              payload ECC flips, reset in traffic, the core's rate
rm            every UCI vector, every N and mode, the E boundaries, failed
              headers, aborts before, in and after a frame, codeword and frame
              buffer flips, reset in mid-frame, the coded-bit rate
ras           scrub length, watchdog expiry against the register formula, a
              result offered before the limit or held across it, both
              frames expiring, quarantine, the last working engine, re-enable,
              GOOD_CLEAR, a frame whose result is held past the end of its
              engine's restart (``late_result``), random traffic against a cycle
              model
============  =====================================================================

The ``_proof`` tests build their testbench a second time with
``FTH_PROOF_SIZE`` (list size 4, N = 16, Fathom-SCL design notes, "Proof
size"), in a build folder of their own. Their codes come from the compiler
rules of that size, and every noiseless code must be detected with its
payload at metric 0.

- ``make test-engine_proof`` passes all 312 checks at seeds 1 to 10. Its
  latency, flush, restart and memory error tests are not run at this size,
  because their timing points and backdoors follow codes of N = 512 and the
  shipped memories.
- ``make test-model_proof`` checks 200 codewords at E of 16, 108 and 1,728
  against an encoder built from the polar sequence, a CRC by polynomial
  division and the generator matrix, and 300 noiseless frames. For 1,440
  noisy frames at -2 to 10 dB per mother-code bit, a winner's metric must
  equal the metric of its own word and never exceed that word's
  maximum-likelihood score, and from 8 dB on the list decoder must return
  the maximum-likelihood word. Seeds 1 to 9 pass, and the list decoder never
  returned a word worse than the maximum-likelihood word.
- ``model_proof`` checks agreement with maximum likelihood and the
  compiler's split counts, not the list rules against a second
  implementation. Those rules are pinned by the comparison of ``engine_proof``
  with the model.

Accuracy and false alarm
------------------------

The block error rate and false-alarm figures are measured on the decoder
model (``fth_dec_model``), which the RTL matches bit for bit on every
regression frame. ``dv/tb/accuracy/tb_accuracy.sv`` is a Verilator harness
that reads frames of 6-bit channel LLRs, runs the model's rate recovery and
decode with eight RNTIs and the threshold given for the frame, and writes the
outcome, RNTI index, metric and payload of each frame. With ``+paths`` it
also turns the model's early stop off and writes the metric and CRC check
value of each of the eight final paths.
``dv/scripts/accuracy.py`` draws the frames, runs the harness and a
floating-point baseline on the same frames, and writes ``accuracy.json`` into
the build folder. ``make accuracy`` runs the block error rate study, the
false-alarm study and a study of the metrics of correct decodes outside CI,
and fails when a figure misses its target or was not measured. Every figure
of this section comes from ``make accuracy`` at its default seed, 3212.

Channel and quantization
~~~~~~~~~~~~~~~~~~~~~~~~

Every frame carries a random payload and eight distinct random RNTIs, all
enabled, with the CRC masked by one of them at a random index. The coded bits
are sent as BPSK symbols of unit energy over AWGN with noise variance
``1 / (2 Es/N0)``. We quote Es/N0 per coded bit. Eb/N0 per payload bit is
``Es/N0 + 10 log10(E / A)``, which moves both decoders alike and leaves the
gap unchanged.

The channel LLR of a coded bit is ``clip(round(4 * 2y / sigma^2), -32, 31)``,
a 6-bit two's-complement value with positive meaning bit 0, as the LLR port
carries it. One step is 0.25 in natural-log units and the clip level is about
7.8.

- The decoder is min-sum with a list metric, so its decisions depend on the
  scale only through rounding, clipping and saturation.
- At the Es/N0 of BLER 10^-2 the mean LLR is about 1.0 at the AL 4 and AL 8
  points, and the clip level lies 4.6 standard deviations above it. At the
  AL 2 point the mean is 3.8 and about 8 % of the values clip.
- Stored and internal LLRs saturate at 127, four times the channel clip,
  which leaves room for the repetition sums of AL 8.
- The scale of 4 lies inside the range that loses nothing. With 3,000 frames
  at one Es/N0 per code point (``ACCURACY_ARGS=--scale``), scales 2 to 6 give
  the same error count within its statistical spread, while scale 1.5 loses
  at AL 8 and scale 8, which clips 40 % of the values at AL 2, loses there.
- The largest metric of a correct decode in the metric study is 573, well
  inside the 12-bit range.

Baseline
~~~~~~~~

py3gpp 0.6.0's ``nrPolarDecode`` is a plain SC decoder at N = 2^nmax without
rate matching, so the baseline is a NumPy decoder of our own in
``accuracy.py``:

- successive-cancellation list decoding with L = 8, bit by bit, in double
  precision, with the exact box-plus rule for F and ``ln(1 + exp(-x))``
  metric updates
- rate recovery that sums repeated positions, reads punctured positions as 0
  and shortened positions as +1,000
- the CRC checked on every path of the final list against the same eight
  RNTIs, and the best-metric path that passes as the decision.

Code construction and the CRC come from ``gen_vectors.py`` (py3gpp and
sionna-no-rt). Before it starts, the driver compares its encoder with the
generator's chain on four frames of each code point, and checks that both
decoders decode 16 noiseless frames per point.

As a check on the baseline itself, the run decodes 1,000 frames per code
point at the lowest Es/N0 without the CRC (``--cross-check``) and compares
the best-metric path with sionna-no-rt's ``PolarSCLDecoder`` (L = 8, double
precision) on the same LLRs. sionna replaces rate-1 sub-trees with a single
flip, so a few frames can differ.

===============  ===============  =============  =============
code point       baseline errors  sionna errors  same decision
===============  ===============  =============  =============
A = 100, AL 2    111              112            998
A = 64, AL 4     97               100            996
A = 140, AL 8    85               86             997
===============  ===============  =============  =============

A block is correct only when the outcome is ``HYP_DETECTED`` with the sent
payload and the sent RNTI index. The same rule applies to the baseline.

Code points
~~~~~~~~~~~

=====  ====  ===  ===  ===  =============  ====================================
A      AL    E    N    K    rate matching  reason
=====  ====  ===  ===  ===  =============  ====================================
100    2     216  256  124  shortening     highest rate of the three (0.57)
64     4     432  512  88   puncturing     the 512-bit code punctured
140    8     864  512  164  repetition     largest payload, 352 bits repeated
=====  ====  ===  ===  ===  =============  ====================================

Together they cover every rate-matching mode, both mother code sizes above
128 and the longest program.

The thresholds are set per aggregation level, so the false-alarm study and
the metric study run one code per level, the largest legal payload. At AL 1
this is A = 84, where K equals E. Each runs at the Es/N0 where the model's
block error rate is near 10^-2, found from short runs of the model alone.
The BLER column is the model's at that point in the metric study.

=====  ====  ====  ===  ===  =============  ========  ======
AL     A     E     N    K    rate matching  Es/N0     BLER
=====  ====  ====  ===  ===  =============  ========  ======
1      84    108   128  108  shortening     +6.2 dB   0.0070
2      140   216   256  164  shortening     +1.9 dB   0.0080
4      140   432   512  164  puncturing     -2.7 dB   0.0125
8      140   864   512  164  repetition     -5.9 dB   0.0127
16     140   1728  512  164  repetition     -8.8 dB   0.0050
=====  ====  ====  ===  ===  =============  ========  ======

Block error rate
~~~~~~~~~~~~~~~~

Each code point runs four Es/N0 points 0.15 or 0.2 dB apart that bracket
BLER 10^-2, with 20,000 frames per point, and both decoders see the same
frames. The Es/N0 at 10^-2 comes from a least-squares line of
``log10(BLER)`` over the four points, weighted by the error count. The
uncertainty of the gap is the 95 % interval of a paired bootstrap over the
frames (400 draws), which keeps the correlation of the two decoders on each
frame. A point counts as near 10^-2 when its BLER lies between 0.3 and 3
times 10^-2, and every such point must have at least 100 errors in both
decoders.

Measured at the shipped thresholds (4095, see "False alarm"):

===============  ==============  ==============  ========  ================  ===========
code point       model Es/N0     baseline Es/N0  gap       95 % interval     fewest
                 at 10^-2        at 10^-2                                    errors near
                                                                             10^-2
===============  ==============  ==============  ========  ================  ===========
A = 100, AL 2    -0.201 dB       -0.213 dB       0.012 dB  -0.004 to 0.025   161
A = 64, AL 4     -5.855 dB       -5.879 dB       0.024 dB  0.012 to 0.036    101
A = 140, AL 8    -5.872 dB       -5.909 dB       0.037 dB  0.025 to 0.051    101
===============  ==============  ==============  ========  ================  ===========

In Eb/N0 the model reaches 10^-2 at 3.14, 2.44 and 2.03 dB. The target is a
gap of at most 0.25 dB, and the upper end of the interval is below it at all
three points. The error counts behind the table, with 20,000 frames per
point:

===============  =======  ============  ===============
code point       Es/N0    model errors  baseline errors
===============  =======  ============  ===============
A = 100, AL 2    -0.60    752           708
A = 100, AL 2    -0.45    465           428
A = 100, AL 2    -0.30    272           271
A = 100, AL 2    -0.15    170           161
A = 64, AL 4     -6.10    506           453
A = 64, AL 4     -5.90    238           221
A = 64, AL 4     -5.70    118           101
A = 64, AL 4     -5.50    46            48
A = 140, AL 8    -6.20    733           629
A = 140, AL 8    -6.05    419           368
A = 140, AL 8    -5.90    220           191
A = 140, AL 8    -5.75    121           101
===============  =======  ============  ===============

False alarm
~~~~~~~~~~~

A noise-only hypothesis carries LLRs of pure noise (``y = n``), quantized as
above with the noise variance of its level point, and eight distinct random
RNTIs. Each level runs 200,000 hypotheses at its shipped threshold. The
harness decodes every hypothesis to the last leaf with the early stop off
(``+paths``). This changes no outcome except that ``HYP_EARLY_STOP`` becomes
``HYP_CRC_FAIL``, because a flagged path keeps its place and its metric, so
the list never depends on the CRC. The script recomputes the final choice
from the eight final paths and fails unless it equals the model's outcome
and metric on every hypothesis.

We take the expected false-detection rate from the final paths as follows:

- A final path passes the CRC when its eight unmasked check bits are zero
  and its 16 masked bits equal one of the R enabled RNTIs. For a path of a
  noise-only hypothesis this has probability ``p = R x 2^-24``, which is
  4.8 x 10^-7 at R = 8.
- Whether a path passes does not depend on its metric.
- The expected number of false detections per hypothesis at a threshold T
  is then ``p`` times the mean number of final paths with metric at or
  below T. With every path below T it is ``8p``, 3.8 x 10^-6 per
  hypothesis or 0.76 per 200,000.

The check values test the first point. The share of final paths whose top
k check bits are zero must lie within four standard deviations of ``2^-k``
for k = 8, 12 and 16, or the run fails. The second point rests on the
shape of the CRC and is not tested beyond the two CRC passes below, whose
metrics lie near the medians of their levels.

Measured at thresholds of 4095:

========  ==========  ==========  ==========  ========  ==========
level     hypotheses  CRC fail    passed CRC  detected  expected
                                                        detections
========  ==========  ==========  ==========  ========  ==========
AL 1      200,000     200,000     0           0         0.76
AL 2      200,000     199,999     1           1         0.76
AL 4      200,000     200,000     0           0         0.76
AL 8      200,000     200,000     0           0         0.76
AL 16     200,000     199,999     1           1         0.76
total     1,000,000   999,998     2           2         3.81
========  ==========  ==========  ==========  ========  ==========

The check values of the same final paths:

========  ===========  ==========  ==========  ==========
level     final paths  top 8 bits  top 12      top 16
                       zero        bits zero   bits zero
========  ===========  ==========  ==========  ==========
AL 1      1,600,000    6,167       380         28
AL 2      1,600,000    6,277       369         26
AL 4      1,600,000    6,204       384         32
AL 8      1,600,000    6,192       355         17
AL 16     1,600,000    6,182       405         20
total     8,000,000    31,022      1,893       123
expected  8,000,000    31,250      1,953       122
========  ===========  ==========  ==========  ==========

Two hypotheses passed the CRC and were reported as detections, one at AL 2
with metric 45 and one at AL 16 with metric 413, against 3.81 expected. The
target of at most one in 200,000 allows five in 1,000,000, so it is met. The
check values follow ``2^-k`` within their spread. The margin is small,
because the rate rests on the CRC alone: with 0.76 expected per 200,000, a
run of 200,000 gives two or more with a probability of about 18 %.

The metric study decodes 20,000 frames at each level point with a sent DCI
and keeps the metric of every correct decode. The two distributions, in
metric units of the model:

=====  ===================================  ===================================  =========  ==========
level  noise-only final paths               correct decodes                      halving    correct
       min / p1 / p50 / p99 / max           min / p50 / p99 / p99.9 / max        threshold  decodes
                                                                                            above it
=====  ===================================  ===================================  =========  ==========
AL 1   0 / 0 / 0 / 2 / 5                    0 / 0 / 18 / 26 / 30                 none       \-
AL 2   15 / 29 / 45 / 62 / 91               0 / 45 / 103 / 125 / 141             44         51.7 %
AL 4   238 / 284 / 332 / 382 / 432          140 / 276 / 382 / 410 / 450          331        10.6 %
AL 8   313 / 365 / 415 / 467 / 525          180 / 357 / 466 / 501 / 532          414        11.6 %
AL 16  325 / 377 / 429 / 483 / 561          196 / 358 / 472 / 513 / 573          428        7.5 %
=====  ===================================  ===================================  =========  ==========

The halving threshold is the largest T with at most half of the level's
noise-only final paths at or below it. At AL 1, 51.5 % of the noise-only
paths have metric 0, so no threshold halves the rate there.

The distributions overlap at every level, and the noise-only paths do not
lie above the correct decodes. Each halving threshold rejects 7 % to 52 % of
the correct decodes at its level point, which raises the block error rate
at that point from between 0.005 and 0.013 to between 0.08 and 0.52, far
beyond the 0.25 dB that the target leaves. On the frames of the block error
rate study, the halving thresholds of AL 2, 4 and 8 give the
model a block error rate of 0.96 to 0.98 at A = 100, 0.56 to 0.62 at A = 64
and 0.10 to 0.16 at A = 140 over the Es/N0 grids, where the baseline stays
between 0.002 and 0.035. The smaller payloads lose more, because their
correct decodes carry larger metrics. A threshold at the 99.9th percentile
of correct decodes keeps at least 99.9 % of the noise-only paths below it,
so it buys nothing. The shipped threshold is therefore 4095 at every level,
and the false-detection rate rests on the CRC alone.

The overlap comes from the channel of the study. At BLER 10^-2 a noise-only
candidate's LLRs are smaller than those of a sent DCI at the same noise
variance, so the list finds noise paths with small penalties. At a higher
Es/N0 the noise-only LLRs grow with ``1 / sigma`` while the correct metrics
shrink, so we expect a threshold to separate the two there, but that case
is not measured.

Not covered
~~~~~~~~~~~

- The block error rate gap is measured at the three code points only. At
  AL 1 and AL 16 only the model's own block error rate is run.
- The threshold studies use the largest payload of each level. Smaller
  payloads have more frozen bits, which changes both distributions, and
  are not run.
- Noise-only hypotheses use the noise variance of BLER 10^-2, not that of
  a higher Es/N0 or of a receiver's noise estimate.
- Only BPSK over AWGN with an exact noise variance is run.

Running
~~~~~~~

``make accuracy BUILD=<dir> PYTHON=build/venv/bin/python`` builds the
harness and runs the three studies in the environment of ``make vectors``.
The block error rate study keeps to two processes, the harness and the
baseline, and the metric and false-alarm studies run two harness processes
(``--processes``). The run of the figures above took 108 minutes on a
machine shared with other jobs, 61 for the metric and false-alarm studies
and 46 for the block error rate study.

``ACCURACY_ARGS`` passes options to ``accuracy.py``: ``--frames`` per Es/N0
point, ``--hypotheses`` per level, ``--metric-frames`` per level,
``--processes``, ``--seed``, ``--scale``, ``--grid`` (Es/N0 points per code
point as JSON), ``--codes``, ``--cross-check``, ``--halving`` (thresholds
whose gap to report when the false-alarm study is skipped), ``--skip-bler``,
``--skip-metric`` and ``--skip-false-alarm``. A subset of the code points
(``--codes``) needs a ``--grid`` entry for each code it names, and a run of
a subset always counts as failed, because both targets need all three
points.

Gate-level tests
----------------

The gate-level tests run the synthesized netlist of ``fth_top_e1``, which is
fth_top at ``NUM_ENGINES = 1`` from the same RTL with the engine netlist of
``make synth DESIGN=fth_pe`` joined in (``make synth DESIGN=fth_top_e1``).
A four-engine netlist has about 3.3 million cells, too many for a
gate-level simulation here. Both tests run outside CI, in Icarus
Verilog, with the ASAP7 standard-cell models of the PDK (UDP flops included)
and the project's macro models of ``rtl/mem/sim``. No cell model is written
or changed by the project. The macro models start with random contents, and
every flop starts at X.

``make netlist-reset`` (``dv/tb/netlist/tb_net_reset.sv``) holds reset for 8
cycles with every input idle and CB TREADY high, reads ID in the first cycle
after release, polls STATUS until SCRUB_BUSY reads 0, reads ENGINE_EN and
ENGINE_STATE, and runs 1,000 more cycles. It passes when:

- o_irq, o_pready, o_pslverr, every AXI VALID and READY output, o_axi_wlast,
  o_llr_tready, o_cb_tvalid and o_cb_tlast are 0 or 1 in every cycle from the
  first cycle after release to the end;
- PREADY is high and PSLVERR low in every access phase, and ID reads its value
  in the first cycle after release;
- SCRUB_BUSY reads 0 within 4,096 cycles;
- ENGINE_EN reads ``2^NUM_ENGINES - 1`` and ENGINE_STATE reads 0.

``make netlist-test`` runs one top-level test on the netlist by replay.
``tb_top`` is built on the one-engine RTL with ``TB_TOP_PORTS_ONLY``, which
leaves out the recovery and performance groups, because they reach into
every engine. It runs ``net_smoke``: a small batch (sizes 40 and 60, AL 2 and
4, two transmitted DCIs) and one encode job (A = 64, E = 256) under the
default backpressure, checked by the scoreboard against the model and the
encoder reference as in every top-level test, with at least one detection
and one compared coded-bit frame required. ``tb_net_record.sv``, bound into
fth_top, writes the inputs sampled at every clock edge and the outputs just
before it. The netlist bench then applies each line's inputs after the
previous edge and compares the outputs a quarter period before the next
edge. The interrupt, PREADY, PSLVERR and every handshake output must equal
the RTL's in every cycle from the second reset cycle, X counting as a
difference. Addresses, data, strobes, TLAST and TUSER are compared while
their VALID is high, and PRDATA in every read access phase, because the RTL
run starts from random flop values. The test fails on a difference, a
missing trace, an unparsed line or a trace without its end line.

``make netlist-rtl`` runs the two benches on the RTL in Verilator. It checks
the benches and shows that the trace replays on the design it was recorded
from. Verilator has two states, so it does not check X there.

``make synth DESIGN="fth_pe fth_top_e1" SYNTH_TIMING=0`` makes the netlist
without the timing step, which needs about 12 GB for fth_top and gives no
figure these tests use. The Icarus compile of the netlist needs about 12 GB,
and a replay run about 4.3 GB.

Two-state replay
~~~~~~~~~~~~~~~~

An X in the four-state replay can be a real dependence on power-up state or
pessimism of the mapped logic, such as an XOR of a known select with old
contents. ``make netlist-random`` tells the two apart. It replays the same
trace on the same netlist in Verilator, which has two states, with every
flop of the netlist and every word of the macro models drawn at random, once
for each of ``NET_SEEDS`` seeds (4 by default, ``+verilator+seed+1`` and
on). The comparison is that of ``make netlist-test``, so every handshake
output must equal the RTL's in every cycle. A seed passes on the PASS line
of the bench. It fails on a mismatch, on a bench that does not build or
does not finish, and after ``NET_RANDOM_LIMIT`` (60 minutes). If every seed
passes, the X of the four-state replay does not change the outputs for these
draws and is taken as pessimism. A failing seed is a real dependence, and
its log names the first cycles that differ.

Unlike the power-up sweep of the RTL, every flop of an array is drawn on
its own here, because each is a cell of its own.

Yosys writes a Verilog model of each ASAP7 cell from the function in its
Liberty file (the SS libraries of the flow, flops and latches included), and
the macros are the project's models of ``rtl/mem/sim``. The clock-gate cells
(ICG) have no function in the Liberty files and are left out, so a netlist
that used one would not build. The flow's dont-use list excludes them.
``NETLIST`` can name a netlist of another build folder.

The netlist is too large for one Verilator run, so it is built in blocks:

- ``dv/tb/netlist/net_blocks.py`` writes each module of the netlist to a
  file of its own. The uniquified modules of Yosys get plain names
  (``fth_pe_ptr$fth_pe.g_frame[0].u_frame.u_ptr`` becomes
  ``fth_pe_ptr__g_frame_0_u_frame_u_ptr``), and nothing else changes.
- Every netlist module made from an RTL module in ``NET_HIER_BLOCKS`` is
  built as a library of its own (``--lib-create``), inner blocks first, from
  its own files and the wrappers of the blocks inside it.
- The bench is built last, from the flat fth_top shell and the libraries.

The default blocks are fth_pe, fth_pe_core, fth_pe_psum, fth_pe_llr_mem,
fth_crc, fth_pe_ptr, fth_path and fth_pe_decide, which make 11 blocks in the
one-engine netlist. Verilator's own ``--hierarchical`` cannot bound the
memory, because each of its passes parses the whole netlist, and its first
pass on the ``fth_top_e1`` netlist was ended by the kernel at 11.5 GB.

``make netlist-cells`` checks these cell models against the PDK's. It runs
the netlist of ``make synth DESIGN=fth_crc_buf`` for 5,000 cycles of fixed
pseudo-random inputs, once in Icarus with the PDK's cell models, starting
from X, and once in Verilator with ours for each seed. Every output bit
that Icarus has at 0 or 1 must be equal. The check covers only the 48 cell
types of that netlist, whose only flop is DFFHQx4 (as in the fth_pe_leaf
and fth_rm_fbuf netlists). ``make netlist-random`` lists the cell types of
its netlist that the check has not compared.

===================  =========================================================
run                  result
===================  =========================================================
netlist-cells        passed: 4,182,279 known output bits of 4,195,000 compared
                     per seed with no difference, 4 seeds, 105 s in all
netlist-cells with   FAILED as it should: 11,052,022 of 16,767,279 known bits
one AND of the AO21  differ (20,000 cycles)
model made an OR
replay bench on the  passed on seeds 1 to 4: 3,889 of 3,891 trace cycles
one-engine RTL with  compared with no mismatch, 7 to 10 s a seed
the flags of
netlist-random
netlist-random on    not run to a result: the bench did not build, so no seed
the netlist before   ran
the two X changes
===================  =========================================================

The RTL run was a build by hand of ``tb_net_replay.sv`` with
``-DNET_RTL=1``, the RTL file lists and the flags of netlist-random. It
shows that the bench, the trace and the seed loop work in two states from
random flop values, and that the RTL itself does not depend on them in
these four draws.

The one attempt on a full netlist used that of commit 65f6586, the RTL
before the two X changes of "Tracing the X" (``make synth DESIGN="fth_pe
fth_top_e1" SYNTH_TIMING=0``, 1,221,125 cells and macros), with a trace
recorded from the same commit. The steps of ``make netlist-random`` were
run by hand with two C++ jobs on a shared machine. Each figure below is that
of one Verilator call with its C++ compile.

=================================  =======  ===============  ========
block                              cells    build time       peak
=================================  =======  ===============  ========
fth_pe_decide                       19,054  127 s            0.44 GB
fth_pe_ptr, frame 0                 27,866  119 s            0.61 GB
fth_pe_ptr, frame 1                 29,076  112 s            0.65 GB
fth_path                            28,992  121 s            0.60 GB
fth_crc with both fth_crc_buf       81,874  378 s            1.73 GB
fth_pe_llr_mem, frame 0             90,741  472 s            1.76 GB
fth_pe_llr_mem, frame 1             93,104  475 s            1.81 GB
fth_pe_psum, frame 0                98,389  182 s, C++ only  1.20 GB
fth_pe_psum, frame 1                98,931  517 s            2.08 GB
fth_pe_core with its leaf, array   144,970  835 s            3.01 GB
and wide memory
fth_pe, the rest of the engine      51,845  146 s            1.11 GB
fth_top shell and bench            457,283  stopped after    4.3 GB
                                            62 min
=================================  =======  ===============  ========

Every engine block built, but the shell did not. Verilator stayed in its
module-inlining pass, in one list walk whose time grows with the number of
instances of one cell type. A test module of 10,000 INVx1 cells takes 122 s
there, and the shell has 80,317 AO21x1 cells. Neither ``--flatten``,
``-fno-inline`` nor ``--inline-mult 0`` avoids the walk. The build was
stopped after 62 minutes, so no seed ran, and whether the X of the
four-state replay is a power-up dependence or pessimism is still open. A
shell that builds must hold fewer instances of each cell type in one
Verilator run, for example by splitting it or by spreading its cells over
renamed copies of each cell model.

Results
~~~~~~~

The last replayed netlist was made from the RTL with the entries of the
program word queue cleared at reset, before the two X changes of "Tracing
the X" (``make synth DESIGN=fth_pe`` and ``make synth DESIGN=fth_top_e1
SYNTH_TIMING=0``). The latest netlist (``make synth DESIGN=fth_top_e1
SYNTH_TIMING=0``, 21 min 36 s), of the RTL before the split of
fth_pe_leaf into path and frame modules, has been run once in
each bench.

======================  ====================  ==================================
target                  design                result
======================  ====================  ==================================
``make netlist-rtl``    one-engine RTL with   passed: scrub done 2,053 cycles
                        both resets and the   after release, 3,889 of 3,891
                        older-frame rules     trace cycles compared with no
                                              difference
``make netlist-test``   netlist before the    FAILED: AWVALID X from cycle
                        two X changes         2,527, WVALID from 2,528, where
                                              the RTL has 0. 2,752 mismatches
                                              in 3,889 compared cycles,
                                              1,937 s in Icarus, 12 GB peak in
                                              the compile
``make netlist-reset``  netlist before the    passed: every control output
                        two X changes         known in all 3,072 cycles
                                              checked, SCRUB_BUSY 0 at cycle
                                              2,053 after release, 1,435 s,
                                              12 GB peak in the compile
``make netlist-test``   latest netlist        FAILED: LLR TREADY X from
                                              cycle 2,128, AWVALID from 2,129,
                                              WVALID from 2,130, where the RTL
                                              has known values. 5,314
                                              mismatches in 3,889 compared
                                              cycles, 641 s in Icarus, 12.3 GB
                                              peak
``make netlist-reset``  latest netlist        passed: every control output
                                              known in all 3,072 cycles
                                              checked, SCRUB_BUSY 0 at cycle
                                              2,053 after release, 527 s,
                                              12.3 GB peak
======================  ====================  ==================================

On the latest netlist the first X reaches LLR TREADY at cycle 2,128, and
AWVALID a cycle later. The netlist of the RTL before the watchdog and encode
status mends went X first at cycle 2,204, while the coded-bit frame of the
encode job was formed, and the netlist before the two X changes only at
2,527. Where the first X appears thus depends on how each synthesis maps the
design, so some X of power-up survives in a mapped form. It has not been
traced.

On the netlist before the two X changes, every compared output of the
failing replay equals the RTL's up to cycle 2,526, including the coded-bit frame (CB TVALID in cycles 2,214 to 2,223 of
the RTL) and the AXI write that follows it (AWVALID at 2,228). AWVALID goes
X during the decode of the search batch, 320 cycles before the RTL writes
its first record (2,847).

Tracing the X
~~~~~~~~~~~~~

Each X that reached a port in a replay was traced outside the make targets.
A watch logs every cycle in which a net turns X or known, and a walk goes
back from the output through the cells that drive it, and through each flop
to the cycle in which it turned X. Every chain found so far starts at flops
without a reset, whose X survives a write or a clear only because of how
the logic is mapped. Nothing in the design may rely on initial values, so
each is removed in the RTL.

=================================  ==========================================
flop or port                       RTL change and reason
=================================  ==========================================
o_axi_wlast, o_cb_tlast            reset, because they stay X in every cycle
                                   of ``make netlist-reset`` otherwise
row banks of ``fth_enc_xform``     cleared at reset, because the mapped
(``row_r``, ``parity_r``)          replacing write XORs the old contents
stack depth of ``fth_frz_walk``    cleared at reset, because the mapped clear
                                   of bit 1 reads the old bit 0
entries of ``fth_pe_fifo`` in      cleared at reset, because their unwritten
``fth_pe_prog``                    words reach the CRC entry port of an idle
                                   frame
entries of ``fth_crc_buf``         cleared at reset, because the mapped write
(``entry_r``)                      XORs the old contents
CRC entry port of ``fth_pe_prog``  a CRC lane carries zero unless the head
                                   word is live, because the data of an idle
                                   frame would pass ungated while its valid
                                   is low
=================================  ==========================================

The last two are the two X changes. The chain below was traced on a
netlist before the queue entries were cleared. The last replayed netlist,
with that clear, fails in the same cycles with the same mismatches, and its
chain has not been traced.

=====  ==========================================================
cycle  flop that turned X
=====  ==========================================================
2,483  ``u_crc.g_buffer[0].u_buffer.entry_r``, entry 2, value bit 20,
       written from the CRC entry port of fth_crc_buf in the cycle before
2,496  the same bit in entry 1, then in entry 0 (the head) at 2,510,
       as the buffer pops
2,520  ``u_crc.upd_error_r``, the parity error of the head
2,521  ``u_crc.o_node_err``
2,522  ``g_frame[0].u_frame.u_seq.state_r`` bit 3, bits 1 and 0 at
       2,522 and 2,523
2,523  ``o_res_valid`` and ``o_res`` bits 191 and 192 of fth_pe
2,524  ``u_srch.u_rec.o_resolve_code`` bits 2 and 3, then
       ``u_srch.u_rec.state_r`` at 2,525
2,526  ``u_dma.u_wr.cur_valid_r``
2,527  ``u_dma.u_wr.aw_valid_r`` (AWVALID), WVALID one cycle later
=====  ==========================================================

In cycle 2,482 the CRC entry port (``i_entry`` of fth_crc) was X in 124 of
its 128 bits, from the unwritten queue entries of frame 1, which had no
program yet, while the push valids, the count and the clear of the buffer
were known. A second
input of the sequencer state went X in the same cycles, the read error of
the LLR memory (``o_rd_err``) from chunk flops that had never been written.

An audit of the RTL along this chain finds every flop group qualified by a
valid that is reset. The CRC buffer entries and the CRC entry port are the
only places where an X can pass, and only by gate-level pessimism, which the
two X changes remove. This explains the X of the last replay without a
power-up dependence, but no netlist with the two X changes has been
replayed clean to confirm it. ``make test-engine`` (1,283 checks) and ``make
test-crc`` (3,956 checks) pass with them.

Some flops go X in the replay without reaching a port, and the RTL is not
changed for them, because each is masked or loaded again before a control
decision uses it:

- ``prog_ok_r`` and ``llr_ok_r`` of a search slot for the hypothesis entries
  beyond the batch, which ``pend_r`` masks in the ready vector;
- ``active_bank_r`` and ``active_rows_r`` of ``fth_enc_xform``, loaded again
  by the next drain request before they are read;
- the load and program request payloads of the engine while both request
  valids are 0.

Coverage
--------

``make coverage`` builds every testbench of the CI test list with
Verilator's line and user coverage and assertions on. It runs the same test
targets with the same seeds, each reporting pass or fail, and merges the data
of every run with ``verilator_coverage``, then reports line and branch
coverage per RTL unit and in total. The target is 90 % of the RTL's line
points and of its branch points after exclusions, with every cover point of
the test plan reached. ``make coverage`` fails when a test of the CI list
fails, when a run leaves no data, when either figure is below 90 % or when a
cover point is not reached. The known failures of the Makefile
(``KNOWN_FAIL``, empty today) run after the others and are reported, but
they do not fail the run. A run that fails stops in ``$fatal`` before it
writes its data, and its empty data file is then deleted, so a failing group
adds no points.

In CI the tests run only here. ``make test-coverage`` calls ``make
coverage`` and then repeats the count of passed and failed tests as its last
line. ``make test`` builds and runs the same tests without coverage in
``$(BUILD)``, for runs outside CI.

Builds and runs
~~~~~~~~~~~~~~~

The coverage run calls the ``test`` target with ``BUILD`` set to
``$(BUILD)/coverage`` and ``VERILATOR`` set to ``dv/coverage/verilate.sh``.
Every testbench is therefore built by its own rule and run by its own
``test-`` target, in build folders apart from the normal ones. The script:

- adds ``--coverage-line --coverage-user`` and the exclusion configuration
  to the Verilator command
- adds the cover point files to the ``tb_top`` and ``tb_engine`` builds
- places a wrapper in front of the binary that gives each run its own data
  file through ``+verilator+coverage+file+``, because one binary runs several
  seeds or several top-level groups and Verilator's default file is
  ``coverage.dat`` in the working folder
- compiles the constructors at ``-O0`` (``OPT_SLOW``).

Coverage puts tens of thousands of point registrations into the
constructors, which run once, and gcc at ``-O1`` does not finish those of
``tb_top`` within 40 minutes. A ``-CFLAGS -O1`` of a testbench would reach
the constructors as well, so the script passes it as ``OPT_FAST`` and
``OPT_GLOBAL`` instead.

The model self-tests (``vectors``, ``model``, ``model_proof`` and
``srch_model``) run in the coverage build as well, but the script builds
their testbenches (``COV_PLAIN_TOPS``) without coverage. They build no RTL
module, and the package functions that the model calls would be counted as
covered by them. Testbench, model and formal checker files are not
instrumented. Toggle coverage is not collected.

How points are counted
~~~~~~~~~~~~~~~~~~~~~~

The figures use Verilator's own point types, as ``verilator_coverage
--report hierarchy`` gives them per design unit:

- A line point is placed on every block of statements (the body of an
  ``always``, ``initial`` or function, and each ``case`` arm, the default
  arm included) and on every arm of an if-else-if chain.
- A branch point is placed on both arms of every other ``if``, where a
  missing ``else`` counts as an arm, and on both arms of every ``?:``.
- A continuous assignment without ``?:`` carries no point.

A point is hit when any run reached it once. "Lines" in the tables are line
points and "branches" are branch points. A source line can hold several
points, and a line with no statement of its own holds none.

Before the merge the hierarchy field of every point is set to one value and
the parameter suffix of the module name (``fth_crc_buf__D24``) is dropped.
Without this, a point of a module that is built into several testbenches or
parameter sets would be counted once per copy. Modules are summed into units
by the start of their name, with the memory wrappers and the shared packages
as units of their own.

The report is written to ``$(BUILD)/coverage/report``:

- ``summary.txt`` holds the unit and module tables
- ``annotate/`` holds every source with its counts, and an unhit line starts
  with ``%000000``
- ``uncovered.txt`` lists the runs of unhit lines, largest first
- ``cover.txt`` holds the count of every cover point
- ``exclusions.txt`` lists every excluded range with its reason.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions`` holds one exclusion per line: a file pattern, the
lines and the reason. The lines are given as ``all``, a range (``120-134``),
a regular expression between slashes (every matching line),
``function NAME`` (the function to its ``endfunction``) or ``ifndef
SYNTHESIS`` (each such block to its ``endif``). ``dv/coverage/exclusions.sh``
turns the file into Verilator ``coverage_off`` lines, so excluded code gets
no point at all. An entry that matches nothing or has no reason stops the
run. A change to the exclusions, the cover points or the script rebuilds
every testbench, because their own rules do not see it.

The file excludes:

- the simulation models of the macros in ``rtl/mem/sim``, which synthesis
  replaces by the platform macros
- every ``ifndef SYNTHESIS`` block, which holds assertions, their
  bookkeeping and the bit-flip backdoors
- two saturation functions of ``fth_pkg`` that no RTL module calls and only
  the model uses
- twenty functions that are evaluated at elaboration only, for a localparam
  or a generate condition
- the default arm of thirteen state machines whose enumeration has an arm
  for every state
- the test of TLAST on a good first beat in ``fth_llr_ingest`` (lines 297
  to 302), which no legal stream reaches, because the smallest candidate
  (AL 1, E = 108) has 7 beats and a batch with an aggregation level code
  above 4 is illegal
- every if or case arm whose statement is a ``return``.

The last entry works around Verilator 5.052, which never counts the point of
such an arm, even when it runs. On a small module whose function returned
from every case arm, every arm stayed at zero while the function was called
with each value. The whole line is excluded, so the implicit else arm of an
``if`` that returns goes with it. The pattern does not match an arm whose
``return`` stands on a line of its own, so ``fth_rm_walk.sv`` lines 71 to
75 count as missed although they run (their inner else arm is hit 32,123
times).

Cover points
~~~~~~~~~~~~

The corner cases of the test plan are SVA ``cover property`` statements in
``dv/coverage``, bound into the RTL from outside, with nothing added to
``rtl/``. The engine points are bound in both the ``tb_engine`` and the
``tb_top`` builds, and the others in ``tb_top`` only.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - cover point
     - bound into
     - condition
   * - ``c_equal_metrics``
     - ``fth_path``
     - A split reaches the second sorter stage with all 2L candidates valid
       and equal in metric.
   * - ``c_dec_puncture_edge``, ``c_enc_puncture_edge``
     - ``fth_frz``
     - A decode compile or an encode mask starts in puncturing mode
       (16 K <= 7 E), and one more K or one less E would shorten.
   * - ``c_dec_shorten_edge``, ``c_enc_shorten_edge``
     - ``fth_frz``
     - The same in shortening mode, and one less K or one more E would
       puncture. A decode E is 108 times the aggregation level, so there
       only the step of K crosses.
   * - ``c_dec_e_above_n``, ``c_enc_e_above_n``
     - ``fth_frz``
     - The same in repetition mode with E > N.
   * - ``c_crc_pass_threshold``
     - ``fth_crc``
     - A final choice gives HYP_THRESHOLD, a CRC pass that the metric
       threshold rejects.
   * - ``c_deadline_last_wr_err``
     - ``fth_srch_slot``
     - An error response completes the last outstanding write of a batch
       that its deadline has cut, after every hypothesis has resolved.
   * - ``c_winner_bits_uncorr``
     - ``fth_pe_bits``
     - The traceback, which reads the winning path's bits only, ends with
       an uncorrectable error.

Two points are weaker than the case they stand for:

- The design cannot tell noise from a sent DCI, so the noise-only case is
  covered as a CRC pass that the threshold rejects. A noise-only hypothesis
  that passes both the CRC and the threshold is a false detection, which
  only the testbench can name.
- The slot sees SLVERR and DECERR alike, so ``c_deadline_last_wr_err``
  counts either.

Results
~~~~~~~

The last whole ``.ci/run`` (see "Run time in CI") ran ``make test-coverage``
in a fresh clone. All 26 test targets passed, and the coverage after
exclusions was:

===================  ==========================
measure              result
===================  ==========================
line points hit      1,195 of 1,195 (100.0 %)
branch points hit    2,038 of 2,050 (99.4 %)
cover points         10 of 10 reached
===================  ==========================

The per-unit figures of that run are in ``report/summary.txt`` of its build
folder. The packages ``fth_pkg``, ``fth_if_pkg``, ``fth_enc_pkg``,
``fth_mem_pkg``, ``fth_pe_pkg``, ``fth_rm_pkg``, ``fth_srch_pkg`` and
``fth_tables_pkg`` and the modules ``fth_pe_frame``, ``fth_ram_sp_cell`` and
``fth_ram_1r1w_cell`` carry no point after exclusions.

Uncovered code
~~~~~~~~~~~~~~

The 12 branch points that the last run missed are the input for new tests.
The list below is that of an earlier whole run, less the points that the
cases added since are known to reach (``first_beat`` of ``make test-llr``,
``odd_e`` of ``make test-frz`` and ``orphan_leaf`` of ``make test-engine``).
The report lists whole blocks only, so its single arms were carried over by
reading the RTL changes. The list has not been checked against the
annotated sources of the last run.

- ``fth_frz.sv`` line 291: a mask short enough to end the compile without
  a walk (``mask_short``).
- Saturation arms: ``fth_ras`` restart and good-decode streak counters
  (lines 147 and 148), ``fth_csr`` pending count at 255 (line 413).
- Single arms in ``fth_crc_buf`` (line 94), ``fth_frz`` (line 97),
  ``fth_frz_walk`` (lines 179 and 281), ``fth_llr_ingest`` (line 503),
  ``fth_ras`` (line 94) and ``fth_srch_prog`` (line 200). Every compile
  leaves W_HEAD, so the arm missed at ``fth_frz_walk`` line 179 is the wait
  there, which cannot happen inside fth_frz (see M02 under "Mutants").
- ``fth_rm_walk.sv`` lines 71 to 75, which run but are never counted (see
  "Exclusions").

The cases added for the points that earlier runs missed are:

- ``first_beat`` of ``make test-llr`` sends one-beat candidates at AL 1, 2
  and 16, a first beat with a lane unkept and no TLAST, and beats ahead of
  ``P`` while no batch is queued (``fth_llr_ingest.sv`` lines 304 to 311
  and the else arm of the head check at line 247). ``llr_first_beat`` of
  ``make test-top_main`` reaches lines 304 to 311 at the top level.
- ``odd_e`` of ``make test-frz`` compiles three shortened codes whose E is
  not a multiple of N / 32, which reach the one-bit rate-1 leaf at stage 0
  of ``fth_frz_walk.sv`` (lines 146 to 148). It also checks that the
  model's program of each of these codes holds such a leaf.
- ``orphan_leaf`` of ``make test-engine`` sends leaves that no F or G
  produced, after the header, after a left leaf and after a Comb, which
  give HYP_PROG_ERROR in ``S_RUN`` of ``fth_pe_seq.sv`` (lines 246 and
  247). A header word in ``S_RUN`` is not sent, because the design notes
  do not give the outcome of a second ``OP_HEADER``.

No DCI code reaches the one-bit leaf of ``fth_frz_walk``. In the reliability
sequence of py3gpp 0.6.0, u = 2i + 1 is more reliable than u = 2i for every
i. The pre-frozen set of a DCI code is made of whole sub-blocks and an even
prefix, because E = 108 AL is a multiple of N / 32 at every level, so no
information bit at an even u has a frozen neighbour above it. A check
outside the make targets, with py3gpp 0.6.0 and the size, mode and
pre-freeze rules of the design notes, found no such pair in any of the 589
DCI codes. The leaf is reached only at the ports of fth_frz, with codes
that fth_srch never requests.

Run time in CI
~~~~~~~~~~~~~~

``make ci`` runs its five parts (lint, elab, test-coverage, mutants-ci and
formal) side by side. Each part writes its log to ``build/ci``, and the log
is printed when the part ends. A line per part then gives its wall time and
the span in which it ran, then comes the total, and the last line is the
test count of ``make test-coverage``. The longest chain is in the tests with
coverage: the ``tb_top`` verilation, which runs on one core, its C++ and the
``top_main`` run. Lint, elab and the unit tests therefore run at nice 10, so
they take the cores that this chain leaves idle. The mutants and the proofs
keep the normal priority, because a starved run would reach its wall-clock
time-out. Every test runs once, in its coverage build, as before, and no
test, check, mutant, proof or coverage figure was dropped.

The C++ of the Verilator builds is set up as follows.

- Verilator compiles every file it writes on its own
  (``--output-groups 0``). By default it merges them into as many files as there are build
  jobs, so the 331 files (618 MB) of the ``tb_top`` coverage build were
  compiled as four files on two cores, one of which took 4.3 GB.
- ``make test-coverage`` compiles ``tb_top`` with ``JOBS`` jobs
  (``TOP_BUILD_JOBS``, 2 elsewhere).
- Object files go through ccache when it is installed, and ``.ci/run``
  installs it. The cache is ``build/ccache``, so an empty HOME works and the
  mutant copies share it. The first mutant of each test is built ahead of
  the others, so a later mutant of that test compiles only the files that
  its fault changed.
- The testbenches of mem, llr, csr, dma, path and crc compile at -O0,
  because their runs are short (the table below). The other unit
  testbenches compile at -O1 with the constructor code (``OPT_SLOW``) at
  -O0, as the coverage builds already did, and so does ``tb_top``.
- ``make mutants-ci`` runs one mutant for every four cores (at least one),
  each building on two, and allows each build and run 3,600 s instead of
  900 s, because it shares the cores with the other parts.

We measured the CPU time (user and system) of each part with
``/usr/bin/time`` on the shared eight-core machine, one to three parts at a
time, while a layout and other jobs held its load average between 10 and
21. Wall times there were two to three times the CPU times, so we give
none, and the CPU times are somewhat inflated by the contention as well.

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 42

   * - part
     - CPU s before
     - CPU s now
     - measured by
   * - lint, 19 builds
     - 399
     - 399
     - the commands of ``make lint``, one build at a time (``fth_top``
       200 s, ``fth_top`` with one engine 104 s)
   * - elab, 19 builds
     - 472
     - 472
     - the commands of ``make elab``, one build at a time (``fth_top``
       267 s, with one engine 105 s)
   * - formal, 23 sby tasks and four SVA testbenches
     - 691
     - 691
     - ``make formal JOBS=2``, the sby tasks alone 474 s
   * - ``tb_top`` coverage build
     - 3,571
     - not measured
     - ``make top-build`` with the settings of ``make coverage``, before
       with ``-j 2`` merging into four files
   * - five top-level groups
     - over 1,733
     - over 1,733
     - ``make test-top_<group>`` on that build (``top_main`` 491 s,
       ``top_enc`` 390 s, ``top_perf`` 201 s, ``top_reset`` 31 s, and
       ``top_ras`` stopped unfinished after 620 s, in ``ras_soak``)
   * - 19 unit tests and model self-tests, coverage build and run
     - 3,240
     - 1,370 for the 13 tests below
     - each ``make build-<test>`` and ``make test-<test>`` with the
       settings of ``make coverage``; the figure before is the earlier
       run of ``make test-coverage JOBS=3``
   * - 30 mutants, build and run
     - 459 for M01 and M02
     - 1,014 for M01, M02, M05, M08, M10, M18 and M21
     - ``dv/mutants/run.sh`` of ``make mutants-ci`` with one mutant at a
       time, in table order before and in the new order now

The unit tests with coverage gave these figures, each from
``make build-<test>`` and ``make test-<test>`` with the settings of
``make coverage``. The frz figures are from a build at -O0. Its run took
about as long as its build, so frz now compiles at -O1, which was not
measured. The model self-tests, ``srch_model`` and ``vectors`` are built
without coverage.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18

   * - test
     - C++
     - build, CPU s
     - run, CPU s
   * - mem
     - -O0
     - 189
     - 6
   * - llr
     - -O0
     - 165
     - 41
   * - dma
     - -O0
     - 142
     - 2
   * - path, path_proof
     - -O0
     - 87, 62
     - 1, 1
   * - crc, crc_proof
     - -O0
     - 67, 74
     - 5, 1
   * - csr
     - -O0
     - 64
     - 1
   * - frz
     - -O0 (measured), -O1 now
     - 147
     - 141
   * - model, model_proof
     - -O1
     - 37, 70
     - 2, 2
   * - srch_model, vectors
     - -O1
     - 31, 30
     - 0, 1

We did not measure the coverage builds of engine, engine_proof, srch, enc,
rm and ras, nor the new ``tb_top`` coverage build. The first run of the
latter was stopped by the kernel's out-of-memory killer during verilation,
and the second did not finish within the time we had. Those testbenches
keep -O1, and their constructor code now compiles at -O0 in the plain
builds as well. The first seven mutants measured were first builds of their
tests (M18 spent 237 of its 304 s in the kernel while memory was short).
M13 was built at -O0 then, and its build passed the 900-s time-out of
``make mutants`` on the loaded machine, so its figure is missing.

On ``tb_mem``, a plain build that runs for a second, the build took 300 CPU
seconds at -O1 merged into two files, 287 s at -O1 unmerged and 131 s at
-O0, and the run 1.0 s, 0.5 s and 4.0 s. After an unmutated build of
``tb_mem`` at -O0, the copy with mutant M01 took 34 CPU seconds against
155 s, with 25 of its 35 compiles found in ccache.

These measurements give estimates, not runs. We did not run ``make ci``
or ``.ci/run`` after the change. Before it, a ``.ci/run`` on the
eight-core machine with nothing else running took 3,079 s with the parts one
after another.

- CPU time. Lint, elab and formal take 1,562 s, the ``tb_top`` build about
  3,600 s (as before, since ``tb_mem`` cost the same merged and unmerged),
  the five groups about 2,000 s with ``top_ras`` taken as 900 s, the unit
  tests about 3,000 s and the 30 mutants about 3,000 s (twelve first builds
  of 50 to 300 s, 18 later builds near 40 s, and the runs). That is about
  13,200 CPU seconds, or 220 CPU minutes, at the load of our measurements.
  The same work on an idle machine needs less CPU time.
- Two cores. Every part runs side by side, so both cores stay busy to the
  end, and 220 CPU minutes take about 110 minutes. This is inside the
  120-minute limit of a CI run only at the loaded machine's rates, so the
  margin is not shown.
- Eight cores. The longest chain is the ``tb_top`` verilation on one core
  (671 CPU seconds), its C++ on eight cores (about 2,900 CPU seconds, so
  about 6 minutes) and the ``top_ras`` run (about 15 minutes), about 32
  minutes in all. The other 140 CPU minutes fit on the seven cores that the
  chain leaves idle in that time, so we expect ``make ci`` to take 30 to 35
  minutes.

A whole ``.ci/run`` on eight cores is needed to confirm the eight-core
figure, and its per-part lines will show where the time goes.

We then ran ``.ci/run`` once in a fresh clone of the merged design, on the
eight-core machine while a layout, a synthesis, two gate-level simulations
and other builds kept its load between 15 and 30 and its memory nearly full,
so its times are not those of CI. Lint and elab passed after 39 minutes,
and the tests with coverage ended after 62 minutes with every test passing
but the load contention case, which now runs as a known failure of its own
group. The formal part failed: the encoder's header task was stopped at its
300-second limit, because ``make formal`` in that part ran its three groups
of proofs at once beside the builds. ``make ci`` now runs the proofs one
task at a time and gives each task 900 seconds (``make formal`` keeps 300).

The latest whole run, on the release RTL with the settle stamps of the
encode status count and their tests, passed in a fresh clone with an empty
HOME on the eight-core machine with nothing else running, in 1,152 seconds
(19 minutes) for ``make ci``. lint took 448 seconds, elab 521, the tests
with coverage 963 (26 passed, 0 failed, no known failure listed, 100.0 % of
lines, 99.4 % of branches, 10 of 10 cover points), formal 368 and the
mutants 1,152 (31 killed, M30 proved equivalent, M02 and M24 waived).
The mutants end last. No run on two cores has been made, so the two-core
time is not known. The processor time of earlier runs, 158 to 244 minutes,
would need 79 to 122 minutes on two fully used cores, which is worked out
and not measured.

Formal proofs
-------------

``make formal`` runs every SymbiYosys project of ``dv/formal`` and then the
same properties as concurrent SVA in Verilator. It is part of ``make ci``.
Each property is written twice in its checker. With ``FORMAL`` defined it is
a clocked assertion of one boolean expression, which is the form that the
formal front end accepts. Otherwise it is a concurrent assertion with an
implication and a message.

=============================  ======================  ==============================  ==============================
proof                          sby project, tasks      mode and depth                  SVA testbench
=============================  ======================  ==============================  ==============================
pointer safety, unit harness   ``ptr.sby``: owner,     prove 4, cover 16               ``tb_pe_ptr``
                               free, read, count,
                               cover
pointer safety, frame slice    ``frame.sby``: owner,   prove 4, cover 16               ``make test-engine_proof``
                               free, read, count,
                               cover
status path job accounting     ``job.sby``: once,      prove 4 (progress 24),          ``tb_job_stat``
                               slot, log, progress,    cover 40
                               cover
encode job accounting          ``enc.sby``: header,    prove 4, cover 30               ``tb_enc_job``
                               offer, cover
search job accounting          ``srch.sby``: intake,   bmc 12, 16 and 26, prove 2,     ``tb_srch_job``, seeds 1 and 2
                               groups, batch, cover,   cover 16, 32 and 14
                               batch_cover, take,
                               take_cover
=============================  ======================  ==============================  ==============================

The encode project runs first (``make formal-enc``), then the search project
(``make formal-srch``, without ``batch_cover``, which ``make
formal-srch-batch`` runs outside CI), then the pointer-safety and status path
projects and their two testbenches. Every task has a limit of
``FORMAL_LIMIT`` seconds (300, and 900 in ``make ci``, where the tasks run one
at a time). The target fails unless every task reports PASS, so a failed,
undecided or timed-out proof fails it.

Pointer-safety proof
~~~~~~~~~~~~~~~~~~~~

The lazy copy of the stage memories rests on ``fth_pe_ptr``. It holds the
pointer table of a frame, a reference count per slot and stage, and the live
mask. The free list of a stage is the set of slots whose count is zero. When
several live paths share a slot and an F, G or GC writes that stage, the
lowest-index sharer keeps the slot and the others take free slots in
ascending order. We prove with SymbiYosys that this never gives a slot two
owners, never runs out of free slots and never lets a path read a released
slot, and we run the same properties as SVA in Verilator.

The proof runs at the proof size set by ``FTH_PROOF_SIZE`` in ``fth_pkg``:
list size 4, N = 16, slot indices of 2 bits and counts of 3 bits. Stages 0 to
3 are stored and the root at stage 4 is the channel memory, so every F, G or
GC is a single beat with a flop source and destination.

Harnesses
^^^^^^^^^

We prove the properties on two closed units. Both read the RTL with
``read_slang``, and ``fth_pe_ptr_check`` is bound into ``fth_pe_ptr`` in
each.

- ``fth_pe_ptr_env`` is the pointer unit alone. Beats, leaf ends and frame
  starts come in any order that the input rules below allow. It forms read
  masks from the current table in the grant cycle and writes the allocated
  slots one cycle later, as the beat pipeline does.
- ``fth_pe_frame_env`` adds the real ``fth_pe_seq``, wired as in
  ``fth_pe_frame``. Allocation, the beat's source and destination slots and
  the leaf end then come from the sequencer, and only the PE cycle and the
  drained and settled flags of ``fth_pe_core`` are modelled. It also
  instantiates ``fth_pe_beat_check``, which follows each path's slot through
  the beat.

Properties
^^^^^^^^^^

=======================  =====  ==============================================
property                 group  holds when
=======================  =====  ==============================================
a_alloc_from_free        owner  every path that moves at an allocation takes a
                                slot whose count was zero
a_alloc_keeper           owner  a live path with no lower live sharer keeps
                                its slot
a_alloc_distinct         owner  no two live paths name the same slot after an
                                allocation
a_write_owned            owner  every slot written in a PE cycle has exactly
                                one reference
a_write_own_slot         owner  each path writes the slot that its pointer
                                names (frame slice only)
a_free_suffices          free   the free slots of the stage are at least as
                                many as the paths that must move
a_alloc_ascending        free   the n-th moving path takes the n-th free slot
a_read_referenced        read   no slot read by a beat has a count of zero
a_live_referenced        read   every pointer of a live path names a slot with
                                a non-zero count
a_read_own_slot          read   each path reads the slot that its pointer
                                names (frame slice only)
a_count_exact            count  every count equals the number of live paths
                                whose pointer at that stage names the slot
=======================  =====  ==============================================

The frame slice also proves two facts of the sequencer at this size, which
its induction needs: the beat counter stays at zero (``a_single_beat``) and a
busy frame has a root stage of 4 (``a_root_stage``).

Input rules
^^^^^^^^^^^

The assumptions are what the rest of the engine guarantees. Where the unit
that drives an input asserts the rule itself, its assertion is named.

- Reset is asserted in the first cycle.
- A leaf end gives a live mask that is a non-empty prefix (paths 0 to n - 1),
  as the sorter produces (``a_live_prefix`` in ``fth_path``).
- Every survivor of a leaf end names a path that was live at the node start
  (``a_ancestor_live`` in ``fth_path``).
- In the unit harness, an allocation, a leaf end and a frame start never
  meet in one cycle (``a_one_update`` in ``fth_pe_ptr``), the allocated stage
  is 0 to 3, and neither a leaf end nor a frame start comes while a write is
  in flight. In the frame slice these follow from the sequencer and are not
  assumed.
- In the frame slice, an F, G or GC names a stage of 1 to 4 and a dispatch
  has ``n_log`` = 4, which every legal code of the proof size meets. A
  dispatch comes only to an idle frame (``a_start_idle``), and the beat and
  node grants come only with their requests (``a_grant_requested``,
  ``a_node_grant_requested``, all in ``fth_pe_seq``).

Depth and run time
^^^^^^^^^^^^^^^^^^

Every group is a full proof by k-induction (sby ``prove`` mode). Induction
closes at k = 2 in both harnesses, and the projects run with depth 4. The
owner, free and read groups each carry ``a_count_exact`` as well, because
without it their induction fails: the counts of a stage that no update
touches could be wrong for any number of cycles. No task takes more than 5
seconds.

A cover task in each project reaches five cases: all four live paths on one
slot at an allocation, two paths on every used slot, a count falling
to zero, an allocation that takes a slot released earlier, and an allocation
of a stage whose previous write is still in its PE cycle, which the
sequencer allows only for the op after a rate-0 leaf. They are reached at
steps 3 to 7 in the unit harness and 6 to 12 in the frame slice.

Simulation
^^^^^^^^^^

``tb_pe_ptr`` drives the unit harness for 200,000 cycles with random legal
inputs, including occasional resets, and the concurrent form of every
property of ``fth_pe_ptr_check`` is checked on every cycle. At seed 1
(``make formal``) there are 122,542 allocations. Of these, 25,678 have paths
that move, 643 have two paths on every used slot and 6,782 have all four
paths on one slot. There are 91,710 checked reads and 122,534 checked
writes. The testbench fails if either sharing case, reads or writes are not
reached.

The proof-size engine testbench (``make test-engine_proof``) binds
``fth_pe_ptr_check`` into the pointer units of both frames and
``fth_pe_beat_check`` into both ``fth_pe_frame`` instances, so the same
properties are checked on real decodes of 16-bit codes. With both checkers
bound, all 312 checks of that testbench pass at seed 1 and no property
fails.

Planted faults
^^^^^^^^^^^^^^

Each fault below was applied by hand to a copy of the RTL and run against
the sby groups and the SVA testbenches. No script in the repository applies
them. In the unit harness the tasks ran with the settings of ``make
formal``. A fault that the induction leaves undecided was then run as a
bounded check of 12 steps. The frame slice ran bounded checks of 16 steps
without the count invariant in the other groups, and the concurrent form
ran in ``tb_pe_ptr`` for the faults in ``fth_pe_ptr`` and in the proof-size
engine testbench for those in ``fth_pe_seq``, with no limit on the number
of errors. A bounded check stops at its first failing step, so a column
lists the properties that fail at that step.

The unit-harness column is of today's ``fth_pe_ptr``, which forms one
allocation for every stage and writes the row of the stage of the
instruction. The frame-slice and simulation columns were run on an earlier
form of ``fth_pe_ptr`` that formed one allocation for the stage of the
instruction alone, and they have not been repeated on today's form.

==  ==========  ===============================  ===========================  ======================  ====================
id  file        fault                            failed in the unit harness   failed in the frame     failed in simulation
                                                                              slice (earlier form)    (earlier form)
==  ==========  ===============================  ===========================  ======================  ====================
F1  fth_pe_ptr  every slot counts as free        owner and free groups:       owner and free groups   a_alloc_from_free,
                                                 a_alloc_from_free,                                   a_alloc_distinct,
                                                 a_alloc_distinct,                                    a_alloc_ascending,
                                                 a_alloc_ascending                                    a_write_owned
F2  fth_pe_ptr  the highest sharer keeps the     owner and free groups:       owner and free groups   a_alloc_keeper,
                slot                             a_alloc_keeper,                                      a_alloc_from_free,
                                                 a_alloc_from_free,                                   a_alloc_ascending
                                                 a_alloc_ascending
F3  fth_pe_ptr  every moving path gets the       owner and free groups:       owner and free groups   a_alloc_distinct,
                first free slot                  a_alloc_distinct,                                    a_alloc_ascending,
                                                 a_alloc_ascending                                    a_write_owned
F4  fth_pe_ptr  counts after an allocation come  undecided at depth 4 (a      owner, read and count   a_count_exact,
                from the old pointers            failure of ``make            groups, the read group  a_write_owned,
                                                 formal``), bounded check     with a_live_referenced  a_read_referenced,
                                                 fails at step 4:             alone                   a_live_referenced
                                                 a_count_exact,
                                                 a_write_owned
F5  fth_pe_ptr  a leaf end keeps the old counts  a_count_exact in all four    owner, free and count   a_count_exact,
                                                 groups                       groups                  a_free_suffices,
                                                                                                      a_alloc_from_free,
                                                                                                      a_alloc_distinct,
                                                                                                      a_write_owned
S1  fth_pe_seq  a beat writes the old pointers   not in this harness          a_write_own_slot        a_write_own_slot
                of the child stage
S2  fth_pe_seq  a beat reads through the last    not in this harness          a_read_own_slot,        a_read_own_slot,
                allocated slots                                               a_read_referenced       a_read_referenced
==  ==========  ===============================  ===========================  ======================  ====================

Limits
^^^^^^

- The properties are about slots, not data. A leaf end that gives survivor
  ``r`` its own pointers instead of those of ``anc[r]`` passes every group
  of the 12-step check and the simulation, because the counts are
  recomputed from whatever table results. The proof-size engine testbench
  catches this fault only through its comparison with the model (2 of 312
  checks fail at seed 1).
- At N = 16 no op has more than one beat and no stage sits in the macros, so
  the reuse of ``wslot_r`` across beats and the two-cycle macro read of
  stages 7 and 8 are not covered by the proof. In the shipped build only the
  assertions of the RTL check them.
- The second frame, the shared PE array and the issue arbiter are outside
  both harnesses. The frame slice models the PE cycle one cycle after the
  grant, which holds for every flop beat.

Job-accounting proof
~~~~~~~~~~~~~~~~~~~~

Every job of either ring ends in ``fth_dma_stat``. The search unit and the
rate matcher offer one status per job on their own request ports, and the
writer takes one status at a time, writes it as one beat at
``base + 16 PROD`` of its ring through the write engine, and posts it one
cycle after the write's done. The post advances the producer index in
``fth_csr`` whether the write failed or not, and a failed status goes whole
to ``fth_csr_log``, into the log or, when the log is full, into the holding
register. We prove with SymbiYosys that this path writes and posts every
status it takes exactly once, in the slot and phase that follow from the
number of statuses posted before it, and that no failed status is lost. The
same properties run as SVA in Verilator.

Harness
^^^^^^^

``fth_job_stat_env`` contains the real ``fth_dma_stat`` and the real
``fth_csr``, with ``fth_csr_log`` and the flop RAM of the log, wired as in
``fth_top``. Nothing is reduced: ring indices of 8 bits, every SIZE value, a
16-entry log and three error log ports. The status requests, the write
engine port, APB and the error log ports are free inputs under the rules
below. Two checkers are bound into the RTL:

- ``fth_job_stat_check`` into ``fth_dma_stat``. It follows the status in
  flight, the handshakes of its write and the posts of each ring.
- ``fth_job_log_check`` into ``fth_csr_log``. It counts failed statuses
  offered and logged, and keeps its own copy of a held status.

Properties
^^^^^^^^^^

=====================  ========  ===============================================
property               group     holds when
=====================  ========  ===============================================
a_take_one             once      the two rings are never taken in one cycle
a_take_idle            once      a status is taken only with none in flight
a_request_once         once      one write request per status
a_data_once            once      one data beat per status
a_post_once            once      a post follows the request, the beat and the
                                 done of a status of the same ring, and the
                                 two rings never post together
a_post_after_done      once      every done is posted in the next cycle, with
                                 an error response as well
a_entry_exact          slot      the beat written is the status taken, with the
                                 phase of its ring and its job type
a_entry_address        slot      the request is one beat at ``base + PROD`` of
                                 the ring at the take
a_slot_held            slot      PROD and the slot do not move while the status
                                 is in flight
a_index_per_post       slot      after n posts of a ring, PROD is
                                 ``n mod 2^SIZE`` and the phase is that of lap
                                 ``n / 2^SIZE`` (1 on the first lap)
a_failed_logged        log       a failed status is offered to the log exactly
                                 when it posts, and a good one never is
a_logged_whole         log       the status offered to the log is the one
                                 written
a_log_free             log       no failed status is offered while one is held
a_held_blocks          log       no status of either ring is taken while one is
                                 held
a_status_accepted      log       the log never sees a failed status while its
                                 holding register is busy
a_status_logged        log       with room in the log, a failed status is pushed
                                 in its cycle, whole and of kind status write
a_hold_kept            log       the holding register keeps the status it took
a_hold_first           log       the held status is the next entry pushed once
                                 there is room, before any port entry
a_hold_full            log       the holding register is used only with a full
                                 log
a_none_dropped         log       failed statuses offered equal those logged plus
                                 the one held
a_take_bound           progress  a status waits at most 19 cycles while its
                                 ring has room and no status is held
a_post_bound           progress  a status posts at most 9 cycles after its take
=====================  ========  ===============================================

Together the once and slot groups say that the n-th status taken on a ring
is written once, to slot ``n mod 2^SIZE`` with the phase of its lap, and
advances PROD once. The writer takes the statuses of each port in the order
that port offers them, which is completion order, so the statuses of a ring
post in completion order.

``a_writer_tracked`` ties the state, ring, status and address registers of
``fth_dma_stat`` to the checker's status in flight and rules out a held
status with a status in flight. It is in every group, because none of the
groups closes by induction without it.

Input rules
^^^^^^^^^^^

The assumptions are what the rest of the block guarantees. Where a unit
asserts the rule itself, its assertion is named.

- Reset is asserted in the first cycle.
- A status request holds its valid and its status until it is taken
  (``a_sstat_held`` in ``fth_srch``, ``a_status_stable`` in
  ``fth_rm_drain``).
- The write engine gives one done per status write, and only after it has
  taken the request and the beat. ``fth_dma_wr`` answers bursts in order on
  ID 0 with one done per request, and ``a_done_expected`` in
  ``fth_dma_stat`` checks the rule in simulation. It is not proved here.
- No status is offered and no error is logged while the log RAM scrubs after
  reset, because no descriptor is fetched during the scrub.
- The error log ports never send an entry of the status-write kind. Only
  ``fth_csr_log`` makes such entries, and every source sets a constant kind.
- APB writes go only to SSR_CONS, ESR_CONS, ERRLOG_POP and the BASE and SIZE
  registers of the two status rings. CONS and POP can be written at any time
  with any value. BASE and SIZE are written only while the ring is as reset
  leaves it (PROD 0, phase 1, nothing in flight), as when software sets a
  ring up with the block disabled.
- The progress group alone assumes that the write engine takes the request
  and the beat after at most 2 stall cycles each, and gives the done after at
  most 4 idle cycles once both are taken.

The bounds follow from these figures. A status in flight posts at most 9
cycles after its take (up to 3 cycles to issue, up to 4 to the done, one to
post). A waiting status can find the other ring's status in flight and then
lose one alternation to it, so it waits at most 19 cycles. Whether either
bound is reached is not checked. A ring of SIZE 0 is always full under the
specification's fullness rule, so its statuses never post. The bound applies
to rings with room.

Depth and run time
^^^^^^^^^^^^^^^^^^

Every group is a full proof by k-induction (sby ``prove`` mode). The once,
slot and log groups run with depth 4 and need all four steps. The progress
group runs with depth 24, and its induction needs 22 steps, because a
junk starting state is flushed only after two status flights. Each of the
first three takes about 2 seconds and the progress group about 25 seconds.

The cover task reaches, within 40 steps: a failed status write, a post that
wraps a two-entry ring to phase 0, an encode take with a search status
waiting, both rings waiting on a held status, and a search status waiting on
a full ring. The last is reached at step 35, after the log RAM scrub and 16
log entries. The task takes about 25 seconds.

Simulation
^^^^^^^^^^

``tb_job_stat`` drives ``fth_job_stat_env`` for 200,000 cycles with both
checkers bound and the progress rules in force. The status ports offer
random statuses, the write engine answers within the progress bounds with
5 to 45 % failed writes, software frees slots and pops the log at rates
redrawn every 5,000 cycles, and the other log ports fill the log in some of
those periods. Rings of 2 to 8 entries are set up after each reset, and
resets come at random. At seed 1 (``make formal``) there are 8,611 search
and 11,554 encode statuses, 4,169 failed writes of which 2,030 were held,
2,968 lap wraps and 46,501 cycles of a search status waiting on a full ring.
The testbench fails if a failed write, a held status, a wrap or a full-ring
wait is not reached. The run takes under a second.

Planted faults
^^^^^^^^^^^^^^

Each fault below was applied by hand to a copy of the RTL, with
``a_writer_tracked`` removed from the copy of the checker so that it does not
mask the group's own properties. No script in the repository applies them.
Each group that the fault should break ran as a bounded check of 40 steps,
and ``tb_job_stat`` ran at seed 1 with no limit on the number of errors. A
bounded check stops at its first failing step, so the sby column lists the
properties that fail there.

===  ============  =====================================  ====================  ===========================
id   file          fault                                  failed in sby         failed in simulation
===  ============  =====================================  ====================  ===========================
K01  fth_dma_stat  post without waiting for the done      a_post_once,          the same and
                                                          a_failed_logged       a_post_after_done
K02  fth_dma_stat  a failed search write does not         a_post_after_done,    the same and
                   advance SSR_PROD                       a_post_bound          a_failed_logged
K03  fth_dma_stat  a search status is taken while one     a_held_blocks         the same and a_log_free,
                   is held                                                      a_status_accepted,
                                                                                a_hold_kept,
                                                                                a_none_dropped
K04  fth_dma_stat  both rings take the search phase       a_entry_exact,        the same
                                                          a_logged_whole
K05  fth_dma_stat  the search slot is PROD + 1            a_entry_address       the same
K06  fth_dma_stat  the write request is never dropped     a_request_once        the same and a_take_bound
K07  fth_dma_stat  failed encode writes are not logged    a_failed_logged       the same
K08  fth_dma_stat  the encode ring always wins            a_take_bound          the same
K09  fth_csr       the phase flips on every post          a_index_per_post      the same
K10  fth_csr_log   a failed status meeting a full log     a_none_dropped        the same
                   is dropped
K11  fth_csr_log   a port entry passes the held status    a_hold_first          the same
K12  fth_csr       PROD counts past the ring size         a_index_per_post      the same
K13  fth_dma_stat  SLVERR counts as a good write          a_failed_logged       the same
K14  fth_dma_stat  a failed write never posts             a_post_after_done,    the same and a_take_bound
                                                          a_post_bound
K15  fth_dma_stat  both rings can be taken together       a_take_one            the same
K16  fth_dma_stat  a status is taken in any state         a_take_idle           the same and a_post_bound
K17  fth_dma_stat  the data beat is never dropped         a_data_once           the same and a_post_bound
K18  fth_dma_stat  SSR_PROD advances at the take          a_post_once,          the same
                                                          a_slot_held
K19  fth_csr_log   the holding register is rewritten at   none                  none
                   every push
K20  fth_csr_log   the log counts as full at 15 entries   a_hold_full           the same
K21  fth_csr_log   a new failed status is logged from     a_status_logged       the same
                   the holding register
K22  fth_dma_stat  the search request is sent to the      a_logged_whole        the same
                   log instead of the written status
===  ============  =====================================  ====================  ===========================

Every property fails on at least one fault. ``a_hold_kept`` fails only in
simulation (K03), because no bounded check of K03 gets past
``a_held_blocks``. K19 fails nothing and is equivalent in this harness:
while a status is held no status is taken, so the status offered to the log
is the held one, and rewriting the register with it changes nothing.

Limits
^^^^^^

- The write engine is abstracted to its contract. Record bursts of the
  search unit can stand ahead of a status in ``fth_dma_wr``, so the post
  bound at the top level adds their transfer time. The ordering of record
  writes before their batch's status is not part of this proof.
- The proof starts at the status request ports. That every accepted batch
  offers exactly one status is checked in simulation by
  ``a_status_per_job`` in ``fth_srch``, ``a_search_status_per_job`` in
  ``fth_dma`` and the scoreboards of the top-level tests, and by the bounded
  search job-accounting check below. For encode jobs the encode
  job-accounting proof below covers it from the job port of fth_enc, and
  ``a_encode_status_per_job`` in ``fth_dma`` checks it in simulation.
- The log RAM contents and the APB read of the head entry are not covered.
  A pushed entry is checked at the write port of the RAM.

Encode job-accounting proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An encode job is accepted when fth_enc takes it from the fetcher. fth_enc
sends one header per job to fth_rm in acceptance order, and fth_rm offers
one status per header on its status port. We prove with SymbiYosys that
every accepted job gives exactly one header, in order, with the job's ring
index and TAG and a code that fits what the job met, and that every header
gives exactly one status, in order, with the header's ring index, TAG and
code. The status path proof above takes it from there to the producer index
of ESR. The same properties run as SVA in Verilator on the whole encode
path.

The proof is split at the header port, because an induction over both units
with a record of every held job does not finish within the task limit. Each
half is proved with the other unit's outputs free, and the fth_rm half
follows one watched job instead of every held job. The headers seen by the
fth_rm half follow rules that the header half proves.

Harness
^^^^^^^

``fth_enc_job_env`` contains the real ``fth_enc`` and ``fth_rm`` of the
shipped build, wired as in ``fth_top``. Nothing is resized. The job and
payload ports, the mask port of fth_frz, coded-bit TREADY, status READY,
ENC_ABORT and the cycle counter are free inputs. Two checkers are
instantiated in the harness and read the units by hierarchical name:

- ``fth_enc_job_check`` follows the job table and the payload intake of
  fth_enc. It keeps a record of the TAG, failed read, legality (from the
  legal set of the Standard sources document, written apart from fth_enc),
  payload memory error and abort of every held job, indexed by ring index.
- ``fth_enc_rm_check`` follows the header queue, the shape stage, the
  output queue, the drain and the status register of fth_rm. It counts
  headers and statuses modulo 16 and keeps the ring index, TAG and code of
  one watched job, the next header whose count equals ``i_watch``. The proof
  leaves ``i_watch`` free, so the properties hold for every job. The
  simulation instantiates the checker 16 times, once for each count.

The datapaths are cut with Yosys ``cutpoint`` at the outputs of the
instances below, whose outputs then take any value in every cycle. A cut
therefore admits more behaviour than the real unit, never less, and no
property depends on what a cut unit computes.

======================================  ==========================================
cut instance                            left out
======================================  ==========================================
``u_enc.u_pay_even``, ``u_pay_odd``     payload RAM reads, including
                                        uncorrectable errors at any time
``u_enc.u_ins``                         insertion pipeline: u beats, their job
                                        tags and read error pulses
``u_enc.u_xform``                       transform: done pulses for any job with
                                        any check result, drain room, bank frees
                                        and codeword beats
``u_rm.u_cw_store``                     codeword banks: fresh flags, CW TREADY,
                                        read bits and parity errors
``u_rm.u_walk``, ``u_select``,          interleaver walk, bit selection, packing
``u_pack``                              and codeword parity events
``u_rm.u_fbuf``                         frame buffer: words, poison and space
                                        flags at any time
``u_rm`` (task ``header``)              all of fth_rm, header READY free
``u_enc`` (tasks ``offer``, ``cover``)  all of fth_enc, headers free under the
                                        input rules
======================================  ==========================================

The frame buffer macro is replaced by ``fth_enc_macro_stub``, which returns
zero, because its reads are cut with the frame buffer. The payload CRC
stage of fth_enc is kept, because its done pulse completes a payload.

Properties
^^^^^^^^^^

=====================  ======  ================================================
property               task    holds when
=====================  ======  ================================================
a_header_has_job       header  a header is sent only while a job is held
a_header_in_order      header  the n-th header carries ring index n
a_header_tagged        header  the header carries its job's TAG
a_header_code          header  a failed read gives JOB_AXI_ERROR, then an
                               illegal (A, E) JOB_ILLEGAL, then a payload beat
                               with ``mem_err`` JOB_MEM_ERROR, then an abort
                               JOB_ABORTED or JOB_MEM_ERROR, and otherwise the
                               code is JOB_OK or JOB_MEM_ERROR
a_header_legal         header  a JOB_OK header has E of 1 to 8,192
a_jobs_held            header  no more than four jobs wait for their header
a_status_has_job       offer   a status is offered only while a header is held
a_status_in_order      offer   the n-th status carries the ring index of the
                               n-th header
a_status_tagged        offer   the status carries the header's TAG
a_status_code          offer   a failed header keeps its code, and a JOB_OK
                               header ends JOB_OK, JOB_ABORTED or JOB_MEM_ERROR
a_status_abort         offer   a job that fth_rm holds when ENC_ABORT pulses
                               does not end JOB_OK, unless its frame had
                               loaded its last beat or its status was offered
a_rm_jobs_held         offer   headers taken less statuses offered equals the
                               jobs in the header queue, the shape stage, the
                               output queue, the drain and the status register
=====================  ======  ================================================

An abort is followed from the table of fth_enc down to the drain. In the
header task it catches the jobs in the table and the job taken in the pulse
cycle. In the offer task it catches every job held by fth_rm, and a header
taken in the pulse cycle, except a frame in the drain that has loaded its
last beat or the status in the register.

Together the two tasks and the status path proof say that the n-th accepted
encode job posts exactly one status, the n-th of the ring, whatever aborts,
illegal descriptors, failed reads and memory errors it meets. Order and
identity rest on the ring index, which the fetcher hands out in sequence.

``a_enc_tracked`` and ``a_rm_tracked`` tie the records of the units to the
jobs at their positions: table entries to their jobs, each queue's write
pointer to its read pointer and count, the shape stage to its
``prep_held_r``, the drain's beat and word counts to each other, and the
drain code to its state. Neither task closes by induction without its own.

Input rules
^^^^^^^^^^^

- Reset is asserted in the first cycle.
- A job is held with its contents until it is taken (``a_job_stable`` in
  ``fth_dma_fetch``).
- Jobs come with ring indices 0, 1, 2 and so on from reset, modulo 256, as
  on a ring of 256 entries. The fetcher consumes descriptors in ring order
  (``a_cons_in_order`` in ``fth_dma_fetch``). This rule is not proved here.
- A job has ``pay_beats`` of ``ceil(A / 128)``, or none after a failed read
  (``a_pay_beats`` in ``fth_enc``).
- In the offer and cover tasks, a header is taken in the cycle it is offered
  (``a_frame_taken`` in ``fth_enc``), and a JOB_OK header has E of 1 to
  8,192, which ``a_header_legal`` proves.

Payload beats, mask beats and the ready inputs are not constrained, so a
mask answer may come at any time and with any length.

Depth and run time
^^^^^^^^^^^^^^^^^^

The header and offer tasks are full proofs by k-induction (sby ``prove``
mode) with depth 4, and both also close at depth 2. The cover task reaches
five cases within 30 steps: a frame dropped before its first beat (step 9),
a JOB_OK header that ends JOB_ABORTED (step 10), an abort in mid-frame (step
10), a failed header whose status leaves while a frame streams (step 14), and
both queues of fth_rm full (step 28). Covers of fth_enc are not written.

``make formal-enc`` runs the three tasks of ``dv/formal/enc.sby`` and then
builds and runs ``tb_enc_job``. On a machine shared with other jobs (load
average about 20 on 8 cores), ``make formal-enc JOBS=2`` took 204 seconds:
64 for the header task, 23 each for the offer and cover tasks, about 80 for
the Verilator build and 8 for the run.

Simulation
^^^^^^^^^^

``tb_enc_job`` drives ``fth_enc_job_env`` with every unit real for 200,000
cycles at seed 1. Stand-ins play the fetcher (random A and E, 0 to 9 %
failed reads and illegal descriptors, payload ``mem_err``) and fth_frz (N
and the mode by the rules of fth_frz, information bits on the lowest K
positions, mask ``err``). TREADY, status READY and the other readies are
random, ENC_ABORT pulses at random, rates are redrawn every 5,000 cycles and
resets come at random. Both checkers run on every cycle, and the input rules
are checked as assertions. At the end the testbench drains with every ready
high and fails if a job is still held or if a job code or a cut frame was
not seen.

At seed 1 (``make formal-enc``) 8,991 jobs are accepted and 8,966 statuses
offered. The 25 others were held when one of the 5 resets came. The
statuses are 7,504 JOB_OK, 302 JOB_AXI_ERROR, 385 JOB_ILLEGAL, 199
JOB_MEM_ERROR and 576 JOB_ABORTED, from 131 abort pulses. 94 frames are cut
with the abort flag among 64,866 coded-bit beats.

Planted faults
^^^^^^^^^^^^^^

Each fault below was applied by hand to a copy of the RTL, with
``a_enc_tracked`` and ``a_rm_tracked`` removed from the copy of the
checkers, and the task that should catch it ran as a bounded check from
reset (sby ``bmc`` mode) of 16 steps (26 for E4) with a limit of 400
seconds. No script in the repository applies them. A bounded check stops at
its first failing step, so the sby column lists the properties that fail
there.

===  ============  ====================================  ======  ==================  ====================
id   file          fault                                 task    failed in sby       failed in simulation
===  ============  ====================================  ======  ==================  ====================
E1   fth_enc       the head moves only on JOB_OK         header  a_header_in_order,  not run
                   headers, so a failed job's header             a_header_tagged
                   is sent again                                 (step 6)
E2   fth_enc       legality ignores the upper bound      header  none within 14      a_header_code,
                   of E                                          steps               a_header_legal and
                                                                                     a_ok_frame_legal of
                                                                                     fth_rm
E3   fth_enc       a job taken in the ENC_ABORT pulse    header  none within 14      a_header_code
                   cycle is not marked aborted                   steps
E4   fth_enc       a payload beat with ``mem_err``       header  none within 14      a_header_code
                   clears the job's memory error                 steps
E5   fth_enc       JOB_ILLEGAL takes priority over       header  a_header_code       not run
                   JOB_AXI_ERROR                                 (step 5)
E6   fth_enc       a job is taken with the table full    header  a_jobs_held         not run
                                                                 (step 7)
R1   fth_rm_drain  a frame whose last beat leaves with   offer   a_rm_jobs_held      not run
                   no words left returns to idle                 (step 11)
                   without its status
R2   fth_rm_drain  a failed header's status carries      offer   a_status_code       not run
                   JOB_ABORTED                                   (step 10)
R3   fth_rm_fifo   a record pushed in the ENC_ABORT      offer   a_status_abort      not run
                   pulse cycle is not marked                     (step 12)
R4   fth_rm_drain  a status is loaded over one that is   offer   a_rm_jobs_held      not run
                   still offered                                 (step 15)
R5   fth_rm_drain  a cut frame keeps JOB_OK              offer   a_status_abort      not run
                                                                 (step 13)
R6   fth_rm        the shape stage misses an ENC_ABORT   offer   none within 16      not run
                   in the cycle its job leaves                   steps
R7   fth_rm_drain  a failed header's record is not       offer   a_rm_jobs_held      not run
                   popped from the output queue                  (step 9)
===  ============  ====================================  ======  ==================  ====================

The checks of E2, E3 and E4 reach step 14 within the limit and find
nothing. Payload beats are held off for the 18 cycles of the payload RAM
scrub after reset, so no legal job with a payload reaches its header within
14 steps, and E2, E3 and E4 need such a job. They were therefore run in the
SVA testbench, each with the tracking assertions removed and no limit on the
number of errors. With ``a_enc_tracked`` kept, the bounded check stops at
step 3 on E2 and E3, whose table entries differ from the checker's records
as soon as such a job is taken.

R6 survives, and we keep it as a survivor by reasoning. The job that leaves
the shape stage in the pulse cycle is pushed into the output queue in the
same cycle, and the queue marks a record pushed in a pulse cycle, so the
drain drops its frame and reports JOB_ABORTED anyway. The fault only lets a
walk start for that job and run to its end, which costs time and changes no
status. No property of this proof can tell the two apart.

Limits
^^^^^^

- Progress is not proved. The properties say that no job is lost,
  duplicated or reordered and that every held job is counted, but not that
  a held job reaches its status. A deadlock of a cut unit, or of the
  handshakes between the units, would pass the proof. Simulation and the
  top-level tests drain every job.
- The fetcher is outside the harness. That every consumed descriptor is
  delivered as one job in ring order is assumed, and checked only by the
  assertions of ``fth_dma_fetch``.
- The cut units are not checked at all by the proof. Their outputs may do
  things that the real units never do, which only widens what is proved,
  but faults inside them are left to the unit tests and to ``tb_enc_job``.
- The ring index identifies a job only on a ring of 256 entries. On a
  smaller ring the same fetcher logic hands out the same sequence masked to
  the ring size, which the proof does not cover.
- The two halves are proved apart. The header rules assumed by the offer
  task are those that the header task proves, except the ring index order,
  which the offer task does not need.
- The status code is checked against the events that the checkers see. A
  memory error reported by a cut unit may make any job end JOB_MEM_ERROR,
  so a wrong JOB_MEM_ERROR is not caught.
- The held-status fault K19 of the status path lies in ``fth_csr_log``,
  after the status port where this proof ends, so it is not touched here.

Search job-accounting check
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every search descriptor that fth_dma hands to ``fth_srch`` must end in
exactly one status. A batch that fails its reads or validation gets its
status from the failed-batch queue of ``fth_srch_accept``. A legal batch
takes a slot, expands its hypotheses and is dispatched, and every hypothesis
resolves by exactly one record, whether it decodes, is skipped, fails on an
LLR or memory error, is aborted by the host or the deadline, or comes back
from an engine restart with ``requeue`` set and is dispatched again. The
slot asks for its summary only when every hypothesis is resolved and then
posts the status after the last write response. We check this with the same
properties in three SymbiYosys harnesses and in a random Verilator testbench.

Unlike the two proofs above, the SymbiYosys part is mostly a set of bounded
checks. The free harness leaves every neighbour free and is checked to 12
steps for the intake group and 16 for the others. That reaches the first
records and dispatches of a batch but no complete legal batch. The batch
harness takes one batch at a time, with one hypothesis and one engine, and
is checked to 26 steps. That holds a complete legal batch decoded by an
engine, a host abort, a deadline abort and a requeue, but not the end of a
requeued batch, which takes 31 steps. Two batches in the slots, sibling
hypotheses and two engines are therefore checked over whole batches only by
the testbench. The exception is a_take_kept, which the take task proves for
all time at the shipped size (see "Take proof" below).

The other properties have no unbounded result. ``abc pdr`` does not decide
the intake and record groups of the free harness within 12 minutes, nor the
complete group with one batch, one engine and one table beat within 8.
Proving them by k-induction would need invariants that tie the slot,
dispatch, record and summary pipelines and the stand-ins to the checker,
and such invariants exist only for a_take_kept, whose cone holds neither
the record nor the summary pipeline. With ``bmc3`` alone the solver time
grows by 1.4 to 2 times per step, so the batch harness and the
signal-correspondence pass below are what make 26 steps possible within the
limit of a task.

Harness
^^^^^^^

``fth_srch_job_env`` contains the real ``fth_srch``. The free harness takes
the search proof size set by ``FTH_SRCH_PROOF_SIZE`` in ``fth_pkg``: at most
16 candidates (two table beats) and 2 hypotheses per batch. Index widths,
record and summary formats, the two batch slots, 16 programs per slot and
the queues of four stay as shipped. The shipped build defines neither this
macro nor ``FTH_SRCH_PROOF_BEAT`` beside it, which the batch harness takes
and which limits a batch to one table beat (8 candidates). Around the unit
the harness holds stand-ins, each driven by free inputs within the rules
below:

- fth_dma: headers numbered in order (the ring index equals the low sequence
  bits), the table beats that the header announces, and a write engine that
  lets a write own the port until its last beat and answers writes in order
  with their job reference, at most two owed at a time.
- fth_llr: batch outcomes taken at will, at most one event per candidate of
  a bound bank (``CAND_OK``, ``CAND_LLR_ERROR`` or ``CAND_MEM_ERROR``), and one
  end event once every candidate has an event or the bank was closed.
- fth_frz: compiles taken at will and answered once each, with any program
  slot and an error at will.
- Engines of two frames each, two in the free harness (``fth_srch`` built
  with ``NUM_ENGINES`` = 2). A dispatch takes the lowest free frame, and a
  result names a busy frame, carries any outcome code and may be a requeue.
  Enables, quarantine and SRCH_ABORT are free.

``fth_srch_job_check`` follows each open batch in one of eight entries found
by its sequence number: the table's hypothesis count, whether the batch took
a slot and was bound, the hypotheses recorded, the summary and the writes
without a response. It also tags every busy engine frame with the batch that
was dispatched to it, and it reads four masks of each slot by hierarchical
name: the pending hypotheses, the dropped ones that wait for their record,
the drops that an abort, an LLR error event or a skip starts in the cycle,
and the hypothesis that an engine takes.

The batch harness is built with one engine (``NUM_ENGINES`` = 1) and two
checker entries (``TAG_W`` = 1), and ``FTH_SRCH_DEEP`` adds these rules:

- a header comes only while no batch is open,
- every header is legal and its table holds one candidate of one size, so a
  batch has one hypothesis,
- the write engine, the status port, the batch port of fth_llr, the compile
  port and the error log port are always ready, a write response comes in
  every cycle that one is owed, and no write fails.

Engine results, LLR events and their codes, compile answers and errors,
SRCH_ABORT, deadlines, enables and quarantine stay free. The batch cover
(``FTH_SRCH_STEER``) also fixes what no status needs, so that its search
stays small: headers, table beats and the candidate's ``CAND_OK`` come as
early as they may, engines take every dispatch and answer HYP_CRC_FAIL in
the next cycle, compiles succeed at once, every program counts as compiled
and the ranked lists stay empty. SRCH_ABORT, the deadline and requeues stay
free. A cover under more rules still shows a path of the batch harness.

In SymbiYosys the deinterleaver, the ranked lists, the program tables and
the cycle counters of the slots and of the intake are cut points, so their
outputs take any value in every cycle. This only adds behaviour, so a
property that holds here holds for the real units, and it lets the deadline
fire in any cycle. The testbench runs them unchanged.

Before ``bmc3``, ABC runs signal correspondence (``scorr``) on the model. It
merges registers that are equal in every reachable state, which about halves
the time per step of the batch task. The pass keeps the model's behaviour
from reset, so a pass of the check means what it would mean without it.

Properties
^^^^^^^^^^

==================  ========  ==================================================
property            group     holds when
==================  ========  ==================================================
a_tag_free          intake    no more than eight batches are open
a_accept_ok         intake    a batch takes a slot only after clean reads and a
                              table of 1 to 2 hypotheses, once
a_bind_ok           intake    a batch is bound once, to the bank of its own
                              slot, while that bank is not bound
a_write_order       intake    a write request is taken only after the last beat
                              of the previous write, and no beat without one
a_done_owed         intake    every write response belongs to an open batch
                              with a write in flight
a_status_open       intake    every status names an open batch, with its ring
                              index, and closes it
a_status_failed     intake    a batch that took no slot posts JOB_AXI_ERROR,
                              JOB_MEM_ERROR or JOB_ILLEGAL, in that order of
                              precedence, and made no write
a_record_once       record    a record is written only for a hypothesis below
                              the batch's count, at its own address, before the
                              summary and at most once
a_record_form       record    a record is one request of two beats
a_summary_once      complete  the summary is written once, after every
                              hypothesis has its record and every record write
                              its response, with no hypothesis of the batch in
                              an engine
a_status_complete   complete  a batch that took a slot posts after its summary
                              and with every hypothesis recorded
a_status_written    complete  the status follows the response of every record
                              and summary write of its batch
a_dispatch_open     engine    a dispatch is for an open, bound batch whose
                              summary is not written, to a hypothesis without a
                              record, in no frame and in no result register
a_frame_open        engine    no busy frame or result register holds a
                              hypothesis that has a record
a_record_idle       engine    no record is written for a hypothesis in a frame
                              or a result register
a_status_idle       engine    no status posts while a frame or a result
                              register holds a hypothesis of its batch
a_take_kept         engine    no hypothesis meets an abort, LLR error or skip
                              drop in the cycle an engine takes it
a_frame_kept        engine    no busy frame or result register holds a
                              hypothesis that its slot has dropped
a_dispatch_pending  engine    a dispatch is offered only for a hypothesis that
                              its slot holds pending and not dropped
a_held_match        engine    a result register of fth_srch_rec holds the last
                              result taken from its engine, and no result is
                              taken while it is full
==================  ========  ==================================================

A result held in a register of ``fth_srch_rec`` has left its engine and has
no record yet. The checker keeps the batch and hypothesis of the last result
taken from each engine and reads only the register's valid bit from the
design, so the engine properties follow a held result as they follow a busy
frame. ``a_held_match`` compares the register's slot and hypothesis with the
checker's copy.

Together, a_status_open, a_status_failed and a_status_complete give at most
one status per batch, with no record for a failed batch and a record for
every hypothesis of an accepted one. That every open batch does post (the
"at least one" half) is a liveness property. The testbench checks it by
stopping new headers and aborts at the end and requiring every batch to
post within 20,000 cycles.

The last three properties state the guards of ``fth_srch_slot`` and
``fth_srch_disp`` against a hypothesis that leaves the pending set by two
paths in one cycle. A take masks the drops of its cycle, and a dispatch is
withdrawn once its hypothesis stops pending. The properties fail if the
race occurs at all, whether or not the guard then repairs it, so they catch
a change that lets the race happen even while the guards still hide it.

Input rules
^^^^^^^^^^^

The assumptions take the neighbours' interface rules on trust. Where a unit
asserts its rule itself, the assertion is named.

- Reset is asserted in the first cycle.
- Headers and table beats hold until taken, and a header comes only when
  the previous table is complete.
- A write response comes only for a write whose last beat has gone, in
  request order (``fth_dma_wr`` answers in order on ID 0).
- Candidate and end events follow the fth_llr rules above
  (``a_cand_bank`` in ``fth_srch`` checks the bank).
- A compile is answered only after it was taken (``a_cmp_answer``).
- A result is held until taken, names a busy frame and has a code of 9 or
  less (``a_result_slot`` in ``fth_srch_rec`` checks the code of the result
  that the record sequence picks), and an engine is ready only with a free
  frame.

Left out of the harnesses:

- Engine loads are tied off, so a bank is released without waiting for them.
- A flushed frame is not forced to end. In the testbench the engines end the
  frames of a flushed slot with HYP_ABORTED within a few cycles, as fth_pe
  does within 64.
- The free harness restricts the header fields to A of 12, 40, 140 or 141,
  two RNTIs, deadlines below 64, up to 15 candidates and an unaligned
  CAND_ADDR as the only address fault. The legality rules are met and
  broken, except A below 12, a candidate count above the proof size and an
  unaligned RESULT_ADDR, which are never offered.
- At most two hypotheses per batch and two engines are checked, and
  ``CMP_HOLDOFF`` is 2 instead of 64, so a refused compile is retried sooner.
- The batch harness leaves out everything its rules exclude: a second open
  batch, failed tables and reads, sibling hypotheses and their skips, a
  second engine, stalls of the neighbours and failed writes. The intake group
  is not checked in it.
- Neither harness reaches the end of a requeued batch within its bounded
  depth.

Take proof
^^^^^^^^^^

The take task proves a_take_kept by k-induction, so no hypothesis is ever
dropped in the cycle an engine takes it. It runs the free harness at the
shipped size. ``fth_pkg`` is read without a proof-size macro (64 candidates
and 64 hypotheses per batch), and ``fth_srch`` is built with four engines and
``CMP_HOLDOFF`` = 64. The harness differs from the free harness in three
ways:

- The outputs of ``fth_srch_rec`` are cut points as well. Resolves,
  requeues, skips, drop takes, result readies and record writes take any
  value in every cycle, so the proof does not depend on when, or in which
  order, the record unit answers.
- One rule of the record unit is assumed in their place
  (``m_requeue_running``). A requeue names a hypothesis that an engine took
  and that has been neither requeued nor resolved since. ``fth_srch_slot``
  asserts the same rule (``a_requeue_running``) and the testbench checks it,
  but no proof covers it.
- Only a_take_kept and the invariants below are asserted.

The header fields keep the narrowed choices of the free harness, so a batch
reached from reset has at most 15 candidates and 60 hypotheses, and larger
batches are not checked from reset. The induction step starts from any
state that meets the invariants, with any of the 64 hypotheses pending, and
no invariant depends on the number of candidates or hypotheses of a batch.

``fth_srch_take_check`` holds the invariants, which are proved in the same
task. It follows the hypotheses that an engine runs (taken, and neither
requeued nor resolved since) in a mask of its own, and it reads the slots,
the dispatch stages and the fth_llr stand-in by hierarchical name, not the
record unit. Each invariant holds for every slot, and slot s binds bank s.
Like the properties above, each is written twice, and the concurrent form
runs in ``tb_srch_job`` with the requeue rule as an assertion.

================  ==========================================================
invariant         holds when
================  ==========================================================
a_stages_differ   the pick and dispatch stages of ``fth_srch_disp`` never
                  hold the same hypothesis
a_pick_ok         a picked hypothesis is in range, its slot is not free, it
                  had its CAND_OK, no engine runs it, and it does not pend
                  with its ``sibling_found_r`` bit set
a_disp_ok         a hypothesis in the dispatch stage is in range and no
                  engine runs it, and while it pends in a slot that is not
                  stopped it had its CAND_OK and no sibling detection
a_pend_idle       no hypothesis pends while an engine runs it
a_unbound_idle    a free, expanding or binding slot has its bank unbound and
                  no event in its event register, and an expanding or binding
                  slot has no running hypothesis, CAND_OK or end event
a_bank_ok         from SL_RUN to SL_DRAIN the slot's bank is bound, and ended
                  once the slot has its end event
a_event_seen      from SL_RUN on, the candidate of an event in the event
                  register is marked seen at the fth_llr stand-in
a_ok_seen         from SL_RUN on, the candidate of every hypothesis with
                  CAND_OK is marked seen
a_ok_once         no event in the event register names the candidate of a
                  hypothesis that already has CAND_OK
================  ==========================================================

They turn the reasons given under "Simulation" into a proof. A take needs a
hypothesis in the dispatch stage that pends in a slot that is not stopped.
An abort and a skip in the skip register stop the slot. By a_disp_ok the
hypothesis had its CAND_OK, so a_ok_once leaves no LLR error event for it,
and its ``sibling_found_r`` bit is clear, so no earlier detection drops it.
The invariants and a_take_kept are inductive in one step, which sby runs as
depth 2. Bitwuzla proves them in about a minute.

The take_cover task runs the same harness and reaches a take at step 12 and
a requeue at step 13, so the assumed rule still lets hypotheses run and come
back, and the fth_llr stand-in lets candidate events through at the shipped
size.

Depth and run time
^^^^^^^^^^^^^^^^^^

The bounded tasks run ``bmc3`` after ``scorr``, the cover tasks run smtbmc
with yices, and the take task runs smtbmc with bitwuzla. ``make
formal-srch`` runs every task but the batch cover, which ``make
formal-srch-batch`` runs outside CI with a limit of 900 seconds.

===========  =======  ========================  =====  ========================  ========
task         harness  groups                    depth  reaches (step)            time
===========  =======  ========================  =====  ========================  ========
intake       free     intake                    12                               83-130 s
groups       free     record, complete, engine  16                               68-87 s
batch        batch    record, complete, engine  26                               93-192 s
cover        free     cover points              16     failed status 4, slot     36-42 s
                                                       taken 5, second slot 8,
                                                       record 10, dispatch 12,
                                                       held result 14
batch_cover  batch    the four batch statuses   32     JOB_DEADLINE 20,          342 s
                                                       JOB_ABORTED 20,
                                                       complete batch 25,
                                                       requeued batch 31
take         take     a_take_kept and its       2                                37-42 s
                      invariants
take_cover   take     cover points              14     take 12, requeue 13       43-44 s
===========  =======  ========================  =====  ========================  ========

A bounded depth of N covers steps 0 to N-1 from reset. The batch row's
steps are those of the batch cover, which runs the same harness under more
rules. The take row's depth is that of the induction, and its proof holds
for every step. The groups and cover tasks run to depth 16, because the
first held result of ``fth_srch_rec`` appears at step 14. The batch harness
has one engine and one hypothesis and never holds a result.

The time column gives ranges over runs of ``make formal-srch`` and ``make
formal-srch-faults`` beside other jobs, at loads of about 15 to 20 on 8
cores. In two runs of ``make formal-srch`` at a load of about 20 the six CI
tasks took 221 and 253 seconds together. The batch cover took 342 seconds in
one run of ``make formal-srch-batch`` beside another solver. On a heavily
loaded machine (load 20 to 32, memory nearly full) the intake task can
reach its limit of 300 seconds and fail, mostly in its AIGER export, and it
has passed in 273 seconds at a load of about 24. ``make ci`` gives every
task 900 seconds.

Simulation
^^^^^^^^^^

``tb_srch_job`` drives ``fth_srch_job_env`` with the cut points removed. It
first runs twelve directed race cases, each with a reset before it. In the
first eleven a legal batch of two hypotheses waits with the engines held
until a dispatch waits, and the engines then open at chosen cycles around a
drop:

- SRCH_ABORT one cycle before, in and after the cycle of the take,
- an LLR error event for the other candidate from two cycles before to one
  cycle after the take, so that its drop falls before, in and after it,
- a detection of hypothesis 0 with CAND_ET set while its sibling waits in
  the dispatch stage, with the engines opening in the cycle the result is
  taken and one to three cycles later.

In the twelfth, engine 1 is off and engine 0 holds a hypothesis of another
batch, so the second sibling waits in the pick stage with no frame free.
The detection of the first sibling frees its frame, and the second one
reaches the dispatch stage in the cycle in which the skip drops it. Each
case must post its statuses within 2,000 cycles, and the testbench fails
unless the cases give a take in the cycle of SRCH_ABORT, a take in the cycle
of an LLR error drop, a take in the cycle a detection is taken, a dispatch
waiting in the drop cycle of a skip, a withdrawn dispatch and a skipped
sibling.

A drop of the very hypothesis that an engine takes cannot be driven, and
the take task proves that it cannot occur (see "Take proof"). SRCH_ABORT
stops dispatch from the next cycle, which is the one that starts its drops.
A skip stops dispatch in the cycle of its drop and the cycle before. A
hypothesis is ready only after its candidate's CAND_OK, after which fth_llr
sends no other event for that candidate. A requeued hypothesis whose
sibling has detected is dropped in the cycle it turns pending, before its
program use makes it ready.

A dispatch of a hypothesis that has stopped pending is a real case, because
the pick is a cycle old. After a skip, the sibling that waited in the
dispatch stage is withdrawn, picked again in the drop cycle while its
pending bit still shows, and enters the dispatch stage when it no longer
pends. The detection cases that open the engines a cycle or more after the
result reach it, and the pending term of ``live`` in ``fth_srch_disp``
withdraws that dispatch before it is offered (F7 below). In the twelfth
case the sibling enters the dispatch stage in the drop cycle itself, while
it still pends, and the second cycle of the skip's stop withdraws it (F11
below).

It then runs 200,000 random cycles and drains. Header fields are drawn so
that most batches break a legality rule or exceed two hypotheses, deadlines
come on a quarter of the batches, and host aborts, requeues (5 or 25 % of
results), LLR and memory errors, write errors and compile errors come at
rates redrawn every 5,000 cycles, with resets at random. The testbench fails
if no accepted batch, abort, deadline, requeue, held result, flush or LLR
error is seen, or if a batch still owes its status after the drain.

``make formal-srch`` runs the testbench twice. At seed 1 the error log port
takes every entry at once. At seed 2 ``+log_stall`` stalls it at random,
which lets a LOG_ECC entry of ``fth_srch_accept`` wait for the log while
later batches fail validation. ``a_log_held`` of ``fth_srch`` then checks
that the waiting entry keeps the sequence number of its own batch. Seeds 4,
6, 8 and 10 with the stall also pass, run outside the make target.

At seed 1 the race cases give one take beside SRCH_ABORT, one beside an LLR
error drop and one beside a detection, one dispatch waiting at a skip, 11
withdrawn dispatches and 4 skipped siblings. The random part gives 16,931
statuses, 3,026 of them of batches that took a slot, with 270 JOB_ABORTED
and 396 JOB_DEADLINE. There are 3,871 dispatches, 4,085 records, 455 requeue
results, 859 results stored in a result register, 739 flushes and 460 LLR
or memory error events, across 5 resets, and no batch is left open for the
drain. Every property holds in both runs.

Planted faults
^^^^^^^^^^^^^^

``make formal-srch-faults`` applies each fault of
``dv/formal/srch_faults.tsv`` to a copy of the tree and runs ``make
formal-srch`` there, so every fault meets the CI tasks and both testbench
runs. The table gives the first failure of each in the last run of every
fault, with ``FORMAL_LIMIT=900`` for all but F1 and F6. A bounded task stops
at its first failing step, and a testbench run at its first error, an RTL
assertion where one fires before the checker. F11 to F14 show that the
three race properties catch a race once it can happen.

===  ===============  ======================================  ===============================  ==================
id   file             fault                                   bounded check                    simulation
===  ===============  ======================================  ===============================  ==================
F1   fth_srch_slot    a hypothesis taken by an engine in the  equivalent: a_take_kept proved   none
                      cycle it is dropped stays dropped       by k-induction at depth 2
                                                              (take)
F2   fth_srch_slot    the status is offered without waiting   a_status_complete, step 18       a_status_written
                      for the write responses                 (batch)
F3   fth_srch_slot    a requeued hypothesis is not made       none                             a_requeue_pending
                      pending again
F4   fth_srch_slot    a batch counts as resolved one          a_summary_once, step 10          a_every_record
                      hypothesis early                        (groups, batch)
F5   fth_srch_rec     a requeue result is also written as a   a_dispatch_open, step 18         a_dispatch_open
                      record                                  (batch)
F6   fth_srch_accept  a legal batch also gets a failed-batch  a_status_complete, step 6        a_bind_ok
                      status                                  (groups), a_bind_ok, step 7
                                                              (intake), a_record_once,
                                                              step 10 (batch)
F7   fth_srch_disp    a dispatch is offered whether or not    none                             a_take_ready
                      its hypothesis still pends
F8   fth_srch_slot    the status is offered again while the   a_status_complete, step 25       a_status_open
                      slot drains                             (batch)
F9   fth_srch         a failed-batch status leaves its queue  a_status_failed and              a_no_underflow
                      whether or not it is taken              a_status_open, step 6
                                                              (intake), a_status_complete,
                                                              step 8 (groups)
F10  fth_srch_slot    the summary is asked for before the     a_summary_once, step 13          a_summary_once
                      record responses                        (groups, batch)
F11  fth_srch_slot    dispatch resumes in the cycle a         a_take_kept, step 15 (groups)    a_take_kept
                      detection's skip reaches the pending
                      mask
F12  fth_srch_slot    F11 and F1 together                     a_take_kept, step 15 (groups)    a_take_kept
F13  fth_srch_disp    a dispatch is offered while its slot    a_take_kept, step 12             a_take_kept
                      is stopped                              (groups, batch)
F14  fth_srch_disp    F13 and F7 together                     a_dispatch_pending, step 12      a_take_kept
                                                              (groups, batch)
F15  fth_srch_rec     a result is taken while its register    a_held_match, step 14 (groups)   a_held_ready
                      still holds one
F16  fth_srch_rec     a held result is lost a cycle after it  none                             a_held_kept
                      is stored
===  ===============  ======================================  ===============================  ==================

In the F1 run the batch task reached its 300-second limit at step 24
without a failure, and its other tasks passed.

F3 fails no bounded property, because a requeued hypothesis that never
pends again leaves its batch without a status, which only the drain of the
testbench sees. ``a_requeue_pending`` of fth_srch_slot fires first.

F7 is caught by the detection cases that open the engines late. Run on past
the first error (``+verilator+error+limit``), seed 1 also fails
a_dispatch_pending, a_frame_kept, a_record_once and a_summary_once. The
bounded tasks miss it, because a skip needs two sibling hypotheses and a
detection, which the free harness reaches only after 14 steps and the batch
harness never. The groups task at depth 16 still misses it.

F1 removes the mask that keeps a hypothesis taken by an engine out of the
drops of the same cycle, and it is equivalent to the real slot. The take
task proves a_take_kept by k-induction at depth 2, so in every reachable
state of its harness the mask clears no bit of ``drop_new``. The slot with
F1 therefore computes the same ``drop_new``, and so the same state, as the
real one in every cycle from reset. The proof holds at the shipped size with
four engines. It leaves the record unit's outputs, the deinterleaver, the
ranked lists, the program tables and the cycle counters free, and it
assumes the requeue rule of the record unit and the fth_llr rule of one
event per candidate (see "Take proof"). The take task passes on the F1 copy
as well.

F11 removes the second cycle of the stop after a skip, and the twelfth race
case then has a sibling taken in the cycle its skip drops it. Only
a_take_kept fails, because the mask still keeps the accounting right. F12
is F11 with F1, and run on past the first error it also fails a_frame_kept,
a_record_once, a_summary_once and ``a_one_record`` of fth_srch_slot. F13
lets a dispatch through a stopped slot, so a hypothesis is taken in the
cycle an abort drops it, and F14 adds F7, so a dropped hypothesis is
offered as well. Both fail their race property at step 12 in the bounded
tasks.

F16 loses a held result, which no bounded property sees, and ``a_held_kept``
of fth_srch_rec fires first in simulation. It has not been run without that
assertion.

The take task was also run by hand, outside the make target, on copies
with F1, F11, F12 and F13. F1 passes, and the other three fail its induction
step at a_take_kept. An induction failure is no trace from reset, but with
its base case deepened to 14 steps the take task on the F13 copy fails
a_take_kept at step 12.

Equivalence of the partial-sum split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stages of ``fth_pe_psum`` sit in ``fth_pe_psum_stage``. We checked once,
outside ``make``, that this split left the module unchanged at its ports.
Yosys read the module before the split (gold) and after it (gate) with
``read_slang -D SYNTHESIS`` and flattened both. Every name except the ports
and the register outputs was hidden, and the instance name ``u_stage`` was
dropped from the register names of the gate so that they match the gold.
``equiv_make``, ``equiv_simple -seq 2`` and ``equiv_induct -seq 2`` then
proved every ``$equiv`` cell:

================================  ============  ======  ================
size                              ``$equiv``    proven  run time, memory
                                  cells
================================  ============  ======  ================
list size 8, N = 512              6,408         6,408   6 min, 1.2 GB
proof size (list size 4, N = 16)  152           152     under 10 s
================================  ============  ======  ================

At list size 8 the cells are the 64 bits of ``o_beta`` and 6,344 register
bits, which are every sum and pointer flop. The registers are matched by
name, so the proof covers them bit for bit, the pointer reset included. A
copy of the gate with an OR in place of the XOR of the Comb left 12 cells
unproven at the proof size. The script of this check is not in the
repository, so it is not repeated when ``fth_pe_psum`` changes.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the mutant table, one deliberate test bug
per row, with its id, unit, kind (control or data), file, line, old text,
new text, the test that must catch it and a waiver. ``make mutants`` applies
each row to a copy of the tree and runs its test, and ``make mutants-ci``
runs the rows of the units listed in ``dv/mutants/ci_units.txt``. That list
holds all twelve units, so CI runs every row.

Table rules
~~~~~~~~~~~

- ``dv/mutants/draw.py`` draws a unit's rows with ``shuf`` from the lines of
  its files that hold an operator of its fixed list and are neither
  comments, declarations nor assertion code. It takes half the rows of a
  draw, rounded up, from control lines (lines that name a state, valid,
  ready, count or similar signal) and the rest from data lines, and picks
  the fault of each line as the first operator of a shuffled copy of the
  list that the line holds. The seed is fixed (``fathom``), so a draw on
  the same sources gives the same rows.
- A unit's share joins the table and ``ci_units.txt`` when its own tests
  first pass, and the share is committed before any of its rows runs.
- A row leaves the table only if it does not build or its line is gone, and
  a later draw only adds rows. When a line moves, the row keeps its text and
  takes the new line number. M05 left when its line was removed, and M32
  was drawn in its place. M26 was drawn when M14 was taken out for a moved
  line, against this rule, so M14 is back at its new line and both stay.
- A row whose test does not fail is a survivor. It gets a new test or an
  equivalence proof by eqy, and at most two rows are waived, each with its
  reason in the table.

The table holds 31 rows over 12 units. Each draw rounds its control share
up, so 20 rows are control and 11 are data.

Running
~~~~~~~

``dv/mutants/run.sh`` copies ``rtl``, ``dv`` and the Makefile into a folder
per row and applies the row with ``apply.py``, which replaces the numbered
line if it holds the old text, or else the one line of the file that does.
It then runs ``make build-<test>`` and ``make test-<test>`` in the copy, each
with a time limit (``MUTANT_TIMEOUT``, 900 seconds in ``make mutants`` and
3,600 in ``make mutants-ci``). ``MUTANT_JOBS`` copies run at once, 4 in
``make mutants``. In ``make mutants-ci`` one copy runs for every four
``JOBS`` from eight up, and otherwise one. The first row of each test runs
ahead of the others, so that later rows of that test find its unchanged
objects in ccache. Each row ends as one of:

==========  ============================================================
result      meaning
==========  ============================================================
killed      the test fails
proved      the test passes and the eqy script named by an
            ``equivalent:`` waiver proves the copy equal to the original,
            which is placed in ``gold/`` of the copy
waived      the test passes and the row carries a ``waived:`` reason
survived    the test passes with no waiver, or the eqy proof fails
timeout     the build, test or proof reaches its limit
nobuild     the copy does not build
gone        the old text is not on the line
==========  ============================================================

The target passes only when every row is killed, proved or waived.

Results
~~~~~~~

In the last whole ``make ci`` run (see "Run time in CI") ``make mutants-ci``
ran all 34 rows: 31 killed, M30 proved equivalent, and M02 and M24 waived.

M30 runs the bank loop of ``fth_rm_cw_store`` one pass past CW_BANKS. The
extra pass reads claim and release bits out of range and writes state out of
range, and such a write is dropped. ``dv/mutants/eqy/m30_rm_cw_store.eqy``
compares the original module (gold) with the mutated one (gate) in eqy, with
no assumptions on the inputs, and sby proves every one of the 62 partitions
by induction. The script uses the sby strategy because the sat strategy of
eqy passes partitions whose registers differ, which sby reports as not
equivalent.

M31 stops ``fired_r`` from being set, so fth_ras can name a frame a second
time. That needs a frame that is still busy after ``i_restart_busy`` falls.
fth_pe never does this, since its restart waits until every result has been
taken, but the ports of fth_ras do not rule it out, and eqy finds the
``fired_r`` registers of the mutant not equivalent. A frame whose result is
offered does not expire, so the mutant shows only while the named frame has
no result on the port. The ``late_result`` case of ``make test-ras`` kills it
in its third run. The engine model of engine 3 ends its restart while the
other frame's requeue is held on the port by READY low and the result of the
named frame 1 waits behind it for four watchdog limits, and the case checks
that the frame is named once. The mutant gives a second pulse 36 cycles after
the first.

Waivers
~~~~~~~

The two waivers are mutants that are equivalent only in the context of the
unit, not at the ports of the module they change. eqy compares a module at
its ports in every cycle, so it cannot prove them, and no test can reach the
difference. Both survive their tests: ``make test-frz`` passes on M02 and
``make test-srch`` on M24, each on seeds 1 and 2 (``dup_crc`` included), run
by hand in the copies that ``run.sh`` made.

M02 lets the fth_frz_walk leave W_HEAD when either ``i_crc_ready`` or
``advance`` is high, where the original needs both. Inside fth_frz both are
always high in W_HEAD. A compile starts only while the walk is idle with an
empty word FIFO, so ``advance`` holds. The CRC tables start with the mask and
are ready about 44 cycles later, while the mask scan always takes 64 cycles,
so ``i_crc_ready`` holds too. eqy on ``fth_frz_walk``, with the original as
gold and the mutant as gate and the settings of the M30 script, does not
finish partitioning the module within 40 minutes, and the partition of
``state_r``, run alone, fails in the base case at step 3. A proof on the
whole compiler would need an induction deeper than the 64-cycle scan, and
none has been run.

M24 loads the payload and CRC outputs of ``fth_srch_dil`` in every state
except DIL_SHIFT. In the ``o_done`` cycle they still hold the value from before
the last scan step, and one cycle later the final value. ``fth_srch_rec`` reads
them only from the next cycle on, and starts no other deinterleave until its
record is written, so records and detection inserts are unchanged. Its
``o_data`` differs in the ``o_done`` cycle, while ``o_data_valid`` is low.
eqy on ``fth_srch_rec``, with the settings of the M30 script, reaches a
15-minute limit with 179 of 1,313 partitions proved, and the partition of
``u_dil.o_payload``, run alone, fails in the base case at step 1.
