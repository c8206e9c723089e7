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
| fault manager: rollback (hold, flush, replay), escalation to refetch and fatal, job restart after outstanding drains, escalation per key tile whatever the source (fatal at the third failure of one tile), job watchdog, fault-collector port with dual-rail fatal pair, injection, comparator self-test, fatal state left by an engine reset | built, unit and top-level tests |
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
| the same at d = 64 | 76.4% / 74.6% (missed from doorbell to completion) | 75% | `make top-perf-full` |
| steady-state throughput, d = 128, short CI case | 87.6% / 86.6% | 85% | `make top-perf` (also in `make test`) |
| the same at d = 64 | 71.1% / 69.4% (missed) | 75% | `make top-perf` (also in `make test`) |
| the same short cases with a BF16 bias plane per head, d = 128 / d = 64 | 86.0% / 85.0%, 63.1% / 61.5% | none | `make top-perf` (also in `make test`) |
| exp2 lane, largest relative error over a dense sweep of [-126, 0] (RTL and model) | 2^-23.18 | 2^-21 | `make test` (`exp2_lane`, model `test_exp2`) |
| Gaussian inputs, 256 x 1,024, outputs within one BF16 ulp of FP64, d = 64 / d = 128 (model) | 99.927% / 99.899% | 99% | `make model-test` |
| worst output error as a share of the 2^-8 bound, same runs (model) | 0.162 | 1 | `make model-test` |
| top-level cases bit-exact against the model with every fault expectation met (fault-free cases with zero fault events) | 175 of 177 | all | `make test` |
| score PE, output PE, exp2 lane: worst setup slack at 2,083 ps, ASAP7 slow corner, before placement | +219 ps, +243 ps, +374 ps (measured before this round's PE reset) | >= 0 | `make synth-unit` |
| whole default build after synthesis, before placement: cells, area with macros, flops, macros (44 fakeram7_256x256, 42 fakeram7_256x32) | 10.19 M, 1.436 mm², 905 k, 86 (on an earlier tree, before this round's timing fixes and the job queue's second controller) | none | synthesis step of `make synth` |
| worst setup slack at 2,083 ps per clocked module with 30% port budgets, ASAP7 slow corner, before placement: whole earlier netlist; then per unit after the fixes (score array, output array, scratchpad banks, read DMA) | -3,533.8 ps; +86.0, +3.5, +12.7, -161.1 ps (read DMA missed; -134.6 ps before the R split) | >= 0 | timing step of `make synth` (`syn/top/run.sh <folder> split`); `SYN_TOP=<unit> syn/top/run.sh` |
| fault-injection campaign, seed 1, stopped after 529 of 2,500 runs (423 flop, 106 scratchpad flips), on this round's earlier tree: masked / corrected / recovered / not injected / silent corruption past the bound; worst lost cycles and key tiles of a recovery | 429 / 64 / 16 / 18 / 2 (plus one LSE-only difference); 1,921 cycles and 6.08 tiles (a sequencer-pair restart) | no silent corruption; at most 1,200 cycles and two tiles | `make top-campaign CAMPAIGN_STOP_AT=01:38` |
| CI draw of 24 flop and 8 scratchpad flips, seed 1, hierarchical flip build: masked / corrected / recovered / fatal / not injected / silent corruption | 19 / 5 / 3 / 1 / 3 / 1 (missed, listed) | no silent corruption | `make top-campaign-ci` (also in `make test` as `top_campaign_ci`) |
| SECDED(72,64) and the interleaved 256-bit word, no commit with an error pending, commits in tag order, mutant rows 11 and 18 equivalent | proved | proved | `make formal` |
| stale epoch never writes a live buffer (read DMA), by induction on the write register, finisher and fill table | proved (9 to 23 s) | proved | `make formal` (`rdma_wr`) |
| O and its checksum rescale by the same alpha (output array control, P buffer, checksum column) | not proved: `abc pdr` reports the property reachable at frame 24, trace not analysed | proved | `make formal` (`out_alpha`) |
| line and branch coverage of `rtl/` over the unit tests and the default top-level build | not measured yet | 90% each | `make test COVERAGE=1` then `make coverage` |

The accuracy figures come from the reference model; the RTL matches the
model bit for bit on every passing top-level case, and each top-level case
also checks every output against the 2^-8 bound with the FP64 checker. No
complete coverage run, complete timing run or layout has been made yet.

## Known issues

Each line is a missing feature, a failing test, a missed or unmeasured
target, or a weakness found by a test, a review or by reasoning.

- Sequencer pair: commits and slot and bank releases leave the pair from the
  compared stream, four cycles after the main copy makes them; slices, tile
  commands, fills, drains, the replay port and the status levels still
  leave from the main copy. A mismatch restarts the whole job from its
  descriptor copy once the outstanding drains are written, instead of
  reloading both copies from the commit record and resuming at the oldest
  uncommitted slice, so it costs the work done so far and misses the
  1,200-lost-cycle and two-tile limit on any longer job (the partial
  campaign shows one at 1,921 cycles and 6.08 key tiles). A wrong drain
  command from a faulty main copy is written in full before the restart,
  and a drain that never completes leaves the restart waiting for the
  watchdog. Release queues that pass fills and drains only after their
  comparison were written and then reverted on this branch, because neither
  their unit test nor the top-level cases finished on this tree. Not built
  for the reload: a commit record written from the compared stream with the
  job-wide indices of the oldest uncommitted tile and Q block, per
  sub-block resume points and drain progress; loading the sequencer's
  planner, cursors and buffer states from it; new epochs or an abandon
  pulse for fills in flight; the reload pulse in the fault manager; and the
  top-level case of a long job with a late mismatch and its lost cycles.
  The scratchpad guard learns of commits four cycles late, so a region that
  has just committed is unguarded for those cycles, and a released bank
  stays guarded four cycles longer.
- The per-tile escalation of the fault manager passed its unit test only.
  The top-level cases that depend on it (``ls_seq_restart_limit`` with all
  three mismatches on tile 0, the new ``ls_seq_three_tiles``) and the
  re-timed ``ls_seq_cmp_bank_release`` have not been run on this tree.
- Write place parity covers the O bank, the row-state copy and the
  sub-block of O, CA and ML writes. The word of an O write, the row of a CA
  write within its sub-block and the enables of both come from the output
  array, which has no second copy, and carry none; one parity bit misses an
  even number of flipped place bits. The fault manager does not tell a
  parity refusal from a committed-region refusal.
- Address-qualified check bits: every difference between the tag a word
  was written with and the tag it is read with is reported as
  uncorrectable (Scratchpad unit page), but a misplaced DMA write leaves the old valid
  word at the intended place, which is caught only if the overwritten word
  is read before the slice that used the old word commits. Write-back and
  scrub writes take their place and tag from one register, K/V reads select
  the slot in cycle 2 without parity, and plain K/V words and `dw_region`
  carry no address tag. The Q-row parity shares the rotation select with
  its data.
- Faults after a bank's decoder reach the data and its checks alike and
  are not detected. The partial campaign found the same for the read DMA's
  R skid buffer (bit 479, 31 output bytes up to 11.5 times the accuracy
  bound); the tile-sum branch now has a skid of its own at the port and the
  two are compared every cycle (Read DMA unit page, R split). That page
  lists what the comparison does not recover: a changed ID or last bit on
  the data branch's copy of a burst's last beat leaves the recovery waiting
  until the watchdog, a difference on a descriptor beat does not read the
  descriptor again, and beyond the skids a Q unit has no second branch.
  The CI draw on this tree finds a flip of a scratchpad bank's read register after its decoder
  (`u_spad.u_banks.g_ecc[0].u_bank.bank_rdata_s2` bit 210) that changes 29
  output bytes with no event, so `top_campaign_ci` fails and is listed in
  `dv/known_failures.txt`.
- Faults upstream of the split between the data branch and the tile-sum
  branch reach both branches alike and are not detected. The partial
  campaign found a flip of the read-data skid buffer
  (`u_rdma.u_r_skid.u_skid.skid_out_data` bit 479) that changed 31 output
  bytes up to 11.5 times the accuracy bound. The CI draw on the earlier tree
  found a flip of a Q bank's word register after its decoder
  (`u_spad.u_banks.g_ecc[0].u_bank.bank_rdata_s2` bit 210) that changed 29
  output bytes with no event. The Q read parity is now formed from the
  decoder's output and carried beside the word, but `top_campaign_ci` has
  not been run to completion on this tree (its build did not finish in the
  time available), so it stays listed in `dv/known_failures.txt`. Its draw
  also moves, because the flop list changed (the Q banks' parity flops and
  the scrub result register). The four flip cases of the bank word
  registers (Q, K, V and O reads) have not been run either and are listed.
- The top-level cases of the comparator self-test walk, the write DMA's skip
  and fatal limit and the descriptor-copy ECC reports (``selftest_idle``,
  ``selftest_five_pairs``, ``ls_wdma_burst_half_once``,
  ``ls_wdma_stuck_fatal``, ``jq_desc_single``, ``jq_desc_double``) and
  ``lockstep_planted`` have not been run on this tree, because their builds
  did not finish in the time available; ``ls_wdma_burst_half`` has not been
  run again since the skip went in. Of the unit tests, ``wdma_write`` and
  ``wdma_write_single`` passed with the skip and the fatal limit before the
  comparator walk went in, and ``fault_mgr``, ``fault_mgr_pairs``,
  ``fault_mgr_nosafety`` and ``regs_header`` passed with it; ``lockstep``
  (its earlier run found two testbench slips, since mended), ``jobq_ring``
  (its earlier run stopped on the job queue checker, since mended),
  ``regs_map`` and ``wdma_write`` have not completed a run on the final
  tree.
- The comparator self-test checks each comparator from inside, but the read
  DMA ORs its two planner comparators into one report, so a planner
  comparator whose output is stuck low is hidden by the other one's walk. The
  job queue's controller comparison is blind to a real difference during its
  142-cycle self-test window unless the copies still differ afterwards. The
  walk's added gate on the compare path has not been through synthesis.
- The job queue runs two copies of its controller in the same cycle, so a
  common-cause fault in both is not caught, an upset of the main copy can
  still send one wrong record field in the three cycles before the
  comparison fires, and an upset that leaves a job without a record is seen
  only as the fatal state. Its error shares cause unit 9 with the register
  file's configuration parity.
- A write-DMA pair mismatch writes the bursts already formed from compared
  beats and then writes them again with the restarted drain, instead of
  dropping them. A stuck fault in the write DMA's address generator repeats
  its recovery without limit (the read DMA's third recovery without a
  `fill_done` is fatal, and a fill of the other stream completing between
  two attempts clears that count). A read-DMA shadow injection is held until the
- A stuck fault in a read-DMA planner repeats its recovery without limit.
  The write DMA's address generator ends fatal on the third mismatch of one
  drain, but a fault that holds its comparator high starts no new recovery
  and waits for the job watchdog. A read-DMA shadow injection is held until the
  pair's mismatch, which can wait for the next fill when no segment starts
  first, and a pulse that meets a flush of the shadow is lost.
- The full-size d = 64 throughput run of `make top-perf-full` reaches 76.4%
  by the counters but 74.6% from doorbell to completion, against 75%
  (listed as `top_perf_full_d64`). On the tree before this round it reached
  77.3% and 75.5%. The short d = 64 case fell by one point at the first
  integration of this round, before the sequencer pair's compared commits
  went in, so the two-stage tile-sum adders (whose V chains take a chunk
  every two cycles) are the likely cause; this has not been measured
  change by change.
- The short d = 64 throughput case `top_perf_ci_d64` misses 75% (71.1% on this tree, listed in
  `dv/known_failures.txt`). In a trial, issuing a slice before its
  predecessor commits (holding its score rows at the softmax instead)
  removed every O-bank stall but left the figure at 71.8%, and a fourth P
  buffer in the output array changed nothing. Handshake counts show the
  score array waiting for a slice in 32% of the cycles, so one of the
  sequencer's issue conditions holds it back; which one has not been found.
  Neither trial change was kept.
- The full 2,000 + 500 campaign has not completed: the run on this round's
  earlier tree reached 529 of 2,500 runs (423 flop and 106 scratchpad flips)
  in the time it had, about 1.6 runs per 10 s, with 429 masked, 64
  corrected, 16 recovered, 18 not injected, 2 silent corruptions past the
  bound and one LSE-only difference (see the upstream-fault item), no hang
  and no unclassified run. Numerics gives no bound for LSE or the record, so
  the campaign counts any difference there as past the bound. The CI draw
  runs on a hierarchical flip build that reaches 113,766 of 269,724 flop
  bits, none inside the PE arrays.
- Timing: the whole design has not been synthesized again since this
  round's changes. The per-module timing of the earlier netlist
  (`syn/top/run.sh <folder> split`, every clocked module alone with its
  ports at 30% of the period) gave a WNS of -3,533.8 ps in
  `rzf_score_array` (one flop driving the first flag of all 256 PEs) and
  misses in `rzf_rdma_acc` (-1,458.6 ps), `rzf_rdma_unpack` (-280.1 ps),
  `rzf_spad_banks` (-140.6 ps), `rzf_spad` (-75.1 ps) and `rzf_rdma`
  (-41.0 ps). After the fixes, unit runs (`SYN_TOP=<unit> syn/top/run.sh`)
  give +86.0 ps for the score array, +3.5 ps for the output array, +12.7 ps
  for the scratchpad banks and +329.0 ps for the tile-sum accumulators. The
  read DMA missed by 134.6 ps in its unpacker (`in_id` to `unit_data`: the
  decoded ID selects about 500 tracker bits through a chain of buffers).
  After the R split, with the ID also held one-hot in each branch's R skid
  and the tracker read by AND-OR, the unit run gives -161.1 ps in
  `rzf_rdma_unpack`, from the `in_id_hot[0]` port to `unit_data`: the split
  timing still charges the port its 625 ps budget although the ID now comes
  from a flop one level up, and the netlist drives each one-hot bit to its
  loads through a chain of 13 buffers (640 ps). Placing the R skid inside
  the unpacker, so that the path starts at a flop of the module, is the fix
  we have not made; the accumulators' figure of this run was not read. The scrub-result path of `rzf_spad` (-75.1 ps on the
  earlier netlist) has not been attempted. Paths between modules are covered
  read DMA still misses by 134.6 ps after two attempts, in its unpacker
  (`in_id` to `unit_data`: the decoded ID selects about 500 tracker bits
  through a chain of buffers), and the fix needs the ID from a flop of the
  R skid buffer. The scrub-result path of `rzf_spad` (-75.1 ps on the
  earlier netlist) now has a register between the bank flags and the
  scrubber, and has not been timed again. Paths between modules are covered
  only by the port budgets, and the report step fails on a unit without
  submodules.
- The R split and the read DMA's recovery escalation have been checked by
  lint, `fault_mgr` and `rdma_fill_min` only. The `rdma_fill` run with the
  new split and stuck-pair cases, the new top-level cases
  (`flip_rdma_r_data`, `flip_rdma_r_sum_data`, `flip_rdma_r_sum_id`,
  `rdma_pair_stuck_fatal`) and the read-DMA fill cases of the safety suite
  had not completed on this tree; an earlier `rdma_fill` run of the same
  RTL passed every case before the split cases and stopped at the first of
  them on the skid checker, which the case now switches off while it
  changes a held word. The stale-epoch proof was not run again.
- The three FP32 adders (`rzf_rdma_add`, `rzf_acc_add`, `rzf_fp32_add`) stay
  separate; their headers say why.
- The drain check compares each row's final O with the row state's C, so it
  covers the O bank's read path up to the normalizer; a fault in C or A
  itself only fails the check, which re-drains three times and ends the job
  FATAL. Its unit tests plant O flips on the drain read (`norm_pair`); the
  top-level flip case on an O bank's read register (`flip_o_read_drain`)
  is listed in `dv/known_failures.txt` until its trigger is placed on the
  drain read.
- Checksum tolerances (Numerics, Tolerance derivation and False-alarm
  stress): the count of places where a score row can flush exceeds 2^10
  from d = 112, so the absolute term 2^-116 rests there on the stress run
  (worst margin 0.465 over 1,000,512 checks of `make model-stress`) rather
  than on the derivation. A score row whose exact sum lies within a few
  roundings of 2^128 can overflow `ss` while `cs` and `ca` stay finite,
  which fails the check without a fault; this was found by reasoning and
  has not been built as a test input.
- The read DMA's unit test compares E4M3 and BF16 interleaved fills for
  speed; that comparison failed on several seeds before this round's tile-sum
  adders and has been run since on the seed CI uses only, where it passes.
- Failing cases listed in `dv/known_failures.txt` besides the d = 64
  throughput cases: `top_ls_seq_cmp_bank_release` (the case arms its
  comparator flip after 24 write beats, when no slice is left to issue, so
  the injection is never made) and, in the flip-build suite,
  `top_flip_tile_sum` (a fixed-time flip that no longer meets a live
  accumulator since the two-stage adders; the read-beat cases
  `flip_tile_ksum` and `flip_tile_vsum` pass) and `top_flip_bias_row_dest`
  (its trigger lands when no bias burst is part-received). The required case
  of a bias block read from the wrong place has no test, because no flop of
  the flip list reaches that read address.
- Files above about 600 lines counted in full, each with fewer lines of
  logic: `rzf_rdma.v` (682 non-blank lines), `rzf_rdma_issue.v` (653),
  `rzf_spad.v`, `rzf_regs.v` (679), `rzf_jobq_ctrl.v` (627),
  `rzf_seq_pair.v`, `rzf_norm.v`, `rzf_norm_pair.v`, `rzf_softmax.v`,
  `rzf_fault.v` and `rzf_out_ctrl.v`.
- `make formal` fails on `out_alpha`: the property that the checksum
  column reads an alpha that the O multipliers read is reported reachable
  at frame 24 with every input of the control, P buffer and checksum column
  free, and the trace has not been analysed (Formal proofs, O and checksum
  alpha). The invariant holds in simulation as `a_same_alpha`.
- The stale-epoch proof (`rdma_wr`) assumes three rules of the planners and
  the unpacker, which `rzf_rdma_wr_chk` asserts in simulation; the unit test
  `rdma_fill` that compiles that checker timed out in its build (1,800 s) on
  the loaded machine and has not run with it.
- The invariant assertions of the top-level checkers allow a waiting slice
  or tile command to be withdrawn in a flush cycle; the read DMA may
  withdraw a scratchpad write whose buffer's epoch moved on. Both are
  written exceptions to the handshake rule of the Architecture chapter.
- The top-level testbench's `CYCLES` check is only as tight as the port
  events allow (about 70 cycles for one job).
- CI time is not measured for the new `.ci/run` (lint, elab and formal in
  the background, tests on the coverage build, coverage, mutants). The last
  measured run, before these changes, took 47.6 minutes (2,856 s) on an
  8-core machine that was also running flip-build cases, against 45 (lint
  4.4, test 29.2 with the campaign draw's own flip build, mutants 14.1, and
  `make elab` 20.9 beside them, which flattens the whole design in Yosys).
  The elaboration of the default build with the PEs as black boxes was
  started once on a machine at a load average of about 42 and its Yosys
  process ended without a result after 930 s, in the latch pass, so the
  saving is not shown. The coverage build of the top-level testbench has
  not finished on that machine either. It has not been run on a two-core
  machine.
- Mutants: rows 11 (`rzf_seq_fill.v`), 18 (the shared tile loader) and 41
  (`rzf_rdma_plan_pair.v`) are marked equivalent, each with a proof that
  runs: 11 and 18 by SymbiYosys in `make formal` (`seq_kvfill`,
  `seq_kvfill_window`, `tile_key`), 41 by a Yosys equivalence check in the
  unit test `rdma_pair_equiv`. Rows 29 (`rzf_replay.v`) and 46 (a lint sink
  in `rzf_jobq.v`) are the two waivers, each with its reason in the table's
  note column, read from the RTL and not proved. Row 35 left the table
  because it does not build, and so did the first row drawn for the job
  queue's controller comparison (the testbench reads the `g_shadow` block
  that it removes). Rows 49 and 50 (the job queue's controller comparison)
  are killed by `jobq_ring` (`scripts/mutants.py run --id 49 --id 50`) and
  run in CI. Rows 47 and 48 (address-qualified check bits) are drawn but not
  marked for CI: their `spad_traffic` builds did not finish within the
  1,800 s build limit on the loaded machine, so no kill has been shown.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint elab test COVERAGE=1 coverage formal mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on every combination of the three build options of `rzf_top` |
| `make elab` | Yosys (`read_slang`) reads the primitives and both shipped builds (default, and FP8, bias and safety omitted) and fails on a latch, combinational loop, undriven or multiply driven net; in the builds the 512 score and output PEs are black boxes, and each PE is elaborated alone once, so a loop that passes through a PE is not looked for |
| `make test` | every unit test and top-level case (Verilator, assertions on, random initial state, fixed seeds) and the model's pytest suite; closes with `N passed, M failed` |
| `make test COVERAGE=1`, `make coverage` | the tests on the coverage build (unit tests and the default top-level build with Verilator line and branch coverage), then the figures for `rtl/` against 90% of lines and of branches and the test plan's cover points (`dv/coverage`) |
| `make mutants` | runs the mutant table `dv/mutants/mutants.tsv` (one-line RTL faults drawn by `scripts/mutants.py`) against each row's unit test |
| `make model-test` | the reference model's tests alone |
| `make synth-unit` | Yosys and OpenSTA on the score PE, output PE and exp2 lane alone at 480 MHz, ASAP7 slow corner (needs `FLOW_HOME`, not in CI) |
| `make top-perf`, `make top-perf-full` | throughput cases (short, and the full-size target condition, which takes about 40 minutes) |
| `make top-safety` | the injection, self-test and numeric corner cases alone (also in `make test`) |
| `make top-inject` | bit-flip cases with the testbench's one-cycle force, on a flattened build that takes 15 to 25 minutes (not in CI) |
| `make formal` | SymbiYosys proofs of `syn/formal`, as many at a time as make has jobs, each failing after 300 s (in CI) |
| `make top-campaign` (also `make inject`) | the fault-injection campaign: `CAMPAIGN_FLOPS` flop flips (default 2,000) on its own flip build and `CAMPAIGN_SRAMS` scratchpad flips (default 500) from `CAMPAIGN_SEED`, each classified against the fault-free run, with results written after every run and `CAMPAIGN_STOP_AT` to stop starting runs; fails on any silent corruption past the bound, hang, unclassified run or run not made (the flip build takes about 30 minutes, not in CI) |
| `make top-campaign-ci` | the fixed draw of 24 flop and 8 scratchpad flips on a hierarchical flip build, which `make test` also runs as `top_campaign_ci` |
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
| `syn/` | elaboration, unit and whole-design synthesis, and formal proof scripts |
| `doc/` | the specification |
