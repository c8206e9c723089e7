Commit controller
=================

The commit controller (``rzf_commit``) keeps every issued slice in a queue
indexed by its tag and commits the oldest one once it is complete and no
error is pending. It watches the ``slc`` handshake itself, so it sees exactly
what the score array accepted, and it takes ``oa_done`` from the output array
in any order. Commits free K/V slots and Q buffers, and the answers of the
write DMA to drains free O banks. A SECDED-protected commit record keeps what
a rollback will need.

Until the safety layer lands the only check is the completion deadline, and
``err_pending`` is tied low at the top level. The input and the rule stay in
place for the fault manager.

Operation
---------

When the score array takes a slice, the queue entry at its tag records the
sub-block, ring entry, tile, slot, Q buffer, write bank, the ``last``,
tile-end and block-end flags, and the deadline. ``oa_done`` marks the entry
complete. The head of the queue commits in the cycle after it is complete, so
commits follow issue order whatever order the completions come in.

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

Deadline
--------

A slice must complete within ``8 * P + 128 + DEADLINE_MARGIN`` cycles of its
issue, with ``P = max(d/4, 16)``. The eight periods cover a slice that waits
for its operand load and then for each stage ahead of it, and the 128 cycles
cover pipeline depth and missing scratchpad grants, so the fixed part alone
holds with ``DEADLINE_MARGIN = 0``. The budget saturates at ``2^24 - 1``
cycles. Only the head of the queue is checked, because it has the earliest
deadline.

When the head misses its deadline, ``cmt_timeout`` pulses once and
``cmt_halted`` rises. Nothing commits after that. The job queue ends the job
with the TIMEOUT status, and the next ``job_start`` clears the queue and
``cmt_halted``. An ``oa_done`` arriving after that for a dropped slice is
ignored unless its tag has been issued again.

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
            8:4         slices in flight
            12:9        retained K/V slots
            14:13       retained Q buffers
=========== =========== ========================================================

A slot or Q buffer is retained from the issue of a slice that uses it until
the commit that releases it.

Ports beyond the contract
-------------------------

======================= ===== ===== =================================================
port                    dir   width meaning
======================= ===== ===== =================================================
``cfg_deadline_margin`` in    32    ``DEADLINE_MARGIN`` register
``err_pending``         in    1     an error is pending, no commit
``slc_*``               in          the ``slc`` handshake and the sequencer's
                                    ``slc_entry``, ``slc_tile_end``, ``slc_block_end``
``drn_valid``,          in          the ``drn`` handshake, its bank and
``drn_ready``, ...                  ``drn_block_last``
``rec_flip``            in    648   bits flipped in the stored record (test only)
``rec_rd_idx``          in    4     record word to read
``rec_rd_data``         out   64    corrected record word, one cycle later
``cmt_valid``           out   1     a slice committed, with ``cmt_tag``,
                                    ``cmt_sub``, ``cmt_entry``, ``cmt_last``,
                                    ``cmt_wrbank``
``cmt_slot_release``    out   1     slot ``cmt_slot`` released
``cmt_q_release``       out   1     Q buffer ``cmt_qbuf`` released
``cmt_bank_release``    out   1     bank ``cmt_bank`` released
``cmt_drain_room``      out   1     room for another drain
``cmt_drains_idle``     out   1     no drain waits for its write response
``cmt_halted``          out   1     commits stopped after a timeout or a lost record
``cmt_uncorrectable``   out   1     pulse, double error in the record
``cmt_rec_corrected``   out   1     pulse, single error in the record corrected
======================= ===== ===== =================================================

Checker and invariants
----------------------

``rzf_commit_chk`` checks in-order commit of completed slices, that a slot or
Q buffer is released by the commit of its last user, that banks are released
on the answer to a block's last drain, and that a slice writes an ``O``
region and row-state copy only when no uncommitted slice reads it and its
final ``O`` has been drained. It also carries the three invariants of the
design:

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

Verification
------------

The ``commit_order`` unit test drives the controller as the sequencer and the
arrays would: up to 16 slices in flight completed in random order with random
error-pending windows, single flips in every record word (corrected, record
read back equal to the committed state the testbench tracks), drains answered
at random with the expected bank releases, a double flip (reported, commits
stop), a deadline miss with ``DEADLINE_MARGIN = 40`` at ``d = 64`` (pulse one
cycle after the computed deadline), a clean second job and a reset in
mid-traffic.
