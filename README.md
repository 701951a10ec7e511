# Fathom-SCL

Fathom-SCL is a 5G NR polar codec block in SystemVerilog for a handset modem.
It runs blind PDCCH search with four CRC-aided list-8 polar decoders (codes
up to 512 bits, batches of up to 64 hypotheses) and encodes uplink control
payloads (codes up to 1,024 bits). It targets ASAP7 at 384 MHz. This is
release 1.0, whose VERSION register reads 0x00010000. The release holds the
RTL with its file lists, the testbenches, reference model, proofs and
mutants, the synthesis and layout setup, the register header
`sw/fth_regs.h` and the documents of `doc/`. Its contents, sign-off runs
and known issues are in the release notes (`doc/release.rst`).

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
  a ranked summary with duplicate marks, and statuses with ring index and
  phase.
- CRC-aided decoding with distributed CRC checks, RNTI masks, an early stop
  when every path fails, and a false-alarm threshold per aggregation level.
- Uplink encode jobs end to end: CRC6 or CRC11, parity-check bits, frozen
  and parity-check masks from `fth_frz` for N up to 1,024, a 64-bit-per-cycle
  butterfly, rate matching and the coded-bit interleaver for E up to 8,192,
  and 64-bit stream beats with TLAST, tag, valid-bit count and abort flag.
- Deadlines, host abort, candidate-level early termination, and LLR, AXI
  and memory errors contained per job or per hypothesis.
- SECDED on every RAM with a scrub after reset, parity on flop arrays,
  per-frame watchdogs, engine restart and quarantine, and error counters.

The ports, registers and memory formats are specified in
`doc/interface.rst`. The design notes, the verification notes, the standard
sources and the review findings are the other documents of `doc/`.

## Running

| target | in CI | what it runs |
|---|---|---|
| `make ci` | yes | the CI command (`.ci/run`): lint, elab, test-coverage, mutants-ci and formal side by side, then the wall time of each and the test count |
| `make lint` | yes | Verilator `-Wall` and slang on each shipped build and the proof-size builds (list size 4, N = 16) |
| `make elab` | yes | Yosys `read_slang` on the same builds, failing on a latch, logic loop, undriven or multiply driven net |
| `make test` | yes | every unit and top-level test, passed and failed counted on the last line |
| `make test-<name>` | yes | one test of `TESTS` in the `Makefile` (for example `test-engine`, `test-top_main`) |
| `make test-coverage` | yes | every test once with line, branch and cover-point coverage against 90 % per unit (`make coverage`, exclusions in `dv/coverage/exclusions`) |
| `make formal` | yes | the SymbiYosys proofs of `dv/formal`, then the same properties as SVA in Verilator |
| `make mutants` | yes | the 30 mutants of `dv/mutants/mutants.tsv`, each against its test (`make mutants-ci` in CI) |
| `make formal-srch-batch` | no | the cover task of the search checks over whole batches |
| `make formal-srch-faults` | no | the planted faults of the search checks, each on a copy of the RTL |
| `make synth DESIGN=<unit>` | no | synthesis and pre-placement timing in the OpenROAD flow (fth_top as `DESIGN="fth_pe fth_top"`) |
| `make pnr DESIGN=<run>` | no | placement and routing of a run of `syn/config.mk`, checked for routing, router DRC and setup and hold at WC and BC |
| `make netlist-reset` | no | the `fth_top_e1` netlist in Icarus from X, every control output known after reset |
| `make netlist-test` | no | replay of `net_smoke` on the `fth_top_e1` netlist, outputs equal to the RTL's in every cycle |
| `make netlist-rtl` | no | both gate-level benches on the one-engine RTL in Verilator |
| `make test-powerup` | no | `net_smoke` and `al_levels` for power-up seeds 1 to 8 with the stimulus fixed |
| `make enc-sweep` | no | 5,000 random legal encode jobs through `fth_top` against the model |
| `make vectors` | no | the constant tables and vectors, in a virtual environment with py3gpp 0.6.0 and sionna-no-rt 2.2.0, then the check of the PBCH generator against both and the PBCH combining vectors |
| `make accuracy PYTHON=build/venv/bin/python` | no | after `make vectors`, the block error rate, false-alarm and metric studies on the model (108 minutes on a shared machine) |
| `make cycles PYTHON=build/venv/bin/python` | no | after `make vectors`, the engine cycle model |

Verilator 5.052, slang 11, Yosys 0.69 with SymbiYosys and eqy, and the
OpenROAD flow with the ASAP7 platform in `FLOW_HOME` (for the macro Liberty
files of `make elab`) are expected on PATH. The gate-level targets also need
Icarus Verilog 13.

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

The synthesis figures of every unit are in the Fathom-SCL design notes
("Synthesis").
Twelve layout runs are finished, each with every net routed, no router DRC
violation and positive setup and hold slack at WC and BC (`make pnr
DESIGN=<run>`): fth_ras, fth_csr, fth_path (the metric update and split
loop at list size 8), the LLR ingest, one LLR sub-bank, the LLR staging,
the engine's program queue, sequencer, restart, port and bit-memory
modules, and the CRC attach of fth_enc. Units of up to about 40,000
cells are runs of their own, and larger units are laid out at the proof
size of `fth_pkg` or by their submodules. The Fathom-SCL design notes
("Layout") say which run stands for which unit, what each leaves out and
which runs have not finished.

### Gate-level tests

The gate-level tests use the netlist of `fth_top_e1`, which is fth_top
with one engine (`NUM_ENGINES = 1`) from the same RTL, joined with the
fth_pe netlist of the same run. The last netlist was made from the RTL with
the entry reset of the engine's queues (`make synth DESIGN=fth_pe` and
`make synth DESIGN=fth_top_e1 SYNTH_TIMING=0`), before two later changes
that Yosys proves equivalent (the partial sums split by stage and the
round-robin step in `fth_pkg`). The trace is of today's RTL.

| target | last result |
|---|---|
| `make netlist-reset` | passed on the last netlist: every control output known in all 3,072 cycles checked, SCRUB_BUSY 0 at cycle 2,053 after release (1,435 s in Icarus, 12 GB for the compile) |
| `make netlist-test` | FAILED on the last netlist as on the one before: every compared output equals the RTL's up to cycle 2,526, including the coded-bit frame and the first AXI write, but AWVALID is X from cycle 2,527 and WVALID from 2,528 where the RTL has 0, 2,752 mismatches in 3,889 compared cycles (1,937 s in Icarus, 12 GB for the compile) |
| `make netlist-rtl` | passed on the RTL before the engine's head registers and the registered APB read: scrub done 2,053 cycles after release, 3,889 of 3,891 trace cycles compared with no difference |
| `make netlist-random` | FAILED, not finished on the netlist of the RTL before the two X changes (commit 65f6586): all 11 engine blocks built, the largest in 835 s and 3.0 GB, but the flat fth_top shell stayed in Verilator's inlining pass for an hour at 4.3 GB and was stopped, so no seed ran and the X of netlist-test is still unexplained |
| `make netlist-cells` | passed: the Liberty cell models of netlist-random equal the PDK's models on the fth_crc_buf netlist, 4 seeds |

## Known issues

Release 1.0 has no known fault that corrupts a result or hangs the block,
but two issues bear on that statement and come first. The gate-level replay
fails for a reason not yet found, so its effect is not known, and the
encoder's codeword stores do not detect a flop upset. Each of the other
issues says why it cannot change a result or stop the block. The detail is
in the release notes (Fathom-SCL release 1.0, "Known issues").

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
  Whether this can corrupt a result or hang the block is not known. In the
  trace the X enters as the parity check of CRC entries that were never
  written. In the RTL such a parity error ends the hypothesis as
  HYP_MEM_ERROR, which is reported as an error and never as a detection,
  but the replay cannot show what the netlist does next, because AWVALID
  stays X.
- The codeword stores of fth_enc and fth_rm are flops with one parity bit
  per row or beat, because they are written or read in many rows per cycle.
  An upset between the check and the transfer is not detected, so a
  particle strike there can send wrong coded bits with no error reported.
  No design fault of this kind is known.
- fth_top with four engines has not been synthesized since the engine's
  fail paths were restructured. Its join and timing steps need 7 to 12 GB,
  and each of its three attempts was stopped to leave memory to layout
  runs and the gate-level tests (the last during its shell synthesis). We
  list it as a miss. The one-engine top level stands for it: `make synth
  DESIGN=fth_top_e1` met 384 MHz before placement with 0.414 ns and no end
  under 0.3 ns, 1,196,390 cells, on the RTL before the queue entry reset of
  the engine, and the engine with that reset (`make synth DESIGN=fth_pe`,
  run 7 of the design notes) meets with the same 0.414 ns, 742,474 cells.
  This is a gap in timing sign-off, not a data fault.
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
  A layout run that has not finished is a sign-off gap, not a data fault.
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
  This is a sign-off gap, not a data fault.
- The load ports of fth_llr fail setup by 0.021 ns in a run of their own
  (`make synth DESIGN=fth_llr_load`), because of that run's port budget.
  The whole unit meets (`make synth DESIGN=fth_llr`, +0.277 ns), so no path
  of the shipped design is known to fail.
- A path split between two layout runs with logic on both sides is timed
  only before placement (Fathom-SCL design notes, "Port budget"). This is a
  sign-off gap, not a data fault.
- PE regrouping while fewer than eight paths live is not built. It would
  only shorten decodes, and the latency target is met without it.
- With the older frame first, the engine-bound runs are slower but far
  inside their 16,000 cycles (9,513 cycles in perf_engine_bound, 9,220
  before). Only the timing of results changes.
- No bound on the time of an engine load follows from the read order of
  fth_llr (Fathom-SCL design notes, "Load time bound"), so the 900-cycle
  target is not shown to hold while four engines load from one bank. The
  61 cycles that the latency budget leaves are asserted for every load in
  every simulation (`a_load_bound` of `fth_llr_load`), and the worst load
  found is 43 cycles (`make test-llr`, seeds 1 to 8). A long load delays a
  result and does not change it.
- A CI run (`.ci/run`) is not shown to stay well inside 120 minutes on a
  two-core machine. The run before last passed in 52 minutes on eight
  cores shared with layout and simulation jobs and used 158 minutes of
  processor time, so two cores would need about 79 minutes, which is worked
  out and not measured. The last run passed in 77 minutes on eight cores
  with a load of 11 to 28 beside it (Fathom-SCL verification, "Run time in
  CI").
  This concerns CI only.
- The rate matcher sends fewer than 16 coded bits per cycle for E below
  128, which is worked out and not measured. The vectors below E = 128 are
  bit-exact (`make test-top_enc`, enc_vectors), so only the rate is lower.
- Coverage misses 12 branch points, among them saturation arms, and toggle
  coverage is not collected (`make coverage`). This is a verification gap.
- The proofs of job accounting assume rules that only simulation checks,
  and the search-side checks are bounded, except a_take_kept (`make
  formal`). On a heavily loaded machine the intake task once hit its
  300-second limit. This is a verification gap.
- The false-alarm rate has little margin at the shipped thresholds. About
  0.76 false detections are expected in 200,000 noise-only hypotheses, so
  a run of 200,000 gives two or more with a probability of about 18 %
  (`make accuracy`). This is a margin on the stated rate, not a fault.
- The pointer-safety proof uses codes of N = 16, so the stage 7 and 8 banks
  are checked only by assertions and shipped-size tests. This is a
  verification gap.
- Two mutants (M02, M24) stay waived without an equivalence proof
  (`dv/mutants/mutants.tsv`). This is a verification gap.
