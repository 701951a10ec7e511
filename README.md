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
with the coverage run beside them, the mutants of the units whose tests pass
and the formal proofs. It is the test command of
continuous integration (`.ci/run`). Single parts:

- `make lint`: Verilator `-Wall` and slang (warnings as errors) on each
  shipped build, and on fth_path, fth_crc and fth_pe at the proof size
  (list size 4, N = 16, set by `FTH_PROOF_SIZE` in `fth_pkg`).
- `make test`: every testbench; the last line counts passed and failed.
- `make elab`: Yosys with `read_slang` on each shipped build and on the
  proof-size builds, failing on a latch, logic loop, undriven or multiply
  driven net.
- `make mutants`: every deliberate test bug of `dv/mutants/mutants.tsv`.
- `make coverage`: every testbench rebuilt with Verilator line coverage
  and the test plan's cover points, merged and reported per RTL unit against
  90 % of line and branch points (`dv/coverage/exclusions` lists what is
  excluded and why).
- `make formal`: the SymbiYosys proofs of `dv/formal` and the same
  properties as SVA in Verilator.
- `make synth DESIGN=<unit>` (outside CI): synthesis and a pre-placement
  timing report in the OpenROAD flow. DESIGN may name several units in
  turn. The engine is synthesized with its submodules kept, and fth_top is
  run as `make synth DESIGN="fth_pe fth_top"`, because it joins the engine
  netlist of the same build.
- `make pnr DESIGN=<run>` (outside CI): placement and routing of a run of
  `syn/config.mk` in the OpenROAD flow, checked for routing, router DRC and
  setup and hold at both corners by `syn/check_layout.py`. DESIGN may name
  several runs in turn.
- `make vectors` (outside CI): regenerates the constant tables and the vector
  files in a virtual environment with py3gpp 0.6.0 and sionna-no-rt 2.2.0.
- `make accuracy PYTHON=build/venv/bin/python` (outside CI, after
  `make vectors`): the block error rate and false-alarm studies on the
  decoder model, about 25 minutes on two processes.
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

| target | requirement | measured | make target |
|---|---|---|---|
| dispatch to result, N = 512, K = 164, idle engine | 900 cycles | 872 cycles (engine), 879 cycles (top level, A = 140 at AL 8 and 16) | `make test-engine` (latency), `make test-top_perf` (perf_latency) |
| 64 hypotheses of N = 512, A = 140 after the last LLR | 16,000 cycles | 4,839 cycles decoding while LLRs arrive, 9,402 cycles with every LLR landed first | `make test-top_main` (throughput), `make test-top_perf` (perf_engine_bound) |
| worst mixed batch (16 programs, cold store) after the last LLR | 16,000 cycles | 7,388 cycles | `make test-top_perf` (perf_mixed) |
| instruction-supply stalls in the engine-bound run | none stated | 3.6 % of frame cycles | `make test-top_perf` (perf_supply) |
| LLR ingest at AL 16 while four engines load | 1 beat per cycle | 1.000 beats per cycle | `make test-llr` |
| LLR ingest at the top level | 1 beat per cycle | 96 % and 99 % of cycles | `make test-top_main` (ingest_rate) |
| encoder core rate within a frame | 64 bits per cycle | 64.0 bits per cycle | `make test-enc` |
| coded bits per cycle, back-to-back frames of E = 8,192 | 16, the design target | 31.4 | `make test-top_enc` (enc_throughput) |
| doorbell to last beat, N = 1,024, E = 8,192 | none stated | 430 cycles | `make test-top_enc` (enc_throughput) |
| UCI vectors bit-identical through `fth_top` | every vector | 867 of 867, and 5,000 of 5,000 random (A, E) | `make test-top_enc` (enc_vectors), `make enc-sweep` |
| injection to posted error | 2,000 cycles | 359 cycles at most (memory errors, watchdog, AXI errors) | `make test-top_ras` |
| scrub after reset | covers every RAM | 2,048 cycles | `make test-top_ras` (ras_reset) |
| RTL line and branch points hit, after exclusions | 90 % | 99.8 % of lines, 98.9 % of branches, 10 of 10 cover points | `make coverage` |
| block error rate gap to a floating-point CRC-aided list-8 decoder at 10^-2, BPSK over AWGN, on the model | 0.25 dB at three code points | 0.012 dB (A = 100, AL 2), 0.024 dB (A = 64, AL 4), 0.037 dB (A = 140, AL 8), upper ends of the 95 % intervals 0.025, 0.036 and 0.051 dB | `make accuracy` |
| noise-only hypotheses reported as a valid DCI at the shipped thresholds, on the model | at most 1 of 200,000 | 0 of 200,000 (none passed the CRC); 2 of 1,000,000 in a longer run | `make accuracy` |

The synthesis figures of every unit are in `doc/design.rst` ("Synthesis").
fth_ras is placed and routed, with every net routed, no router DRC
violation and positive setup and hold slack at WC and BC (`make pnr
DESIGN=fth_ras`). No other unit has a finished layout yet. Units of up to
about 40,000 cells are runs of their own, and larger units are laid out at
the proof size of `fth_pkg` or by their submodules. `doc/design.rst`
("Layout") says which run stands for which unit, what each leaves out and
which runs have not finished.

## Known issues

- Every unit and the whole design (fth_top with four engines) meet 384 MHz
  at the slow corner before placement, the engine and fth_top by only
  0.109 ns, on a stage 7 macro read through SECDED into the metric update of
  fth_path (`make synth DESIGN="fth_pe fth_top"`). That path crosses three
  engine modules with logic in each, so no layout run holds it whole, and
  wire delay may take the margin. The timing step of fth_top needs about
  12 GB of memory.
- Only fth_ras has a finished layout (`make pnr DESIGN=fth_ras`). The
  layouts of fth_path, fth_csr, fth_dma, fth_llr and fth_pe_wide_mem had
  not finished when these notes were written. The runs of fth_pe_psum,
  fth_crc_proof, fth_crc_buf and of the submodules of fth_frz, fth_srch,
  fth_enc and fth_rm have not been started, and most of those submodules
  have not been synthesized on their own, so their sizes are not known.
- The leaf statistics and eight-key sort (`fth_pe_leaf`, 56,809 cells) and
  the proof-size engine (`fth_pe_proof`, 95,053 cells, both from `make
  synth`) are past the 40,000 cells of a layout run, so the leaf sort at
  list size 8 and the engine modules outside fth_path, fth_pe_wide_mem and
  fth_crc_buf have no layout run.
- A path split between two layout runs with logic on both sides of the
  boundary is timed only before placement, because each run gives 0.75 of
  the period to its own part (`doc/design.rst`, "Layout").
- The engine count is a package constant, and fth_llr, fth_srch and fth_csr
  do not build with fewer than four engines, so there is no reduced fth_top.
- At AL 1 to 4, ingest into a bank drops to about 0.52 beats per cycle while
  four engines load from the same bank without pause (`tb_llr`).
- PE regrouping while fewer than eight paths live is not built.
- The engine cycle model (`make cycles`) counts 910 cycles for the worst
  code, above the 900-cycle target, since the leaf statistics gained two
  pipeline registers for timing. It charges them to every leaf with splits,
  while the engine measures 872 cycles (`make test-engine`).
- `enc_disable` prints but does not assert that a descriptor read before
  ENC_EN is cleared runs to its status and that ENC_IDLE then reads 1, which
  the specification now states.
- The rate matcher sends fewer than 16 coded bits per cycle for E below 128
  (about 10.7 at E = 64), because its lane group spans at most two short
  columns of the interleaver triangle (`make test-rm`).
- The codeword stores of fth_enc and fth_rm are flops with one parity bit
  per row or beat, not RAMs behind a wrapper, because they are written or
  read in many rows per cycle. A flop upset between the check and the
  transfer is not detected.
- Coverage points missed by every test: a one-beat LLR candidate and a
  malformed first beat in `fth_llr_ingest`, a one-bit rate-1 leaf at stage 0
  in `fth_frz_walk` (not shown reachable), a leaf or header word arriving in
  `S_RUN` of `fth_pe_seq`, and a few saturation arms (`doc/verification.rst`,
  Coverage). Toggle coverage is not collected.
- The job-accounting proof covers the status path from the status requests
  to the producer index and the error log (`make formal`). The write
  engine's done rule is assumed there and checked only in simulation, and
  that every accepted job offers exactly one status is checked by the RTL
  assertions and the top-level scoreboards, not proved.
- The false-alarm figure has little margin. The thresholds reset to 4095,
  which disables them, and about 0.76 CRC passes are expected in 200,000
  noise-only hypotheses at eight RNTIs. Thresholds below 4095 and AL 1 and
  16 were not studied (`make accuracy`).
- The pointer-safety proof and the proof-size tests use codes of N = 16, so
  multi-beat operations and the stage 7 and 8 banks are checked only by the
  RTL's assertions and the shipped-size tests. The properties follow slots,
  not data: a survivor given the wrong ancestor's pointers is caught only by
  the comparison with the model.
- Two mutants are waived by reasoning, without an equivalence proof
  (`dv/mutants/mutants.tsv`).
