Commit controller
=================

The commit controller (``rzf_commit``) keeps every issued slice in a queue
indexed by its tag and commits the oldest one once it is complete and no
error is pending. It watches the ``slc`` handshake on the array side of the
replay unit, so it sees exactly what the score array accepted, and it takes
the reports of both arrays in any order. Commits free K/V slots and Q
buffers, and the answers of the write DMA to drains free O banks. A
SECDED-protected commit record keeps what a rollback will need.

The queue also backs the rollback. An entry keeps the whole ``slc`` command
until its slice commits, a flush returns every uncommitted entry to "not
issued", and the replay unit reads the commands back through a read port and
issues them again (see the Replay unit page). ``err_pending`` comes from the
fault manager's ``flt_err_pending``.

The parameter ``RZF_HAS_SAFETY`` (default 1) selects the build. Without the
safety layer there are no score checks, ``flt_flush`` is ignored and a missed
deadline halts commits.

Operation
---------

When the score array takes a slice, the queue entry at its tag records the
whole command (``RZF_CMD_W`` bits), ``slc_entry``, ``slc_tile_end``,
``slc_block_end`` and the deadline, and the entry becomes valid and issued.
Two flags collect the reports. ``oa_done`` without ``oa_done_fail`` sets the
output flag, and with the safety layer ``sa_chk_valid`` without
``sa_chk_fail`` sets the check flag. The slice is complete when both are set
(only the output flag without the safety layer). A failing report sets
nothing, so the slice stays incomplete until the fault manager's rollback
re-runs it, and a report for an entry that is not issued is ignored. The head
of the queue commits in the cycle after it is complete, so commits follow
issue order whatever order the reports come in.

================ ======================================================
cycle            event
================ ======================================================
0                ``oa_done`` with the head's tag
1                entry complete, commit decided, record written
2                ``cmt_valid`` and the releases are seen by the sequencer
3                the sequencer may issue the next slice of the sub-block
4                ``slc_valid`` of that slice
================ ======================================================

A commit of a tile-end slice releases its slot (``cmt_slot_release``), and a
commit of a block-end slice releases its Q buffer (``cmt_q_release``). Since
the slices of a tile are issued together and commit in order, the last one
committing means every slice of the tile has committed.

Every drain the sequencer hands to the normalizer is queued with its bank and
whether it is the last of its block, 32 drains deep. Each ``wr_drain_done``
answers the oldest one, and the answer to the last drain of a block raises
``cmt_bank_release`` with the bank one cycle later. ``cmt_drain_room`` tells
the sequencer not to hand out a drain the queue could not hold, and
``cmt_drains_idle`` tells it that every drain has been written, which it
waits for before ``seq_done``. ``job_start`` empties the queue, because drains
left by an aborted job are never answered.

Flush and re-issue
------------------

Three pointers walk the tags: the head (oldest uncommitted slice), the issue
pointer (next tag expected on ``slc``) and the end (next tag of a new slice
from the sequencer). Normally the issue pointer and the end are equal.

``flt_flush`` (one cycle) clears the issued, output and check flags of every
entry, so no report and no deadline counts for them any more, and moves the
issue pointer back to the head. Valid entries keep their commands. The
replay unit then reads the entry at the issue pointer on the replay port
(``cmt_replay_valid`` is high while that entry is valid and not issued) and
offers it on ``slc``. When the score array takes it, the controller handles
it like any issue: the entry is issued again with the same command, gets a
fresh deadline and the issue pointer moves on. A slice taken in the flush
cycle itself is stored but left not issued. A slice that completes in the
flush cycle still commits, because its writes are done.

Commits continue during a re-issue once ``err_pending`` is low, so the head
can pass re-issued slices while later ones are still going out. The flush
touches neither the drain queue nor the bank releases, and the slot and Q
buffer bookkeeping does not change, because a re-issued slice uses the
buffers it held before. ``cmt_head_valid``, ``cmt_head_slot`` and
``cmt_head_qbuf`` name the oldest uncommitted slice's buffers for the
escalation step that refetches them.

For example, with tags 3 to 7 uncommitted and 5 complete but held by a
pending error, a flush leaves all five valid and not issued with the issue
pointer at 3. The replay issues 3, 4, 5, 6 and 7 again, and tag 5 commits
only after its new reports, after 3 and 4.

Deadline
--------

A slice must complete within ``8 * P + 128 + DEADLINE_MARGIN`` cycles of its
issue, with ``P = max(d/4, 16)``. The eight periods cover a slice that waits
for its operand load and then for each stage ahead of it, and the 128 cycles
cover pipeline depth and missing scratchpad grants, so the fixed part alone
holds with ``DEADLINE_MARGIN = 0``. The budget saturates at ``2^24 - 1``
cycles. Only the head of the queue is checked, because it has the earliest
deadline.

Only issued entries have a deadline. A flushed entry has none until it is
issued again, and then it gets the full budget from the new issue.

With the safety layer a missed deadline pulses ``cmt_timeout`` once for the
fault manager and commits are not halted. No further pulse follows until the
next flush, which starts the rollback that re-runs the late slice. Without
the safety layer ``cmt_timeout`` pulses once and ``cmt_halted`` rises.
Nothing commits after that, the job queue ends the job with the TIMEOUT
status, and the next ``job_start`` clears the queue and ``cmt_halted``.

``job_start`` moves the head and the issue pointer to the end, so entries
left by a job that ended early are dropped. A report arriving after that for
a dropped slice is ignored unless its tag has been issued again.

Commit record
-------------

The record is nine SECDED(72,64) codewords: one per sub-block and one global
word. Every word is decoded in every cycle and written back, corrected or
updated, so a single upset lives for one cycle and pulses
``cmt_rec_corrected``. A double error pulses ``cmt_uncorrectable``, which the
top level sends to the job queue as an uncorrectable error, and halts commits,
because the record could no longer back a rollback. ``job_start`` clears the
record.

=========== =========== ========================================================
word        bits        field
=========== =========== ========================================================
0 to 7      27:0        last committed tile of the sub-block
            29:28       bank its committed state is in
            31:30       block ring entry
            32          the sub-block has committed state
8           3:0         tag of the oldest uncommitted slice
            8:4         uncommitted slices, flushed ones included
            12:9        retained K/V slots
            14:13       retained Q buffers
=========== =========== ========================================================

A slot or Q buffer is retained from the issue of a slice that uses it until
the commit that releases it.

This record is written by the copy's own commits, so after a mismatch of the
sequencer pair nothing says which copy's record is right. The pair's reload
therefore takes its own compared record (Sequencer pair, Reload record).
``rld_pulse`` drops every uncommitted entry and every pending drain, as
``eng_clear`` does, and clears this record, the deadline time base and the
commit outputs. The tags start again from 0, as the sequencer's do. The
fault manager pulses it only after every drain handed out has been
answered, so dropping the drain queue loses no answer.

Ports beyond the contract
-------------------------

======================== ===== ===== =================================================
port                     dir   width meaning
======================== ===== ===== =================================================
``cfg_deadline_margin``  in    32    ``DEADLINE_MARGIN`` register
``err_pending``          in    1     ``flt_err_pending``, no commit
``oa_done_fail``         in    1     with ``oa_done``: a row failed its check
``sa_chk_valid``         in    1     score check report of slice ``sa_chk_tag``
``sa_chk_tag``           in    4     its tag
``sa_chk_fail``          in    1     with ``sa_chk_valid``: a row failed
``flt_flush``            in    1     pulse, uncommitted entries become not issued
``rld_pulse``            in    1     pulse, reload: drop every entry and drain
``slc_*``                in          the ``slc`` handshake and the sequencer's
                                     ``slc_entry``, ``slc_tile_end``, ``slc_block_end``
``drn_valid``,           in          the ``drn`` handshake, its bank and
``drn_ready``, ...                   ``drn_block_last``
``rec_flip``             in    648   bits flipped in the stored record (test only)
``rec_rd_idx``           in    4     record word to read
``rec_rd_data``          out   64    corrected record word, one cycle later
``cmt_valid``            out   1     a slice committed, with ``cmt_tag``,
                                     ``cmt_sub``, ``cmt_entry``, ``cmt_last``,
                                     ``cmt_wrbank``
``cmt_slot_release``     out   1     slot ``cmt_slot`` released
``cmt_q_release``        out   1     Q buffer ``cmt_qbuf`` released
``cmt_bank_release``     out   1     bank ``cmt_bank`` released
``cmt_drain_room``       out   1     room for another drain
``cmt_drains_idle``      out   1     no drain waits for its write response
``cmt_halted``           out   1     commits stopped after a timeout or a lost record
``cmt_uncorrectable``    out   1     pulse, double error in the record
``cmt_rec_corrected``    out   1     pulse, single error in the record corrected
``cmt_head_valid``       out   1     a slice is uncommitted
``cmt_head_slot``        out   2     K/V slot of the oldest uncommitted slice
``cmt_head_qbuf``        out   1     its Q buffer
``cmt_replay_valid``     out   1     the entry at the issue pointer waits for its
                                     re-issue
``cmt_replay_cmd``       out   81    its command
``cmt_replay_entry``     out   2     its ``slc_entry``
``cmt_replay_tile_end``  out   1     its ``slc_tile_end``
``cmt_replay_block_end`` out   1     its ``slc_block_end``
======================== ===== ===== =================================================

The head and replay outputs are read combinationally from the queue flops.
Without the safety layer ``sa_chk_*`` and ``flt_flush`` are unused and the
replay port never offers an entry.

Checker and invariants
----------------------

``rzf_commit_chk`` checks in-order commit of completed slices (both passing
reports with the safety layer, which its parameter ``HAS_SAFETY`` selects),
that slices are issued in tag order and a re-issue carries the stored
command, that the head outputs name the oldest uncommitted slice (with
``HAS_HEAD`` set), that a slot or Q buffer is released by the commit of its
last user, that banks are released on the answer to a block's last drain,
and that a new slice writes an ``O`` region and row-state copy only when no
uncommitted slice reads it and its final ``O`` has been drained. A timeout is
a single-cycle pulse, and without the safety layer it halts commits. The
inputs added for the safety layer default to idle, so a binding that does
not connect them keeps the checks of the plain build. It also carries the
three invariants of the design:

No commit with an error pending
   ``cmt_valid`` never follows a cycle with ``err_pending`` high. The
   immediate form ``f_no_commit_with_error`` was proven by k-induction with
   SymbiYosys (smtbmc with yices, depth 4) on ``rzf_commit`` with the checker
   and unconstrained inputs. The proof set-up is not yet in the repository.

``O`` and its checksum rescale identically
   This needs the output checksum and is written when it lands.

No stale epoch writes a live buffer
   Every scratchpad write of the read DMA lands in a buffer with an open fill
   whose epoch is still the buffer's epoch. The write port does not carry the
   epoch, so a stale beat that arrives while a new fill of the same buffer is
   open cannot be told apart here. This holds only with the read DMA in the
   design, so it is checked at the top level.

The checker watches the main copy of the sequencer pair, whose commits
leave the pair as ``cmt_cmp_valid`` four cycles later or not at all. A
reload (``rld_pulse``) drops every uncommitted slice, and it must also undo
the commits that the pair dropped at its mismatch, because the record does
not show them and the reloaded copies run those slices again. The checker
therefore counts the main copy's commits that have not yet come out as
``cmt_cmp_valid`` and keeps the last 16 of them. At the reload it lets go
of the final ``O`` regions of the last slices among those commits, as it
does for the uncommitted ones. For example, in ``ls_seq_sweep_before_drain``
the mismatch comes three cycles after the main copy commits sub-block 0's
last slice of block 0, the compared commit never leaves, and that slice is
issued again 23 cycles after the reload. Without the undo,
``a_region_owner`` fails at that issue. A binding that connects
``rld_pulse`` must connect ``cmt_cmp_valid`` too. The unit tests connect
neither.

Verification
------------

The ``commit_order`` unit test drives the controller as the sequencer and the
arrays would: up to 16 slices in flight completed in random order with random
error-pending windows, single flips in every record word (corrected, record
read back equal to the committed state the testbench tracks), drains answered
at random with the expected bank releases, a double flip (reported, commits
stop), a deadline miss with ``DEADLINE_MARGIN = 40`` at ``d = 64`` (pulse one
cycle after the computed deadline), a clean second job and a reset in
mid-traffic. The head outputs are compared with the testbench's oldest
uncommitted slice in every cycle.

With the safety layer the test adds: output and score reports in random
order with 8 % failing, each failure followed by a rollback as the fault
manager runs it (error pending, flush, 16 cycles, re-issue of every
uncommitted slice through the replay port, whose contents are compared with
the stored commands); a flush with entries in every state (issued only,
output reported, checked, complete but held, failed) and reports that meet
the flush cycle, after which nothing commits until the re-issue and then
everything commits in order; a slice flushed 20 cycles before its deadline
and re-issued 30 cycles later, which times out exactly at the new deadline,
once, without halting; flushes between drains, which leave the bank releases
alone. The ``commit_order_plain`` test runs the same testbench without the
safety layer, where the deadline miss halts commits as before.
