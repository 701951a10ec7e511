# Fathom-SCL

Fathom-SCL is a 5G NR polar codec block in SystemVerilog for a handset modem.
It runs blind PDCCH search with four CRC-aided list-8 polar decoders (codes
up to 512 bits, batches of up to 64 hypotheses) and encodes uplink control
payloads (codes up to 1,024 bits). It targets ASAP7 at 384 MHz.

```
 APB4 ----> fth_csr <----------------------------> fth_dma <----> AXI4 manager
             |                                      ^  ^  ^
             v                                      |  |  |
 LLR  ---> fth_llr <--- loads ---+   fth_srch <-----+  |  |
 stream      (2 banks)           |     | dispatch      |  |
                                 |     v   ^ results   |  |
                                 +--> fth_pe x4 <--- programs --- fth_frz
                                      (fth_path, fth_crc)          |  masks
                                                                   v
 encode ring ------------------------------------> fth_enc --> fth_rm --> coded bits
 fth_ras: scrub after reset, frame watchdogs, engine restart and quarantine
```

## Features

- Search batches end to end through `fth_top`: descriptor and candidate-table
  prefetch, validation, hypothesis expansion, LLR ingest with repetition
  staging, rate recovery at engine load, node compilation into a shared
  program store, four list-8 Fast-SSC engines with two frames each, records,
  ranked summary with duplicate marks, and statuses with ring index and phase.
- CRC-aided decoding with distributed CRC checks, RNTI masks, early stop when
  every path fails, and a per-level false-alarm threshold.
- Uplink encode jobs end to end: payload fetch, legality check, CRC6 or
  CRC11, parity-check bits, frozen and parity-check masks built by `fth_frz`
  for N up to 1,024, a 64-bit-per-cycle butterfly, sub-block interleaving,
  repetition, puncturing or shortening, the coded-bit interleaver for E up to
  8,192, and 64-bit stream beats with TLAST, tag, valid-bit count and abort
  flag. Encode aborts, AXI errors and memory errors are contained per job.
- Deadlines, host abort, candidate-level early termination, LLR errors and
  AXI errors contained per job.
- Reliability: SECDED on every RAM with a scrub of every word after reset,
  parity on flop arrays, per-frame engine watchdogs, engine restart with the
  other frame's hypothesis decoded again, quarantine after RESTART_LIMIT
  restarts (never of the last working engine), and error counters per memory
  kind. The project's macro simulation models have a bit-flip backdoor.

The ports, registers and memory formats are in `doc/interface.rst`, the
microarchitecture and the bit-exact decoder arithmetic in `doc/design.rst`,
the standard sources in `doc/standard.rst`, the test plan in
`doc/verification.rst` and the review findings in `doc/design_review.rst`.
Software uses `sw/fth_regs.h`.

## Running

`make ci` runs lint, the elaboration check, the unit and top-level tests
once with coverage collected (`make test-coverage`), the mutants of the units
whose tests pass and the formal proofs, side by side, and prints the wall
time of each part before the test count. It is the test command of
continuous integration (`.ci/run`). Single parts:

- `make lint`: Verilator `-Wall` and slang (warnings as errors) on each
  shipped build, and on fth_path, fth_crc and fth_pe at the proof size
  (list size 4, N = 16, set by `FTH_PROOF_SIZE` in `fth_pkg`).
- `make test`: every testbench without coverage; the last line counts
  passed and failed.
- `make elab`: Yosys with `read_slang` on each shipped build and on the
  proof-size builds, failing on a latch, logic loop, undriven or multiply
  driven net.
- `make mutants`: every deliberate test bug of `dv/mutants/mutants.tsv`.
- `make coverage`: every test of `make test`, built with Verilator line
  coverage and the test plan's cover points, merged and reported per RTL
  unit against 90 % of line and branch points (`dv/coverage/exclusions`
  lists what is excluded and why). `make test-coverage` runs it and repeats
  the test count as its last line.
- `make formal`: the SymbiYosys proofs of `dv/formal` and the same
  properties as SVA in Verilator.
- `make formal-srch-batch` and `make formal-srch-faults` (outside CI): the
  search-side cover task over whole batches, and the planted faults of the
  search-side checks, each applied to a copy of the RTL.
- `make synth DESIGN=<unit>` (outside CI): synthesis and a pre-placement
  timing report in the OpenROAD flow. DESIGN may name several units in
  turn. The engine is synthesized with its submodules kept, and fth_top is
  run as `make synth DESIGN="fth_pe fth_top"`, because it joins the engine
  netlist of the same build. `fth_top_e1` is fth_top built with one engine
  (`NUM_ENGINES = 1`) from the same RTL, joined with the same engine netlist,
  for the gate-level tests.
- `make netlist-reset` (outside CI): the `fth_top_e1` netlist in Icarus
  Verilog with the ASAP7 cell models and the project's macro models, started
  from X. Every VALID, READY, TLAST, WLAST, PREADY, PSLVERR and the interrupt
  must be 0 or 1 in every cycle from the first cycle after reset release
  through the scrub and 1,000 cycles beyond, and the scrub must end.
- `make netlist-test` (outside CI): `tb_top` runs `net_smoke` (a search
  batch with detections and one encode job, checked against the model) on
  the one-engine RTL and records every port in every cycle. The `fth_top_e1`
  netlist then replays the inputs in Icarus, and its outputs must equal the
  RTL's in every cycle. `make netlist-rtl` runs both benches on the RTL in
  Verilator, which checks the benches and the trace.
- `make test-powerup` (outside CI): `tb_top` runs `net_smoke` and
  `al_levels` once for each power-up seed of `POWERUP_SEEDS` (1 to 8), with
  the stimulus seed fixed, and fails on any failed run.
- `make pnr DESIGN=<run>` (outside CI): placement and routing of a run of
  `syn/config.mk` in the OpenROAD flow, checked for routing, router DRC and
  setup and hold at both corners by `syn/check_layout.py`. DESIGN may name
  several runs in turn.
- `make vectors` (outside CI): regenerates the constant tables and the vector
  files in a virtual environment with py3gpp 0.6.0 and sionna-no-rt 2.2.0.
- `make accuracy PYTHON=build/venv/bin/python` (outside CI, after
  `make vectors`): the block error rate, false-alarm and metric studies on
  the decoder model on two processes, 108 minutes on a shared machine.
- `make cycles PYTHON=build/venv/bin/python` (outside CI, after
  `make vectors` has made the environment): the engine cycle model.

Verilator 5.052, slang 11, Yosys 0.69 and the OpenROAD flow with the ASAP7
platform in `FLOW_HOME` (for the macro Liberty files of `make elab`) are
expected on PATH.

## Standard sources

The reliability sequence, the interleaver patterns and the CRC polynomials
come from py3gpp 0.6.0. Puncturing, shortening, the coded-bit interleaver and
code size selection come from sionna-no-rt 2.2.0, the nearest served
implementation. Parity-check bits and the 24-ones DCI CRC prefix are in
neither, so they follow the cited TS 38.212 sections and have no independent
implementation. Where sionna-no-rt pre-freezes one position fewer than the
clause when puncturing, the design, the model and the vectors follow the
clause.

## Measured results

The top-level figures are those of the coverage build of `make ci` with
seed 1.

| target | requirement | measured | make target |
|---|---|---|---|
| dispatch to result, N = 512, K = 164, idle engine | 900 cycles | 872 cycles (engine), 876 cycles (top level, A = 140 at AL 8 and 16) | `make test-engine` (latency), `make test-top_perf` (perf_latency) |
| dispatch to result, N = 512, K = 164, idle engine joined by a second decode 2 to 402 cycles later | 900 cycles | 872 to 879 cycles | `make test-engine` (older_latency) |
| 64 hypotheses of N = 512, A = 140 after the last LLR | 16,000 cycles | 4,792 cycles decoding while LLRs arrive, 9,513 cycles with every LLR landed first | `make test-top_main` (throughput), `make test-top_perf` (perf_engine_bound) |
| worst mixed batch (16 programs, cold store) after the last LLR | 16,000 cycles | 7,323 cycles | `make test-top_perf` (perf_mixed) |
| instruction-supply stalls in the engine-bound run | none stated | 7.9 % of frame cycles | `make test-top_perf` (perf_supply) |
| LLR ingest at AL 1, 2, 4, 8 and 16 and in batches of mixed levels, four engines loading from the bank being filled | 1 beat per cycle | 1.000 beats per cycle | `make test-llr` |
| LLR ingest at the top level, AL 1, 2, 4, 8 and 16, engines loading the bank being filled | 1 beat per cycle | 100 % of cycles in both batches at every level | `make test-top_main` (ingest_rate) |
| LLR ingest at the top level, levels falling and rising within a batch, engines loading | 1 beat per cycle after the first beat of a batch | 1.000 beats per cycle in all 8 batches | `make test-top_main` (ingest_levels) |
| engine load, request to last beat, four loads of four candidates of one bank | 61 cycles, the budget that keeps dispatch to result within 900 (900 - 879 + 40) | 43 cycles at most over seeds 1 to 8 | `make test-llr` |
| dispatch to result, four idle engines loading four AL 8 and AL 16 candidates of one bank | 900 cycles | 876 cycles landed, 878 to 882 while the bank fills, 878 to 879 with the program compiled | `make test-top_load` (perf_load_contention) |
| encoder core rate within a frame | 64 bits per cycle | 64.0 bits per cycle | `make test-enc` |
| coded bits per cycle, back-to-back frames of E = 8,192 | 16, the design target | 31.4 | `make test-top_enc` (enc_throughput) |
| doorbell to last beat, N = 1,024, E = 8,192 | none stated | 430 cycles | `make test-top_enc` (enc_throughput) |
| UCI vectors bit-identical through `fth_top` | every vector | 867 of 867, and 5,000 of 5,000 random (A, E) | `make test-top_enc` (enc_vectors), `make enc-sweep` |
| injection to posted error | 2,000 cycles | 387 cycles at most on seed 1, 349 and 388 on seeds 2 and 3 (memory errors, watchdog, AXI errors) | `make test-top_ras` |
| scrub after reset | covers every RAM | 2,048 cycles | `make test-top_ras` (ras_reset) |
| RTL line and branch points hit, after exclusions | 90 % | 100.0 % of lines (1,112 of 1,112), 99.4 % of branches (1,910 of 1,922), 10 of 10 cover points | `make coverage` |
| block error rate gap to a floating-point CRC-aided list-8 decoder at 10^-2, BPSK over AWGN, on the model at the shipped thresholds (4095) | 0.25 dB at three code points | 0.012 dB (A = 100, AL 2), 0.024 dB (A = 64, AL 4), 0.037 dB (A = 140, AL 8), upper ends of the 95 % intervals 0.025, 0.036 and 0.051 dB | `make accuracy` |
| noise-only hypotheses reported as a valid DCI at the shipped thresholds, on the model | at most 1 of 200,000 | 2 of 1,000,000, 200,000 at each of AL 1, 2, 4, 8 and 16 (3.8 expected from the final-path metrics, 0.76 per 200,000) | `make accuracy` |

The synthesis figures of every unit are in `doc/design.rst` ("Synthesis").
Twelve layout runs are finished, each with every net routed, no router DRC
violation and positive setup and hold slack at WC and BC (`make pnr
DESIGN=<run>`): fth_ras, fth_csr, fth_path (the metric update and split
loop at list size 8), the LLR ingest, one LLR sub-bank, the LLR staging,
the engine's program queue, sequencer, restart, port and bit-memory
modules, and the CRC attach of fth_enc. Units of up to about 40,000
cells are runs of their own, and larger units are laid out at the proof
size of `fth_pkg` or by their submodules. `doc/design.rst` ("Layout") says
which run stands for which unit, what each leaves out and which runs have
not finished.

## Gate-level tests

The gate-level tests use the netlist of `fth_top_e1`: fth_top with one
engine (`NUM_ENGINES = 1`), synthesized from the same RTL as the four-engine
build and joined with the fth_pe netlist of the same run. The last netlist
was made from the RTL with the entry reset of the engine's queues (`make
synth DESIGN=fth_pe` and `make synth DESIGN=fth_top_e1 SYNTH_TIMING=0`),
before two later changes that Yosys proves equivalent (the partial sums
split by stage and the round-robin step in `fth_pkg`). The trace is of
today's RTL. Its results:

| target | check | last result |
|---|---|---|
| `make netlist-reset` | netlist from X, control outputs known every cycle after reset release, through the scrub and 1,000 cycles beyond | passed on the last netlist: every control output known in all 3,072 cycles checked, SCRUB_BUSY 0 at cycle 2,053 after release (1,435 s in Icarus, 12 GB for the compile) |
| `make netlist-test` | netlist replays `net_smoke`, outputs equal the RTL's every cycle | FAILED on the last netlist as on the one before: every compared output equals the RTL's up to cycle 2,526, including the coded-bit frame and the first AXI write, but AWVALID is X from cycle 2,527 and WVALID from 2,528 where the RTL has 0, 2,752 mismatches in 3,889 compared cycles (1,937 s in Icarus, 12 GB for the compile) |
| `make netlist-rtl` | both benches on the one-engine RTL in Verilator | passed on the RTL before the engine's head registers and the registered APB read: scrub done 2,053 cycles after release, 3,889 of 3,891 trace cycles compared with no difference |

## Known issues

- fth_top with four engines has not been synthesized since the engine's
  fail paths were restructured. Its join and timing steps need 7 to 12 GB,
  and each of its three attempts was stopped to leave memory to layout
  runs and the gate-level tests (the last during its shell synthesis). We
  list it as a miss. The one-engine top level stands for it: `make synth
  DESIGN=fth_top_e1` met 384 MHz before placement with 0.414 ns and no end
  under 0.3 ns, 1,196,390 cells, on the RTL before the queue entry reset of
  the engine, and the engine with that reset (`make synth DESIGN=fth_pe`,
  run 7 of the design notes) meets with the same 0.414 ns, 742,474 cells.
- Layout (`make pnr`) is unfinished. Twelve runs are finished and pass
  (see Measured results). The leaf statistics and eight-key sort
  (`fth_pe_leaf`, 56,809 cells at list size 8) ran twice and both runs
  reached detailed routing with setup and hold met after global routing
  (best +0.006 ns setup and +0.048 ns hold at WC, 64,017 cells, 43 %
  utilization), but neither finished, for load and then memory, so the
  leaf sort has no DRC count or corner report. fth_crc_buf ran twice and
  both runs were stopped in detailed routing to free memory (best after
  global routing +0.936 ns setup and +0.024 ns hold). We list both as
  misses. fth_dma and fth_pe_ptr have had one start
  each and did not finish. The runs of fth_pe_wide_mem, the partial-sum
  stages 7 and 8, fth_crc_proof, the proof-size frame and core, the fth_llr load
  ports, the engine's decide and array modules and the submodules of
  fth_frz, fth_srch, fth_rm and fth_enc but its CRC attach have never
  finished. A
  run of 25,000 to 30,000 cells needs 9 to 10 GB in detailed routing, and
  only one such run fits beside other work here.
- Some logic has no layout run at its shipped size. The load ports of
  fth_llr (59,157 cells) are laid out with a window of four words, which
  shortens their worst path from 41 to 34 cells of logic. Of the partial
  sums of a frame (`fth_pe_psum`, 87,144 cells), stages 8 and 7 have runs
  at list size 8 (`fth_pe_psum_s8` with 40,740 cells and `fth_pe_psum_s7`
  with 25,936 cells before placement, not yet laid out), while stages 0 to
  6 and the beat output select have none. At list size 8 the stage 0 to 6
  LLR flops and the own logic of fth_pe_core and fth_crc are laid out at
  the proof size only, and the own logic of fth_pe and of fth_llr in no run
  at all. All of it is timed before placement (`make synth`).
- The load ports of fth_llr at their shipped window fail setup by
  0.021 ns before placement in a run of their own (`make synth
  DESIGN=fth_llr_load`, 120 endpoints, all from `i_wr_next`), because the
  port budget gives 0.25 of the period to the register and gate in front
  of that port. The whole unit meets with 0.277 ns (`make synth
  DESIGN=fth_llr`).
- A path split between two layout runs with logic on both sides of the
  boundary is timed only before placement, because each run gives 0.75 of
  the period to its own part (`doc/design.rst`, "Layout").
- PE regrouping while fewer than eight paths live is not built.
- With the older frame first, the engine-bound runs are slower, although
  far inside their 16,000 cycles: 9,513 cycles in perf_engine_bound (9,220
  before, `make test-top_perf`) and 4,791 in throughput (4,510 before,
  `make test-top_main`), with instruction-supply stalls at 7.9 % of frame
  cycles (3.5 % before), in the coverage build with seed 1. The younger
  frame now waits for the older one's idle cycles on the macros, and the
  cost has not been won back. The worst mixed batch got faster (7,294
  cycles, 7,476 before).
- No bound on the time of an engine load follows from the read order of
  fth_llr (Fathom-SCL design notes, "Load time bound"), so the 900-cycle
  target is not shown to hold while four engines load from one bank. The
  61 cycles that the top-level latency budget leaves are checked for every
  load in every simulation (`a_load_bound` of `fth_llr_load`). The worst
  load found is 43 cycles (`make test-llr`, seeds 1 to 8).
- A CI run (`.ci/run`) is not shown to stay well inside 120 minutes on a
  two-core machine. The run before last passed in 52 minutes on eight
  cores shared with layout and simulation jobs and used 158 minutes of
  processor time, so two cores would need about 79 minutes, which is worked
  out and not measured. The last run passed in 77 minutes on eight cores
  with a load of 11 to 28 beside it (Fathom-SCL verification, "Run time in
  CI").
- The replay of `net_smoke` on the `fth_top_e1` netlist (`make
  netlist-test`) fails, and we list it as a miss after two attempts at a
  fix. Every compared output equals the RTL's up to cycle 2,526, but
  AWVALID is X from cycle 2,527 and WVALID from 2,528, during the decode of
  the search batch. A trace outside the make targets followed the X from
  the CRC entry buffer of fth_crc through the node error, the sequencer and
  the result port to the record writer, with the entry bits coming from the
  never-written program word queue of the other frame and a second X from
  never-written LLR chunk flops. Clearing the queue entries at reset (the
  second attempt) left the failure exactly as it was, so the X reaches the
  buffer by another route. A power-up sweep of the RTL over 3 to 32 seeds
  found no behaviour that depends on power-up state (Fathom-SCL
  verification, "Power-up state" and "Gate-level tests"). `make
  netlist-reset` passes on the same netlist.
- The rate matcher sends fewer than 16 coded bits per cycle for E below 128,
  because its lane group spans at most two short columns of the interleaver
  triangle. This follows from the design and is not measured: `make test-rm`
  measures the rate from E = 128 up.
- The codeword stores of fth_enc and fth_rm are flops with one parity bit
  per row or beat, not RAMs behind a wrapper, because they are written or
  read in many rows per cycle. A flop upset between the check and the
  transfer is not detected.
- Coverage points missed by every test of the last whole coverage run: a
  good first beat that is also the last of its candidate in
  `fth_llr_ingest`, a one-bit rate-1 leaf at stage 0 in `fth_frz_walk`, a
  leaf or header word arriving in `S_RUN` of `fth_pe_seq`, and a few
  saturation arms (`doc/verification.rst`, Coverage). The first is now
  excluded, because no legal stream reaches it, and new cases of `make
  test-frz` and `make test-engine` reach the other two. The latest whole
  coverage run has every line, and 12 branch points are still missed,
  among them the saturation arms. The one-bit leaf is reached only with
  codes that no DCI batch gives. Toggle coverage is not collected.
- The job-accounting proof covers the status path from the status requests
  to the producer index and the error log (`make formal`). The write
  engine's done rule is assumed there and checked only in simulation. For
  encode jobs, one status per accepted job is proved from the job port of
  fth_enc to the status port of fth_rm, with the datapaths cut, the fetcher's
  ring order assumed and no progress bound, so a job that never reaches its
  status is caught only in simulation.
- On the search side, one status per batch, one record per hypothesis and
  no status with a hypothesis in an engine are bounded checks, not proofs
  (`make formal`). With every neighbour free they reach 12 and 14 steps,
  too short for a whole batch. A batch harness of one batch at a time, with
  one hypothesis, one engine and neighbours that answer at once, is checked
  to 26 steps, which holds a decoded batch and both kinds of abort but not
  the end of a batch with a requeued hypothesis (31 steps, reached only by
  the cover task of `make formal-srch-batch`). Two open batches, sibling
  hypotheses and two engines are checked over whole batches only by the
  random testbench `tb_srch_job`. Only a_take_kept (no hypothesis is
  dropped in the cycle an engine takes it) is proved for all time, by
  k-induction at the shipped size with the record unit's outputs cut. The
  proof assumes the record unit's requeue rule, which only simulation
  checks, and it shows that the planted fault F1 is equivalent (Fathom-SCL
  verification, "Take proof"). In one run on a heavily loaded machine with
  its memory nearly full, the intake task hit its limit of 300 seconds and
  failed, while it passes in under a minute on a lightly loaded one.
- The false-alarm figure has little margin, because the thresholds ship at
  4095 and the rate rests on the CRC alone. About 0.76 detections are
  expected in 200,000 noise-only hypotheses at eight RNTIs, so a run of
  200,000 gives two or more with a probability of about 18 %. At BLER 10^-2
  the metrics of noise-only final paths overlap those of correct decodes at
  every level. The threshold that would halve the expected rate rejects
  7 % to 52 % of correct decodes at AL 2 to 16, and none halves it at AL 1
  (`make accuracy`; Fathom-SCL verification, "False alarm").
- The pointer-safety proof and the proof-size tests use codes of N = 16, so
  multi-beat operations and the stage 7 and 8 banks are checked only by the
  RTL's assertions and the shipped-size tests. The properties follow slots,
  not data: a survivor given the wrong ancestor's pointers is caught only by
  the comparison with the model.
- Two mutants (M02, M24) stay waived without an equivalence proof. Each is
  equivalent only within its unit, not at the ports of the module it
  changes, so eqy cannot prove it and no test can reach the difference
  (`dv/mutants/mutants.tsv`).
