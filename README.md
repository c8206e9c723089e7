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
arithmetic), `architecture.rst` (units, the interfaces between them and the
safety layer), `design_review.rst`, `verification.rst`, `formal.rst` and one
page per unit in `doc/units/`.

## Block diagram

```
             AXI4-Lite                                   AXI4 512-bit master
                |                                          ^            |
        +-------v--------+   descriptors   +---------------+--+   +-----v------+
        | rzf_regs       |<--------------->| rzf_rdma         |   | rzf_wdma   |
        | rzf_jobq       |   completions   | reads, epochs,   |   | rows, LSE, |
        +--+----------+--+---------------->| FP8, tile sums   |   | records    |
           | job      | faults             +--------+---------+   +-----^------+
   +-------v------+ +-v----------+  fills           | writes            | beats
   | rzf_seq      | | rzf_fault  |----------------->+--------v---------+ |
   | rzf_commit   |<| rollback,  |                  | rzf_spad         | |
   +-------+------+ | injection, |                  | Q x2, K/V slots, | |
           |        | self-test  |                  | O banks x3, row  | |
   +-------v------+ +------------+                  | state, SECDED    | |
   | rzf_replay   |                                 +---+----------+---+ |
   +-------+------+                                     |          |     |
           v                                            |          |     |
   +-----------------+  scores  +-------------+  P  +---v----------+-+   |
   | rzf_score_array |--------->| rzf_softmax |---->| rzf_out_array  |   |
   | 16x16 PEs and   |          | _pair       |     | 16x16 PEs and  |   |
   | 2 check columns |          | (lockstep)  |     | check column   |   |
   +-----------------+          +-------------+     +----------------+   |
                                 +---------------+  final O, m, l        |
                                 | rzf_norm_pair |<---------- rzf_spad   |
                                 | (lockstep)    |-----------------------+
                                 +---------------+
```

## Features

| feature | state |
| --- | --- |
| AXI4-Lite register file, descriptor ring with prefetch, completion records, interrupt, counters | built, unit and top-level tests |
| read DMA: 16 IDs, bursts merged across contiguous rows, 4 KiB rule, ragged tails, GQA packing, epochs checked at the scratchpad write | built, unit and top-level tests |
| FP8 E4M3 input converter, per tensor, in the data branch and the tile-sum branch | built, unit and top-level tests |
| write DMA: 8 outstanding, BF16 or FP32 rows, log-sum-exp, records after the last data response | built, unit and top-level tests |
| scratchpad: 40 ECC banks, interleaved SECDED(72,64), row-state register file, scrubber | built, unit tests, SECDED proofs |
| score array, softmax unit, output array, normalizer, bit-exact to the model | built, unit and top-level tests |
| causal masks with tile skipping, key and query tails, grouped-query heads (G = 1, 2, 4, 8) | built, top-level tests |
| tile sequencer with three-bank O rotation and in-order commit with slice deadlines | built, unit and top-level tests |
| score checksum columns and output checksum column with their row checks | built, unit and top-level tests |
| tile sums in the read DMA on a second branch, duplicated and compared, refetch on mismatch | built, unit tests |
| fault manager: rollback (hold, flush, replay), escalation to refetch and fatal, job watchdog, fault-collector port with dual-rail fatal pair, injection, comparator self-test | built, unit and top-level tests |
| replay unit re-issuing the uncommitted slices and their tile commands | built, unit and top-level tests |
| delayed-lockstep pairs of the softmax unit and the normalizer (normalizer beats leave only after comparison) | built, unit and top-level tests |
| delayed-lockstep pairs of the sequencer with its commit controller and of the DMA address generators | not built |
| compared O and row-state writes refused in committed regions, address-qualified check bits on Q and bias, parity on Q rows, P and alpha, configuration-register parity | not built |
| bias stream | not built: descriptors that ask for it complete with DESC_ERROR in the default build |

## Measured results

Every figure below was measured on this tree by the make target named
beside it, with the safety layer in the build unless the row says otherwise.
The throughput figures therefore include the checksum columns, the output
check and the softmax and normalizer pairs, but not the delay that the
sequencer and DMA pairs, which are not built, will add to the request and
commit paths.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| sustained throughput, d = 128, 1,024 queries x 1,024 keys, 8 query heads, G = 2, 200-cycle latency (counters / doorbell to completion) | 93.3% / 92.3% | 85% | `make top-perf-full` |
| the same at d = 64 | 77.3% / 75.5% | 75% | `make top-perf-full` |
| steady-state throughput, d = 128, short CI case | 87.3% / 86.3% | 85% | `make top-perf` (also in `make test`) |
| the same at d = 64 | 72.1% / 70.3% (missed) | 75% | `make top-perf` (also in `make test`) |
| exp2 lane, largest relative error over a dense sweep of [-126, 0] (RTL and model) | 2^-23.18 | 2^-21 | `make test` (`exp2_lane`, model `test_exp2`) |
| Gaussian inputs, 256 x 1,024, outputs within one BF16 ulp of FP64, d = 64 / d = 128 (model) | 99.927% / 99.899% | 99% | `make model-test` |
| worst output error as a share of the 2^-8 bound, same runs (model) | 0.162 | 1 | `make model-test` |
| top-level cases bit-exact against the model with every fault expectation met (fault-free cases with zero fault events) | 113 of 122 | all | `make test` |
| score PE, output PE, exp2 lane: worst setup slack at 2,083 ps, ASAP7 slow corner, before placement | +219 ps, +243 ps, +374 ps (measured before this round's PE reset) | >= 0 | `make synth-unit` |
| SECDED(72,64) and the interleaved 256-bit word, no commit with an error pending, commits in tag order | proved | proved | `make formal` |
| stale epoch never writes a live buffer (read DMA) | no failure in 30 cycles (bounded) | proved | `make formal` |

The accuracy figures come from the reference model; the RTL matches the
model bit for bit on every passing top-level case, and each top-level case
also checks every output against the 2^-8 bound with the FP64 checker. No
fault-injection campaign, coverage run, full synthesis or layout has been run
yet.

## Known issues

Each line is a missing feature, a failing test, a missed or unmeasured
target, or a weakness found by a test, a review or by reasoning.

- The bias stream is not built. `top_bias_shared`, `top_bias_heads` and the
  random cases that draw bias fail and are listed in `dv/known_failures.txt`
  (the full test configuration turns the option on; the default build leaves
  it off and rejects such descriptors).
- The top-level suite runs on the full test configuration (all three options
  on) and on the everything-omitted build. The default build differs from the
  full configuration only in rejecting bias descriptors, and it is linted and
  elaborated but not simulated at the top level.
- Lockstep pairs are built for the softmax unit and the normalizer only. The
  sequencer with its commit controller and the DMA address generators run
  single, so their irreversible actions (commit-record updates, AXI
  requests, releases, completions) are not taken from compared outputs, and
  a flip in their state is caught only by the checksums, the slice deadline
  or the job watchdog. The error-injection units 1 to 3 therefore have no
  comparator to act on.
- The row-state writes of the softmax pair come from the main copy, not from
  compared outputs, and the scratchpad does not refuse writes into committed
  regions, so the misdirected row-state and O write cases of the design
  review are not covered. Address-qualified check bits on Q and bias words,
  parity on Q rows, P and alpha, parity on the read DMA's tracker
  destinations and configuration-register parity are not built
  (`FAULT_STATUS.CONFIG_PARITY` never sets).
- The short d = 64 throughput case `top_perf_ci_d64` fails with the safety
  layer in (72.0% by the counters against 75%). The output check adds about
  32 cycles between a slice's last O write and its commit, and at d = 64 the
  next slice of the same sub-block waits for that commit.
- A difference between the two tile-sum branches of the read DMA that does
  not go away (a permanent fault) refetches the tile without limit; only the
  job watchdog would end it, and AXI traffic keeps that from expiring. A
  normalizer mismatch that repeats is likewise re-drained without
  escalation.
- The read DMA's tile-sum accumulators add an FP32 value in one cycle, and
  the checksum PE of the score array depends on an unregistered select of
  the tile sums; neither has been through synthesis at 480 MHz. No full
  synthesis (`make synth`) or layout (`make pnr`) has been run.
- The fault-injection campaign of the requirements (2,000 flop flips and
  500 SRAM flips) has not been run. The bit-flip injector build
  (`make top-inject`) exists with a few chosen flops; flips of the score
  accumulator chosen there changed no output, so those cases show nothing.
- The stale-epoch proof of the read DMA is bounded at 30 cycles in a
  narrowed environment (one job, no abort); the invariant "O and its
  checksum rescale identically" is a simulation assertion only.
- The invariant assertions of the top-level checkers allow a waiting slice
  or tile command to be withdrawn in a flush cycle; the read DMA may
  withdraw a scratchpad write whose buffer's epoch moved on. Both are
  written exceptions to the handshake rule of the Architecture chapter.
- `rzf_rdma.v` (about 1,080 lines) and `rzf_regs.v` exceed the guideline of
  about 600 lines of logic per file. The softmax unit keeps its own copies of
  the FIFO and skid primitives with a synchronous clear
  (`rzf_softmax_queue`, `rzf_softmax_skid`); the primitives should gain the
  clear instead.
- The top-level testbench's `CYCLES` check is only as tight as the port
  events allow (about 70 cycles for one job).
- `make elab` flattens the whole design in Yosys and takes about 15
  minutes for the two builds of the top, so CI runs it beside the tests.
  `.ci/run` on a clean clone took 25 minutes on an 8-core machine (lint 3,
  test 13, mutants 9, elaboration 16 in parallel); it has not been run on a
  two-core machine.
- Mutants: 29 rows are drawn (row 10 left the table because its line was
  rewritten; rows 25 to 31 were drawn for the fault manager, the lockstep
  comparator, the replay unit and the FP8 converter), and the 26 that their
  unit tests kill run in CI. Rows 11 (`rzf_seq_fill.v`), 18
  (`rzf_out_ctrl.v`) and 29 (`rzf_replay.v`) survive. Reading the RTL shows
  that 11 and 18 change a value that is overwritten before it is first
  read, and 29 changes a flag after `eng_clear` that is only read while the
  hold is high, which the fault manager drops with `eng_clear`. No eqy or
  mcy proof has been run, and at most two may be waived.
## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint elab test mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on every combination of the three build options of `rzf_top` |
| `make elab` | Yosys (`read_slang`) reads the primitives and both shipped builds (default, and FP8, bias and safety omitted) and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit test and top-level case (Verilator, assertions on, random initial state, fixed seeds) and the model's pytest suite; closes with `N passed, M failed` |
| `make mutants` | runs the mutant table `dv/mutants/mutants.tsv` (one-line RTL faults drawn by `scripts/mutants.py`) against each row's unit test |
| `make model-test` | the reference model's tests alone |
| `make synth-unit` | Yosys and OpenSTA on the score PE, output PE and exp2 lane alone at 480 MHz, ASAP7 slow corner (needs `FLOW_HOME`, not in CI) |
| `make top-perf`, `make top-perf-full` | throughput cases (short, and the full-size target condition, which takes about 40 minutes) |
| `make top-safety` | the injection, self-test and numeric corner cases alone (also in `make test`) |
| `make top-inject` | bit-flip cases with the testbench's one-cycle force, on a flattened build that takes 15 to 25 minutes (not in CI) |
| `make formal` | SymbiYosys proofs of `syn/formal` (about four minutes, not in CI) |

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
| `syn/` | elaboration, unit synthesis and formal proof scripts |
| `doc/` | the specification |
