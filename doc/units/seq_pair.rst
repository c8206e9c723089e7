Sequencer pair
==============

The sequencer pair (``rzf_seq_pair``) runs the tile sequencer and its commit
controller in delayed lockstep. Each copy is one ``rzf_seq`` and one
``rzf_commit``, wired to each other as in the top level: the commit
controller's ``cmt_*`` outputs drive the sequencer, and the sequencer's
``drn_valid``, ``drn_bank`` and ``drn_block_last`` drive the commit
controller's drain queue. Each copy's ``err_pending`` also drives its
sequencer's ``drn_hold``, so no drain starts while an error is pending, and
``flt_fill_hold`` drives both holds of each sequencer, so no fill or drain
starts during the self-test (see Self-test). The
main copy drives the outputs of the pair. The compared commits and releases
are taken from its delayed outputs after the comparison, and its fill
requests and drain commands pass through two release queues
(``rzf_ls_release``) that let each one go only after its comparison. The
shadow copy sees every input of the pair ``RZF_LS_DELAY`` (2) cycles late and
drives nothing. The main copy's outputs are delayed by the same two cycles
and compared with the shadow's in one ``rzf_ls_cmp``, as in the other pairs
of the Lockstep pairs page.

The sequencer reads no SRAM and the commit record is held in flops inside
each commit controller, so the shadow needs no read data of its own.

=================== ============================================================
instance            contents
=================== ============================================================
``u_main_seq``      main sequencer
``u_main_commit``   main commit controller
``u_shadow_seq``    shadow sequencer, reset ``RZF_LS_DELAY`` edges late
``u_shadow_commit`` shadow commit controller, same reset
``u_in_delay``      input delay line, 2137 bits
``u_out_delay``     output delay line, 625 bits
``u_cmp``           comparator, 625 bits in ten groups
``u_done_delay``    ``seq_done`` of the main copy, four cycles
``u_act_delay``     commit and bank-release fields of the delayed outputs, two
                    more cycles (21 bits)
``u_fill_release``  release queue of the fill requests, five entries of 84 bits
``u_drn_release``   release queue of the drain commands, five entries of 60
                    bits
``u_ckp_delay``     checkpoint field of the delayed outputs, two more cycles
                    (174 bits)
``u_record``        reload record, three SECDED(72,64) words
=================== ============================================================

Ports
-----

The pair has the ports of both units less the ones they drive in each other,
with the sequencer's slice and tile-command ports renamed to the names of the
top-level nets (``seq_slc_*``, ``seq_ktile_*``, ``seq_vtile_*``). The commit
controller's ``slc_*`` inputs keep their names, because they come from the
replay unit's output and not from the sequencer. ``err_pending``,
``cfg_deadline_margin``, ``rec_flip``, ``rec_rd_idx`` and ``rec_rd_data`` are
the commit controller's. Nineteen ports are new.

======================== ===== ===== ==================================================
port                     dir   width meaning
======================== ===== ===== ==================================================
``ls_mismatch``          out   1     the copies disagree, ``RZF_LS_CMP_LAT`` cycles
                                     after the compared outputs differ, or a
                                     release queue raised ``rel_error`` in the
                                     cycle before
``ls_selftest``          in    1     one-cycle pulse, start the comparator's
                                     self-test walk
``ls_inject_cmp``        in    1     one-cycle pulse, flip bit 0 of the comparator's
                                     main-side input (``cmt_replay_block_end``)
``ls_inject_shadow``     in    1     one-cycle pulse, flip the shadow's ``job_start``
``cmt_cmp_valid``        out   1     compared ``cmt_valid``
``cmt_cmp_sub``          out   3     compared ``cmt_sub``
``cmt_cmp_last``         out   1     compared ``cmt_last``
``cmt_cmp_wrbank``       out   2     compared ``cmt_wrbank``
``cmt_cmp_slot_release`` out   1     compared ``cmt_slot_release``, only with a commit
``cmt_cmp_bank_release`` out   1     compared ``cmt_bank_release``
``cmt_cmp_bank``         out   2     compared ``cmt_bank``
``seq_drains_idle``      out   1     no drain command in the release queue, and every
                                     drain that left the pair has its ``wr_drain_done``
``flt_reload``           in    1     pulse: reload both copies from the record
``flt_reload_drop_head`` in    1     with ``flt_reload``: abandon the slot of the
                                     record's oldest uncommitted tile
``flt_reload_drop_q``    in    2     with ``flt_reload``: Q buffers to abandon
``flt_reload_drop_kv``   in    4     with ``flt_reload``: K/V slots to abandon
``flt_fill_hold``        in    1     level: the fill cursors of both copies ask for
                                     nothing and no drain starts
``seq_rld_ok``           out   1     the record can back a reload
``seq_fill_idle``        out   1     the fill release queue is empty
======================== ===== ===== ==================================================

``seq_done`` changes its timing. It is the main copy's ``seq_done``
``RZF_LS_DELAY + RZF_LS_CMP_LAT`` (4) cycles late, and it is suppressed when
``ls_mismatch`` is high in that cycle or has been high outside a self-test
window since the last ``job_start`` or ``eng_clear``. The ``cmt_cmp_*`` ports carry the main
copy's commits and bank releases with the same delay and gating, and the
``fill_*`` and ``drn_*`` outputs carry its fill requests and drain commands
through the release queues, at the earliest four cycles after the main copy
made them (see Irreversible actions). ``seq_idle`` is the main copy's, low
as well while a release queue holds a command, except during ``job_abort``,
whose ``eng_clear`` drops the queued commands. Every other output is the
main copy's own, without delay, and the ``cmt_*`` ports still carry the main
copy's commits for the bound checkers and the pair's own sequencer.

Shadow inputs
-------------

The input delay line carries, in this order: ``job_start``, ``job_active``,
``job_abort``, ``eng_clear``, the fill queue's ready, ``job_desc``, ``fill_done``
with its kind, buffer, epoch and non-finite flags, ``flt_refetch`` with its
kind and buffer, ``seq_slc_ready``, ``seq_ktile_ready``, ``seq_vtile_ready``, the drain
queue's ready, ``cfg_deadline_margin``, ``err_pending``, the commit
controller's ``slc_*`` inputs, ``oa_done`` with tag and fail,
``sa_chk_valid`` with tag and fail, ``flt_flush``, ``wr_drain_done``,
``rec_flip``, ``rec_rd_idx``, the main copy's fill hold and drain hold
(``flt_fill_hold``, and ``err_pending`` ORed with ``flt_fill_hold``),
and the reload pulse with the record's checkpoint as the pair hands it to
the main copy. The two
readies are the ones the main copy sees, which come from the release queues
and not from the read DMA and the normalizer, so both copies take every
fill and drain in the same cycle of their own.

``ls_inject_shadow`` flips ``job_start``, the first of them. A spurious
``job_start`` restarts the shadow's planner and drain queue whether a job is
running or not, so every injection changes the shadow's outputs within a
few cycles (three in the unit test, against two for a comparator flip). A
flip of a handshake or report input would often meet a cycle in which the
input is ignored and test nothing.

Compared outputs
----------------

All outputs of both units of the main copy are compared, ``seq_done`` first
and ``cmt_replay_block_end`` last, 625 bits. The sequencer's checkpoint
(``ckp_data``, 174 bits) sits between the stall events and
``rec_rd_data``. Each payload is ANDed with its
valid before the delay line and the comparator: the fill, slice, tile-command
and drain fields with their valid, the commit fields (``cmt_tag`` to
``cmt_qbuf``) with ``cmt_valid``, ``cmt_bank`` with ``cmt_bank_release``, the
head slot and Q buffer with ``cmt_head_valid`` and the replay command with
``cmt_replay_valid``. The commit controller's slice queue carries no reset,
so an invalid replay or head field differs between the copies after reset.
The levels (``seq_idle``, the buffer epochs, the stall events,
``rec_rd_data``, ``cmt_drain_room``, ``cmt_drains_idle``, ``cmt_halted``,
``cmt_timeout``, ``cmt_uncorrectable``) are compared as they are.

``cmt_rec_corrected`` is the exception. A single-bit error in one copy's
commit record is corrected inside that copy and changes nothing else, so
its place in the compared vectors holds 0 and the pair's output ORs the
pulses of both copies. Comparing it would start a reload for a copy that
has already repaired itself. An uncorrectable record word still differs on
``cmt_uncorrectable``.

Reset and completion
--------------------

Reset works as in the softmax pair. The shadow's reset is asserted with
``rst_n`` and released ``RZF_LS_DELAY`` edges later through
``rzf_reset_sync``, and ``cmp_enable`` rises through a delay line of the
same depth fed with 1.

A mismatch is recovered by a reload, or in the cases that the record cannot
vouch for by restarting the job (Architecture, Sequencer pair), and the job
queue must not complete a job whose copies disagreed. The main
copy's ``seq_done`` reaches the comparator two cycles after it leaves the
copy and its comparison shows on ``ls_mismatch`` two cycles after that, so
the pair takes ``seq_done`` from a four-cycle delay line and gates it with
``ls_mismatch``. A mismatch also sets a blocking flop that holds ``seq_done``
low until the next ``job_start`` or ``eng_clear`` or the end of a reload,
because by the time the main copy finishes the copies may agree again, for
example after a comparator flip or a fault that disturbed one handshake. A
restart clears the flop with its ``eng_clear``. The self-test walk's
mismatches do not set it (see Self-test). The same flop gates the compared
commits and releases.

For example, the main copy pulses ``seq_done`` in cycle ``t``. It is compared
in ``t + 2``, and the pair passes it on in ``t + 4`` unless ``ls_mismatch``
is high in ``t + 4`` or was high in any cycle since the job started.

The four extra cycles delay the job's record and the start of the next job by
four cycles. Fills and drains leave four cycles after the main copy made
them, and slices are not delayed.

Self-test
---------

The walk of the comparator's self-test (Lockstep pairs, Self-test) puts a
difference on the comparator in most of its cycles, and a real difference
in those cycles cannot be told from it. The pair counts the comparator's
window itself: it opens with an ``ls_selftest`` pulse that finds it closed
and stays open for ``RZF_LS_ST_CYCLES`` (140) cycles after the pulse, as the
comparator ignores pulses during its walk and report. A mismatch inside the
window still fails the comparison of its own cycle, so the record is not
written and nothing leaves in that cycle, but it does not set the blocking
flop and does not mark the fills unsafe for a reload. A parity error of a
release queue counts as usual.

The queue may take a descriptor while the self-test runs, and the job must
then run normally. The fault manager raises ``flt_fill_hold`` from the start
of the self-test to its end, which covers the window, and the pair holds the
drains of both copies with it as well as the fills (through the input delay
line, so the shadow sees the holds two cycles later like every input). A
block without key tiles drains without a fill, so the fill hold alone would
let its drains through. Outside the self-test ``flt_fill_hold`` is high only
while ``err_pending`` already holds the drains, so this changes nothing in a
reload or a restart. A job started during the self-test plans its blocks and
asks for its first fill and its first drain once the hold has fallen.
Without fills no slice is issued and nothing is committed, so no action of
the job is compared inside the window. A real fault of the copies
during the window shows after it, because the whole state of each copy (the
checkpoint) is compared in every cycle. For example, with a doorbell during
the self-test and ``flt_fill_hold`` low again from cycle ``H`` on, the main
copy asks for its first fill in ``H + 1`` and the fill leaves the pair in
``H + 5``.

Reload record
-------------

The sequencer presents its checkpoint on ``ckp_data`` in every cycle (Tile
sequencer, Checkpoint). The pair takes the field from the output delay
line, holds it two more cycles in ``u_ckp_delay`` beside ``u_act_delay`` and
writes it into ``u_record`` in every cycle in which a commit there would
leave as ``cmt_cmp_valid``: no mismatch in that cycle or since the last
``job_start``, ``eng_clear`` or reload, and no ``eng_clear`` in that cycle
or the four before. The record therefore always holds the newest checkpoint
that has compared, and it stops changing four cycles before the first cycle
whose outputs differ. A commit that the write guard has not seen is never
behind the record's position.

The record is three SECDED(72,64) words, checkpoint bits 63:0, 127:64 and
173:128, the last padded with zeros. Every word is decoded in every cycle
and written back corrected, as in the commit controller's record. A
corrected word pulses ``cmt_rec_corrected`` and an uncorrectable one pulses
``cmt_uncorrectable`` once per job (both ORed with the main copy's), and an
uncorrectable word also makes the record unfit for a reload until the next
``job_start``. ``job_start`` and ``eng_clear`` clear it.

========= ============================================================
bits      checkpoint field
========= ============================================================
15:0      K/V head of the oldest live block ``D``
47:16     its query block
79:48     its first row
81:80     its drain bank
85:82     its block sequence number
88:86     its Q sequence number
89        no block is left to plan or drain
92:90     next sub-block of ``D`` to drain
93        every sub-block of ``D`` has been handed to the normalizer
95:94     issue mode: 0 at the start of a block, 1 inside a tile, 2 done
98:96     ring offset of the issue position from ``D``
126:99    key tile of the issue position
129:127   job-wide tile number of that tile, modulo 8
137:130   sub-blocks of that tile still to commit
141:138   K/V slots full
157:142   K/V slot epochs, slot 0 lowest
159:158   Q buffers full
165:160   Q buffer owners (Q sequence numbers)
173:166   Q buffer epochs
========= ============================================================

``seq_rld_ok`` is high when the record holds a checkpoint taken after the
running job's ``job_start`` (five cycles after it or later), no word is
uncorrectable, and every drain that the record shows as handed out has left
the pair or will leave it. The checkpoint's drain cursor moves past a drain
when the main copy makes the command, at least one cycle before the
handshake, and the verdict of the handshake's cycle comes with the record
write of that cycle's checkpoint. A drain that passes its comparison is
therefore always in the record. It leaves the pair, and the fault manager
waits for its ``wr_drain_done`` through ``seq_drains_idle``, so it needs no
restart. A drain that the queue drops at its verdict is not in the record,
unless the main copy had made it but not yet handed it over in the cycle of
the record's checkpoint, which happens only while the drain queue is full.
The pair delays the main copy's ``drn_valid`` without ready by four cycles
and writes it into a flop beside the record, with the record. A set flop
lowers ``seq_rld_ok``, and so does any ``rel_error`` of the drain queue,
which may drop a drain that had passed and is in the record.

For example, the main copy makes a drain in cycle ``g``, and the checkpoint
of ``g + 1`` shows it. With room in the queue it is handed over in ``g + 1``
and judged in ``g + 5``, the cycle in which the record takes the checkpoint
of ``g + 1``. If the verdict passes, the record shows the drain and the
drain leaves. If it fails, the last write came in ``g + 4`` at the latest,
with the checkpoint of ``g``, and the reloaded copy makes the drain again.

``seq_fill_idle`` is high while the fill release queue is empty.

Reload
------

The fault manager pulses ``flt_reload`` once the hold, the drain wait, the
settle time and an idle fill port are behind it (Fault manager, Reload). In
that cycle ``P`` the pair forms the reload data from the record: the
checkpoint with the full bits of the abandoned buffers cleared. It abandons
the Q buffers and slots that ``flt_reload_drop_q`` and
``flt_reload_drop_kv`` name, the slot of the record's tile number when
``flt_reload_drop_head`` is set, and every buffer when a fill request left
the pair in the four cycles before the mismatch or since, because a request
that did not compare could have named any buffer with any epoch.

The main copy loads the data at the edge after ``P``. The shadow gets the
pulse and the data through ``u_in_delay`` and loads them two cycles later,
so the copies stay two cycles apart. The comparator is disabled in ``P``,
``P + 1`` and ``P + 2``, when the delayed main outputs and the shadow
outputs come from different sides of the reload, and the blocking flop is
cleared at the end of ``P + 4``. From ``P + 3`` on the comparison covers the
reloaded copies, and a mismatch from then on is a new failure.

The write guard clears a bank's regions only on a compared bank release.
The releases made while the record was frozen (the last drains of a block
answered during the hold) never left the pair, so in ``P + 1`` to ``P + 3``
the pair sends the missing ones on ``cmt_cmp_bank_release``, oldest first:
the number of blocks whose drains the record shows all handed out, less the
compared releases since ``job_start``, each with the bank of its block
counted back from the record's drain bank.

This number is never more than three, the number of ``O`` banks, so the pair
keeps it in two bits (the saturation at three never acts). The compared
releases lag the main copy's by four cycles, exactly as the record's
checkpoint does, so when the record freezes they are the releases that the
main copy had made by the checkpoint's cycle. Each block that the number
counts had every drain handed out but no release in that cycle, so it still
held its own bank there. For example, with blocks 4 and 5 drained but not
yet answered and block 6 fully handed out as ``D``, three releases are owed,
and block 7 cannot have been planned, because no bank was free for it.
``seq_reload`` checks the full count at every reload.

``flt_fill_hold`` reaches the main copy at once and the shadow through
``u_in_delay``. It keeps the fill cursors from asking for anything new during
the reload sequence, so that few fill requests fall into the window that
abandons every buffer. It falls in ``P + 1``, and ``err_pending`` holds the
drains up to ``P + 4``.

The release queues take no part in the reload, and this relies on the order
of the fault manager's sequence. A command judged in ``P + 1`` to ``P + 4``
would have been made in ``P - 3`` to ``P``, while the copies disagreed. It
would fail, and the queue would drop with it every command that the
reloaded main copy had made behind it. Those are never answered, and the job
would hang. No such command is made, because both queues are empty when the
pulse comes (the drain wait and ``seq_fill_idle``) and the fill hold and
``err_pending`` are high from the settle time to ``P``. A command that the
reloaded main copy makes from ``P + 1`` on is judged from ``P + 5`` on, when
the blocking flop has cleared, and leaves as usual. In ``seq_reload``
(``make build/unit/seq_reload/result``) the reloaded main copy made its
first command 19 cycles after the pulse at the earliest, since the planner
refills the block ring first.

Without the safety layer
------------------------

With ``RZF_HAS_SAFETY = 0`` the pair holds the main copy alone.
``seq_done`` is the sequencer's own, the ``cmt_cmp_*`` ports are the main
copy's ``cmt_*`` ports (``cmt_cmp_slot_release`` ANDed with ``cmt_valid``),
fills and drains leave as the sequencer makes them except in the cycle of
``eng_clear``, when nothing is offered, as from the release queues.
``seq_idle`` is the sequencer's. ``seq_drains_idle`` is ``cmt_drains_idle``,
``seq_fill_idle`` is the inverse of ``fill_valid``, ``ls_mismatch`` and
``seq_rld_ok`` are 0, and the test and reload inputs are unused. There is
no record.

Irreversible actions
--------------------

The Safety layer section of the Architecture chapter asks for commit-record
updates, slot and bank releases, drain commands and completions to come from
compared outputs. The pair does this for ``seq_done``, for the commits and
releases that units outside the pair act on, and for the fill requests and
drain commands:

========================== ================================ ==========================
compared port              taken by                         for
========================== ================================ ==========================
``seq_done``               job queue                        completion record
``cmt_cmp_valid``          scratchpad guard, fault manager  commit, watchdog activity
``cmt_cmp_sub``            scratchpad guard                 committed region
``cmt_cmp_last``           scratchpad guard                 last slice of the block
``cmt_cmp_wrbank``         scratchpad guard                 committed region
``cmt_cmp_bank_release``   scratchpad guard                 clears the bank's regions
``cmt_cmp_bank``           scratchpad guard                 released bank
``cmt_cmp_slot_release``   fault manager                    ends an escalation
``fill_*``                 read DMA                         fill of a Q buffer or slot
``drn_*``                  normalizer pair, then write DMA  output rows in memory
``seq_drains_idle``        fault manager                    wait before a restart
========================== ================================ ==========================

The commit and bank-release fields are taken from the comparator's input
(the output delay line) and held for the comparator's two cycles in
``u_act_delay``, so they leave four cycles after the main copy made them. They
are gated like ``seq_done``, by ``ls_mismatch`` and the same blocking flop.
A commit or release is also dropped when ``eng_clear`` is high in the cycle
it leaves or in any of the four cycles before. The scratchpad guard clears
its map on ``eng_clear``, and a commit made just before the clear would
otherwise mark a region of the next run.

The reload record is written from the compared stream like the
``cmt_cmp_*`` ports.

Inside each copy the sequencer takes its own commit controller's releases as
they are made. Its K/V slot, Q buffer and ``O`` bank free lists therefore
cost no cycles, and the read DMA, which has no slot bookkeeping of its own,
learns of a free slot only through the sequencer's next fill request. We
keep this because the shadow checks it. A release that the main copy makes
wrongly differs from the shadow's, shows on ``ls_mismatch`` four cycles later
and never leaves the pair. Until then the main sequencer can issue a slice
into the bank it freed, but the scratchpad guard still holds the bank's
committed regions, so the slice's writes are refused. It can also ask for a
refill of the slot it freed, but the refill's read takes far longer than the
four cycles, and the fault manager holds the engine and reloads the pair
before any slice that read the slot could commit. The refill left within
four cycles of the mismatch, so the reload abandons every buffer.

The guard learns of every commit and bank release four cycles later than
the main sequencer. A new working copy or a released bank stays protected
for these four cycles, so a slice that the main copy issues on the commit or
release must not write it sooner. The first ``O`` or row-state write of a
slice comes after the score array and the softmax have taken its first rows,
well beyond four cycles, and a write that came sooner would be refused and
show up as a fault event in the top-level cases. A commit's new region is,
in turn, not yet protected during these four cycles.

Release queues
~~~~~~~~~~~~~~

A fill request or drain command is a handshake, so it cannot simply be held
in a delay line like a commit. Each of the two streams has its own
``rzf_ls_release``. The main copy's ``fill_ready`` and ``drn_ready`` come from
the queue's room, and a command enters the queue in the cycle the main copy
hands it over. The queue remembers the cycle for four cycles and then takes
the verdict of that cycle's comparison, which is ``ls_mismatch`` and the
blocking flop as for ``seq_done``. A command that passes is offered to the
read DMA or the normalizer from then on, in order, until it is taken. A
command that fails is dropped together with every command behind it,
because they were made after a cycle in which the copies disagreed.
``eng_clear`` drops every command, and nothing is offered in its cycle.

For example, the main copy hands a drain over in cycle ``t``. The comparator
sees it in ``t + 2`` and reports in ``t + 4``, so the normalizer sees
``drn_valid`` from ``t + 4`` on, unless ``ls_mismatch`` is high in ``t + 4`` or
has been since the job started.

A command occupies the queue from the cycle after its handshake until the
cycle it is taken, at least four cycles. The queue's ready is a flop compare
(``count < 5``) with no path from the consumer's ready, so a fifth entry lets
the main copy hand over a command in every cycle while the consumer takes
one in every cycle. The sequencer makes at most one fill and one drain every
two cycles, so a queue is full only when its consumer has stalled, and the
four cycles are the only cost. Each queue holds ``RZF_LS_DELAY +
RZF_LS_CMP_LAT + 1`` entries.

Each entry also holds a parity bit, the XOR of the command's bits. It is
formed in the cycle of the handshake from the nets that feed the output
delay line, so it covers the value that is compared two cycles later. The
count and verdict flops (``rel_count``, ``rel_passed`` and ``rel_due``) share
one more parity bit, ``rel_ctl_parity``, written with them in every cycle
from their next values.

An offered command stays offered with the same fields until it is taken,
as the handshake rule of the Architecture chapter asks, and only
``eng_clear`` withdraws it. The queue checks the head against its parity in
every cycle in which it could offer it, so a head that fails before its
first offer is never offered. Once the head has been offered and not taken,
the queue sets ``rel_held`` and from then on offers the head whatever the
count and verdict flops say. It also keeps a copy of the head
(``rel_hold_data`` and its parity bit), written from ``out_data`` in every
cycle. A held head that fails its parity is replaced on ``out_data`` by the
copy and rewritten from it at the next edge. With one flip at a time the
head and the copy are never both wrong, and the head's parity tells which
one to use, so the copy needs no check of its own.

``rel_held`` is kept twice, and only both copies together hold an offer. A
copy that flips low leaves the held command to the ordinary offer, which
still stands because every other flop is intact, and a copy that flips high
offers nothing by itself. A failing control parity blocks every new offer
and every push in its own cycle, so a flip there can neither offer a
command before its verdict nor lose or repeat one unseen. Note that
``in_ready`` can be wrong in that cycle, and a command handed over then is
lost like every command made after a mismatch. ``rel_empty`` stays low
while the control parity fails or either copy of ``rel_held`` is set.

The queue pulses ``rel_error`` when the control parity fails, when the two
copies of ``rel_held`` disagree, or when the head fails its parity while it
is due to be offered or is held. It then drops every command except the one
it holds on offer, which leaves when the consumer takes it. The pair raises
``ls_mismatch`` one cycle later (the OR of both queues' pulses, registered,
ORed with the comparator's output). The blocking flop then drops whatever
the main copy hands over meanwhile, and the fault manager recovers the pair
as after any mismatch. A fill dropped this way never reached the read DMA,
and the reload fills its buffer again. A drain dropped this way may have
passed its comparison, so the record can show it as handed out, and the
pair lowers ``seq_rld_ok`` on every ``rel_error`` of the drain queue to
restart the job.

For example, the normalizer holds ``drn_ready`` low while a drain is offered
in cycle ``t``, and a flip lands in bit 0 of the stored head at the next
edge. In ``t + 1`` the head fails its parity, but ``rel_held`` is set, so
``drn_valid`` stays high and ``drn_*`` carry the copy written at the end of
``t``. ``rel_error`` is high in ``t + 1`` only, because the head is rewritten
from the copy at that edge, and the commands behind it are dropped. The
drain leaves when the normalizer takes it, and the fault manager restarts
the job.

We chose parity over a second copy of each command taken from the shadow and
compared at the output. The second copy would cost 720 flops for the two
queues, against ten parity flops and two XOR trees. For the count and
verdict flops one parity flop per queue costs less than a second copy with
its own next-state logic and a compare, and its check reads flops only, so
it adds one gate to ``out_valid`` beside the head's parity tree. Its input,
the XOR of the ten next values, adds four XOR levels behind the control
flops' next-state logic, off the offer path. The held copy costs ``WIDTH +
1`` flops per queue (146 for both), ``rel_held`` and the control parity
three more, and the copy places the head's parity tree and a 2:1 multiplexer
in front of ``out_data``, the depth that ``out_valid`` already has. No
synthesis or timing run has been made of these additions. A flip of any
parity bit costs a recovery but sends nothing wrong. A flip in an entry
behind the head shows only when that entry reaches the head, and a failed
verdict or a clear that drops it first makes it harmless.

``rzf_ls_release`` has these ports and parameters:

=============== ===== ======= ==================================================
port            dir   width   meaning
=============== ===== ======= ==================================================
``rel_clear``   in    1       drop every command (``eng_clear``)
``rel_pass``    in    1       the comparison reported in this cycle passed
``in_valid``    in    1       the main copy offers a command
``in_ready``    out   1       room for one more, from the count flops alone
``in_data``     in    WIDTH   the main copy's command
``out_valid``   out   1       a command that passed is offered
``out_ready``   in    1       the consumer takes it
``out_data``    out   WIDTH   the oldest command that passed
``rel_empty``   out   1       no command held
``rel_error``   out   1       a check failed, and every command except one
                              held on offer is dropped at the next edge
=============== ===== ======= ==================================================

============= ======= ==========================================================
parameter     default meaning
============= ======= ==========================================================
``WIDTH``     8       command bits
``LATENCY``   4       cycles from the handshake to the verdict, at least 2;
                      the pair uses ``RZF_LS_DELAY + RZF_LS_CMP_LAT``. The
                      queue holds ``LATENCY + 1`` commands.
============= ======= ==========================================================

The drains that the main copy's commit controller counts include those in
the queue, and a drain dropped after a mismatch is never answered. The pair
therefore counts the drains that left it, up by a handshake on ``drn_*`` and
down by ``wr_drain_done``, and drives ``seq_drains_idle`` when that count is
zero and the drain queue is empty. The fault manager waits on it before a
reload or a restart (Fault manager, Reload). The count is cleared by
``eng_clear`` and ``job_start`` like the commit controller's drain queue.

Outputs left uncompared
~~~~~~~~~~~~~~~~~~~~~~~

The other outputs still leave from the main copy as they are made. A wrong
value on any of them shows on ``ls_mismatch`` four cycles later, and the
pair is then reloaded from its record, or the job restarted where the
record cannot back a reload. The reload keeps the scratchpad, the write
guard, the ``O`` banks and the row state, and it keeps only the slots and Q
buffers that the record shows full. Output rows in memory, the reload
record and the job record come from the compared stream (``drn_*``, the
checkpoint and ``seq_done``). What a wrong value can do in the meantime:

=================================== ==================================================
outputs                             effect of a wrong value before the recovery
=================================== ==================================================
``seq_slc_*``, ``seq_ktile_*``,     a slice or tile load inside the engine. Its
``seq_vtile_*``, ``cmt_replay_*``   writes go to working regions, the scratchpad
                                    guard refuses writes into committed ones, and
                                    the slice commits only through ``cmt_cmp_*``.
                                    The reload drops every uncommitted slice.
``buf_epoch_q``,                    the read DMA may drop a current fill or keep an
``buf_epoch_kv``                    abandoned one. A buffer that the record shows
                                    full has no fill in flight, and every other
                                    buffer gets a new epoch and is filled again.
``seq_refetch_done``,               the fault manager may end a wait early or
``cmt_head_*``, ``cmt_timeout``     choose another refetch, or raise a deadline
                                    event. These change the recovery, never memory.
``cmt_uncorrectable``               sets the job's uncorrectable status, so the job
                                    ends with an error rather than a wrong result.
``seq_idle``, ``seq_stall_*``,      levels for the job queue's waits, the
``cmt_drain_room``,                 performance counters and the bound checkers.
``cmt_drains_idle``,
``cmt_halted``,
``cmt_rec_corrected``, ``cmt_*``
=================================== ==================================================

The buffer row of this table is read from the reload rules, not shown by a
test: no case flips the main copy's epoch outputs.

Verification
------------

``seq_pair`` drives the pair with the stimulus of ``seq_sched`` (the
schedule model and the stand-ins of the read DMA, the arrays and the write
DMA, with refetches, causal offsets, grouped queries, a reset in mid-job),
with the safety layer and a score check report beside every output report.
A plain ``rzf_seq`` and ``rzf_commit`` take the same inputs, and every
output of the pair must equal theirs in every cycle, payloads while their
valid is high, with the pair's ``seq_done`` equal to theirs of four cycles
before. ``ls_mismatch`` must stay low through every job without an injection,
and the shadow's reset must follow ``rst_n`` by exactly two edges at both
releases. In every cycle, injections included, the ``cmt_cmp_*`` ports must
carry the plain copy's commit and bank release of four cycles before, or
nothing while ``ls_mismatch`` is high or has been outside a self-test window
since the last ``job_start`` or ``eng_clear``, or when an ``eng_clear`` came in that cycle
or the four before. One job is cleared by ``eng_clear`` in the cycle after a
commit, which must then be dropped.

The fills and drains are checked against a model of the release queues in
the testbench. The plain copy's ready is the room of a five-entry queue of
its own commands. Each command must be offered by the pair exactly in order,
from the cycle four cycles after the plain copy made it, with the same
fields, and only while the comparison of that cycle passes. A failed
comparison drops it and every later one, and ``eng_clear`` drops all of
them, with nothing offered in its cycle. ``seq_idle`` must be the plain copy's while both model queues are
empty or ``job_abort`` is high, and low otherwise and in a cycle in which a
fill is taken. The run fails if no fill or no drain left the
queues, or if no fill or no drain was dropped. The read-DMA stand-in counts the fills that the plain
copy had made and the pair had not yet handed out when a refetch arrives,
and expects the refetch fill after them.

Then one fault per job, each followed by an ``eng_clear`` as in a restart:
a comparator flip 40, 500 and 900 cycles into a job, in the cycle in which
the main copy's ``seq_done`` is compared and in the cycles in which a fill
and a drain made 300 cycles or more into a job are compared, and a shadow
flip 5, 300 and 800 cycles into a job. After a mismatch in mid-job the pair
lets no fill or drain go, so the test ends the job as the restart does: it
waits for ``seq_drains_idle`` (which must come within 20,000 cycles), then
pulses ``eng_clear``. The flips at a fill and at a drain each drop
that command. Each comparator flip must give exactly one cycle of
``ls_mismatch``, two cycles after the flip, and each shadow flip must raise
``ls_mismatch`` no earlier than that. No job with a fault may pass
``seq_done``. A shadow flip, a comparator flip and a self-test while idle
follow. Three jobs then start 0, 13 and 30 cycles after a self-test pulse,
with ``flt_fill_hold`` and the plain copies' fill and drain holds raised
through a 140-cycle window of the testbench's own, as the fault manager
holds the fills through the self-test. Each must run to ``seq_done`` like
the plain copy, with exactly the walk's 74 cycles of ``ls_mismatch``, and its
first fill and first drain must leave the pair no earlier than 144 cycles
after the pulse. A job with refetches must then run without a mismatch after
all these clears, and a last causal job with ``L_q = 256``, ``L_k = 64`` and
offset -128, whose first block has no key tiles and drains at once, is
started in the cycle after a self-test pulse with the same checks.

``seq_reload`` runs each of its jobs twice on the pair, once without a fault
and once with a shadow or comparator flip that a stand-in of the fault
manager recovers with the sequence of the Fault manager page (hold, flush,
drain wait, settle time, idle fill port, ``flt_reload``, four cycles). The
stand-ins of the arrays, the read DMA and the write DMA answer after random
delays, and the arrays drop what they hold on the flush. The compared
commits, the compared bank releases and the drain commands of the two runs
must be the same lists, exactly one recovery must happen and no mismatch may
follow it. The faults are shadow flips early, in the middle and late in a
job of 256 slices, a comparator flip, a shadow flip in the cycle after a
compared commit, one while a drain is being written, one while a fill is
outstanding, one in a causal job with ``G = 2``, one whose reload also
abandons the oldest uncommitted slot, and one late in a job of 2,048 keys.
In the last job (``rec_double``) two data bits of the record's first word
are flipped 200 cycles ahead of a shadow flip. The record must report one
uncorrectable word on ``cmt_uncorrectable`` and refuse the reload, so the
stand-in restarts the job.
Two more jobs flip bit 0 of the head of a release queue while that head has
passed its comparison, written by the bench between two clock edges, once
in the fill queue and once in the drain queue. The flipped command must
never leave the pair. The fill job must end with a reload and the drain job
with a restart. Three jobs place a fault at a drain. A shadow flip in the
cycle after a drain leaves the pair and a comparator flip in the cycle after
the main copy hands a drain over at once (the queue drops it) must both end
with a reload. A comparator flip after the main copy's drain has waited
eight cycles for room in a full queue, behind a normalizer stand-in held not
ready, must end with a restart.
``rzf_seq_chk`` watches the main copy's outputs with the reload pulse and
the full bits of the reload data, which mark the kept buffers as held and
loaded and the others as free, and
``rzf_seq_pair_chk`` and ``rzf_ls_release_chk`` are bound. The stand-in
lowers the fill hold in the cycle after ``flt_reload`` and ``err_pending``
four cycles later, as the fault manager does, and the bench prints the cycle
of the first command the reloaded main copy hands over. The bench prints the cycles each recovery
cost against the run without the fault; these stand-ins are not the top
level's, so the figures are no measure of the requirement's limit.

After the injections two jobs are aborted in mid-job as in ``seq_sched``,
once both model queues hold at least two commands that the stand-ins no
longer take. With slices in flight, ``seq_idle`` must rise within four
cycles of the last commit with the commands still queued, fall while
``job_abort`` is lowered for a few cycles and rise again when it returns,
and nothing may be offered after the ``eng_clear`` that follows.

``seq_pair_single`` runs the jobs without faults, the two aborts among
them, on the pair built with ``RZF_HAS_SAFETY = 0``, with ``seq_done``, the
``cmt_cmp_*`` ports, the fills and the drains undelayed. The fill and drain
offers must be the plain copy's except in a cycle of ``eng_clear``, and
``seq_idle`` the plain copy's.

``rzf_seq_chk`` and ``rzf_commit_chk`` are instantiated on the main copy's
nets (the pair's outputs, and the fills and drains where the main copy hands
them to the release queues), and ``rzf_lockstep_chk`` is bound to the
comparator. ``rzf_ls_release_chk`` is bound to the pair twice, once for the
fills and once for the drains, here and in the top level. It keeps the
commands the main copy handed over with the cycle each was made in, and
asserts that a command leaves only after a passing comparison of that cycle,
in order and with the same fields (``a_release_compared``), that every one
that passed is offered until taken (``a_release_kept``), that the main
copy sees the queue's ready low only with five commands queued
(``a_release_room``), and that no command awaits its verdict or is handed
over in the cycle of ``flt_reload`` (``a_release_reload_quiet``) or inside
a self-test window (``a_release_walk_quiet``). Its model
clears the block at the end of a reload like the pair, sets it only on a
mismatch outside a self-test window and, on the queue's
``rel_error``, drops every command except one offered and not taken. An
offer must stay up with the same fields until it is taken or ``eng_clear``
comes (``a_release_held``, ``a_release_held_stable``). ``rzf_seq_pair_chk`` is bound to the pair, here and in the top
level. It asserts that a compared commit or release leaves only with the
main copy's own of four cycles before, with the same fields, a passing
comparison and no ``eng_clear`` in between, and that one meeting these
conditions is not lost. In both builds it also asserts that no fill is
taken while ``seq_idle`` is high and that nothing is offered in a cycle of
``eng_clear``. The shadow gets no checker in this test, because an
injection makes it diverge on purpose.

``ls_release`` runs ``rzf_ls_release`` alone (``WIDTH`` 8, ``LATENCY`` 4)
for 40,000 cycles against a model of the release queue rules in the
testbench. The handshakes are random, about one verdict in 25 fails, about
one cycle in 170 clears the queue, and stretches of consumer stall fill it.
``out_valid``, ``in_ready`` and ``rel_empty`` must match the model in every
cycle except a clear cycle, and ``out_data`` must match while ``out_valid``
is high. The run must take over 1,000 commands, fail over 20 verdicts (at
least one in a cycle in which a command is taken), clear over 20 times and
be full for over 100 cycles. ``ls_release_clear`` is the same run and also
requires that nothing is offered in a clear cycle.

``ls_release_flips`` is the same run with a planted flip every 40 to 200
cycles, written by the bench between two edges into a bit of
``rel_count``, ``rel_passed``, ``rel_due``, ``rel_ctl_parity`` or one copy of
``rel_held``, of the head (mostly while it is held), of an entry behind it,
or of the held copy. A flip of a control flop, of a ``rel_held`` copy or of a
held head must raise ``rel_error`` in its own cycle, and ``rel_error`` may
come only after a flip. In every cycle an offer must stay up with the same
fields until it is taken or cleared, and a command may be offered only once
it has passed. In a cycle with ``rel_error`` the model keeps only the command
held on offer, and the other outputs are checked again from the next cycle.
The run must plant over 30 control flips, over 20 flips of a held head and
over 30 flips of the copy. It planted 114, 38 and 61, with 21 flips of a
head not yet held and 97 of later entries, and saw 226 cycles of
``rel_error``.

Nine planted errors, each applied to a copy of ``rzf_ls_release``, made
``ls_release_flips`` fail: a new offer not blocked by the control parity, an
offer not held by ``rel_held``, ``out_data`` without the copy, no
``rel_error`` from the control parity, none from disagreeing ``rel_held``
copies, a drop that keeps no held command, ``rel_held`` copies ORed instead
of ANDed, a held head not rewritten from the copy, and a control parity
written from the current values instead of the next. The queue as it was before
``rel_held``, which dropped a held head that failed its parity, made
``seq_reload`` fail at ``fill_queue_flip`` on ``a_release_held``.

Two planted errors, applied to copies of the RTL, made ``seq_pair`` fail: a
``seq_done`` not gated by ``ls_mismatch`` (caught by the flip at
``seq_done``) and a ``seq_done`` without the blocking flop (caught by the
flips in mid-job). Two more made it fail on ``rzf_seq_pair_chk``'s
``a_commit_compared``: a ``cmt_cmp_valid`` without any gating and one
without the ``eng_clear`` window, both caught at the job cleared after a
commit. A copy of ``rzf_ls_release`` that offers its head without the parity
check made ``seq_reload`` fail at ``fill_queue_flip`` (on ``rzf_seq_chk``'s
``a_fill_kv_epoch``). The pair with the earlier drain rule, which lowered
``seq_rld_ok`` for every drain that left the pair in the four cycles before a
mismatch or since, restarted ``drain_left`` and failed it.

The stand-in of ``seq_sched`` expected the refetch to end at its fill's
answer when the buffer was released by a commit in the same cycle. The
sequencer ends it at the release, one cycle sooner, and the copy of the
stand-in here accepts the earlier of the two.
