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
| read DMA: 16 IDs, bursts merged across contiguous rows, 4 KiB rule, ragged tails, GQA packing, epochs checked at the scratchpad write, issue stopped in the cycle after an error response at the port | built, unit and top-level tests |
| FP8 E4M3 input converter, per tensor, in the data branch and the tile-sum branch | built, unit and top-level tests |
| write DMA: 8 outstanding, BF16 or FP32 rows, log-sum-exp, records after the last data response, no data of a job after its record (an aborted drain is flushed, and after a fatal end the write DMA stays closed until the engine reset); a drain restarted after a pair mismatch skips the beats that closed bursts already hold, so each row is written once | built, unit and top-level tests |
| scratchpad: 40 ECC banks, interleaved SECDED(72,64), row-state register file, scrubber; Q read parity formed from the decoder's output in its own cycle | built, unit tests, SECDED proofs |
| score array, softmax unit, output array, normalizer, bit-exact to the model; the normalizer checks each row's final O against C before it forms the output and drains again on a failure | built, unit and top-level tests (the drain check's top-level flip case not run) |
| causal masks with tile skipping, key and query tails, grouped-query heads (G = 1, 2, 4, 8) | built, top-level tests |
| tile sequencer with three-bank O rotation and in-order commit with slice deadlines | built, unit and top-level tests |
| score checksum columns and output checksum column with their row checks; an overflowed row sum compared as the largest finite value, and tiles whose tile sums flushed a non-zero result flagged and left unchecked | built, unit and top-level tests |
| tile sums in the read DMA on a second branch, duplicated and compared, two-stage FP32 adders, refetch on mismatch, fatal on the third refetch of one fill; each branch registers the R beats at the port and the two registers are compared every cycle | built, unit tests and top-level flip cases (the R split's flip cases not run) |
| fault manager: rollback (hold, flush, replay) given up when the job is aborted, and the arrays flushed before the job queue's clear after an abort or fatal fault that it holds, so an aborted job always ends with its record and leaves nothing to the next job, escalation per key tile whatever the source, tile-sum refetches of the oldest tile included (re-run, refetch, fatal at the third failure of one tile), sequencer-pair reload after outstanding drains (job restart where the record cannot back it), fatal at the third recovery of a DMA fill or drain (after which the read DMA stops until the engine reset), descriptor-copy ECC reports (corrected counted and logged, uncorrectable ends the job), job watchdog, fault-collector port with dual-rail fatal pair, injection, comparator self-test, fatal state left by an engine reset | built, unit and top-level tests |
| replay unit re-issuing the uncommitted slices and their tile commands | built, unit and top-level tests |
| delayed-lockstep pairs of all five units: the sequencer with its commit controller (commits, slot and bank releases, fills and drains leave from the compared stream through release queues whose entries and control flops carry parity and whose offers are never withdrawn; a mismatch reloads both copies from a SECDED reload record written from the compared checkpoint and resumes at the oldest uncommitted slice, with a whole-job restart where the record cannot back a reload), the read DMA's request planners and the write DMA's address generator (AXI requests and write beats only from the compared stream), the softmax unit and the normalizer; the comparator self-test walks every XOR and OR node of each comparator and reports per comparator | built, unit and top-level tests |
| parity on Q rows, P and alpha to their point of use; parity on the configuration registers and the running descriptor copy (fatal); parity on the read DMA's tracker destinations; the job queue's controller run twice and compared every cycle (fatal) | built, unit and top-level tests |
| address-qualified check bits on Q and bias words; the scratchpad refuses O and row-state writes into committed regions and writes whose place fails its parity from the softmax pair | built, unit and top-level tests |
| bias stream: bias rows read from the K/V slot beside the scores, `b * log2(e)` added in the softmax, per head or shared | built, unit and top-level tests |
| fault-injection campaign (`make top-campaign`): flips drawn uniformly over every stored bit that synthesizes to a flop (array elements included) on a flip build, on a job that keeps all eight sub-blocks busy, and scratchpad flips through the injection registers; a draw that cannot be injected is replaced by a reserve draw of the same seed, and each run is classified against the output and log-sum-exp bounds; a fixed draw of 12 on a hierarchical flip build runs in CI | built; 1,376 of the 2,500 runs made on `94a2cc9` (Known issues), CI draw |

## Measured results

Every figure below was measured on this tree by the make target named
beside it, on the default build (FP8, bias and the safety layer in) unless
the row says otherwise. The throughput figures therefore include the
checksum columns, the output check and all five lockstep pairs.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| sustained throughput, d = 128, 1,024 queries x 1,024 keys, 8 query heads, G = 2, 200-cycle latency (counters / doorbell to completion) | 92.1% / 92.1% (tree `378dd98`) | 85% | `make top-perf-full` |
| the same at d = 64 | 74.2% / 74.2% (missed; tree `378dd98`) | 75% | `make top-perf-full` |
| steady-state throughput, d = 128, short CI case | 85.9% / 85.9% | 85% | `make top-perf` (also in `make test`) |
| the same at d = 64 | 69.0% / 69.0% (missed) | 75% | `make top-perf` (also in `make test`) |
| the same short cases with a BF16 bias plane per head, d = 128 / d = 64 | 85.0% / 85.0%, 61.1% / 61.1% | none | `make top-perf` (also in `make test`) |
| the same short case at d = 80, 96 and 112 (one K/V head, G = 2, 256 x 512), counters / doorbell to completion | 57.7% / 57.7%, 83.8% / 83.8%, 57.7% / 57.7% (d = 80 and d = 112 below the d = 64 figure, Known issues) | none given; no d between 64 and 128 below the d = 64 figure | `make top-perf` (also in `make test-full`) |
| d = 64 short case: mean and largest cycles from a slice's issue to its commit, against the 128 cycles of eight slice periods; share of cycles the sub-block scoreboard holds the issue point | 168.5 and 222; 19.2% | none | `make top-perf` (cycle accounting) |
| exp2 lane, largest relative error over a dense sweep of [-126, 0] (RTL and model) | 2^-23.18 | 2^-21 | `make test` (`exp2_lane`, model `test_exp2`) |
| Gaussian inputs, 256 x 1,024, outputs within one BF16 ulp of FP64, d = 64 / d = 128 (model) | 99.927% / 99.899% | 99% | `make model-test` |
| worst output error as a share of the 2^-8 bound, same runs (model) | 0.162 | 1 | `make model-test` |
| tests of `make test` (the CI set: unit tests, the top-level cases marked for CI on both builds, the campaign's CI draw, the model's tests) passing, and those listed as known failures; `make test-full` (every test) | 385 passed, 0 failed, with `top_perf_ci_d64` listed (`.ci/run`, 2 and 6 cores); `make test-full`: 725 passed, 0 failed, 7 listed | all | `make test` (in `.ci/run`), `make test-full` |
| score PE, output PE, exp2 lane: worst setup slack at 2,083 ps, ASAP7 slow corner, before placement | +219 ps, +243 ps, +374 ps (measured before this round's PE reset) | >= 0 | `make synth-unit` |
| whole default build after synthesis, before placement: cells, area with macros, flops, macros (44 fakeram7_256x256, 42 fakeram7_256x32) | 10.19 M, 1.436 mm², 905 k, 86 (on an earlier tree, before this round's timing fixes and the job queue's second controller) | none | synthesis step of `make synth` |
| worst setup slack at 2,083 ps per clocked module with 30% port budgets, ASAP7 slow corner, before placement: whole earlier netlist; then per unit after the fixes (score array, output array, scratchpad banks, read DMA) | -3,533.8 ps; +86.0, +3.5, +12.7, -161.1 ps (read DMA missed; -134.6 ps before the R split) | >= 0 | timing step of `make synth` (`syn/top/run.sh <folder> split`); `SYN_TOP=<unit> syn/top/run.sh` |
| cycles lost by a sequencer-pair recovery (reload from the record), against a fault-free run of the same job: a late mismatch in a job of 2,048 keys at d = 64 (`ls_seq_reload_long`, `ls_seq_late_long_cost`); a sweep of eight points of one job (early, mid-tile, commit, before and after a drain, fill, last tile, normalization) | 438 and 723 (one slice re-run); 169 to 428, with 1 to 9 slices re-run (`before_drain` 249 cycles, 9 slices over two key tiles); a flip during an open fill read (`ls_seq_shadow_fill`) 264 cycles, no slice re-run | at most 1,200 cycles and two key tiles | `make test-full` (`top_ls_seq_*`) |
| fault-injection campaign on the population and busy flop job of `94a2cc9` (before the self-test hold, the walk-level reports and `job_abort_due`), seed 1, flattened flip build (built in 332 s), stopped after 1,376 of the 2,500 draws' runs (1,064 flop and 265 scratchpad flips, 47 scratchpad draws replaced because the word was not written after any of eight arm delays): masked / silent within the bounds / corrected / recovered / fatal or uncorrectable / silent corruption past a bound / hang; worst lost cycles and key tiles of a recovery; recoveries beyond two key tiles | 983 / 4 / 213 / 127 / 2 / 0 / 0; 624 cycles (`u_rdma.g_sum.u_sum.u_unpack.tk_dest`) and 4.23 tiles (`u_out.u_ctrl.u_loader.tl_key`); 7 of 340 (Known issues); the same campaign on `d875483` (the RTL of the tree before the abort flush, the abort's `seq_idle` and the softmax shadow-injection changes), stopped at a set time after 785 runs (605 flop and 151 scratchpad flips): 565 / 2 / 126 / 63 / 0 / 0 / 0; 624 cycles and 2.42 tiles (both `u_rdma.g_sum.u_sum.u_unpack.tk_dest`); 2 of 189 | no silent corruption; at most 1,200 cycles and two tiles | `make top-campaign` (stopped by hand, and at a set time) |
| CI draw of 8 flop and 4 scratchpad flips, seed 1, hierarchical flip build: masked / corrected / recovered / silent within the bounds / silent past a bound, and the draws that could not be injected and were replaced by reserve draws; the worst recovery's lost cycles and key tiles | 6 / 4 / 2 / 0 / 0, 2 replaced (two scratchpad words not written after any of eight arm delays); 252 cycles and 1.07 tiles | no silent corruption | `make top-campaign-ci` (also in `make test` as `top_campaign_ci`) |
| SECDED(72,64) and the interleaved 256-bit word, no commit with an error pending, commits in tag order, mutant rows 11, 18, 29 and 57 equivalent | proved | proved | `make formal` |
| stale epoch never writes a live buffer (read DMA), by induction on the write register, finisher and fill table | proved (9 to 23 s) | proved | `make formal` (`rdma_wr`) |
| O and its checksum rescale by the same alpha (output array control with its datapaths black-boxed, P buffer, checksum column): the same buffer's alpha reaches a row of O and its C, A and E in the same slice, and with the same value | proved (`out_alpha`, abc pdr, 70 to 128 s; `out_alpha_value`, smtbmc depth 3, 19 to 37 s) | proved | `make formal` |
| line and branch coverage of `rtl/` over the unit tests and the default top-level build: the CI set, and every test | 99.8% of 7,082 line points and 99.6% of 2,168 branch points as Verilator counts them over the 53 unit tests and 116 top-level cases of the CI set (`.ci/run`); 99.8% and 99.6% of 7,026 and 2,152 over every test on `852b923`, not run since (no exclusions); every cover point of the test plan hit but the deadline class, listed | 90% each | `make test COVERAGE=1` then `make coverage` (in `.ci/run`); `make test-full COVERAGE=1` then `make coverage` |
| false-alarm stress of the score, output and drain checks' arithmetic (model), with straddling row sums near 2^128 and flushing tile sums among its inputs: checks, false alarms, worst margin; checks skipped for a tolerance that is not finite and for a tile flush flag | 1,000,128, 0, 0.589; 69,730 and 64,000 | no false alarm | `make model-stress` |
| layout, ASAP7, 480 MHz, output ports holding 104.2 ps for hold, each unit with the parameters of its instance in the default build: cells with fill and tap cells, router DRC violations, worst setup / hold slack at the slow (WC) and fast (BC) corners; score PE, output PE, exp2 lane and both scratchpad banks on the RTL of `ef1783e` | score PE 18,310, 0, +154.3 / +33.4 ps (WC), +871.9 / +15.4 ps (BC); output PE 24,770, 0, +128.1 / +52.3, +842.9 / +17.0; exp2 lane 25,594, 0, +188.1 / +40.8, +895.6 / +18.0; K, V or O bank 41,370, 0, +656.8 / +30.1, +1,188.0 / +39.4; Q bank (read parity) 42,724, 0, +501.2 / +6.0, +1,108.2 / +15.7 | routed, no DRC, no negative slack | `make pnr PNR_UNITS="score_pe out_pe exp2 spad_bank spad_qbank"` |
| the same for the commit controller, RTL of `ef1783e` | 71,715, 0, +385.9 / +61.2 ps (WC), +907.8 / +37.6 ps (BC) | routed, no DRC, no negative slack | `make pnr PNR_UNITS=commit` |
| the same for the fault manager with all five pairs (`LS_BUILT = 5'b11111`), RTL of `1faa6f9` (this tree's) | 8,704, 0, +519.4 / +16.3 ps (WC), +1,023.5 / +15.2 ps (BC) | routed, no DRC, no negative slack | `make pnr PNR_UNITS=fault` |
| gate level: ten units synthesized alone come out of reset from X in Icarus, every control output known (commit on an earlier tree; fault, jobq and seq on `8dc77b1` and the write DMA on `1c736ca`, whose RTL of these units this tree keeps, with their netlists in the top level there; regs, both PEs, the normalizer and the softmax on `77538b5`, whose RTL of these units this tree keeps); each control unit's netlist in place of its RTL in the top level (both copies where the unit is paired), with functional flop models: commit, fault, seq, jobq and regs on `d32`, `inj_score_check`, `inj_rollback_fault` and two or three cases of their own each; the score array with the score PE's netlist in all 256 places on `d32` and `inj_score_check` (peak about 6.8 GB); the output array with the output PE's netlist in all 256 places on `d32` and `inj_out_check` (peak 6.4 GB) | 10 of 10; every case of every unit bit-exact (commit, regs and the score array on the tree before the latest sequencer, read DMA, release-queue and checksum changes) | every unit and case | `make gate`, `make gate-top GATE_UNIT=<unit>` |

The accuracy figures come from the reference model; the RTL matches the
model bit for bit on every passing top-level case, and each top-level case
also checks every output against the 2^-8 bound with the FP64 checker. No
whole-design timing run of this tree has been made.

## Known issues

Each line is a missing feature, a failing test, a missed or unmeasured
target, or a weakness found by a test, a review or by reasoning.

- Sequencer pair: a mismatch reloads both copies from the reload record
  (`seq_reload`, and `ls_seq_reload_long`, which lost 438 cycles against
  the limit of 1,200). The whole-job restart remains for a drain that the
  record shows but the release queue dropped (one that waited for room in
  a full queue at the last checkpoint, or one dropped on its parity), a
  mismatch within four cycles of `job_start` and an uncorrectable record
  word; such a restart misses the 1,200-cycle and two-tile limit on a long
  job. The release queues' entries and their count and verdict flops
  carry parity, and an offered command stays offered, unchanged, until it
  is taken (`ls_release_flips`; top-level flips of a fill entry at its
  verdict and of a drain entry at its verdict and while the normalizer
  holds it pass, the drain cases by a restart). A fill entry flipped while
  the read DMA holds it off has not been reached
  (`flip_seq_release_fill_ready`, listed), because no job made the read
  DMA's fill port wait. A flip of `drn_wait_seen` or `rec_drn_wait` to 0
  can still let a reload lose a drain. The queues' change has not been
  through synthesis. Slices, tile commands, the replay port and the status levels still leave
  from the main copy (Sequencer pair page, Outputs left uncompared). The
  scratchpad guard learns of commits four cycles late, so a region that
  has just committed is unguarded for those cycles, and a released bank
  stays guarded four cycles longer.
- Escalation now counts the failures of the oldest uncommitted key tile
  whatever their source, rollbacks and sequencer-pair restarts alike
  (`fault_mgr`, `ls_seq_restart_limit` and `ls_seq_three_tiles` pass),
  tile-sum refetches of the read DMA included. A tile-sum refetch counts
  only when its tile is the oldest uncommitted one at that moment, so the
  refetches of a tile fetched ahead never count (`esc_sum_twice_score_fatal`
  runs two tile-sum refetches followed by a third failure).
- Write place parity covers the O bank, the row-state copy and the
  sub-block of O, CA and ML writes. The word of an O write, the row of a CA
  write within its sub-block and the enables of both come from the output
  array, which has no second copy, and carry none; one parity bit misses an
  even number of flipped place bits. A refusal for place parity reports
  unit 10 in `FAULT_CAUSE` and a committed-region refusal unit 8 when the
  job ends fatal, but a recovered refusal of either kind gives the same
  class 4 event.
- Address-qualified check bits: the tag columns are now of even weight and
  differ between the codewords of a word, and `prim_ecc256` shows every
  difference of two tags reported as uncorrectable and never corrected. A
  misplaced DMA write still leaves the old valid word at the intended
  place, which is caught only if the overwritten word is read before the
  slice that used the old word commits. Write-back and scrub writes take
  their place and tag from one register, K/V reads select the slot in
  cycle 2 without parity, plain K/V words and `dw_region` carry no address
  tag, and the Q-row parity shares the rotation select with its data. A
  fault in the score array's own bias-pair address register changes the RAM
  address and the tag together, so no check sees it. The mutant rows of
  the check bits (47, 48, 62 to 64) are killed.
- The Q banks now form the read parity from the decoder's output in the
  decoder's cycle and carry it beside the word to the score array
  (`prim_ecc_bank`, `spad_traffic` pass). The flip-build cases of a Q, K, V
  and O word register after the decoder (`flip_q_bank_word`,
  `flip_k_bank_word`, `flip_v_bank_word`, `flip_o_bank_word`) pass on the
  hierarchical flip build (`make top-inject-hier`), one flip each. The parity
  tree after the decoder and the registered scrub result have not been
  timed.
- Read DMA: the tile-sum branch registers the R beats at the port in a skid
  of its own and the two skids are compared every cycle (`rdma_fill` passes
  with its split cases). What the comparison does not recover: a changed ID
  or last bit on the data branch's copy of a burst's last beat leaves the
  recovery waiting until the watchdog, a difference on a descriptor beat
  does not read the descriptor again, and beyond the skids a Q unit has no
  second branch. The R-skid flip cases (`flip_rdma_r_data`,
  `flip_rdma_r_sum_data`, `flip_rdma_r_sum_id`) pass on the hierarchical
  flip build, with every assertion turned off for 32 cycles from the flip,
  because Verilator ignores the scope of `$assertoff`.
- After `rd_rec_fatal` the read DMA stops until the engine reset, so a
  stuck planner-pair fault ends the job FATAL with class 10 from unit 2
  after three recoveries (`rdma_pair_stuck_fatal` passes on
  `make top-inject-hier`). A comparator self-test run after such an end and
  before the engine reset reports the read DMA's planner comparators as
  failed.
- The read DMA counts its recoveries per fill, and the third recovery that
  finds the same fill open is fatal (`rdma_fill_rec_fatal` passes, with
  fills of the other stream completing between the attempts). The stuck
  fault is modelled there as a comparator flip on every attempt.
- The comparator self-test walks every XOR and OR node of each comparator
  (`lockstep`, `selftest_idle` and `selftest_five_pairs` pass), but the read
  DMA ORs its two planner comparators into one report, so a planner
  comparator whose output is stuck low is hidden by the other one's walk.
  The job queue's controller comparison is blind to a real difference
  during its 142-cycle self-test window unless the copies still differ
  afterwards. The walk's added gate on the compare path has not been
  through synthesis. The planted comparator faults of `lockstep_planted`
  run in `make test-full`, outside CI.
- A job can be taken while the self-test runs. The fault manager then
  holds its fills and drains until the self-test has ended (about 900
  cycles with all five pairs), so no work of a job passes a comparator
  during a walk and a fault in such a job is recovered as usual
  (`selftest_job_*` pass). The write DMA, the read DMA and the normalizer
  pair pass their comparator's level to the fault manager through the walk
  window, so a comparator that fails its walk or whose output is stuck high
  fails the self-test also while the unit recovers (the 28 flip cases of
  `top_inject_selftest.json` pass, the seven `_high` ones among them failing
  on the tree before; `make top-inject-hier INJECT_CASES='flip_selftest_*'`). A comparator
  injection armed during a job with a delay that carries it past the job's
  end into a later self-test's window of that unit is lost (found by
  reading the RTL, no test).
- A rollback, reload or restart that starts in the cycles before the job
  queue decides an abort (a bus error, an engine reset) is counted in
  `FAULT_RECOVERED` and the record's `RECOVERIES`, and sends its class 2
  to 5 event, and is then given up, as the Interface's Fault classes say;
  the 27 cases of `top_safety_abort_edge.json` expect exactly that and
  pass. The DMA and normalizer pairs' own recoveries can be cut off by a
  bus error in the same way.
- An abort or fatal fault that the fault manager holds flushes the arrays
  and lets the flush settle before the job queue's clear
  (`top_safety_abort_flush.json`, 21 cases; five of them failed on the tree
  before with a bound-checker failure or an event in the next fault-free
  job). A job restart also flushes, but the job queue's clear can come
  before the 16-cycle settle time has passed, so a scratchpad read or
  write already in flight may cross the restart's clear (found by reading
  the RTL, no test).
- During `job_abort`, `seq_idle` no longer waits for a fill or drain on
  offer nor for the sequencer pair's queued commands, which the clear
  drops (`top_directed_abort_drains.json`, 38 cases on both builds; 17
  hung on the tree before). The read DMA's request queues are not emptied
  by `eng_clear`, so `rd_idle` is low in the cycle of a fill's take, and
  without the safety layer the sequencer offers nothing in the cycle of
  `eng_clear`. Slices and tile commands on offer still hold `seq_idle`
  low during an abort that the fault manager does not hold; whether their
  consumers can refuse them for a whole abort has not been checked.
- An engine reset written around a descriptor fetch loses
  or repeats no descriptor (`reset_fetch_*` pass), but in every one of
  those cases the job queue's clear came four or more cycles after the
  fetch's last beat, so a clear in the very cycle of that beat has not been
  reached from the ports.
- In the sequencer pair's unit test, a causal job whose first block has no
  key tiles, placed before the `after_injections` job, made that later job
  fail with "ktile 5 before its fill", on the unchanged pair as well. The
  job now runs last in the test; whether the bench's fill model or the
  sequencer is at fault has not been found.
- The job queue runs two copies of its controller in the same cycle, so a
  common-cause fault in both is not caught, an upset of the main copy can
  still send one wrong record field in the three cycles before the
  comparison fires, and an upset that leaves a job without a record is seen
  only as the fatal state. Its error shares cause unit 9 with the register
  file's configuration parity.
- The write DMA skips the beats of a restarted drain that closed bursts
  already hold, so each output row is written once (`wdma_write`,
  `ls_wdma_burst_half_once` and `ls_wdma_stuck_fatal` pass), but a fault
  that holds its comparator high starts no new recovery and waits for the
  job watchdog. A read-DMA shadow injection is held until the pair's
  mismatch, which can wait for the next fill when no segment starts first,
  and a pulse that meets a flush of the shadow is lost.
- The normalizer's drain check compares each row's final O with the row
  state's C, so it covers the O bank's read path up to the normalizer; a
  fault in C or A itself only fails the check, which re-drains three times
  and ends the job FATAL. Its unit tests plant O flips on the drain read
  (`norm_pair`), and the top-level flip case `flip_o_read_drain` passes
  (`make top-inject-hier`).
- Checksum tolerances (Numerics, Tolerance derivation and False-alarm
  stress): the count of places where a score row can flush exceeds 2^10
  from d = 112, so the absolute term 2^-116 rests there on the stress run
  rather than on the derivation. A score row whose exact sum lies within a
  few roundings of 2^128 overflowed `ss` while `cs` and `ca` stayed finite,
  and a key sum that flushed lost up to `|q| * 2^-126`; both failed the
  check without a fault. The checks now compare an infinite `ss` or `So`
  as the largest finite value of its sign, and a tile-sum add that flushes
  a non-zero result flags its tile, which skips the score check (K tile) or
  the output check (V tile); `score_sum_straddle`,
  `score_sum_straddle_neg_bias` and `score_ksum_flush` pass. A slice of a
  flagged tile therefore goes unchecked, no unit or top-level test
  overflows `So`, and the clamp and the flush flags have not been through
  synthesis (the score clamp adds about four gate levels before the
  check's subtraction).
- Throughput at d = 64 misses 75%: `top_perf_ci_d64` reaches 69.0% and the
  full-size run of `make top-perf-full` 74.2%, by the counters and from
  doorbell to completion alike. `PERF_OUT` now counts the O words issued
  (1,024 multiply-accumulates each), so the counter figures no longer
  include the cycles in which only some PE groups of the output array
  work, which made the earlier counter figures about 1% high. The cycle accounting of `make top-perf` shows the cause: a slice
  takes 168.5 cycles on average from issue to commit, against the 128
  cycles that eight sub-blocks give it at d = 64, and the sub-block
  scoreboard holds the issue point in 19.2% of the cycles (Verification,
  Cycle accounting). The fix, a third copy of each sub-block's state with
  a fourth O bank and a commit window of two key tiles, is not on this
  tree. A first build of it took the copy rule out of the way (it held the
  issue point in no cycle) but reached only 71.2% and 69.5%, because the
  score array then waited for its next K tile in 21.7% of the cycles; one
  of its recovery cases re-ran slices of three key tiles, because the tile
  window counted a commit that the reload record did not yet hold. The
  design-review cases of the third copy (`top_c3_*`, Verification, Safety
  cases) are in the suite, and those that fail on this tree are listed in
  `dv/known_failures.txt`: most find no fault point without the third
  copy. The cost of the two-stage tile-sum adders has not been measured.
- The short throughput cases at d = 80 and d = 112 reach less than the
  d = 64 case (Measured results), which a user would not expect: the
  score array waits for K/V slots or tile commands in 19 to 28% of their
  cycles and for its K tile in about 15%, against 2% and 7% at d = 96.
  This has not been traced.
- `.ci/run` on 2 cores is inside its budget of 100 minutes by 2.5 minutes
  only on this tree and this machine, because the test step and the
  mutants run one after the other. The 8-core budget of 45 minutes is not
  shown on this tree: the only run on more cores had six, beside a second
  2-core run, and took longer (Build and test).
- The full 2,000 + 500 campaign has been run only in part: 1,376 runs on
  `94a2cc9`, stopped by hand when the session's CI run had to land, and the
  785 runs of the same draws on `d875483` (Measured results). Neither has run on
  this tree's RTL. Both show no silent corruption past a bound, no hang
  and no run without a class. The first shows four silent differences within the
  output and log-sum-exp bounds (score-array flops, 2 to 4 bytes one BF16
  ulp off). Seven of the 340 recoveries reached back more than two key
  tiles, so the two-tile target is missed: an output-array loader flop
  (`u_out.u_ctrl.u_loader.tl_key[1]`, 4.23 tiles), a shadow sequencer fill
  flop (`u_seq.g_pair.u_shadow_seq.u_fill.kvfill_tile[13]`, 4.18 tiles), two
  K operand register flips (`u_score.u_kregs.sa_kreg`, 2.51 and 2.45), two
  bits of the read DMA's R skid (`u_rdma.u_rdata.u_r_skid`, 2.28 and 2.41)
  and a tile-sum destination flop (`u_rdma.g_sum.u_sum.u_unpack.tk_dest`,
  2.42). None of them has a flip case yet. The campaign replaces a draw
  that cannot be injected by a reserve draw of the same seed and prints
  how many were replaced and why, and it counts a silent difference within
  the output and log-sum-exp bounds (Numerics, Log-sum-exp bound) as a
  class of its own, which is no miss. The completion record must match
  exactly.
- Of the six recoveries of the earlier 659-run campaign that reached back
  more than two key tiles, two families have a flip case and a fix. A tile-sum set is now
  cleared a second time while the first unit of its pass waits at the
  accumulators, so a flip during the read latency is wiped instead of
  causing a late refetch (`flip_tile_ksum_read_wait`,
  `flip_tile_kabs_read_wait`). A single-bit error in one copy's commit
  record, which that copy corrects by itself, no longer differs at the
  sequencer pair's comparator and starts no reload (`flip_seq_in_delay_rec`;
  Sequencer pair page). Both failed before the fix and passed after it
  (`make top-inject-hier`). The draws of these families among the 659
  runs, run again alone after the fix, all stayed within two key tiles (the
  worst a `kabs` flip with 362 lost cycles over 1.71 tiles), and the six
  misses as recorded did not reproduce from those draws. A tile-sum flip
  after its pass's first unit is still found only at the end of the pass,
  and its refetch waits behind the bursts of later tiles, so a flip late in
  the data window may come near two tiles. The population still counts
  the sequencer pair's delay-line injection field, whose 1,296 flops hold
  a constant zero.
- Flip cases of the holes listed by reasoning (`top_inject_holes.json`,
  `make top-inject-hier`; the failing ones are listed): the last or ID bit
  of a K burst's last beat changed on the data branch gives a class 6
  event and then waits for the testbench's cycle watchdog, and on the
  descriptor's last beat the descriptor is not read again
  (`flip_hole_r_last_k`, `flip_hole_r_id_k`, `flip_hole_r_last_descriptor`).
  A flip of the score array's bias-pair register in the cycle of a bias
  read is caught by nothing and changes 156 output bytes
  (`flip_hole_bias_pair`, silent corruption). A flip of the output check's
  CA write row gives uncorrectable and output-check events and ends on the
  watchdog (`flip_hole_ca_write_row`). Flips of the K and V slot selects,
  of an O write's address and enables, of an O write in the guard's
  four-cycle window, of the release queues' count and due flops and of
  `drn_wait_seen` and `rec_drn_wait` at the chosen cycles were caught or
  masked, bit-exact. The fill queue's `rel_passed` never changed and no
  drain waited in a full release queue, so those two cases made no flip.
  None of these holes is fixed on this tree.
- Timing: the whole design has not been synthesized again since the last
  round (a run was started and stopped for lack of memory). The per-module
  timing of the earlier netlist gave a WNS of -3,533.8 ps; unit runs after
  its fixes give +86.0 ps for the score array, +3.5 ps for the output
  array, +12.7 ps for the scratchpad banks and +329.0 ps for the tile-sum
  accumulators. The read DMA, which missed by 185.1 ps, now meets it with
  44.1 ps to spare (the unpacker 155.0 ps) after the unpacker took its own
  copy of the one-hot ID. In its own synthesis the fault manager has
  113.1 ps of slack after its escalation compare was taken from flops.
  Paths between modules are covered only by the port budgets. Whole-design
  synthesis has been tried twice (the first gave -3,533.8 ps, the second
  ran out of memory), so the miss is listed here with that figure.
- Layout: `make pnr` runs the stock OpenROAD flow unit by unit. Each
  output port must hold its value 104.2 ps past the clock edge and each
  input may count on that much, so both sides of a unit boundary are timed
  for the same hold budget, but the clock skew between two units is not
  covered, because no run joins them. The score PE, the output PE, the
  exp2 lane, both kinds of scratchpad bank, the commit controller and the
  fault manager are routed with this budget and the parameters of the
  default build (Measured results). `syn/pnr/units.txt` also lists the
  replay unit, the job queue, the register file and the FP8 converter
  whole, and the write DMA, the normalizer and the softmax module by
  module; none of these has been routed. The softmax, the normalizer's
  scale stage and its output buffer cannot be reduced, because their lane
  and buffer counts are localparams, and the write DMA's top and address
  pair, the normalizer's top, state stage and buffer and the softmax's top
  lie in no run.
- Gate level on `8dc77b1`, whose RTL of these units this tree keeps: the
  netlists of the fault manager, the job queue and the sequencer pass
  synthesis and the reset-from-X check (`make gate GATE_UNITS="rzf_fault
  rzf_jobq rzf_seq"`). In the top level the fault manager's netlist passes
  `d32`, `unc_o_w0`, `abort_flush_o_d32_g8_s1`,
  `abort_flush_o_d128_g8_s2`, `abort_fatal_drain`,
  `selftest_job_softmax_shadow_at_13` and `abort_drains_causal_w2`, the job
  queue's passes `d32`, `abort_drains_slow_b100_w1`,
  `abort_drains_engine_reset_g8` and `abort_flush_o_d64_g4_s1`, and the
  sequencer's, in both copies, passes `d32`, `abort_drains_causal_w1`,
  `abort_drains_read_error_g8` and `ls_seq_cmp_commit` (`make gate-top
  GATE_UNIT=<unit>`). The write DMA's netlist passed synthesis, the
  reset-from-X check and `d32` in the top level on `1c736ca`. The
  normalizer's netlist passed
  synthesis and the reset-from-X check on `77538b5`, but its top-level
  build was killed for lack of memory while other builds ran, so it has
  not run in the top level.
  Before this tree, the top-level step (`make gate-top`) had been run for the
  commit and regs netlists and for the score array with
  one score PE netlist per PE, on the tree before the latest sequencer,
  read DMA, release-queue and checksum changes, and for the output array
  with one output PE netlist per PE on this tree (`d32` and
  `inj_out_check`, peak 6.4 GB; a first build was killed for lack of
  memory while other builds held about 8 GB). The two arrays together have
  not been run (estimated at 12.7 GB, `make gate-pe-count`). The
  softmax netlist passes the reset-from-X check but has not been run in
  the top level. Verilator 5.052 updates the output
  of the platform's flop models in the same clock edge, so a flop fed by
  another flop takes the new value early (`make gate-flops` shows it), and
  the top-level gate build uses functional flop models of our own
  (`syn/gate/flops.v`); the build refuses a netlist with a latch, clock
  gate or scan flop.
- The stale-epoch proof (`rdma_wr`) assumes three rules of the planners
  and the unpacker, which `rzf_rdma_wr_chk` asserts in simulation. The
  `out_alpha` proofs black-box the array datapaths and assume that P rows
  arrive in order (Formal).
- Top-level cases listed in `dv/known_failures.txt` besides the
  throughput cases: `flip_seq_release_fill_ready` (above). The softmax commit
  flips trigger on ten `sc` transfers in ten cycles, which relies on the
  softmax pipeline moving as a whole; the Softmax unit page names no
  stage-valid signal.
- Mutant table: row 53 (the reload record's `fill_seen` reset) survives
  and no test case is known that would kill it; the proof of row 29
  assumes the wiring from the sequencer to the replay unit as read from
  the RTL, and that of row 57 compares the release queue's data only while
  its valid is high. Rows 72 and 73 (the sequencer's stop after a fatal
  end) are killed only by a top-level case and are left out of the CI run
  for time.
- `rzf_reload_rec` repeats the SECDED word-record structure of
  `rzf_commit_rec` (decoders per word, correction write-back) instead of
  sharing one module (`duplicates --change`).
- The three FP32 adders (`rzf_rdma_add`, `rzf_acc_add`, `rzf_fp32_add`) stay
  separate; their headers say why.
- The read DMA's unit test compares E4M3 and BF16 interleaved fills for
  speed; that comparison failed on several seeds before the tile-sum adders
  and has been run since on the seed CI uses only.
- Flip-build cases (`make top-inject-hier`, not in `make test`): on the
  previous tree every case that could run on the hierarchical flip build
  passed but `rdma_pair_stuck_fatal`. On this tree only
  `rdma_pair_stuck_fatal` and the four release-queue flips were run there,
  and all pass but `flip_seq_release_fill_ready`. The five PE-accumulator cases
  (`flip_score_acc_exp`, `flip_score_acc_low`, `flip_out_acc_exp`,
  `flip_out_acc_low`, `flip_long_late_acc`) flip flops inside the PE
  blocks, which that build keeps hierarchical, and need the flattened build
  of `make top-inject`, which has not been run on this tree.
- Files above about 600 lines counted in full, each with fewer lines of
  logic: `rzf_rdma.v`, `rzf_rdma_issue.v`, `rzf_spad.v`, `rzf_regs.v`,
  `rzf_jobq_ctrl.v`, `rzf_seq_pair.v`, `rzf_norm.v`, `rzf_norm_pair.v`,
  `rzf_softmax.v`, `rzf_fault.v` and `rzf_out_ctrl.v`.
- The invariant assertions of the top-level checkers allow a waiting slice
  or tile command to be withdrawn in a flush cycle; the read DMA may
  withdraw a scratchpad write whose buffer's epoch moved on. Both are
  written exceptions to the handshake rule of the Architecture chapter.
- The top-level testbench's `CYCLES` check is only as tight as the port
  events allow (about 70 cycles for one job).
- The everything-omitted build runs four top-level cases in `make test`;
  the rest of the suite runs on the default build.

## Build and test

CI runs `.ci/run` on a clean clone. It installs what is missing and then
runs the test command

```
make lint elab test COVERAGE=1 coverage formal mutants
```

with the tests, lint, elaboration and proofs side by side where the cores
allow it (Verification, Continuous integration). `make test` runs the CI
set: the unit tests, the model's tests and the top-level cases marked
`"ci": true` in `dv/tests/cases`. The rest of the cases run in
`make test-full`, and the six option combinations of the top that no build
ships are linted by `make lint-all`. Neither is part of CI.

`.ci/run` on this tree (clean clone, CI=true, empty HOME) took 5,852 s
(97.5 minutes) on 2 cores (`taskset -c 0,1`, nothing else running;
budget 100 minutes): the test step 4,476 s, coverage 9 s and mutants
1,367 s, with lint, elaboration and the proofs beside the tests (ended
after 1,018, 2,264 and 2,575 s). On 6 cores (`taskset -c 2-7`), beside a
second 2-core run, it took 2,981 s (49.7 minutes): the test step 2,261 s,
coverage 11 s and mutants 709 s, with lint, elaboration and the proofs
ended after 510, 1,056 and 1,195 s; the 2-core run beside it took 6,329 s.
No run on all 8 cores with nothing beside it was made on this tree, so the
8-core budget of 45 minutes is not shown here (Known issues); on
`c82709d`, on an earlier machine, it took 1,003 s. The cores of this
machine are slower: lint on 2 cores ended after 1,018 s here against
724 s on the earlier machine (Verification, Continuous
integration). `make test-full` on this tree gave 725 passed, 0 failed,
with 7 listed, in about 79 minutes (`make -j2`, beside the campaign, the
gate-level runs and a CI run).

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on the two shipped builds of `rzf_top` (default, and FP8, bias and safety omitted) |
| `make lint-all` | the same, and the other six combinations of the three build options of `rzf_top` (not in CI) |
| `make elab` | Yosys (`read_slang`) reads the primitives and both shipped builds (default, and FP8, bias and safety omitted) and fails on a latch, combinational loop, undriven or multiply driven net; in the builds the 512 score and output PEs are black boxes, and each PE is elaborated alone once, so a loop that passes through a PE is not looked for |
| `make test` | the CI set: the unit tests but two, the top-level cases marked `"ci": true` (Verilator, assertions on, random initial state, fixed seeds), the campaign's CI draw and the model's pytest suite; closes with `N passed, M failed` |
| `make test-full` | the CI set, the unit tests `seq_pair_single` and `softmax_pair_bias`, and every other top-level case on both builds (not in CI) |
| `make ci-select` | after `make test-full COVERAGE=1`, chooses the CI set again from its coverage data and rewrites the `"ci"` marks of the case files (Verification, Continuous integration) |
| `make test COVERAGE=1`, `make coverage` | the tests on the coverage build (unit tests and the default top-level build with Verilator line and branch coverage), then the figures for `rtl/` against 90% of lines and of branches and the test plan's cover points (`dv/coverage`) |
| `make mutants` | runs the mutant table `dv/mutants/mutants.tsv` (one-line RTL faults drawn by `scripts/mutants.py`, deliberate test bugs applied to a copy of the tree) against each row's unit test; `MUTANT_IDS` picks rows, and `make mutants-check` fails when a row's line no longer holds its old text |
| `make model-test` | the reference model's tests alone |
| `make synth-unit` | Yosys and OpenSTA on the score PE, output PE and exp2 lane alone at 480 MHz, ASAP7 slow corner (needs `FLOW_HOME`, not in CI) |
| `make top-perf`, `make top-perf-full` | throughput cases (short, and the full-size target condition, which takes about 40 minutes) |
| `make top-safety` | the injection, self-test and numeric corner cases alone (also in `make test-full`, and those of the CI set in `make test`) |
| `make top-inject` | bit-flip cases with the testbench's one-cycle force, on a flattened build that takes 15 to 25 minutes (not in CI) |
| `make formal` | SymbiYosys proofs of `syn/formal`, as many at a time as make has jobs, each failing after 300 s; a proof listed in `dv/known_failures.txt` is reported as failed and does not fail the target (in CI) |
| `make model-stress` | the false-alarm stress of the score, output and drain checks' arithmetic in the model, a million checks (not in CI; a short run is part of the model's tests) |
| `make pnr` | the stock OpenROAD flow on ASAP7 for each unit of `syn/pnr/units.txt` from one `config.mk` and SDC (one 480 MHz clock, minimum and maximum delays on every port, setup and hold at the slow and fast corners), and a table of cells, router DRC count and slack per corner (needs `FLOW_HOME`, not in CI) |
| `make top-campaign` (also `make inject`) | the fault-injection campaign: `CAMPAIGN_FLOPS` flop flips (default 2,000) on its own flip build and `CAMPAIGN_SRAMS` scratchpad flips (default 500) from `CAMPAIGN_SEED`, each classified against the fault-free run, with results written after every run and `CAMPAIGN_STOP_AT` to stop starting runs; fails on any silent corruption past the bound, hang, unclassified run or run not made (the flip build takes about 30 minutes, not in CI) |
| `make top-campaign-ci` | the fixed draw of 8 flop and 4 scratchpad flips on a hierarchical flip build that flattens only the blocks holding a drawn flop, which `make test` also runs as `top_campaign_ci` |
| `make synth` | Yosys (`read_slang`, hierarchy kept, each parameter set mapped once) and OpenSTA on the default `rzf_top` at 2,083 ps, ASAP7 slow corner, RAMs as fakeram7 macros; writes a report with cells, area, flops and macros per unit, WNS, TNS and the twenty worst paths, timing every clocked module alone with its ports at 30% of the period (needs `FLOW_HOME`, not in CI; synthesis alone takes about an hour; `SYN_TOP` names a unit instead of the top) |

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
| `syn/` | elaboration, unit and whole-design synthesis, formal proof scripts and the layout flow |
| `doc/` | the specification |
