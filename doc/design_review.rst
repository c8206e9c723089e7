Design review
=============

The plan was reviewed before design work started, by reviewers who had only
the requirements and the plan, and a second time later from the plan alone.
Each row below is a fault that a reviewer showed with a concrete case, the
fix now in the specification, and the test or run that covers it. Rows
whose test does not exist yet are listed in the README's known issues.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Gaussian Q, K, V at d = 64 and 128 with 1,024 keys: with P rounded to
       BF16 only about 81% of outputs land within one BF16 ulp of FP64. Also
       d = 64, q = (1, 1, 0, ..), k1 = 0, k2 = (-5.5, -2^-6, 0, ..), v1 = 0,
       v2 = 1: p2 = 0.50185 rounds to 0.5 and the output misses the bound
       (0.00212 against 0.00131).
     - high
     - P reaches the output array as P16 (16 significant bits); the output
       PE's product of BF16 V and P16 is exact, and l sums the same P16
       values (Numerics, Softmax and Output PE).
     - model tests on Gaussian inputs at d = 64 and 128 and the directed
       case; top-level cases for both
   * - 2
     - A score PE that adds four products into one FP32 sum every cycle needs
       about 3.5 ns at the slow corner, against 2.08 ns.
     - high
     - Two interleaved partial sums per score PE, added at slice end; the
       output PE alternates two columns. The order is part of the bit-exact
       definition (Numerics, Score PE).
     - ``make synth-unit`` (PE alone at 480 MHz); PE unit tests bit-exact
       against the model
   * - 3
     - A sub-block with an empty causal prefix (L_q = 256, L_k = 128,
       offset -128; or offset <= -16 for sub-block 0) issues no slice, so its
       drain waits forever or drains stale state of an earlier job.
     - high
     - Empty-prefix sub-blocks are ready to drain at block start and are
       written as fully masked without reading; every first slice starts
       from constants and reads nothing.
     - top-level cases with offsets -16 and -128, run after a job that left
       NaN in the O banks; sequencer unit test
   * - 4
     - 63 tiles: with tile-parity banks, the last tile of block b and tile 0
       of block b+1 both write the even bank while it is drained; a toggle
       per sub-block pays the bank handover every slice; the drain needs far
       more than one tile.
     - high
     - Three O banks rotating across blocks; every sub-block's last tile
       lands in the block's drain bank, chosen through the parity of its
       tile count; slices grouped by bank direction; a bank is written only
       after release.
     - sequencer unit test (odd and even tile counts, back-to-back blocks);
       top-level cases; throughput runs
   * - 5
     - Row state in one-port banks: at d = 64 the softmax of (t+1, 0) reads
       the bank that (t, 6) and (t, 7) still write, for 23 to 40 cycles of a
       128-cycle tile.
     - medium
     - Row state in a SECDED-protected register file with three copies
       rotating with the O banks.
     - throughput run at d = 64
   * - 6
     - One E4M3 NaN makes every row's checksum NaN and a fault-free job goes
       fatal; a flipped exponent can make a NaN that passes; V = 2^-110 with
       a key 21 binades up flushes products but not the checksum.
     - high
     - Non-finite flags per Q row and K/V tile; comparison skipped where
       inputs are flagged or the tolerance is not finite; failure where only
       the difference is not finite; tolerances rounded up with an absolute
       term (Numerics, Non-finite values).
     - top-level NaN, infinity and underflow cases (``nan_inputs``,
       ``inf_inputs``, ``underflow_v``, ``nan_inf_qkv``,
       ``inf_q_causal_ragged``, ``underflow_v_d128``) with zero fault events;
       the exponent-flip injection waits for the injection campaign
   * - 7
     - A flip in the main sequencer's bank bit at a commit writes a wrong
       commit record before the comparator fires; a flip in per-job state
       re-appears on every re-run until fatal.
     - high
     - Commit-record updates are taken from compared outputs and the old
       entry is kept until the comparison passes; on a mismatch both copies
       reload from the record, the protected descriptor and recomputed
       constants.
     - proof of no commit with an error pending (``make formal``); the
       sequencer pair passes ``seq_done``, commits, releases, fills and
       drains only from the compared stream, and writes its reload record
       from the compared checkpoint; a mismatch reloads both copies from
       that record and resumes at the oldest uncommitted slice, with a
       whole-job restart left for the cases the record cannot back
       (Architecture, Sequencer pair); unit test ``seq_reload``, top-level
       cases ``ls_seq_*``, ``ls_seq_reload_long`` (the lost cycles of a late
       mismatch in a long job) and ``ls_seq_cmp_bank_release``
   * - 8
     - FP8 job: a flip in the converter's output register turns 0.5 into
       2^127 in both the data and the tile sums, so the checksum passes.
     - high
     - Two converter copies from the checked raw word, one for data and one
       for the tile-checksum branch; checksum accumulators duplicated and
       compared.
     - ``rdma_fill`` (a forced difference between the two branches
       refetches the tile); the converter-flip injection on an E4M3 job is not
       written yet, because the converter's output register is not in the
       flip list
   * - 9
     - A double-bit error in committed O or row state, or in a drain bank,
       cannot be recovered: a block restart costs 8,000 to 16,000 cycles.
     - high
     - Codewords interleaved so adjacent upsets of up to four cells are
       correctable; a remaining double-bit error there ends the job with the
       UNCORRECTABLE status, the one detected error rollback does not
       recover.
     - SECDED unit tests (adjacent 2- to 4-bit upsets); scratchpad unit test;
       SECDED and interleaved-word proofs (``make formal``); top-level case
       ``inj_spad_double_o``
   * - 10
     - K/V operand registers and tile-checksum accumulators survive a re-run,
       so one flip fails the re-run too and escalates to a refetch of up to
       1,300 cycles.
     - medium
     - Operand registers reloaded from their slots on every re-run;
       accumulators duplicated; a second failure refetches only the failing
       tile, ahead of queued prefetch.
     - ``replay`` unit test (tile commands sent again before every re-run,
       so the operand registers reload); ``rdma_fill`` (duplicated sums);
       the lost-cycle figures wait for the injection campaign

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 11
     - L_q = 900, L_k = 1,000, no causal mask: a block with only sub-block 0
       active is followed by the next head's first block, whose softmax
       overwrites sub-block 0's m and l in the copy that the previous block's
       last slice still needs for a re-run; the re-run then commits wrong
       output.
     - high
     - The commit rule extends across blocks: an O bank or row-state copy is
       written only after every earlier slice that reads it has committed
       (Architecture, Commit and rollback).
     - sequencer unit test and top-level case with these sizes
   * - 12
     - A flip of the main copy's row-state write index sends sub-block 5's m
       and l over sub-block 1's committed state with valid check bits;
       rollback never re-runs sub-block 1, and the output is silently wrong.
     - high
     - O and row-state writes only with compared addresses and enables,
       protected up to the storage, and refused for committed regions
       (Architecture, Safety layer).
     - the scratchpad's guard refuses writes into committed regions, and
       the place of every O, ML and CA write carries parity from the softmax
       pair's comparator tap to the bank port (``spad_traffic`` unit test
       with misdirected and flipped writes); top-level cases
       ``misdirect_ml_write`` and ``misdirect_o_write`` move the write index
       of one ML or O write of sub-block 5 to sub-block 1 after ``(t, 1)``
       has committed into that bank
   * - 13
     - A flip in the Q address selects another sub-block's word; the score
       PEs and both checksum columns see the same wrong Q, so the check
       passes. A wrong row index in a Q fill, or a misplaced bias block, is
       equally invisible.
     - high
     - The intended word address is folded into the check bits of Q and
       bias words and checked at the point of use; DMA tracker destinations
       carry parity (Architecture, Safety layer).
     - address-qualified check bits on Q and bias words and read-tracker
       parity (``spad_traffic``, ``prim_ecc_bank`` and ``rdma_fill`` unit
       tests); the tag of a DMA write comes from its own copy of the
       intended place and a read is checked against its pipeline address;
       flip-build cases ``flip_q_address``, ``flip_bias_write_addr``,
       ``flip_bias_row_dest`` and ``flip_bias_read_addr`` pass
       (``make top-inject-hier``)
   * - 14
     - A checksum failure reloads every lockstep pair, including the write
       DMA in the middle of a burst; restarting the drain at row 0 writes
       rows to the wrong addresses, and a half-requested K/V fill is never
       completed.
     - high
     - Rollback reloads only the sequencer pair and the pair that
       mismatched; a DMA or normalizer reload abandons incomplete fills
       (new epoch) and restarts the drain of the sub-block; AW is issued only
       with the whole burst buffered, so bursts are atomic and a restarted
       drain rewrites the same bytes (Architecture, Safety layer).
     - ``norm_pair`` and ``wdma_write`` unit tests (re-drain after a
       mismatch, dropped partial burst, and re-drain after a drain check
       failed on an O word flipped on the drain read); top-level cases
       ``inj_last_tile_norm`` and ``inj_drain_score_check``;
       ``ls_rdma_fill_half`` and ``ls_wdma_burst_half`` for the DMA pairs;
       ``flip_o_read_drain`` (a flip of an O bank's read register after its
       decoder during the last drain) is written but has not run, see the
       known failures
   * - 15
     - 16,384 keys at d = 128 with a running output checksum: the rigorous
       bound grows by a few roundings per tile and ends four times above the
       permitted output error, so a late accumulator flip passes.
     - high
     - After every passing check the row's C and A restart from the observed
       sums of the committed O, so the tolerance covers one slice
       (Numerics, Output checksum).
     - ``flip_long_late_acc`` (16,384 keys, d = 128, an output-accumulator
       flip 64 slices before the end, caught by the output check)

Later findings
--------------

These rows come from the partial injection campaign, from the list of known
issues, from reasoning about the sequencer pair's restart, from top-level
cases that failed and from the false-alarm stress, rather than from a
review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 16
     - A long job meets three unrelated sequencer-pair upsets on three
       different tiles; counted per job, the third ends it FATAL although
       each was recovered. Counted per job, a tile that keeps failing
       through restarts also escapes the limit of three failures per tile.
     - medium
     - Escalation counts the failures of the oldest uncommitted tile,
       named by its job-wide index from the compared slot releases, whatever
       their source; a restart counts like a rollback and the count lives
       through it (Architecture, Fault manager).
     - ``fault_mgr`` unit test (three tiles recovered, one tile across
       restarts fatal, mixed sources on one tile); top-level cases
       ``ls_seq_three_tiles`` and ``ls_seq_restart_limit``
   * - 17
     - A flip of the read DMA's R skid (data bit 479) while it holds a K
       beat reaches the written tile and the tile sum alike, so no check
       sees it and 31 output bytes end up to 11.5 times the accuracy bound.
       A flip of the beat's ID, last or response bits steers it to another
       tracker in both branches.
     - high
     - The checksum branch registers the R beats at the port in a skid of
       its own, and the two skids are compared every cycle; a difference
       abandons and fetches again every fill in progress (Read DMA page, R
       split).
     - ``rdma_fill`` (an ID changed in either skid, a data bit flipped in
       the data skid); flip-build cases ``flip_rdma_r_data``,
       ``flip_rdma_r_sum_data`` and ``flip_rdma_r_sum_id``
   * - 18
     - A stuck fault in a read-DMA planner pair mismatches on every attempt,
       and the abandon-and-replan recovery repeats until the job watchdog
       fires.
     - medium
     - The third recovery that finds the same fill open is fatal
       (``rd_rec_fatal``, class 10 from unit 2 in ``FAULT_CAUSE``), and the
       count belongs to the fill, so fills of the other stream completing
       in between do not clear it. After it the read DMA stops until
       ``eng_clear`` and reports no further mismatch, so the job drains and
       ends with its record (Architecture, Fault manager).
     - ``rdma_fill`` (shadow input held inverted until the engine reset),
       ``rdma_fill_rec_fatal`` (a Q fill failing every attempt while K/V
       tiles complete) and ``fault_mgr`` unit tests; top-level flip-build
       case ``rdma_pair_stuck_fatal``
   * - 19
     - The CI campaign draw flips bit 210 of the word register of Q buffer 0
       bank 0 (``u_spad.u_banks.g_ecc[0].u_bank.bank_rdata_s2``) after its
       decoder; 29 output bytes change with no event, because ``q_rd_par``
       was formed from that register.
     - high
     - Each Q bank forms the parity from the decoder's output in the
       decoder's cycle and registers it beside the word, up to the score
       array's PE rows; K, V and ``O`` words after the decoder are left to
       the score and output checks (Architecture, Operand and configuration
       parity).
     - ``prim_ecc_bank`` (read parity of every read); ``top_campaign_ci``;
       flip-build cases ``flip_q_bank_word``, ``flip_k_bank_word``,
       ``flip_v_bank_word`` and ``flip_o_bank_word``
   * - 20
     - A Q or bias word read with a tag three or five bits away from the one
       it was written with could match a stored column and be corrected into
       a wrong word with a corrected-error report, and six or more differing
       bits could cancel.
     - medium
     - Even-weight tag columns, different in each codeword, with every tag
       difference non-zero in at least three codewords (Scratchpad unit page,
       Address-qualified check bits).
     - ``prim_ecc256`` (every ordered pair of the 2,048 tags, and every
       difference with one stored flip); ``spad_traffic`` reads with three,
       five and eight address bits changed
   * - 21
     - FP32 rows of d = 128 at a page start (8 KiB per drain, two 64-beat
       bursts): a write-DMA address-generator mismatch while the first burst
       is half sent on ``W`` restarts the drain from row 0, and the rows of
       the first burst are written a second time, so a reader of the output
       may see a row rewritten after the job reported it.
     - medium
     - The buffer counts the drain's bus beats that closed bursts hold and
       skips them when the drain is presented again behind its drop mark;
       ``AW`` still waits for the whole burst (Write DMA, Skip).
     - ``wdma_write`` (every byte written once in every drop and fault job,
       two-burst fault jobs, beats skipped); top-level case
       ``ls_wdma_burst_half_once`` (``write_once``)
   * - 22
     - A stuck-at-1 address bit in the write DMA's main address generator
       makes every presentation of the drain mismatch; each recovery only
       counts an event, and the job runs until the watchdog or forever.
     - medium
     - The third address-generator mismatch on one drain raises
       ``wr_redrain_fatal``, fatal with class 10 from unit 3 in
       ``FAULT_CAUSE`` (Architecture, Fault manager).
     - ``wdma_write`` (three flips on one drain, one ``wr_redrain_fatal``);
       ``fault_mgr``; top-level case ``ls_wdma_stuck_fatal``
   * - 23
     - A single-bit upset of the job queue's running descriptor copy is
       corrected but counted nowhere, and a double-bit upset ends the job
       ``UNCORRECTABLE`` with no ``FAULT_STATUS`` bit, no event and no
       ``FAULT_ECC_ADDR``.
     - low
     - Both reports reach the fault manager: corrected counts, logs as
       region 4 and raises class 1; uncorrectable sets
       ``FAULT_STATUS.UNCORRECTABLE``, logs and raises class 7 (Interface,
       Faults and safety).
     - ``jobq_ring`` (one pulse each, codeword); ``regs_header``; top-level
       cases ``jq_desc_single`` and ``jq_desc_double``
   * - 24
     - The self-test forced only the final OR of a comparator, so an XOR or
       group OR stuck at 0 (for example the softmax pair's bit 300) passed
       the self-test and hid every later difference on that input.
     - high
     - The self-test walks a difference through every XOR and every OR node
       of each tree, checks every group flop and the output, and reports per
       comparator in ``SELFTEST``; the job queue's controller comparator is
       included (Architecture, Lockstep pairs).
     - ``lockstep`` and ``lockstep_planted`` (five deliberate test bugs on
       copies of the comparator, each reported at every width);
       ``fault_mgr``, ``fault_mgr_pairs``, ``jobq_ring``, ``regs_map``;
       top-level cases ``selftest_idle`` and ``selftest_five_pairs``
   * - 25
     - A fatal end with no slice outstanding leaves the sequencer idle under
       ``job_abort``. When the job queue drops ``job_abort`` to write the
       record, without an ``eng_clear``, the tile-command cursor offers
       tiles again with no job running.
     - medium
     - The sequencer keeps its cursors stopped from ``job_abort`` until the
       next ``job_start`` or ``eng_clear`` (Tile sequencer page, Job end and
       idle).
     - top-level cases ``esc_sum_seq_sum_fatal`` and
       ``rdma_pair_stuck_fatal``
   * - 26
     - A stuck read-DMA planner pair keeps mismatching after
       ``rd_rec_fatal``, because its shadow ignores the halt, so a class 4
       event comes every 24 cycles, the read DMA never goes idle and no
       completion record is written.
     - medium
     - After ``rd_rec_fatal`` the read DMA halts and masks its pair
       mismatch, tracker parity and R split reports until four cycles after
       ``eng_clear`` (DMA pairs page).
     - ``rdma_fill`` (stuck planner pair); top-level flip-build case
       ``rdma_pair_stuck_fatal``
   * - 27
     - The release queues' count and verdict flops carry no check, so one
       upset can offer a fill or drain before its comparison, or lose or
       repeat one. A head that fails its parity while offered is withdrawn
       without a handshake.
     - medium
     - Parity over the count and verdict flops, a held flag in two copies
       and a protected copy of the offered head, so an offer stays up,
       unchanged, until it is taken, and any single flip of the queue's
       state raises ``rel_error`` in its own cycle (Sequencer pair page,
       Release queues).
     - ``ls_release_flips`` (planted flips of every queue flop);
       ``seq_reload``; top-level cases ``flip_seq_release_fill_verdict``,
       ``flip_seq_release_drain_verdict``,
       ``flip_seq_release_drain_ready`` and
       ``flip_seq_release_fill_ready`` (the last listed, because its state
       was never reached)
   * - 28
     - A fault-free score row whose exact sum lies within a few roundings of
       ``2^128`` makes ``ss`` overflow while ``cs`` and ``ca`` stay finite,
       and the score check fails without a fault. Three such slices on one
       tile end a healthy job FATAL. The output check has the same weakness.
     - high
     - An infinite ``ss`` or ``So`` under a finite tolerance is compared as
       the largest finite FP32 value of its sign (Numerics, Score checksum
       and Output checksum).
     - ``make model-stress`` (``straddle``); model tests
       ``test_straddle_row``, ``test_straddle_family`` and
       ``test_output_straddle_family``; top-level cases
       ``score_sum_straddle`` and ``score_sum_straddle_neg_bias``
   * - 29
     - A key sum whose adds flush a non-zero result to zero loses up to
       ``2^-126`` before the checksum column multiplies it by ``q``, so with
       ``q`` near ``2^120`` the score check fails without a fault.
     - high
     - Such an add sets the tile's flush flag, which skips the score check
       (K tile) or the output check (V tile) like the non-finite flags
       (Numerics, Tile checksums).
     - ``make model-stress`` (``ksum_flush``, ``vsum_flush``); model test
       ``test_ksum_flush_row``; top-level case ``score_ksum_flush``
   * - 30
     - A flip of a tile-sum accumulator (``ksum`` or ``kabs`` of copy A or
       B) soon after its tile is planned sits in the set through the read
       latency and is found only when the finisher compares the copies at
       the end of the pass. The refetch then starts up to about 300 cycles
       after the flip, and the sequencer may wait for the tile, so the
       recovery reaches back further than the refetch itself.
     - medium
     - The set is cleared again while the first unit of the pass waits at
       the accumulators, so an upset before the first unit is wiped (Read
       DMA, Tile sums). A flip after the first unit is still refetched at
       the end of the pass.
     - ``rdma_fill``; top-level cases ``flip_tile_ksum_read_wait`` and
       ``flip_tile_kabs_read_wait`` (both refetch without the fix),
       ``flip_tile_kabs_unit`` and ``flip_tile_ksum``
   * - 31
     - A flip of the sequencer pair's input delay line in its ``rec_flip``
       field (``u_in_delay.delay_stage[0]`` bit 528 after the 20th slice of
       a 64 x 256 job) flips one bit of a shadow commit-record word for a
       cycle. The shadow's SECDED corrects it and pulses
       ``cmt_rec_corrected``, the main copy does not, and the comparator
       starts a reload for a copy that has already repaired itself. A
       single-bit upset of either copy's own record words does the same.
     - medium
     - A corrected record word is reported by the pair but no longer
       compared. An uncorrectable word still differs on
       ``cmt_uncorrectable`` and is still compared.
     - ``seq_pair``, ``seq_reload``; top-level case
       ``flip_seq_in_delay_rec`` (fails without the fix)
   * - 32
     - The last or ID bit of a K burst's last beat changed on the data
       branch's R skid. The two branches' comparison raises a class 6
       event, but the data branch has already ended the burst (or ended
       another ID's), and the recovery waits for a burst that will not
       come until the job watchdog ends the job. The same flip on the
       descriptor's last beat leaves the descriptor unread.
     - high
     - None on this tree. The fill should be abandoned and the burst
       counted off by the other branch's copy, and a descriptor beat
       difference should read the descriptor again. A ``last`` difference
       alone does not say which copy is right, so the fix needs a beat count
       per ID from the request.
     - flip-build cases ``flip_hole_r_last_k``, ``flip_hole_r_id_k`` and
       ``flip_hole_r_last_descriptor`` (all listed as failing)
   * - 33
     - A flip of the score array's bias-pair register in the cycle a bias
       read is granted. The register forms both the RAM address and the
       expected address tag, so the wrong bias pair is read with a matching
       tag and the job completes with status OK and 156 wrong output bytes.
     - high
     - None on this tree. The expected tag should come from the compared
       command, not from the register that forms the address.
     - flip-build case ``flip_hole_bias_pair`` (listed as failing)
   * - 34
     - A flip of the output check's CA write row during a CA write puts a
       row's checksum state into the wrong row. The next read reports an
       uncorrectable word and an output check failure, twice, and the job
       ends on the watchdog instead of recovering.
     - high
     - None on this tree. The row should be checked at the bank port
       against a count started by the compared command, because the place
       parity covers the bank and sub-block of a CA write but not its row.
     - flip-build case ``flip_hole_ca_write_row`` (listed as failing)
