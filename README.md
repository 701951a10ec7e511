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

PBCH combining is specified ahead of its RTL (`doc/pbch.rst`), and its unit
`fth_pbch` is built and unit-tested but not connected to `fth_top`, so
release 1.0 does not run PBCH jobs.

The ports, registers and memory formats are specified in
`doc/interface.rst`. The design notes, the verification notes, the standard
sources and the review findings are the other documents of `doc/`.

## Running

| target | in CI | what it runs |
|---|---|---|
| `make ci` | yes | lint, elab, test-coverage, mutants-ci and formal (`.ci/run`) |
| `make lint`, `make elab` | yes | Verilator, slang and Yosys checks of every shipped and proof-size build |
| `make test` | yes | every unit and top-level test (`make test-<name>` for one, `test-pbch` included) |
| `make test-coverage` | yes | every test with coverage against 90 % per unit (`make coverage`) |
| `make formal` | yes | the SymbiYosys proofs of `dv/formal` and their SVA runs |
| `make mutants` | yes | the 34 mutants of `dv/mutants/mutants.tsv` (`make mutants-ci` in CI) |
| `make formal-srch-batch`, `make formal-srch-faults` | no | the batch cover task and the planted faults of the search checks |
| `make synth DESIGN=<unit>` | no | synthesis and timing before placement (fth_top as `DESIGN="fth_pe fth_top"`) |
| `make pnr` | no | placement and routing of every run of `LAYOUT_RUNS` in `syn/config.mk`, side by side within the free memory (`DESIGN=<runs>` for some) |
| `make netlist-reset`, `make netlist-test` | no | the `fth_top_e1` netlist in Icarus, from reset and by replay of `net_smoke` |
| `make netlist-rtl` | no | both gate-level benches on the one-engine RTL |
| `make netlist-random` | no | the replay in Verilator from random flop and macro values |
| `make netlist-cells` | no | the cell models of netlist-random against the PDK's |
| `make test-powerup`, `make enc-sweep` | no | power-up seeds 1 to 8, and 5,000 random encode jobs |
| `make vectors`, `make accuracy`, `make cycles` | no | tables and vectors (py3gpp 0.6.0, sionna-no-rt 2.2.0), then the model studies |

Verilator 5.052, slang 11, Yosys 0.69 with SymbiYosys and eqy, and the
OpenROAD flow with the ASAP7 platform in `FLOW_HOME` are expected on PATH.
The gate-level targets also need Icarus Verilog 13.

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
| 64 hypotheses of N = 512, A = 140 after the last LLR | 16,000 cycles | 4,791 cycles decoding while LLRs arrive, 9,513 cycles with every LLR landed first | `make test-top_main` (throughput), `make test-top_perf` (perf_engine_bound) |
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
| injection to posted error | 2,000 cycles | 551 cycles at most on seed 1 (a bit-memory double error on hypothesis 0 of a batch of 64 worst-case hypotheses), 294 at most in the short-batch tests, and 634 and 622 on seeds 2 and 3 of the plain build | `make test-top_ras` (ras_long_batch and the other recovery tests) |
| scrub after reset | covers every RAM | 2,048 cycles | `make test-top_ras` (ras_reset) |
| RTL line and branch points hit, after exclusions | 90 % | 100.0 % of lines (1,195 of 1,195), 99.4 % of branches (2,038 of 2,050), 10 of 10 cover points | `make coverage` |
| block error rate gap to a floating-point CRC-aided list-8 decoder at 10^-2, BPSK over AWGN, on the model at the shipped thresholds (4095) | 0.25 dB at three code points | 0.012 dB (A = 100, AL 2), 0.024 dB (A = 64, AL 4), 0.037 dB (A = 140, AL 8), upper ends of the 95 % intervals 0.025, 0.036 and 0.051 dB | `make accuracy` |
| noise-only hypotheses reported as a valid DCI at the shipped thresholds, on the model | at most 1 of 200,000 | 2 of 1,000,000, 200,000 at each of AL 1, 2, 4, 8 and 16 (3.8 expected from the final-path metrics, 0.76 per 200,000) | `make accuracy` |

The synthesis figures of every unit are in the Fathom-SCL design notes
("Synthesis"). The block is laid out unit by unit. A unit of up to about
40,000 cells is a run of its own, and a larger one is laid out by its
submodules, each a run, or at a reduced size (the proof size of `fth_pkg`,
or fewer engines), from the one config and SDC. The design notes ("Layout",
"Runs") list every run, what it stands for and what no run covers yet. Each
run must have every net routed, no router DRC violation, parasitics on every
driven net, clean timing checks, both delays on every port and no negative
setup or hold slack at WC and BC. 27 runs pass, 14 of them on the current
RTL with every check above, but plain `make pnr` does not pass yet, because several runs
of the list have not finished (Fathom-SCL design notes, "Results" under
"Layout").

### Gate-level tests

The gate-level tests run the netlist of `fth_top_e1` (fth_top with one
engine). The latest netlist (`make synth DESIGN=fth_top_e1 SYNTH_TIMING=0`)
is of the RTL before the split of fth_pe_leaf into path and frame modules
and has been run in both Icarus benches. The other
results are from the netlist of the RTL before the two X changes of
fth_crc_buf and fth_pe_prog.

| target | last result |
|---|---|
| `make netlist-reset` | passed on the latest netlist, every control output known in all 3,072 cycles, SCRUB_BUSY 0 at cycle 2,053 (527 s in Icarus), and on the netlist before the two X changes |
| `make netlist-test` | FAILED on the latest netlist, LLR TREADY X from cycle 2,128, AWVALID from 2,129 and WVALID from 2,130, where the RTL has known values, not traced. FAILED on the netlist before the two X changes, AWVALID X from cycle 2,527 |
| `make netlist-rtl` | passed on the RTL before the engine's head registers and the registered APB read |
| `make netlist-random` | not run to a result, because Verilator did not finish building the flat fth_top shell in 62 minutes, so no seed ran |
| `make netlist-cells` | passed on the fth_crc_buf netlist, 4 seeds |

## Known issues

Release 1.0 has no known fault that corrupts a result or hangs the block.
The effect of the gate-level replay failure is not known, and the encoder's
codeword stores do not detect a flop upset. The detail of every issue is in
the release notes (Fathom-SCL release 1.0, "Known issues").

- `make netlist-test` fails, and we list it as a miss. On the netlist
  before the two X changes the X came from the CRC buffer, which the RTL now
  resets and gates. On the netlist of the RTL before the split of
  fth_pe_leaf into path and frame modules it appears earlier,
  on LLR TREADY (cycle 2,128), and has not been traced. Effect not known.
- The codeword stores of fth_enc and fth_rm have one parity bit per row or
  beat, so a flop upset after the check can send wrong coded bits with no
  error reported. A data fault under an upset, with no design fault known.
- fth_top with four engines met 384 MHz before placement with only
  +0.095 ns, and 1,988 endpoints had less than 0.3 ns, 1,948 of them inside
  the engines (`make synth DESIGN="fth_pe fth_top"`, on the RTL before the
  split of fth_pe_leaf into path and frame modules). A
  timing margin, neither fault nor hang.
- Layout is unfinished: plain `make pnr` does not pass. fth_dma and
  fth_enc_xform ran out of memory beside other runs, several runs have not
  finished, the load ports of fth_llr have only a reduced run that shortens
  their failing path, and the own logic of several units is in no run.
  Neither fault nor hang.
- No load time bound of fth_llr is derived from its latest-first read order,
  a miss after one attempt. Every load is held to the 61-cycle budget in
  every simulation, and the worst found is 43 cycles (`make test-llr`). A
  late result at worst.
- The interface has five limitations for software: a restart of search
  ingest, a dropped AXI log entry, the log entry of a failed summary write,
  ENC_IDLE during AXI traffic and the encode status count after a ring wait
  of 2^31 cycles (Fathom-SCL interface specification). No fault or hang if
  software keeps to its rules.
- A CI run on two cores is not shown to stay well inside 120 minutes (19
  minutes on eight cores in the last run, not measured on two). CI only.
- Smaller gaps, none a fault or hang: the fth_llr load ports alone miss
  setup by 0.021 ns, PE regrouping is not built, the rate matcher is slower
  below E = 128, 12 branch points are missed, some proofs are bounded, two
  mutants are waived, and the false-alarm rate has little margin.
