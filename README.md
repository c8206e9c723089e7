# Ruzizi-FA

Ruzizi-FA is a fused flash-attention engine for an automotive SoC. It reads
Q, K and V from system memory, computes `softmax(Q K^T * scale) V` for every
query head of a job with a tiled online softmax, and writes the normalized
output (and optionally the per-row log-sum-exp) back. Scores and
probabilities never leave the block. Two 16 x 16 arrays of 4-wide BF16
dot-product PEs (2,048 multipliers) accumulate in FP32, and the arithmetic is
fixed bit for bit so that a Python model reproduces every output.

The RTL is hand-written Verilog-2005; testbenches and bound checkers are
SystemVerilog. The design is specified in `doc/`: `interface.rst` (ports,
registers, descriptor, memory layouts), `numerics.rst` (the bit-exact
arithmetic), `architecture.rst` (units and the interfaces between them),
`design_review.rst`, `verification.rst` and one page per unit in
`doc/units/`.

## Block diagram

```
             AXI4-Lite                                   AXI4 512-bit master
                |                                          ^            |
        +-------v--------+   descriptors   +---------------+--+   +-----v------+
        | rzf_regs       |<--------------->| rzf_rdma         |   | rzf_wdma   |
        | rzf_jobq       |   completions   | reads, epochs,   |   | rows, LSE, |
        +-------+--------+---------------->| tile flags       |   | records    |
                | job                      +--------+---------+   +-----^------+
        +-------v--------+   fills                  | writes            | beats
        | rzf_seq        |------------------------->+--------v---------+ |
        | rzf_commit     |   slices, tiles, drains  | rzf_spad         | |
        +-------+--------+                          | Q x2, K/V slots, | |
                |                                   | O banks x3, row  | |
                v                                   | state, SECDED    | |
   +-----------------+  scores  +-------------+  P  +---+----------+---+ |
   | rzf_score_array |--------->| rzf_softmax |---->| rzf_out_array|     |
   | 16x16 PEs, Q K^T|          | 16+1 exp2   |     | 16x16 PEs,   |     |
   +-----------------+          +-------------+     | alpha O + P V|     |
                                                    +--------------+     |
                                 +----------+   final O, m, l            |
                                 | rzf_norm |<---------- rzf_spad        |
                                 | 1/l, LSE |----------------------------+
                                 +----------+
```

## Features

| feature | state |
| --- | --- |
| AXI4-Lite register file, descriptor ring with prefetch, completion records, interrupt, counters | built, unit and top-level tests |
| read DMA: 16 IDs, bursts merged across contiguous rows, 4 KiB rule, ragged tails, GQA packing, epochs | built, unit and top-level tests |
| write DMA: 8 outstanding, BF16 or FP32 rows, log-sum-exp, records after the last data response | built, unit and top-level tests |
| scratchpad: 40 ECC banks, interleaved SECDED(72,64), row-state register file, scrubber | built, unit tests |
| score array, softmax unit, output array, normalizer, bit-exact to the model | built, unit and top-level tests |
| causal masks with tile skipping, key and query tails, grouped-query heads (G = 1, 2, 4, 8) | built, top-level tests |
| tile sequencer with three-bank O rotation and in-order commit with slice deadlines | built, unit and top-level tests |
| bias stream | not built: descriptors that ask for it complete with DESC_ERROR |
| FP8 E4M3 input converter | not built: descriptors that ask for it complete with DESC_ERROR |
| safety layer: delayed lockstep, checksum columns, rollback, fault manager, injection | not built: the registers exist, the fault-collector outputs hold the healthy state |

## Measured results

Every figure below was measured on this tree by the make target named
beside it. The throughput targets of the requirements assume the safety
layer is on; it is not built yet, so these runs are without it.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| sustained throughput, d = 128, 1,024 queries x 1,024 keys, 8 query heads, G = 2, 200-cycle latency (counters / doorbell to completion) | 93.6% / 92.5% | 85% | `make top-perf-full` |
| the same at d = 64 | 83.2% / 81.3% | 75% | `make top-perf-full` |
| steady-state throughput, d = 128, short CI case | 87.8% / 86.8% | 85% | `make top-perf` (also in `make test`) |
| the same at d = 64 | 77.0% / 75.3% | 75% | `make top-perf` (also in `make test`) |
| exp2 lane, largest relative error over a dense sweep of [-126, 0] (RTL and model) | 2^-23.18 | 2^-21 | `make test` (`exp2_lane`, model `test_exp2`) |
| Gaussian inputs, 256 x 1,024, outputs within one BF16 ulp of FP64, d = 64 / d = 128 (model) | 99.927% / 99.899% | 99% | `make model-test` |
| worst output error as a share of the 2^-8 bound, same runs (model) | 0.162 | 1 | `make model-test` |
| top-level cases bit-exact against the model (outputs, log-sum-exp, records, status) | 89 of 104 | all | `make test` |
| score PE, output PE, exp2 lane: worst setup slack at 2,083 ps, ASAP7 slow corner, before placement | +219 ps, +243 ps, +374 ps | >= 0 | `make synth-unit` |

The accuracy figures come from the reference model; the RTL matches the
model bit for bit on every passing top-level case, and each top-level case
also checks every output against the 2^-8 bound with the FP64 checker. No
fault-injection campaign, formal proof, coverage run, full synthesis or
layout has been run yet.

## Known issues

Each line is a missing feature, a failing test, a missed or unmeasured
target, or a weakness found by a test, a review or by reasoning.

- The bias stream is not built. `top_bias_shared`, `top_bias_heads` and the
  random cases that draw bias fail and are listed in `dv/known_failures.txt`
  (the full test configuration turns the option on; the default build leaves
  it off and rejects such descriptors).
- The FP8 E4M3 converter is not built. `top_fp8_inputs`, `top_fp8_k_only`,
  `top_fp8_nan` and the random cases that draw E4M3 fail for that reason.
- The safety layer is not built: no lockstep pairs, checksum columns,
  rollback, fault manager, job watchdog, error injection or comparator
  self-test. Its registers exist as storage, the tile checksum words are
  written as zeros, and the fault-collector outputs hold the healthy state.
  What the default build does have of it is the SECDED protection of every
  scratchpad word, the row state and the commit record, the scrubber, and the
  slice deadline, which ends a job with the TIMEOUT status. `BUILD_CFG`
  nevertheless reports the safety layer as present in the default build.
- A double-bit error in any scratchpad region ends the job with the
  UNCORRECTABLE status; refetch of Q and K/V on such an error comes with the
  fault manager.
- The throughput targets were measured with the safety layer absent, not
  under the stated condition "safety on". The fault-injection campaign, the
  SymbiYosys proofs of the three invariants and of SECDED, coverage, the
  full synthesis (`make synth`) and layout (`make pnr`) have not been run.
- Design-review rows 6 to 10 and 12 to 15 are covered by tests of the
  safety layer that do not exist yet; row 11 (cross-block overwrite) is
  covered by `seq_sched` and `top_lq900_lk1000`.
- The invariant "O and its checksum rescale identically" has no assertion
  yet; it waits for the output checksum.
- The read DMA checks a buffer's epoch when it forms a scratchpad write, so
  the one write already waiting in its output register when the epoch moves
  on is still performed; the new fill overwrites it before its `fill_done`.
  This falls short of "a stale epoch never writes a live buffer".
- The valid and first pipelines inside the score and output PEs have no
  reset; they are flushed because the arrays hold the PE inputs low in
  reset.
- The top-level testbench builds with Verilator's `-Wno-fatal`, and the
  softmax bound checker raises two width warnings there (the RTL itself is
  clean under `make lint`). Its checks of `ERR_ADDR` after a bus error and of
  the `CYCLES` record word are loose, and it does not check that a failed job
  issues no further request.
- A beat that the normalizer holds while `job_abort` closes the write DMA is
  cleared by the `eng_clear` that the job queue pulses after every error
  drain; no test forces a beat into that window.
- `make elab` takes about ten minutes per build of the top, and each top-level
  testbench build about twelve, so CI takes about 40 minutes rather than the
  ten it aims at.
- Mutants: 23 rows are drawn (two per unit for twelve units; one row left
  the table because it did not build), and the 20 that their unit tests kill
  run in CI. Rows 11 (`rzf_seq_fill.v`), 13 (`rzf_commit.v`) and 18
  (`rzf_out_ctrl.v`) survive. Reading the RTL shows each changed value is
  overwritten before it is first read, so they look equivalent, but no eqy
  or mcy proof has been run and at most two may be waived. The rows of the
  lockstep, fault-manager and FP8 units are not drawn yet.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint elab test mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on both shipped builds of `rzf_top` (default, and FP8, bias and safety omitted) |
| `make elab` | Yosys (`read_slang`) reads the primitives and both builds and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit test and top-level case (Verilator, assertions on, random initial state, fixed seeds) and the model's pytest suite; closes with `N passed, M failed` |
| `make mutants` | runs the mutant table `dv/mutants/mutants.tsv` (one-line RTL faults drawn by `scripts/mutants.py`) against each row's unit test |
| `make model-test` | the reference model's tests alone |
| `make synth-unit` | Yosys and OpenSTA on the score PE, output PE and exp2 lane alone at 480 MHz, ASAP7 slow corner (needs `FLOW_HOME`, not in CI) |
| `make top-perf`, `make top-perf-full` | throughput cases (short, and the full-size target condition, which takes about 15 minutes) |

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, Python 3.11 with
NumPy, ml-dtypes and pytest (`.ci/run` installs the Python packages).
`rtl/include/rzf_tables.vh` is generated by `scripts/gen_tables.py` from the
formulas of the Numerics chapter.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file, `rtl/rzf.f` lists it in order |
| `rtl/include/` | shared localparams and the generated tables |
| `dv/model/` | the bit-exact reference model, FP64 accuracy checker and vector generators |
| `dv/unit/` | unit testbenches, each with a `test.mk` |
| `dv/tb/`, `dv/tests/` | top-level testbench, its Python driver and case lists |
| `dv/checkers/` | bound assertion checkers |
| `dv/mutants/` | the mutant table |
| `sw/include/rzf_regs.h` | register header for software |
| `syn/` | elaboration and unit synthesis scripts |
| `doc/` | the specification |
