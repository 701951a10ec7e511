Fathom-SCL release 1.0
======================

Release 1.0 is the first release of Fathom-SCL. Its VERSION register reads
0x00010000 (major 1, minor 0). It holds the whole block as the interface
specification describes it: PDCCH blind search on four CRC-aided list-8
decoders, the uplink encoder and rate matcher, the recovery logic and every
port and register. The repository builds and tests on its own with the
tools that the README names.

Contents
--------

=================  ===========================================================
folder             contents
=================  ===========================================================
``rtl/``           the RTL of every unit with one ``.f`` file list per build,
                   and the simulation models of the ASAP7 macros with their
                   bit-flip backdoor (``rtl/fth_mem_sim.f``)
``dv/``            the unit and top-level testbenches, the transaction-level
                   model, the proofs, the mutant table, the coverage setup,
                   the vector and table generators and the committed vectors
                   (``dv/tests/cases``)
``syn/``           the OpenROAD flow config, the SDC and the synthesis,
                   layout and elaboration scripts
``sw/fth_regs.h``  the register map and memory formats for software
``doc/``           interface specification, design notes, verification,
                   standard sources, design review and these notes
=================  ===========================================================

The units are those of the design notes ("Units"): fth_csr, fth_dma, fth_llr,
fth_frz, fth_srch, fth_pe with fth_path and fth_crc, fth_enc, fth_rm and
fth_ras, joined in fth_top. Adaptive list size, an N = 1,024 decoder,
clock gating of idle engines and a small-block encoder are later work and
not part of this release.

PBCH combining is also later work, but its groundwork ships in the
repository. It is not part of the block of this release, which runs no
PBCH job:

- ``doc/pbch.rst`` specifies PBCH jobs ahead of their RTL, and its review
  rows are in the design review.
- The unit ``fth_pbch`` (``rtl/pbch``, ``rtl/fth_pbch.f``) is built and
  tested on its own (``make test-pbch``) and synthesized alone (``make synth
  DESIGN=fth_pbch``), but fth_top does not instantiate it.
- The PBCH model (``dv/model/fth_model_pbch.svh``) and vectors
  (``dv/tests/cases/pbch_vectors.txt``, ``make test-vectors``) and the PBCH
  generator (``dv/scripts/gen_pbch.py``, checked against py3gpp in ``make
  vectors``) are in ``dv/``.

Builds
~~~~~~

=====================  ===================================  ===============================
build                  configuration                        used by
=====================  ===================================  ===============================
fth_top                four engines, list size 8, decode N  lint, elab, top-level tests,
                       up to 512, encode N up to 1,024      synth
each unit alone        the shipped sizes, from its own      lint, elab, unit tests, synth,
                       file list                            pnr
fth_top_e1             fth_top with ``NUM_ENGINES = 1``     lint, elab, gate-level tests
proof size             fth_path, fth_crc and fth_pe with    lint, elab, formal, the
                       ``FTH_PROOF_SIZE`` (list size 4,     ``*_proof`` tests, layout of
                       N = 16)                              the proof-size runs
search proof size      fth_srch with                        ``make formal``
                       ``FTH_SRCH_PROOF_SIZE``
=====================  ===================================  ===============================

The layout also uses a few reduced runs of ``syn/config.mk``, for example the
fth_llr load ports with a window of four words. The design notes ("Runs")
list them with what each leaves out.

Sign-off runs
-------------

CI runs ``make ci`` (``.ci/run``). The CI results below are those of the last
whole run, in a fresh clone on the RTL of this release (Fathom-SCL
verification, "Run time in CI"). The other rows were run outside CI, each on
the RTL that its row or its section of the notes names.

=============================  =====  ============================================
make target                    CI     last result
=============================  =====  ============================================
``make lint``                  yes    passed, 20 builds
``make elab``                  yes    passed, 20 builds
``make test-coverage``         yes    26 of 26 test targets passed
``make coverage``              yes    100.0 % of lines, 99.4 % of branches, 10 of
                                      10 cover points
``make formal``                yes    every proof, cover and SVA run passed
``make mutants-ci``            yes    31 killed, 1 proved equivalent (M30), 2
                                      waived (M02, M24)
``make formal-srch-batch``     no     the four batch statuses reached within 32
                                      steps
``make formal-srch-faults``    no     every planted fault caught but F1, which
                                      the take proof shows equivalent
``make synth``                 no     every unit met 384 MHz at WC before
                                      placement, fth_top with four engines
                                      included (+0.095 ns, 3,565,489
                                      cells), on the RTL before the split of
                                      fth_pe_leaf into path and frame
                                      modules
``make pnr``                   no     FAILS: 27 runs passed, thirteen of them
                                      in earlier rounds, and the others
                                      of ``LAYOUT_RUNS`` have not passed (see
                                      Known issues)
``make netlist-reset``         no     passed on the ``fth_top_e1`` netlist of
                                      the RTL before the split of
                                      fth_pe_leaf into path and frame
                                      modules (3,072 cycles,
                                      SCRUB_BUSY 0 at cycle 2,053, 527 s), and
                                      on that of the RTL before the two X
                                      changes
``make netlist-test``          no     FAILED on the ``fth_top_e1`` netlist of
                                      the RTL before the split of
                                      fth_pe_leaf into path and frame
                                      modules and on that of the RTL
                                      before the two X changes (see Known
                                      issues)
``make netlist-rtl``           no     passed on the RTL before the engine's head
                                      registers and the registered APB read
``make netlist-random``        no     not run to a result. The flat fth_top
                                      shell did not build, so no seed ran
``make netlist-cells``         no     passed on the fth_crc_buf netlist, 4 seeds
``make test-powerup``          no     8 of 8 power-up seeds passed, on the RTL
                                      before the queue entry reset of the engine
``make enc-sweep``             no     5,000 of 5,000 random (A, E) bit-identical
``make accuracy``              no     both targets met on the model (the README,
                                      "Measured results")
``make cycles``                no     872 cycles for the worst code, as in the
                                      engine RTL
``make vectors``               no     tables and vectors committed with their
                                      generator
=============================  =====  ============================================

These targets were run outside CI on the RTL of this release, for the
changes and tests of its last round.

==============================  ============================================
make target                     result
==============================  ============================================
``make test-rm``                passed on seeds 1 and 2, held_chain,
                                abort_wait and the ``+time_only`` wrap and
                                idle cases included
``make test-top_enc``           12 passed on seed 1, enc_status_chain and
                                enc_abort_wait on seeds 1 to 3,
                                enc_status_chain also with one engine
``make test-enc``               passed on seeds 1 and 2
``make pnr``                    fourteen runs pass on the current RTL,
                                the split leaf included (Fathom-SCL design
                                notes, "Results" under "Layout")
``make test-top_*``             the six top-level groups pass on seed 1
                                with the split leaf, as do test-engine,
                                test-engine_proof, test-crc and lint
==============================  ============================================

The figures of each run are in the README ("Measured results") and in the
sections of the design and verification notes that the README names.

Known issues
------------

No known fault of release 1.0 corrupts a result or hangs the block. The
effect of the gate-level replay failure is not known, and the encoder's
codeword stores can pass on a flop upset. Every other issue is a sign-off
gap, a margin or a performance figure.

==============================================  ==============================
issue                                           data corruption or hang
==============================================  ==============================
gate-level replay fails                         not known
codeword stores of fth_enc and fth_rm           corruption under a flop upset,
                                                no design fault
engine timing margin before placement           neither
layout unfinished                               neither
logic without a layout run at its shipped size  neither
fth_llr load ports in a run of their own        neither
paths split between layout runs                 neither
PE regrouping not built                         neither
older frame first, engine-bound runs slower     neither
load time bound of fth_llr                      neither, a late result at worst
interface limitations for software              neither while software keeps
                                                the stated rules
CI run time on two cores                        neither
rate matcher below E = 128                      neither
coverage points missed                          neither
limits of the job-accounting proofs             neither
search-side checks bounded                      neither
false-alarm margin                              neither
pointer-safety proof at N = 16                  neither
two waived mutants                              neither
==============================================  ==============================

Gate-level replay
~~~~~~~~~~~~~~~~~

The replay of ``net_smoke`` on the ``fth_top_e1`` netlist (``make
netlist-test``) fails on the netlist of the RTL before the two X changes
below, and we list it as a miss. Every compared output equals the RTL's up
to cycle 2,526, but AWVALID is X from cycle 2,527 and WVALID from 2,528,
during the decode of the search batch. ``make netlist-reset`` passes on the
same netlist.

The X was traced from the CRC entry buffer of fth_crc through the node
error, the sequencer and the result port to the record writer. An audit of
the RTL along that chain finds every flop group qualified by a valid that is
reset, and two places where an X can pass only by gate-level pessimism. The
entries of ``fth_crc_buf`` had no reset, and its mapped write XORs the old
contents. The CRC entry port passed the data of an idle frame, ungated while
its valid is low. Nothing in the design may rely on initial values, so the
RTL now clears the buffer entries at reset, and ``fth_pe_prog`` zeroes a CRC
lane's data unless the head word is live. ``make test-engine`` and ``make
test-crc`` pass after the change (Fathom-SCL verification, "Gate-level
tests").

The replay on the netlist of the RTL before the split of fth_pe_leaf into
path and frame modules (``make synth
DESIGN=fth_top_e1 SYNTH_TIMING=0``) fails earlier and elsewhere. LLR TREADY
is X from cycle 2,128, AWVALID from 2,129 and WVALID from 2,130, where the
RTL has known values, with 5,314 mismatches in 3,889 compared cycles (641 s
in Icarus). The netlist before the two X changes was known at those cycles,
and the replay of the netlist before the watchdog and encode status mends
went X first at cycle 2,204 in the encode path. The first X thus moves with
each synthesis, so a power-up X survives by a route that depends on how the
netlist is mapped. It has not been traced. ``make netlist-reset`` passes on
this netlist, every control output known in all 3,072 cycles checked.

Whether the failure can corrupt a result or hang the block is not known.
What is known:

- Power-up sweeps of the RTL over 3 to 32 seeds found no behaviour that
  depends on power-up state (Fathom-SCL verification, "Power-up state").
  They do not prove that the X is pessimism, because Verilator gives every
  entry of one array the same power-up value and the sweeps cover few
  stimuli.
- A two-state replay from random flop and macro values (``make
  netlist-random``) would tell a power-up dependence from pessimism. Its
  first attempt, on the netlist before the two X changes, built all 11
  engine blocks, but the flat fth_top shell (457,283 cells) did not finish
  its Verilator step in 62 minutes, so no seed ran and the question stays
  open (Fathom-SCL verification, "Two-state replay").
- In the trace the X enters as the parity check of CRC entries that were
  never written. In the RTL a parity error there ends the hypothesis as
  HYP_MEM_ERROR, which is reported as an error and never as a detection.
- The replay cannot show what the netlist does after the first X reaches
  AWVALID, because it stays X, so a stall of the record writer is not ruled
  out.

Codeword stores
~~~~~~~~~~~~~~~

The codeword stores of fth_enc and fth_rm are flops with one parity bit per
row or beat, not RAMs behind a wrapper, because they are written or read in
many rows per cycle. A flop upset between the check and the transfer is not
detected, so a particle strike in that window can send wrong coded bits with
no error reported. No design fault of this kind is known.

Engine timing margin
~~~~~~~~~~~~~~~~~~~~

fth_top with four engines met 384 MHz at WC before placement with
+0.095 ns and no failing endpoint (``make synth DESIGN="fth_pe fth_top"``,
3,565,489 cells, 120 macros), on the RTL before the split of fth_pe_leaf
into path and frame modules. Of its 1,988 endpoints
under 0.3 ns, 1,948 lie inside the engines, 487 in each. Most end at the
slot reference counts of fth_pe_ptr and start at the ancestor register of
fth_path, and the rest end at stage LLR chunk flops and at the write data
of the bit-memory macros. The other 40 are read address and valid flops of
the fth_llr load ports, at +0.296 ns. The engine's margin was +0.158 ns
before the watchdog mend of fth_pe_restart, on the same path group.
Placement adds wire delay and buffers, so these paths may need work in a
full-chip layout. The engine's own layout runs cover its parts only
(see Layout). This is a margin in timing sign-off, not a data fault.

Layout
~~~~~~

Layout (``make pnr``) is unfinished, and plain ``make pnr``, which takes
every run of ``LAYOUT_RUNS``, does not pass. 27 runs pass. Thirteen passed in earlier rounds, under the constraints of
this release on RTL that the leaf split does not touch, and fourteen pass on
the current RTL under the stricter checks, fth_csr at the three log ports of
fth_top included, among them the split leaf sort (``fth_pe_leaf_path`` and
``fth_pe_leaf_frame``), every partial-sum stage from 0 to 6 and the pointer
table of a frame (Fathom-SCL design notes, "Results" under "Layout"). The
leaf is now laid out by its submodules, because the whole module never
finished a run. fth_dma and fth_enc_xform were ended by the kernel for lack
of memory, fth_pbch, fth_crc_buf, the decide and
array modules were stopped unfinished, and the other runs named there have
not finished. Detailed routing takes about 7.5 core-minutes per thousand
cells here, so the whole list needs several hours of the machine.

Some logic has no layout run at its shipped size. The load ports of fth_llr
(60,791 cells) have only a run with a window of four words, which shortens
their worst path from 41 to 34 cells of logic and so cannot stand for
them. Stages 7 and 8 of the partial sums have runs that have not finished,
and the beat output select of fth_pe_psum has none. At list size 8 the stage
0 to 6 LLR flops and the own logic of fth_pe_core and fth_crc are laid out
at the proof size only. The own logic of fth_pe, fth_frz, fth_srch, fth_enc,
fth_rm and fth_top, with the event counters of fth_top, is in no run, and
that of fth_llr only in a run for one engine that has not finished. All of
it is timed before placement (``make synth``).

The load ports of fth_llr at their shipped window fail setup by 0.021 ns
before placement in a run of their own (``make synth DESIGN=fth_llr_load``,
120 endpoints, all from ``i_wr_next``), because the port budget gives 0.25
of the period to the register and gate in front of that port. The whole unit
meets with 0.277 ns (``make synth DESIGN=fth_llr``), so no path of the
shipped design is known to fail.

A path split between two layout runs with logic on both sides of the
boundary is timed only before placement, because each run gives 0.75 of the
period to its own part (Fathom-SCL design notes, "Port budget").

None of these changes a result. They are gaps in timing sign-off, and a path
that fails after placement will be fixed in the RTL.

Performance
~~~~~~~~~~~

PE regrouping while fewer than eight paths live is not built. The cycle
model and the RTL meet the 900-cycle target without it (Fathom-SCL design
notes, "Latency budget").

With the older frame first, the engine-bound runs are slower, although far
inside their 16,000 cycles: 9,513 cycles in perf_engine_bound (9,220 before,
``make test-top_perf``) and 4,791 in throughput (4,510 before, ``make
test-top_main``), with instruction-supply stalls at 7.87 % of frame cycles
(3.5 % before), in the coverage build with seed 1. The younger frame now
waits for the older one's idle cycles on the macros, and the cost has not
been won back. The latest-first load order of fth_llr cost 29 cycles in the
worst mixed batch (7,323 cycles in perf_mixed, 7,294 before) and 1 cycle in
throughput in the plain build (4,792, 4,791 before), while perf_latency
(876) and the worst of perf_load_contention (882) did not change.

fth_llr reads the latest load first, where a load's lateness is the cycles
since its request less the index of its oldest waiting sub-block, and the
rotating turn breaks ties. The order is registered a cycle ahead. We tried
once to derive a load time bound from this order and found none at or under
the 61 cycles that the top-level latency budget leaves (900 - 879 + 40), so
the 900-cycle target is not shown to hold while four engines load from one
bank. We list it as a miss (Fathom-SCL design notes, "Load time bound"). The
137-cycle bound of the earlier order rested on the turn alone and no longer
applies. ``a_load_bound`` (``LOAD_BOUND`` in ``fth_llr_pkg``) fails any load
longer than 61 cycles in every simulation, and the worst load found is 43
cycles over seeds 1 to 8 (``make test-llr``, 48 on the earlier order). A
longer load would delay a result, not change it.

The rate matcher sends fewer than 16 coded bits per cycle for E below 128,
because its lane group spans at most two short columns of the interleaver
triangle. This follows from the design and is not measured, because ``make
test-rm`` measures the rate from E = 128 up. The 159 vectors below E = 128
are bit-exact in enc_vectors of ``make test-top_enc``.

None of these changes a result.

Interface limitations
~~~~~~~~~~~~~~~~~~~~~

Five behaviours of the block are limitations for software in this release,
each with the rule that avoids it in the interface specification.

- Setting SRCH_EN from 0 while a batch is in the block restarts ingest and
  can leave a batch slot busy until reset. Software must first see every
  consumed descriptor's status posted, SRCH_IDLE = 1 and no descriptor read
  in flight (Fathom-SCL interface specification, "LLR stream
  (subordinate)").
- fth_dma drops a second AXI log entry of the same source while its first
  waits, even with room in the log, and counts it in CNT_LOG_DROP
  (Fathom-SCL interface specification, "Error log entry").
- A failed summary write logs hypothesis 0, like a failed write of record 0,
  so software must treat both as not written ("Error log entry").
- ENC_IDLE can read 1 while an encode payload read or status write is in
  flight (Fathom-SCL interface specification, "Registers").
- The encode status cycle count is taken from 32-bit cycle stamps, so it can
  be wrong once a status has waited 2^31 cycles (about 5.6 s) or more for
  ring space with jobs queued behind it. Software must consume encode
  statuses well within that time (Fathom-SCL interface specification,
  "Encode jobs"). Codes, order and frames are not affected.

A block used within these rules neither corrupts a result nor hangs.

CI run time
~~~~~~~~~~~

A CI run (``.ci/run``) is not shown to stay well inside 120 minutes on a
two-core machine. The last run passed in 19 minutes (1,152 seconds for
``make ci``) on eight cores. No run on two cores has been made, and earlier
runs used 158 to 244 minutes of processor time, which would be 79 to 122
minutes on two fully used cores, worked out and not measured (Fathom-SCL
verification, "Run time in CI"). This concerns CI only.

Verification gaps
~~~~~~~~~~~~~~~~~

These are limits of the checks, not known faults, so none of them changes a
result.

- Coverage points missed by every test of the last whole coverage run were
  a good first beat that is also the last of its candidate in
  ``fth_llr_ingest``, a one-bit rate-1 leaf at stage 0 in ``fth_frz_walk``,
  a leaf or header word arriving in ``S_RUN`` of ``fth_pe_seq``, and a few
  saturation arms. The first is now excluded, because no legal stream
  reaches it, and new cases of ``make test-frz`` and ``make test-engine``
  reach the other two. The latest whole coverage run has every line, and 12
  branch points are still missed, among them the saturation arms. The
  one-bit leaf is reached only with codes that no DCI batch gives. Toggle
  coverage is not collected (Fathom-SCL verification, "Uncovered code").
- The job-accounting proof covers the status path from the status requests
  to the producer index and the error log (``make formal``). The write
  engine's done rule is assumed there and checked only in simulation. For
  encode jobs, one status per accepted job is proved from the job port of
  fth_enc to the status port of fth_rm, with the datapaths cut, the
  fetcher's ring order assumed and no progress bound, so a job that never
  reaches its status is caught only in simulation.
- On the search side, one status per batch, one record per hypothesis and no
  status with a hypothesis in an engine are bounded checks, not proofs
  (``make formal``). With every neighbour free they reach 12 and 14 steps,
  too short for a whole batch. A batch harness of one batch at a time, with
  one hypothesis, one engine and neighbours that answer at once, is checked
  to 26 steps, which holds a decoded batch and both kinds of abort but not
  the end of a batch with a requeued hypothesis (31 steps, reached only by
  the cover task of ``make formal-srch-batch``). Two open batches, sibling
  hypotheses and two engines are checked over whole batches only by the
  random testbench ``tb_srch_job``. Only a_take_kept is proved for all time,
  by k-induction at the shipped size with the record unit's outputs cut, and
  that proof assumes the record unit's requeue rule, which only simulation
  checks (Fathom-SCL verification, "Take proof"). In one run on a heavily
  loaded machine with its memory nearly full, the intake task hit its limit
  of 300 seconds and failed. It passes in under a minute on a lightly
  loaded one.
- The pointer-safety proof and the proof-size tests use codes of N = 16, so
  multi-beat operations and the stage 7 and 8 banks are checked only by the
  RTL's assertions and the shipped-size tests. The properties follow slots,
  not data, so a survivor given the wrong ancestor's pointers is caught only
  by the comparison with the model.
- The port checks of the top-level testbench (``tb_top_if``) hold the
  ports quiet from the second cycle of a reset on, so in a reset of one edge
  they check nothing. In that cycle only the RTL's own assertion of fth_top
  (``a_quiet_in_reset``) checks that no port accepts a transfer.
- Two mutants (M02, M24) stay waived without an equivalence proof. Each is
  equivalent only within its unit, not at the ports of the module it
  changes, so eqy cannot prove it and no test can reach the difference
  (Fathom-SCL verification, "Mutants").

False-alarm margin
~~~~~~~~~~~~~~~~~~

The false-alarm figure has little margin, because the thresholds ship at
4095 and the rate rests on the CRC alone. About 0.76 detections are expected
in 200,000 noise-only hypotheses at eight RNTIs, so a run of 200,000 gives
two or more with a probability of about 18 %. At BLER 10^-2 the metrics of
noise-only final paths overlap those of correct decodes at every level. The
threshold that would halve the expected rate rejects 7 % to 52 % of correct
decodes at AL 2 to 16, and none halves it at AL 1 (``make accuracy``;
Fathom-SCL verification, "False alarm"). The measured 2 of 1,000,000 meets
the target. A false detection of noise is the event that the target bounds,
not a fault of the design.
