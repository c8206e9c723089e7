Tile sequencer
==============

The tile sequencer (``rzf_seq``) turns a job into slices, fills and drains.
A planner walks the job loops and writes one record per query block into a
four-entry block ring. Four cursors follow the ring at their own pace: one
asks for Q blocks, one for K/V tiles, one issues slices with their tile
commands, and one hands finished sub-blocks to the normalizer. The ring
entry is freed once the drain cursor has passed it and the other cursors
have moved on.

Every output is a flop and all state, the ring included, is reset, so a
shadow copy fed the same inputs two cycles late produces the same outputs.
The sequencer reads no SRAM.

================= ===================================================================
module            contents
================= ===================================================================
``rzf_seq``       block ring, job end and idle, instances below
``rzf_seq_plan``  descriptor decode and block planner
``rzf_seq_fill``  Q and K/V fill cursors, buffer states and epochs, refetch
``rzf_seq_issue`` slice issue, tile commands, scoreboard, pacing, stall events
``rzf_seq_drain`` drain cursor
================= ===================================================================

Block planning
--------------

At ``job_start`` the planner latches ``d``, ``G``, ``CAUSAL``, ``H_kv``,
``L_q``, ``L_k`` and ``offset`` and derives the slice period
``P = max(d/4, 16)``, the tile count ``NT = ceil(L_k/16)``, the rows per head
in a block ``128/G`` and the last block index ``(L_q - 1) >> (7 - log2 G)``.
It then walks K/V heads and blocks and, one sub-block per cycle, computes for
sub-block ``s`` of block ``b``:

* ``row_pos = b * 128/G + (s mod 8/G) * 16``, an OR of two fields because the
  second is below ``128/G``;
* whether ``row_pos < L_q`` (a sub-block at or beyond ``L_q`` has no slice and
  no drain) and ``rows = min(16, L_q - row_pos)``;
* its active tile count ``n_s``: ``NT`` without the causal mask, and with it
  ``min(NT, floor(k / 16) + 1)``, or 0 when ``k`` is negative, where
  ``k = min(row_pos + 15, L_q - 1) + offset`` is the last key that a row
  below ``L_q`` can see.

The Job loops section ends the prefix at ``row_pos + 15 + offset``. For a
sub-block that straddles ``L_q`` that can add tiles that only rows at or
beyond ``L_q`` see, and the Interface chapter forbids reading them. Such a
tile is fully masked for every row that is written, and a fully masked tile
leaves ``m``, ``l`` and ``O`` of those rows bit for bit unchanged, so we stop
at the last row below ``L_q``. For example, with ``L_q = 37``, ``L_k = 70``
and ``offset = 20``, sub-block 2 (rows 32 to 47) runs tiles 0 to 3, not 0 to
4.

The block's tile count is the largest ``n_s``. A record takes about eleven
cycles to plan, far less than the shortest block takes to run.

The planner also numbers the blocks of the job ``n = 0, 1, 2, ...`` and gives
block ``n`` its drain bank ``D = n mod 3`` and its other bank
``X = (n + 1) mod 3``. Block ``n + 1`` therefore works in ``X_n`` and
``D_(n-1)`` and never touches ``D_n``, which the normalizer drains meanwhile.

Issue order and banks
---------------------

The issue cursor takes a block tile by tile. In tile ``t`` it issues every
sub-block with ``n_s > t``, first those with an even ``n_s`` and then those
with an odd one, each group in sub-block order. Slice ``(t, s)`` writes ``D``
when ``n_s - 1 - t`` is even and ``X`` otherwise, and reads the other bank,
so the last slice of every sub-block lands in ``D``. The two groups move in
opposite directions, and with the even group always first the direction
changes once inside each tile and never at a tile boundary.

For example, block 0 of a causal job with ``offset = 0`` and ``G = 1`` has
``n_s = s + 1``. Tile 0 issues sub-blocks 1, 3, 5, 7 (writing bank 1), then
0, 2, 4, 6 (writing bank 0). Tile 1 issues 1, 3, 5, 7 (bank 0), then 2, 4, 6
(bank 1), and tile 7 issues only sub-block 7, which writes bank 0.

A slice is issued when all of these hold:

* its block's Q fill has been answered and its tile's ``ktile`` and
  ``vtile`` commands have been taken;
* the previous slice of its sub-block, possibly from the previous block, has
  committed;
* its write bank is released: block ``n`` writes ``D`` only once block
  ``n - 3`` has drained, and ``X`` only once block ``n - 2`` has drained;
* fewer than 16 slices are uncommitted, so tags stay unique;
* ``P`` cycles have passed since the previous slice was taken;
* ``job_abort`` is low.

Waiting for the commit of the previous slice covers three rules at once. The
row-state and ``O`` writes of ``(t, s)`` have all landed by ``oa_done``, so
``(t + 1, s)`` cannot read them early, and ``(t + 1, s)`` cannot write the
copy that ``(t, s)`` still needs for a re-run. Because the scoreboard is not
cleared between blocks, the first slice of a block also waits for the last
slice of the same sub-block in the block before, which is the rule that an
``O`` region or row-state copy is written only after every earlier slice that
reads it has committed. The gate costs nothing with eight active sub-blocks
as long as a slice commits within eight periods of its issue. The shortest
turn-around from ``oa_done`` of ``(t, s)`` to ``slc_valid`` of
``(t + 1, s)`` is four cycles.

Fills and tile commands
-----------------------

K/V tiles are numbered ``m`` over the whole job, and tile ``m`` goes to slot
``m mod 4`` and operand set ``m mod 2``. The K/V cursor asks for tile ``m``
once slot ``m mod 4`` is free (every slice of tile ``m - 4`` committed) and
``m`` is at most two ahead of the tile being issued. The Q cursor numbers the
blocks that have slices ``j = 0, 1, ...`` and asks for block ``j`` into Q
buffer ``j mod 2`` once that buffer is free (every slice of block ``j - 2``
committed) and ``j`` is at most one ahead of the issuing block. A block
without slices gets no Q fill. When both cursors are ready in the same cycle
the K/V fill goes first.

Each buffer has a 4-bit epoch. It moves on with every fill of the buffer and
at every ``job_start``, and ``fill_epoch`` carries the new value, which
``buf_epoch_q`` and ``buf_epoch_kv`` show from the next cycle. A
``fill_done`` counts only if its epoch equals the buffer's current one, so an
answer from an abandoned fill is ignored.

The tile commands for tile ``m`` go out together on ``ktile`` and ``vtile``
once tile ``m`` is filled and the first slice of tile ``m - 1`` has been
issued. Slices of tile ``m`` wait until both commands have been taken.

Refetch
-------

In step 4 of a rollback the fault manager can ask for a buffer to be filled
again: ``flt_refetch`` (one cycle) with ``flt_refetch_kind`` (0 Q buffer,
1 K/V slot) and ``flt_refetch_buf``. The fill module remembers the contents
of each buffer's last fill (K/V head, block and tile for a slot, K/V head and
block for a Q buffer), so the refetch needs nothing else from the cursors.

In the cycle the request arrives, the buffer's epoch moves on and the buffer
goes back to filling, so it is not ready and a late answer of the old fill
is ignored. The refetch fill is the next one asked for: the cursors wait
while it is pending, and only a request already on ``fill`` goes out first.
It carries the buffer's new epoch. When its ``fill_done`` arrives with that
epoch, the buffer is full again and ``seq_refetch_done`` pulses one cycle
later. A stale answer in between changes nothing.

Two cases have no fill. A buffer that is free when the request arrives (or
is released by a commit in that cycle) holds nothing a slice needs, so
``seq_refetch_done`` pulses in the next cycle and the epoch stays. A commit
that releases the buffer while the refetch waits ends it the same way,
without asking for the fill if it has not been asked for yet. In a rollback
neither happens, because commits are blocked from step 1 to step 5.

Issue, scoreboards and drains are not affected. Slices do not look at the
slot's state, only tile commands do, which is why the refetch must run while
the replay unit holds the slices. A Q refetch stalls the issue of the block's
slices on its own.

Drains
------

The drain cursor visits the sub-blocks of a block in order and skips those at
or beyond ``L_q``. A sub-block with ``n_s = 0`` is drained at once with
``drn_empty``; any other is drained once its last slice has committed.
``drn_bank`` is the block's ``D``. The commit controller counts the
``wr_drain_done`` answers, and when the last drain of a block is answered it
releases the bank, which advances the sequencer's count of drained blocks.
While ``drn_hold`` is high no new drain command is started, and a command
that is already valid waits for its ``drn_ready`` as usual. The sequencer
pair drives it with ``err_pending``, so no drain starts while a rollback or
a restart is pending.

Job end and idle
----------------

``seq_done`` pulses once every block has been planned, issued and drained,
no slice is uncommitted and every drain has had its ``wr_drain_done``. The
last condition matters because the job queue then only waits for
``wr_idle`` before the completion record, and the write DMA is idle while the
normalizer is still working on a drain. ``seq_idle`` is high when no job is
running, no handshake is pending and no slice is uncommitted (or the commit
controller has halted after a timeout). It is a flop, so it shows these
conditions one cycle late.

``job_abort`` stops the cursors at once, and they stay stopped after it
falls until the next ``job_start`` or ``eng_clear``. A handshake that is
already valid stays valid until it is taken or ``eng_clear`` comes. During
``job_abort`` a fill or drain that waits on ``fill`` or ``drn`` no longer
holds ``seq_idle`` low, because its consumer may not take it before the
clear. For example, a write error closes the write DMA, so the normalizer
keeps every drain in its slots and takes no new one, and the job queue
clears the engine only after ``seq_idle``. The clear drops the waiting fill
or drain. Slices and tile commands on offer and slices issued and not yet
committed still count, so an abort waits for every issued slice to commit.

A fatal fault ends the job through the job queue's error drain, which drops
``job_abort`` without a clear, and nothing may be issued after the fatal
indication. A fill or drain still on offer then holds ``seq_idle`` low
again. A fill that is still out when the next job starts is made stale by
the epoch change. ``eng_clear`` returns everything to its reset state. Tags
continue from job to job.

Checkpoint and reload
---------------------

The sequencer shows where it stands on ``ckp_data`` (174 bits, laid out as
in the Sequencer pair page, Reload record), so that the pair can keep a
compared copy and load both copies from it after a mismatch. The fields
come from flops of the sequencer in every cycle:

* Block ``D`` is the ring entry under the drain cursor, or while the ring is
  empty the block the planner is working on. The "nothing left" bit is set
  when the planner is done and the ring is empty.
* The drain fields are the drain cursor's next sub-block and whether it has
  walked every sub-block of ``D``.
* The issue position is that of the oldest uncommitted slice. The issue
  cursor keeps, per tag, the ring pointer, key tile, tile number and the
  sub-blocks of the tile not yet issued (the picked one included) as they
  were when the slice was issued. With slices in flight the checkpoint shows
  the entry of the oldest tag (the issue tag less the slices in flight). With
  none it shows the cursor itself: inside a tile (mode 1) with its tile and
  remaining sub-blocks, at the start of a block (mode 0), or done (mode 2).
  Because each sub-block has at most one uncommitted slice and commits come
  in issue order, the sub-blocks still to commit in the tile are exactly
  those not issued before the oldest uncommitted slice.
* The buffer fields are each slot's and Q buffer's full flag, epoch and, for
  a Q buffer, owner.

``rld_pulse`` loads the state from ``rld_data``, which has the same layout.
In that cycle every cursor and the planner are set as follows, and the
outputs ``slc_valid``, ``ktile_valid``, ``vtile_valid``, ``drn_valid`` and
``fill_valid`` drop (the fault manager reloads only with the fill port idle
and the replay unit holding the other channels):

* The planner decodes the descriptor again as at ``job_start`` and plans
  from ``D`` with its recorded head, block, first row, drain bank and
  sequence numbers, or goes to its done state when nothing is left.
* The ring starts empty with the drain cursor on ``D`` and the recorded
  drain fields. The issue, Q and K/V cursors wait at the recorded offset
  from ``D`` until the planner has written that entry again. A cursor entry
  is valid when it lies between the drain cursor and the write pointer, so
  a cursor ahead of the write pointer waits.
* While the planner writes the entries up to the issue position again, a
  sub-block is marked finished in every block before it, and in the block
  of the issue position when its last tile lies before the recorded tile,
  or is that tile and the sub-block is not among those still to commit.
* The issue cursor enters its block at the recorded tile with the recorded
  sub-blocks, or enters it from the start, or is done. Its tile number, the
  tile-command number and the K/V cursor's number all take the recorded tile
  number, so the next tile commands are those of the recorded tile. The
  scoreboard, the count of slices in flight, the pacing and the tag are
  cleared, and the count of drained blocks becomes ``D``'s sequence number,
  plus one when every sub-block of ``D`` has been handed out (the fault
  manager has waited for their answers).
* The K/V cursor starts at the recorded tile of the issue block, the Q
  cursor at that block. A slot or Q buffer whose full bit is set stays full
  with its epoch, and the slot is marked retained. Every other buffer
  becomes free and its epoch moves on, so a late answer of an abandoned
  fill is ignored. A cursor that reaches a retained slot, or a Q buffer that
  is full and owned by the block, takes it over without a fill and records
  its contents for a later refetch.
* A refetch in progress is dropped.

``fill_hold`` keeps both cursors from asking for a fill while it is high.
A refetch still goes out. The fault manager holds it during a reload
sequence.

Performance events
------------------

In a cycle where the next slice is known, its period has passed and nothing
is waiting on ``slc``, but it cannot be issued, one stall event is raised by
its first missing condition in this order:

================== ==========================================================
event              cause
================== ==========================================================
``seq_stall_q``    the block's Q fill has not been answered
``seq_stall_kv``   the tile's fill or tile commands are not done
``seq_stall_bank`` scoreboard, bank release or the 16-slice limit
================== ==========================================================

Ports beyond the contract
-------------------------

==================== ===== ===== ===============================================
port                 dir   width meaning
==================== ===== ===== ===============================================
``slc_entry``        out   2     block ring entry of the slice, held with ``slc``
``slc_tile_end``     out   1     last slice of its tile
``slc_block_end``    out   1     last slice of its block
``drn_block_last``   out   1     last drain of its block, held with ``drn``
``cmt_valid``        in    1     a slice committed
``cmt_sub``          in    3     its sub-block
``cmt_entry``        in    2     its ring entry
``cmt_last``         in    1     it was the sub-block's last slice in the block
``cmt_slot_release`` in    1     its slot is free (``cmt_slot``, 2 bits)
``cmt_q_release``    in    1     its Q buffer is free (``cmt_qbuf``, 1 bit)
``cmt_bank_release`` in    1     every drain of a block has been answered
``cmt_drain_room``   in    1     the commit controller can track another drain
``cmt_drains_idle``  in    1     every drain handed out has been written
``cmt_halted``       in    1     commits have stopped after a fault
``drn_hold``         in    1     start no drain command
``seq_stall_kv``     out   1     stall event, see above
``seq_stall_q``      out   1     stall event
``seq_stall_bank``   out   1     stall event
``flt_refetch``      in    1     pulse: fill the buffer again with a new epoch
``flt_refetch_kind`` in    1     0 Q buffer, 1 K/V slot
``flt_refetch_buf``  in    2     Q buffer or slot
``seq_refetch_done`` out   1     pulse: the refetch fill is done
``ckp_data``         out   174   checkpoint, see Checkpoint and reload
``rld_pulse``        in    1     pulse: load the state from ``rld_data``
``rld_data``         in    174   checkpoint to load
``fill_hold``        in    1     the cursors ask for no fill
==================== ===== ===== ===============================================

Corner cases
------------

* A block whose sub-blocks all have empty prefixes issues nothing, gets no Q
  fill and drains every sub-block with ``drn_empty``.
* With ``L_q = 900`` the last block of a head has only sub-block 0. Its 63
  slices each wait for the one before, and the first slice of sub-block 0 in
  the next head's block waits for the last of them.
* ``n_s`` reaches ``2^28`` when ``L_k`` is near ``2^32``, so tile counts are
  29 bits wide.
* Query heads are numbered in 16 bits (``drn_head``), so ``H_kv * G`` must
  stay below 65,536.

Verification
------------

The ``seq_sched`` unit test runs ``rzf_seq`` with ``rzf_commit`` against
behavioural stand-ins for the arrays (fixed 90-cycle completion), the read DMA
(answers in any order after 20 to 260 cycles, with stale answers mixed in)
and the normalizer and write DMA (answers in order after random delays). The
testbench builds the expected slice, fill and drain streams from the rules
above and checks every field, the release and ownership rules and the
commit-before-issue rule, and that a K/V fill is never asked more than two
tiles ahead. Jobs cover every ``d``, causal offsets 0, 37, -16 and -128 with
ragged tails and ``G`` of 1 and 2, the straddling sub-block of the example
above, ``G`` of 1, 2, 4 and 8, a single active sub-block, 63 and 64 tiles over
three blocks, ``L_q = 900, L_k = 1000`` over two heads and a reset in mid-job. With ideal
neighbours the measured issue interval is exactly ``P`` (16 at ``d = 64``, 32
at ``d = 128``) over 384 slices across sub-block, tile and block boundaries.
``rzf_seq_chk`` is bound into the sequencer during the test.

Two jobs (one causal with ``G = 2``) are aborted in mid-job with a 400-cycle
array latency. The normalizer stand-in stops taking drains first and the
read DMA stand-in then stops taking fills, so that a drain and a fill wait
on offer with slices in flight.
The testbench counts the slices issued and not committed. ``seq_idle`` must
stay low while any of them is uncommitted, rise within four cycles of the
last commit with the fill and drain still offered, fall while ``job_abort``
is lowered for a few cycles and rise again when it returns. After
``eng_clear`` nothing may be offered, and a full job follows.

One job holds ``drn_hold`` high in a random 70% of its cycles, and the
testbench checks that no drain command starts in the cycle after a held one
and that every drain still comes in order. With the hold taken out of the
sequencer (a planted error in a copy of the RTL) this check fails.

Two jobs add refetches, 16 over two K/V heads and 8 with the causal mask and
``G = 2``, of a slot still used by a slice or a Q buffer of an uncommitted
slice, taken when no fill request waits. As in a rollback, slices are held
(``slc_ready`` low) from the request to the done pulse, while tile commands
are not, so a tile command for the refilling slot would show. The testbench
checks that the next fill asked for is the refetch with the contents of the
buffer's last fill and the old epoch plus one, that the buffer's epoch has
moved on a cycle after the request, that a late answer with the old epoch
(injected in the request cycle) fills nothing, and that ``seq_refetch_done``
comes exactly two cycles after the refetch fill is answered, and never
otherwise. With the test's seed, 4 of the 24 refetches are ended by a commit
that releases the buffer (the stand-in lets slices already in the arrays
commit during a refetch, which a rollback would not), and a fill request
already on offer goes out ahead of the refetch. A refetch of a free slot
between jobs gets its done pulse without a fill.
