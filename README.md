# Ruzizi-FA

Ruzizi-FA is a fused flash-attention engine for an automotive SoC. It reads
Q, K and V from system memory, computes `softmax(Q K^T * scale + bias) V` for every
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
| tile sums in the read DMA on a second branch, duplicated and compared, two-stage FP32 adders, refetch on mismatch, fatal on the third refetch of one fill | built, unit tests and top-level flip cases |
| fault manager: rollback (hold, flush, replay), escalation to refetch and fatal, job restart after outstanding drains (fatal at the third restart of one job), job watchdog, fault-collector port with dual-rail fatal pair, injection, comparator self-test, fatal state left by an engine reset | built, unit and top-level tests |
| replay unit re-issuing the uncommitted slices and their tile commands | built, unit and top-level tests |
| delayed-lockstep pairs of all five units: the sequencer with its commit controller (commits and slot and bank releases leave from the compared stream; a mismatch restarts the job), the read DMA's request planners and the write DMA's address generator (AXI requests and write beats only from the compared stream), the softmax unit and the normalizer | built, unit and top-level tests |
| parity on Q rows, P and alpha to their point of use; parity on the configuration registers and the running descriptor copy (fatal); parity on the read DMA's tracker destinations; the job queue's controller run twice and compared every cycle (fatal) | built, unit and top-level tests |
| address-qualified check bits on Q and bias words; the scratchpad refuses O and row-state writes into committed regions and writes whose place fails its parity from the softmax pair | built, unit and top-level tests |
| bias stream: bias rows read from the K/V slot beside the scores, `b * log2(e)` added in the softmax, per head or shared | built, unit and top-level tests |
| fault-injection campaign (`make top-campaign`): flop flips on a flip build and scratchpad flips through the injection registers; a fixed draw of 32 on a hierarchical flip build runs in CI | built, partial full run, CI draw |

## Measured results

Every figure below was measured on this tree by the make target named
beside it, on the default build (FP8, bias and the safety layer in) unless
the row says otherwise. The throughput figures therefore include the
checksum columns, the output check and all five lockstep pairs.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| sustained throughput, d = 128, 1,024 queries x 1,024 keys, 8 query heads, G = 2, 200-cycle latency (counters / doorbell to completion) | 93.2% / 92.2% | 85% | `make top-perf-full` |
| the same at d = 64 | 77.3% / 75.5% | 75% | `make top-perf-full` |
| steady-state throughput, d = 128, short CI case | 87.3% / 86.3% | 85% | `make top-perf` (also in `make test`) |
| the same at d = 64 | 72.1% / 70.5% (missed) | 75% | `make top-perf` (also in `make test`) |
| the same short cases with a BF16 bias plane per head, d = 128 / d = 64 | 86.3% / 85.3%, 63.8% / 62.1% | none | `make top-perf` (also in `make test`) |
| exp2 lane, largest relative error over a dense sweep of [-126, 0] (RTL and model) | 2^-23.18 | 2^-21 | `make test` (`exp2_lane`, model `test_exp2`) |
| Gaussian inputs, 256 x 1,024, outputs within one BF16 ulp of FP64, d = 64 / d = 128 (model) | 99.927% / 99.899% | 99% | `make model-test` |
| worst output error as a share of the 2^-8 bound, same runs (model) | 0.162 | 1 | `make model-test` |
| top-level cases bit-exact against the model with every fault expectation met (fault-free cases with zero fault events) | 153 of 165 | all | `make test` |
| score PE, output PE, exp2 lane: worst setup slack at 2,083 ps, ASAP7 slow corner, before placement | +219 ps, +243 ps, +374 ps (measured before this round's PE reset) | >= 0 | `make synth-unit` |
| whole default build after synthesis, before placement: cells, area with macros, flops, macros (44 fakeram7_256x256, 42 fakeram7_256x32) | 10.19 M, 1.436 mm², 905 k, 86 (on the tree before this round's pairs, parity and guard) | none | synthesis step of `make synth` (the target's timing step did not complete) |
| fault-injection campaign, sample of 150 flop flips and 50 scratchpad flips, seed 1: masked / corrected / recovered / silent corruption / hang; worst lost cycles and key tiles of a recovery | 153 / 32 / 4 / 3 / 0 (8 scratchpad flips never landed); 354 cycles, 1.47 tiles (on the tree before this round's pairs, parity and guard) | no silent corruption; at most 1,200 cycles and two tiles | `make top-campaign CAMPAIGN_FLOPS=150 CAMPAIGN_SRAMS=50` |
| SECDED(72,64) and the interleaved 256-bit word, no commit with an error pending, commits in tag order | proved | proved | `make formal` |
| stale epoch never writes a live buffer (read DMA) | no failure in 30 cycles (bounded) | proved | `make formal` |

The accuracy figures come from the reference model; the RTL matches the
model bit for bit on every passing top-level case, and each top-level case
also checks every output against the 2^-8 bound with the FP64 checker. No
coverage run, complete timing run or layout has been made yet.

## Known issues

Each line is a missing feature, a failing test, a missed or unmeasured
target, or a weakness found by a test, a review or by reasoning.

- The sequencer pair passes only `seq_done` through its comparison. Its
  slices, tile commands, fills, drains, commits and releases leave from the
  main copy as they are made, so a fault there can send one wrong drain or
  release before the mismatch stops the job. The commit record is not
  updated from compared outputs and is not reloaded: a mismatch of this pair
  restarts the whole job from its descriptor copy, which costs the work done
  so far and misses the 1,200-lost-cycle limit on any job longer than that.
  Repeated restarts are never escalated, so a permanent fault in one copy of
  the pair restarts the job until the watchdog or the host ends it.
- O and row-state writes do not carry parity from a comparator to the bank.
  The scratchpad's guard of committed regions takes the sequencer pair's
  main-copy commits, and it has been tested in the scratchpad's unit test
  with a stand-in for the sequencer, not at the top level.
- Address-qualified check bits: a one-, two- or four-bit difference in the
  address is reported as uncorrectable, but a three- or five-bit difference
  can match a stored column and is then miscorrected and reported as
  corrected, and six or more can cancel (Scratchpad unit page). The Q-row
  parity shares the rotation select with its data, so a fault in that select
  is not caught by it.
- A write-DMA pair mismatch writes the bursts already formed from compared
  beats and then writes them again with the restarted drain, instead of
  dropping them. A stuck fault in a DMA planner or address generator repeats
  its recovery without limit.
- The short d = 64 throughput case `top_perf_ci_d64` misses 75% (listed in
  `dv/known_failures.txt`). In a trial, issuing a slice before its
  predecessor commits (holding its score rows at the softmax instead)
  removed every O-bank stall but left the figure at 71.8%, and a fourth P
  buffer in the output array changed nothing. Handshake counts show the
  score array waiting for a slice in 32% of the cycles, so one of the
  sequencer's issue conditions holds it back; which one has not been found.
  Neither trial change was kept.
- The fault-injection campaign has been run as a sample only (150 flop flips
  and 50 scratchpad flips, seed 1) and on an earlier tree without the
  sequencer and DMA pairs, parity and guard; it found three silent
  corruptions there: a flip of the sequencer's K/V fill tile (now inside the
  sequencer pair, not re-run), a flip of the job queue's masked-row count
  (the job queue's state is not protected, so the completion status came out
  wrong), and a score-accumulator flip within the checksum tolerance whose
  output error stayed at 0.42 of the accuracy bound. Its flip build takes
  about 30 minutes, so CI runs no draw of it. The full 2,000 + 500 campaign
  has not been run, so the 1,200-lost-cycle and two-tile figures are not
  measured on the full design (the sample's worst was 354 cycles and 1.47
  tiles).
- `make synth` has not completed in one piece: synthesis of the whole design
  takes about an hour and 7.1 GB, and OpenSTA on the hierarchical netlist
  passed 12 GB and was stopped, so there is no WNS, TNS or worst-path list.
  Per module, abc's own delay estimate puts `rzf_rdma_add` (the read DMA's
  one-stage FP32 add of the tile sums) at 2,205 ps against 2,083 ps; no other
  module was above 1,875 ps, and paths between modules were not timed.
  Elaboration for synthesis shows 92 latches per `rzf_norm` instance on the
  argument of the NaN and infinity helper functions called under a condition;
  they are gone after mapping, but the RTL should compute those flags
  unconditionally.
- The three FP32 adders (`rzf_rdma_add`, `rzf_acc_add`, `rzf_fp32_add`) stay
  separate; their headers say why.
- Where the softmax checker is compiled, every `rzf_fifo` and `rzf_skid` is
  checked twice, because its clearable core is bound as well.
- The read DMA's unit test compares E4M3 and BF16 interleaved fills for
  speed; with the request planner pair that comparison fails on 8 of 14
  seeds tried (6 of 14 before it), while the seed that CI runs passes.
- Eleven of the new lockstep cases fail and are listed in
  `dv/known_failures.txt`. A sequencer-pair mismatch during a drain restarts
  the job, after which the commit checker sees a drain completion with no
  drain outstanding (two cases). The read-DMA and write-DMA pairs' shadow
  injections flip an input (the planner's halt, the shadow's `nw_valid`) that
  has an effect only in some cycles, so five cases see no mismatch at all.
  In four cases the injection timing misses the fill in progress that the
  case aims at, so the case's own landing check fails.
- `rzf_rdma.v` (about 1,300 lines), `rzf_spad.v` (about 925), `rzf_jobq.v`
  (about 730) and `rzf_regs.v` exceed the guideline of about 600 lines of
  logic per file.
- The stale-epoch proof of the read DMA is bounded at 30 cycles in a
  narrowed environment (one job, no abort); the invariant "O and its
  checksum rescale identically" is a simulation assertion only.
- The invariant assertions of the top-level checkers allow a waiting slice
  or tile command to be withdrawn in a flush cycle; the read DMA may
  withdraw a scratchpad write whose buffer's epoch moved on. Both are
  written exceptions to the handshake rule of the Architecture chapter.
- The top-level testbench's `CYCLES` check is only as tight as the port
  events allow (about 70 cycles for one job).
- `make elab` flattens the whole design in Yosys and takes about 17
  minutes for the two builds of the top, so CI runs it beside the tests.
  `.ci/run` on a clean clone of this tree took 28 minutes on an 8-core
  machine that was also running `make top-perf-full` (lint 3.4, test 15.6,
  mutants 9.1, elaboration 16.9 beside them); it has not been run on a
  two-core machine.
- Mutants: 38 rows; the 31 that their unit tests kill run in CI. This
  round drew two rows each for the bias reader, the sequencer pair, the
  write guard, the write-DMA pair and the read-DMA pair (a sixth draw for
  the sequencer pair changed nothing and was dropped). Rows 11
  (`rzf_seq_fill.v`), 18 (now in the shared tile loader) and 29
  (`rzf_replay.v`) survive; reading the RTL shows that 11 and 18 change a
  value that is overwritten before it is first read, and 29 changes a flag
  after `eng_clear` that is only read while the hold is high, which the
  fault manager drops with `eng_clear`. Of the new rows, 36 and 37
  (`rzf_spad_guard.v`: a release taken from the bank number alone, and the
  reset value of the reported sub-block) and 41 (`rzf_rdma_plan_pair.v`: the
  shadow's burst ID) survive their unit tests, and 35 (a width sum in
  `rzf_seq_pair.v`) does not build, which is no kill. No eqy or mcy proof
  has been run. The parity checks and the address-qualified check bits have
  no rows yet.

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
| `make top-campaign` (also `make inject`) | the fault-injection campaign: `CAMPAIGN_FLOPS` flop flips (default 2,000) on its own flip build and `CAMPAIGN_SRAMS` scratchpad flips (default 500) from `CAMPAIGN_SEED`, each classified against the fault-free run; fails on any silent corruption, hang or unclassified run (the flip build takes about 30 minutes, not in CI) |
| `make synth` | Yosys (`read_slang`, hierarchy kept, each parameter set mapped once) and OpenSTA on the default `rzf_top` at 2,083 ps, ASAP7 slow corner, RAMs as fakeram7 macros; writes a report with cells, area, flops and macros per unit, WNS, TNS and the twenty worst paths (needs `FLOW_HOME`, not in CI; synthesis alone takes about an hour, and the timing step has not completed, see the known issues) |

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
| `syn/` | elaboration, unit and whole-design synthesis, and formal proof scripts |
| `doc/` | the specification |
