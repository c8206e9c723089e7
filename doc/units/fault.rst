Fault manager
=============

The fault manager (``rzf_fault``) takes every error report of the safety
layer and decides what happens next. A failed check, a softmax-pair
mismatch, a missed deadline or a double-bit error in a Q buffer or K/V slot
starts a rollback: the sequencer is held, the arrays are flushed, buffers
are refetched where needed, and the replay unit re-issues the uncommitted
slices. Repeated failures on the same tile, whatever their source, escalate
to a refetch and then to fatal. A sequencer-pair mismatch reloads the pair
from its record, or restarts the whole job through the job queue when the
record cannot vouch for the reload, and the DMA and normalizer pairs recover
by themselves, so their mismatches are only counted. The watchdog, a configuration parity error and
the fatal reports of the read DMA and the normalizer pair are fatal at once.
Corrected and recovered faults are reported to the fault collector and the
register file, and the unit also runs the job watchdog, the comparator
self-test and the fault injection.

The unit is split into the rollback sequencer with escalation, watchdog and
status (``rzf_fault``), the fault-collector event queue
(``rzf_fault_events``), the self-test (``rzf_fault_selftest``) and the
injection sequencer (``rzf_fault_inject``).

Rollback
--------

A failure is taken in the cycle its report is on the inputs (cycle ``t``
below). Every step is a registered output, so the sequence has fixed cycle
numbers:

=========================== =============================================================
cycle                       event
=========================== =============================================================
``t``                       failure report on the input
``t + 1``                   ``flt_hold``, ``flt_err_pending`` and ``flt_rollback`` rise
``t + 2``                   ``flt_flush`` pulses
``t + 3`` to ``t + 18``     settle, ``RZF_FLUSH_SETTLE`` (16) cycles
``t + 19``                  ``flt_refetch`` pulses if a buffer is due, otherwise
                            ``flt_replay`` pulses and ``flt_err_pending`` falls
``D + 1``                   after ``seq_refetch_done`` in cycle ``D``: the next
                            refetch, or ``flt_replay``
``P + 1``                   after ``rp_done`` in cycle ``P``: ``flt_hold`` falls
=========================== =============================================================

So ``flt_refetch`` or ``flt_replay`` comes exactly ``RZF_FLUSH_SETTLE + 1``
cycles after ``flt_flush``. The two pending flops are set together in
``t + 1`` and cleared together with the replay, and ``flt_err_pending`` is
their OR. A flipped pending flop therefore either stops commits or is
covered by the other one. The two flops have the same logic, so synthesis
must be told not to merge them. If a pending flop is found set while no
rollback runs, we take that as a failure of its own and run a rollback, so a
flip costs a replay rather than stopping commits for good.

A failure reported in ``t + 1``, the hold cycle, joins the rollback that is
starting and is not counted again. This covers one upset that fails two
checks a cycle apart. A failure reported later, up to and including the
cycle of ``rp_done``, starts the sequence again at ``t + 1`` with a new flush
and counts as a further failure. A refetch that is still owed its
``seq_refetch_done`` when the sequence restarts is waited for before the next
refetch or the replay, so a done is never matched to the wrong refetch.

Rollbacks only start while ``job_active`` is high and ``job_abort_due`` is
low. Outside a job the failure is recorded in ``FAULT_STATUS`` and nothing else
happens, and during an abort the unit holds the sequencer (Abort).
``eng_clear`` ends a rollback at once (hold and pending fall in the next
cycle) and clears the escalation count and the buffers due for refetch,
because the job queue has ended the job.

Reload
------

A rising ``ls_mismatch`` bit 0 (the sequencer pair) during a job starts the
reload sequence instead of a rollback. The hold and the flush come as in a
rollback, the sequencer's fill cursors are held, and the drains already
handed out are waited for as in a restart (below). Then the unit asks the
pair whether its record can back a reload (``seq_rld_ok``). If it can, the
settle time follows, then a wait for an idle fill port, and ``flt_reload``
pulses with the buffers to abandon:

=========================== =============================================================
cycle                       event
=========================== =============================================================
``t``                       mismatch on the input
``t + 1``                   ``flt_hold``, ``flt_err_pending``, ``flt_rollback`` and
                            ``flt_fill_hold`` rise
``t + 2``                   ``flt_flush`` pulses
``W``                       the first cycle from ``t + 2`` on with ``cmt_drains_idle``
                            high and ``drn_valid`` low; with ``seq_rld_ok`` high the
                            settle time starts in ``W + 1``
``W + 1`` to ``W + 16``     settle, ``RZF_FLUSH_SETTLE`` (16) cycles
``P``                       the first cycle from ``W + 17`` on with ``seq_fill_idle``:
                            ``flt_reload`` pulses
``P + 1`` to ``P + 4``      ``flt_fill_hold`` is low (outside a self-test), the
                            shadow is reloaded and compared again
``P + 5``                   ``flt_hold`` and ``flt_err_pending`` fall
=========================== =============================================================

With ``flt_reload`` come ``flt_reload_drop_head``, set when the reload is the
second failure of its tile (the escalation's refetch of the oldest
uncommitted slot), and ``flt_reload_drop_q`` and ``flt_reload_drop_kv``, the
buffers that double-bit errors had put on the refetch list. The list is
cleared with the pulse. The pair keeps the other buffers that its record
shows full, and the replay unit forgets its remembered tile commands on the
pulse. No replay follows: the sequencer issues again from the record's
position once the hold falls.

When ``seq_rld_ok`` is low in ``W`` or when the settle time ends, the
sequence continues as a restart from that cycle, with ``flt_restart`` in
the next cycle. Failures between the flush and ``P + 5`` only set their
``FAULT_STATUS`` bits, as in a restart, and an ``eng_clear`` ends the
sequence at once. A ``job_abort`` gives it up (Abort), and fatal inputs end
it in ``S_FATAL`` as in a rollback.

Job restart
-----------

A restart replaces the reload when the record cannot back one. The hold
and the flush come as in a rollback, and the job queue does the rest:

=========================== =============================================================
cycle                       event
=========================== =============================================================
``t``                       mismatch on the input
``t + 1``                   ``flt_hold``, ``flt_err_pending`` and ``flt_rollback`` rise
``t + 2``                   ``flt_flush`` pulses
``t + 3``                   ``flt_restart`` pulses, if no drain is outstanding and
                            ``seq_rld_ok`` is low
``W + 1``                   otherwise ``flt_restart`` pulses after the first cycle
                            ``W`` with ``seq_drains_idle`` high and ``drn_valid`` low,
                            or after the settle time of a reload that the record
                            stopped backing
``R``                       ``jq_restarted`` from the job queue
``R + 1``                   ``flt_hold`` and ``flt_err_pending`` fall
=========================== =============================================================

The restart waits for the drains that the sequencer pair has already let
go, because the job queue's ``job_abort`` makes the write DMA refuse the
normalizer's beats. A drain caught in the middle would leave a beat in the
normalizer pair's output register across the ``eng_clear``, and the write
DMA would take it after the job starts again and answer it with a
``wr_drain_done`` that no drain of the new run owns. While the restart waits,
the pending flops hold ``drn_hold`` of the sequencer, so no new drain starts,
and the drains in progress finish normally. They read committed state only,
and the restarted job writes the same rows again with the same bytes. The
wait is on the pair's ``seq_drains_idle`` and not on the commit controller's
own count, because a drain that a mismatch dropped in the pair's release
queue is never answered (Sequencer pair, Release queues).
Failures during the wait start nothing, as after the flush, and an
``eng_clear`` during the wait ends the restart like one before
``flt_restart``.

No settle time, refetch or replay is needed, because the job queue waits for
every outstanding AXI transaction, pulses ``eng_clear``, waits for the
scratchpad sweep and starts the job again from its descriptor copy. That
``eng_clear`` comes between ``flt_restart`` and ``jq_restarted``, and it
does not end the restart: from ``flt_restart`` on the unit waits for
``jq_restarted`` alone. It clears the buffers due for refetch, which suits
a job that starts from scratch, but not the escalation count (Escalation). An
``eng_clear`` before ``flt_restart`` (in ``t + 1`` or ``t + 2``) ends the
restart like a rollback, since the job queue is then ending the job anyway.
The job queue must answer every ``flt_restart`` with ``jq_restarted``,
otherwise the hold stays.

A reload or a restart counts as one recovered lockstep fault: one class 4 event,
``FAULT_STATUS.LOCKSTEP`` and one ``flt_rollback`` pulse in ``t + 1``. It
counts towards escalation like a rollback (see Escalation), so the third
failure of one tile is fatal whether it is a mismatch of this pair or not.
A mismatch in the hold cycle of a rollback joins it, so that rollback
becomes a restart after its flush, and is not counted again. A mismatch
later in a rollback starts the sequence again at ``t + 1``, which drops the
rollback's replay, and counts as a further failure. A report of another
failure in the cycle of the mismatch or in its hold cycle sends its own
class 2 to 5 event and starts nothing more. Failures between the flush and
``R + 1``, a second sequencer mismatch included, only set their
``FAULT_STATUS`` bits, because the job starts again anyway.

The job queue raises ``job_abort`` for its own restart from ``R0 + 1`` to
``R - 1``, where ``R0`` is the cycle of ``flt_restart``, and that abort
changes nothing here. A ``job_abort`` that comes before ``flt_restart``
belongs to an error of the job and gives the restart up (Abort), and so does
a ``jq_restarted`` that arrives with ``job_abort`` high, which is the job
queue answering the restart at once during its error drain.

When the mismatch is the third failure of its tile, it is fatal instead of
a reload or a restart: ``flt_fatal`` rises in ``t + 1`` with cause class 9
(RESTART_LIMIT) and unit 1, and there is no ``flt_restart``, no class 4
event and no ``flt_rollback`` for it, only the fatal flush in ``t + 2``
(Fatal).

Abort
-----

While the job queue aborts the job (``job_abort`` high with ``job_active``,
for a bus error, an uncorrectable error, a descriptor ECC error or an
engine reset), nothing is recovered. The unit takes the abort from
``job_abort_due``, which the job queue raises in the cycle in which it
decides the abort (the cycle of the error or of the engine reset's start),
one cycle before ``job_abort`` rises, and holds with it. A rollback, reload or
restart request under way is given up in the next cycle, without its
refetch, replay, reload or restart, and a failure reported during
the abort starts none. In both cases the unit raises ``flt_hold`` and
``flt_err_pending`` in the next cycle (``A + 1``) and keeps them high until
``eng_clear``, and it drops the job's slices from the arrays before it lets
the job queue clear the engine:

=========================== =============================================================
cycle                       event
=========================== =============================================================
``A``                       the rollback is given up, or the failure is reported
``A + 1``                   ``flt_hold`` and ``flt_err_pending`` rise (``S_ABORT_FLUSH``)
``A + 2``                   ``flt_flush`` pulses
``A + 3`` to ``A + 18``     settle, ``RZF_FLUSH_SETTLE`` (16) cycles
``A + 19``                  ``flt_abort_done`` rises (``S_ABORT``) and stays until
                            ``eng_clear``
=========================== =============================================================

An abort with no failure and no rollback leaves the sequencer alone: the
slices already issued run to their commits, and the sequencer reaches
``seq_idle`` by itself.

The abort's flush comes whatever step the given-up rollback had reached, so
a rollback caught in its settle time is flushed a second time. A restart
that the job queue answers during its abort (``jq_restarted`` with
``job_abort`` high) starts the sequence too, with ``A`` the cycle of the
answer. ``eng_clear`` ends the sequence in any of its cycles, and the hold
falls in the next cycle.

The hold is needed because the given-up slices never commit, so the
sequencer never reaches ``seq_idle``. The top level gives the job queue
``seq_idle | flt_abort_done`` in its place. The flush drops every slice in
the score array, the softmax pair and the output array, as in a rollback,
and the settle time lets the scratchpad reads and writes already in flight
finish, so no P row, ``O`` write or ``oa_done`` of the aborted job reaches
the next one after the ``eng_clear``. The error drain then waits for the
AXI side and for ``flt_abort_done``, and its ``eng_clear`` clears the
sequencer as it stands. This matters most where a rollback needs a refetch:
the read DMA issues nothing once ``job_abort`` is high, so the refetch
would never be answered. A double-bit error in ``O``, for example, ends the
job with UNCORRECTABLE, and the output check that then fails on the garbled
word only sets ``FAULT_STATUS.OUT_CHECKSUM``. A failure reported after
``A`` starts no second flush, also after ``A + 19``.

A failure during an abort sets its ``FAULT_STATUS`` bit and sends no class 2
to 5 event and no ``flt_rollback``, and it does not count towards
escalation. This includes a failure in the cycle of the error itself, so
no recovery is counted that the abort then gives up. A failure reported
before that cycle started its rollback, reload or restart before the abort
was known, so it is counted and then given up. For example, with a read
error on ``rd_err`` in cycle ``E`` and an output check failure in ``E``, the
unit is in ``S_ABORT_FLUSH`` from ``E + 1`` and counts nothing; with the check
failure in ``E - 1`` it counts one recovery (``flt_rollback`` in ``E``) and
goes to ``S_ABORT_FLUSH`` in ``E + 1``, where the abort's flush in ``E + 2``
takes the place of the rollback's.

Escalation
----------

The unit counts the failures of the oldest uncommitted key tile. The tile
is named by its job-wide index, the number of commits with
``cmt_slot_release`` since the job or its latest restart began (the fault
manager takes the compared ``cmt_cmp_*`` commits). A rollback and a
sequencer-pair reload or restart each count as one failure of the tile that
is oldest when it starts. A reload does not renumber the tiles. A failure of another tile starts the count again at 1, and a
release in the same cycle as a failure counts first. A restarted job numbers
its tiles from 0 again, so a tile that fails before a restart and again
after it counts twice, and three upsets on three different tiles of one job
never escalate.

===== ==================================================================
count action
===== ==================================================================
1     re-run
2     refetch the slot of the oldest uncommitted slice, then re-run
3     fatal
===== ==================================================================

The slot is read from ``cmt_head_slot`` when the settle time ends, and only
if ``cmt_head_valid`` is high then. With no uncommitted slice the second
failure only re-runs. A double-bit error in a Q buffer or K/V slot adds its
buffer to the refetch list at once, whatever the count. When several buffers
are due, Q buffers go first, then slots in increasing order, one refetch at
a time. The count is cleared by a ``job_start`` without ``jq_restarted``
(a new job) and by an ``eng_clear`` that does not belong to a restart.

Both comparisons of the escalation's tile, with the tile index and with the
index plus one, are made from flops, and a release in the cycle only
selects between the two. This keeps the 32-bit comparison off the path from
``cmt_valid`` to the escalation and the event queue.

A tile-sum refetch of the read DMA is a failure too when it refetches the
fill of the oldest uncommitted tile. Tile ``m`` always lives in slot
``m mod 4`` (Sequencer page, Fills and tile commands), so the read DMA names
the slot of every refetch on ``rd_sum_refetch_slot`` and the unit compares
it with the low two bits of the tile index. The refetch raises the count by
one and starts nothing, because the read DMA answers the fill only after a
clean pass. When it is the third failure it is fatal, with class 6 from
unit 2. A refetch that meets a rollback or restart in one cycle counts
first, so the rollback then sees the higher count. Refetches of tiles fetched ahead
are not counted, and neither are refetches outside a job or while a restart
or reload runs, as for the other failures.

For example, take a job whose first tile (slot 0) shows a tile-sum mismatch
that refetches twice before a clean pass. Tile 0 is the oldest uncommitted
tile from ``job_start`` on, so its count stands at 2 when its slices are
issued. A score check failure of tile 0 is then the third failure:
``flt_fatal`` rises in the next cycle with class 2 from unit 6, no rollback
follows, and the job queue ends the job FATAL once the fatal flush has
settled. The same holds for any other
third failure of that tile, and a third refetch of the same fill is fatal in
the read DMA itself (``rd_sum_fatal``). The top-level case
``esc_sum_twice_score_fatal`` runs this example (Verification, Escalation
cases).

Failure sources
---------------

=============================== ===== ================== =======================================
report                          class ``FAULT_STATUS``   action
=============================== ===== ================== =======================================
``sa_chk_valid & sa_chk_fail``  2     SCORE_CHECKSUM     rollback
``oa_done & oa_done_fail``      3     OUT_CHECKSUM       rollback
``ls_mismatch`` rise, bit 3     4     LOCKSTEP           rollback
``ls_mismatch`` rise, bit 0     4     LOCKSTEP           reload, or job restart
``ls_mismatch`` rise, bits 1,   4     LOCKSTEP           one recovery counted, no rollback
2 and 4
``cmt_timeout``                 5     DEADLINE           rollback
``spad_wr_refused``             4     LOCKSTEP           rollback, for a committed region or a place
                                                         parity error (``spad_wr_refused_par``);
                                                         the cause unit tells them apart
``spad_err_double``, Q or K/V   6     REFETCH            rollback with a refetch of that buffer
``spad_err_double``, O or RS    7     UNCORRECTABLE      ``flt_uncorrectable``, no rollback
``spad_err_single``             1     CORRECTED          one event per corrected word
``jq_ecc_corrected``            1     CORRECTED          descriptor copy, one event, logged as region 4
``jq_ecc_uncorrectable``        7     UNCORRECTABLE      descriptor copy, the job queue ends the job,
                                                         logged as region 4
``rd_sum_refetch``              6     REFETCH            event and ``FAULT_REFETCHED``; counts as a
                                                         failure of the oldest uncommitted tile
                                                         when ``rd_sum_refetch_slot`` names its slot
``rd_sum_fatal``                15    FATAL              fatal at once
``nrm_redrain_fatal``           15    FATAL              fatal at once
``wr_redrain_fatal``            10    REDRAIN_LIMIT      fatal at once, unit 3
``reg_par_err``                 15    FATAL,             fatal at once
                                      CONFIG_PARITY
=============================== ===== ================== =======================================

A mismatch of the softmax pair is treated as a compute rollback. The read
DMA, write DMA and normalizer pairs recover by themselves (Architecture, DMA
pairs, and the Lockstep pairs page): the read DMA abandons and replans its
incomplete fills, the write DMA drops its unissued bursts and has the
normalizer pair drain the sub-block again, and the normalizer drains again
from the first row. The fault manager only records their mismatches. It sets ``FAULT_STATUS.LOCKSTEP``, sends a class 4
event and pulses ``flt_rollback`` and ``flt_recovered_inc`` once, so the job
gets its RECOVERED flag and one more ``RECOVERIES``. It neither holds the
sequencer nor counts towards escalation, and it never makes the unit fatal.
During a job every rising edge counts. Outside a job, during an abort, and
from the cycle in which the unit becomes fatal, only the status bit is set.
The third write-DMA or read-DMA mismatch of one drain or fill comes with
``wr_redrain_fatal`` or ``rd_rec_fatal`` in its own cycle, so it is fatal
and is not counted. Recoveries that meet in one cycle (up to three of these
pairs and a rollback or restart) are kept in a small count and pulse ``flt_rollback``
one per cycle, so every one is counted. ``ls_mismatch`` is taken on its
rising edge, so a comparator output that stays high counts once.

A double-bit error in ``O`` or the row state is ended by the job queue with
UNCORRECTABLE. The scratchpad raises ``spad_uncorrectable`` for every double
error, in any region, so with the safety layer the top level must send
``flt_uncorrectable`` (one cycle later, O and row-state regions only) to the
job queue instead. A double error in a Q buffer or K/V slot outside a job
sets UNCORRECTABLE and nothing else.

Every single or double error is logged through ``flt_ecc_log`` with the
region and word address of the scratchpad report, which is the
``FAULT_ECC_ADDR`` format. The Q buffer is bit 10 of a Q word address and the
K/V slot bits 10:9 of a K/V word address (Architecture, Scratchpad ports).
When the scratchpad reports a Q and an O double error in the same cycle it
names the Q word only, so the O error is then handled as a Q refetch.

Fault-collector events
----------------------

Each class keeps a saturating count of the events it still owes (1,023 for
corrected ECC, 7 for the others). In every cycle the highest-ranked class
with an event owed, counting the reports of that cycle, sends one event on
``fc_event_valid`` and ``fc_event_class`` in the next cycle. The rank is
corrected ECC, score check, output check, lockstep, deadline, refetch, then
uncorrectable data, self-test and fatal. Events that arrive together thus
leave one per cycle in that order, and an event arriving later overtakes
lower-ranked ones still waiting. ``flt_event_valid`` and ``flt_event_class``
are the same signals for the register file, and ``flt_corrected_inc`` and
``flt_refetched_inc`` pulse with the class 1 and class 6 events.

For example, two corrected words, all four check and lockstep reports and a
read DMA refetch in cycle ``t`` give classes 1, 1, 2, 3, 4, 5, 6 in cycles
``t + 1`` to ``t + 7`` and one rollback.

Class 2 to 5 events are sent for failures that start or join a rollback or
restart, and class 4 for every restart and every DMA or normalizer recovery
during a job, except during an abort and from the fatal cycle on. The
normalizer's failing drain checks (``nrm_chk_redrain``) send class 3 under
the same rule. A normalizer recovery and a rollback lockstep failure in one
cycle owe two class 4 events.
Class 6 is sent for every ``flt_refetch`` and every ``rd_sum_refetch``, and
``FAULT_REFETCHED`` counts both, also when the refetch is fatal, so three
tile-sum mismatches of one fill give the events 6, 6, 6, 15. ``flt_rollback`` and ``flt_recovered_inc``
pulse once per rollback or restart in its hold cycle and once per DMA or
normalizer recovery,
which the job queue counts in ``RECOVERIES``. ``flt_corrected`` pulses in the cycle after any corrected
word, for the job's CORRECTED flag.

Fatal
-----

The third failure, the watchdog, ``rd_sum_fatal`` (the read DMA's third
tile-sum refetch of one fill), ``nrm_redrain_fatal`` (the normalizer pair's
third re-drain of one drain) or ``reg_par_err`` (configuration parity of the
register file or of the job queue's descriptor copy) raises ``flt_fatal``
one cycle after the report. The three inputs are levels and are fatal with
or without a job. ``flt_fatal``, ``fc_fatal_p = 1`` and ``fc_fatal_n = 0``
stay, and ``flt_hold`` and ``flt_err_pending`` stay high with them, until
``rst_n`` or ``eng_clear``: an engine reset after a fatal fault brings the
unit back to idle in the next cycle, with the escalation count and the
refetch list cleared. The one exception is the first ``eng_clear`` after a
``flt_restart``, which belongs to that restart and leaves fatal alone. The
logs and counters in the register file are not touched. A fatal input that
is still high after the engine reset makes the unit fatal again in the next
cycle, with a new fatal event, while one that stays high during fatal is
not reported again.

In the fatal cycle ``flt_fatal_event`` pulses with the cause, and
``FAULT_STATUS.FATAL`` (and WATCHDOG) is set. ``FAULT_STATUS.CONFIG_PARITY``
is set when ``reg_par_err`` rises, also while the unit is already fatal for
another cause, and with every fatal event it causes. A class 15 event
follows through the queue. The failure that made the unit fatal sets its own
``FAULT_STATUS`` bit but sends no class 2 to 5 event and no
``flt_rollback``. The same holds for every other failure in the fatal cycle
and later, the self-recovering pairs' mismatches included.

The Interface chapter gives no class to the watchdog and no unit numbers
beyond the injection table, so ``FAULT_CAUSE`` is filled as follows:

================================ ================ ========================================
cause                            class            unit
================================ ================ ========================================
configuration parity             15               9 (register file or job queue)
watchdog, or a flipped pending   15               0 (fault manager)
tile-sum refetch fatal, or a      6                2 (read DMA)
tile-sum refetch that is the
third failure of its tile
re-drain fatal                   4                5 (normalizer pair)
third failure of a tile, a       9                1 (sequencer pair)
sequencer-pair mismatch
score check                      2                6
output check                     3                7
lockstep mismatch                4                pair ``u - 1`` gives unit ``u`` (lowest)
deadline                         5                1 (commit controller, sequencer pair)
double error in Q or K/V         7                8 (scratchpad)
write refused for a committed    4                8 (scratchpad)
region
write refused for its place      4                10 (scratchpad, place parity)
parity
================================ ================ ========================================

With several reports in the fatal cycle the first row that applies is taken.
A refused write is fatal only as the third failure of its tile. When one
cycle's report covers both kinds of refusal, ``spad_wr_refused_par`` is high
and unit 10 is named. Either refusal sends the same class 4 event and sets
``FAULT_STATUS.LOCKSTEP``, so only a fatal cause tells them apart.

A unit that becomes fatal during a job (``job_active`` high and no
``eng_clear`` in the cycle of the report) also flushes the arrays, as an
abort does. Nothing commits once it is fatal, but the slices already in the
score array, the softmax pair and the output array would otherwise hand
their P rows, ``O`` writes and ``oa_done`` pulses to the next job, after
the engine reset's ``eng_clear``. With the report in cycle ``t``:

=========================== =============================================================
cycle                       event
=========================== =============================================================
``t``                       fatal report on the input
``t + 1``                   ``flt_fatal``, ``flt_hold`` and ``flt_err_pending`` rise
                            (``S_FATAL_FLUSH``)
``t + 2``                   ``flt_flush`` pulses
``t + 3`` to ``t + 18``     settle, ``RZF_FLUSH_SETTLE`` (16) cycles
``t + 19``                  ``flt_abort_done`` rises (``S_FATAL``)
=========================== =============================================================

``flt_abort_done`` then stays until the ``eng_clear`` that ends the fatal
state. A fatal report during an abort's flush lets that flush run on, so
``flt_abort_done`` still rises in ``A + 19``, and one after ``A + 19``
keeps it high. There is no other flush while the unit is fatal. Outside a
job the arrays are empty, and ``flt_abort_done`` rises with ``flt_fatal``.

The job queue, on ``flt_fatal``, stops taking descriptors, ends the running
job with FATAL once ``flt_abort_done`` is high and every outstanding AXI
transaction has completed (the read DMA's idle includes every outstanding
read ID and the write DMA's every write response), and writes its record.
An engine reset after a fatal fault waits for the same, so its ``eng_clear``
never meets a slice of the fatal job, however soon after the fault it is
written.

Job watchdog
------------

While ``job_active`` is high, ``WATCHDOG_LIMIT`` is not 0 and the unit is
not fatal, every cycle without ``cmt_valid`` and without ``axi_activity`` is
counted, and any such cycle restarts the count. The count is kept as a
10-bit prescaler and a down-counter of 1,024-cycle units loaded from
``WATCHDOG_LIMIT`` in the first quiet cycle. With ``L = WATCHDOG_LIMIT`` and
the last active cycle ``A``, ``flt_fatal`` rises in cycle
``A + 1024 * L + 2``. A change of the limit takes effect at the next activity.
``axi_activity`` is one bit that the top level forms as the OR of every AXI
handshake of the master port. The watchdog keeps counting during a rollback.

Self-test
---------

With ``SELFTEST.START`` set (``reg_selftest_run``) the unit waits until
``jq_busy`` is low, then visits the five pairs in order and then the job
queue's controller comparator (``jq_selftest`` out, ``jq_st_mismatch`` in).
A unit that is not built (a pair outside ``LS_BUILT``, or the job queue's
comparator without the safety layer) takes one cycle. For a built unit
``ls_selftest`` or ``jq_selftest`` pulses in the first cycle of the visit
(``S``), which starts its comparator's walk (Architecture, Lockstep pairs).
The unit passes when its mismatch arrives in ``S + 1`` to ``S + 8`` and
stays low in ``S + 133`` to ``S + 139``, where a comparator that failed its
walk reports, and the visit ends in ``S + 148``. The pair's mismatch is
masked from the error path in ``S + 1`` to ``S + 139``, the comparator's
walk and report (``RZF_LS_ST_CYCLES`` cycles from the pulse), so the walk
starts no rollback and no class 4 event. The mask is a flop, and in its
last cycle it also clears the unit's rising-edge detector, so a mismatch
that is still high in ``S + 140`` is taken there as a new rise. These are
the cycles in which the sequencer pair ignores its own comparator (Sequencer
pair, Self-test), so a real mismatch in ``S`` or from ``S + 140`` on, which
the pair takes as a fault, always reaches the reload or restart. Each unit that passes sends a class 8 event at the end of
its visit and sets its bit of ``SELFTEST.PASS`` (``flt_selftest_pass``); one
that fails sets its bit of ``SELFTEST.FAIL`` (``flt_selftest_fail``). Both
fields clear at the start. After the last unit ``flt_selftest_done`` pulses
with ``SELFTEST_PASS`` if every built unit passed, otherwise
``SELFTEST_FAIL``, and the register file clears START. With
``LS_BUILT = 5'b11000`` the softmax pair is pulsed four cycles after the
cycle in which ``jq_busy`` is seen low, the normalizer pair 149 cycles later
and the job queue's comparator 149 cycles after that, and
``flt_selftest_done`` pulses 451 cycles after that cycle.

The read DMA ORs its two planner comparators, so their walks run together
and show as one unit. A failing walk of either is seen in the report window,
but a comparator whose output is stuck low is hidden by the other one's
walk. The read DMA, the write DMA and the normalizer pair pass their
comparator's level on ``ls_mismatch`` from ``S + 1`` to ``S + 139``, also
while a recovery runs, so a comparator that fails its walk reports in
``S + 133`` to ``S + 136`` and fails here. One whose output is stuck low
gives no report in ``S + 1`` to ``S + 8``, one stuck high reports in
``S + 133`` to ``S + 139``, and both fail too.

The self-test does not stop the job queue from taking a descriptor while it
runs, but ``flt_fill_hold`` is high from the cycle after the one in which
``jq_busy`` is seen low up to the cycle of ``flt_selftest_done``, so the
sequencer pair starts no fill and no drain of a job taken meanwhile until
the self-test has ended (Architecture, Lockstep pairs). That is 451 cycles
with ``LS_BUILT = 5'b11000`` and 895 with all five pairs. The descriptor
fetch of such a job is AXI activity, so the job waits less than one
1,024-cycle unit of the watchdog.

Injection
---------

When ``INJ_CTRL.ARM`` is seen the unit waits for the next ``slc_fire``
(issues in the cycle ARM is first seen do not count). With ``slc_fire`` in
cycle ``X`` and delay ``D = INJ_CTRL[31:16]`` the request is made in cycle
``X + 1 + D``:

======= ============================================================ =============================
target  request                                                      ``flt_inj_done``
======= ============================================================ =============================
1       ``spad_inj_arm`` with region ``INJ_ADDR[17:16]``, word        the cycle after
        ``INJ_ADDR[15:0]``, group ``INJ_ADDR[28:24]`` and mask        ``spad_inj_done``
        ``INJ_MASK``, held until ``spad_inj_done``
2       ``ls_inject_cmp[u - 1]`` for one cycle, units 1 to 5          with the request
3       ``inj_chk_score`` (unit 6) or ``inj_chk_out`` (unit 7) for    with the request
        one cycle
4       ``ls_inject_shadow[u - 1]`` for one cycle, units 1 to 5       with the request
======= ============================================================ =============================

``flt_inj_done`` clears ARM in the register file. Other targets and units
send nothing but still end with ``flt_inj_done``. Clearing ARM before the
request abandons the injection without a done, and for target 1 it also drops
``spad_inj_arm``. The injection itself starts no rollback; the fault it
plants does.

Without the safety layer
------------------------

With ``RZF_HAS_SAFETY = 0`` every output rests: no hold, no pending, no
flush, no event, ``fc_fatal_p = 0`` and ``fc_fatal_n = 1``, and no test
request. ``flt_abort_done`` stays low as well. No rollback holds the
sequencer in this build, so the slices of an aborted job run to their
commits and the job queue waits for ``seq_idle`` before its clear. The
top level may also leave the unit out, with ``flt_abort_done`` tied low.

Ports
-----

======================== ===== ===== ==============================================================
port                     dir   width meaning
======================== ===== ===== ==============================================================
``clk``, ``rst_n``       in    1, 1  clock and synchronized reset
``eng_clear``            in    1     job queue: ends a rollback or fatal, clears the count
``job_active``           in    1     job queue: a job runs
``job_start``            in    1     job queue: first cycle of a job, also of a restarted one
``job_abort``            in    1     job queue: the job is being ended or restarted
``job_abort_due``        in    1     job queue: ``job_abort``, and the cycle before it rises for an
                                     error or an engine reset
``jq_busy``              in    1     job queue ``STATUS.BUSY``, the self-test waits for it to fall
``sa_chk_valid``,        in    1, 1  score array check report
``sa_chk_fail``
``oa_done``,             in    1, 1  output array slice done and its check result
``oa_done_fail``
``ls_mismatch``          in    5     pair mismatches, bit ``u - 1`` for unit ``u``
``cmt_timeout``          in    1     commit controller deadline miss
``cmt_valid``,           in    1, 1  a commit, and its slot release
``cmt_slot_release``
``cmt_head_valid``,      in    1, 2  oldest uncommitted slice exists, and its slot
``cmt_head_slot``
``seq_drains_idle``      in    1     every drain that left the sequencer pair has been
                                     written, none waits in its release queue
``drn_valid``            in    1     the sequencer pair offers a drain command
``spad_err_single``      in    6     corrected words this cycle
``spad_err_double``      in    1     uncorrectable word this cycle
``spad_err_region``,     in    2, 16 region and word address of the reported word
``spad_err_addr``
``rd_sum_refetch``       in    1     read DMA refetched a tile
``rd_sum_refetch_slot``  in    4     with a tile-sum refetch, one-hot: the slot of its fill
``spad_wr_refused``      in    1     scratchpad refused a write into a committed region
``spad_wr_refused_par``  in    1     with ``spad_wr_refused``: a place parity check failed
``rd_sum_fatal``         in    1     level: read DMA, third tile-sum refetch of one fill
``nrm_redrain_fatal``    in    1     level: normalizer pair, third re-drain of one drain
``wr_redrain_fatal``     in    1     pulse: write DMA, third address-generator mismatch of one drain
``jq_ecc_corrected``     in    1     pulse: job queue, single-bit error corrected in the descriptor copy
``jq_ecc_uncorrectable`` in    1     pulse: job queue, double-bit error in the descriptor copy
``jq_ecc_word``          in    4     codeword of the descriptor copy's error, for ``FAULT_ECC_ADDR``
``reg_par_err``          in    1     level: configuration parity error (register file OR job queue)
``axi_activity``         in    1     any AXI master handshake this cycle
``slc_fire``             in    1     a slice was issued (``slc_valid & slc_ready``)
``flt_err_pending``      out   1     error pending, nothing commits
``flt_hold``             out   1     replay unit holds the sequencer
``flt_abort_done``       out   1     the abort's or the fatal flush has settled; with
                                     ``seq_idle`` it lets the job queue clear the engine
``flt_flush``            out   1     pulse, arrays and commit controller drop uncommitted slices
``flt_refetch``          out   1     pulse, refill ``flt_refetch_buf`` with a new epoch
``flt_refetch_kind``     out   1     0 Q buffer, 1 K/V slot
``flt_refetch_buf``      out   2     Q buffer or slot
``seq_refetch_done``     in    1     pulse, the refetch fill is done
``flt_replay``           out   1     pulse, re-issue the uncommitted slices
``rp_done``              in    1     pulse, the replay is accepted
``flt_restart``          out   1     pulse, to the job queue: restart the running job
``flt_reload``           out   1     pulse, to the sequencer pair and the replay unit:
                                     reload from the record
``flt_reload_drop_head`` out   1     with ``flt_reload``: abandon the oldest
                                     uncommitted slot
``flt_reload_drop_q``    out   2     with ``flt_reload``: Q buffers to abandon
``flt_reload_drop_kv``   out   4     with ``flt_reload``: K/V slots to abandon
``flt_fill_hold``        out   1     level: no new fill request, ``t + 1`` to ``P`` of a reload
                                     or restart, and through the self-test, when the sequencer
                                     pair holds its drains with it
``seq_rld_ok``           in    1     the sequencer pair's record can back a reload
``seq_fill_idle``        in    1     no fill request is on offer
``jq_restarted``         in    1     pulse from the job queue: the job runs again
``flt_fatal``            out   1     level, fatal until ``rst_n`` or ``eng_clear``
``flt_rollback``         out   1     pulse per rollback, to the job queue
``flt_corrected``        out   1     pulse, corrected ECC word, to the job queue
``flt_uncorrectable``    out   1     pulse, double error in O or row state, to the job queue
``fc_event_valid``,      out   1, 4  fault-collector event
``fc_event_class``
``fc_fatal_p``,          out   1, 1  dual-rail fatal, ``0, 1`` healthy
``fc_fatal_n``
``flt_status_set``       out   12    ``FAULT_STATUS`` set pulses
``flt_event_valid``,     out   1, 4  the fault-collector event, to the register file
``flt_event_class``
``flt_fatal_event``,     out   1, 4, pulse with the fatal cause, to ``FAULT_CAUSE``
``flt_fatal_class``,           8
``flt_fatal_unit``
``flt_corrected_inc``    out   1     ``FAULT_CORRECTED`` increment
``flt_recovered_inc``    out   1     ``FAULT_RECOVERED`` increment
``flt_refetched_inc``    out   1     ``FAULT_REFETCHED`` increment
``flt_ecc_log``,         out   1, 8, ``FAULT_ECC_ADDR`` update
``flt_ecc_region``,            16
``flt_ecc_word``
``flt_selftest_done``    out   1     pulse, self-test finished
``flt_selftest_pass``,   out   6, 6  ``SELFTEST.PASS`` and ``SELFTEST.FAIL``, one bit per comparator
``flt_selftest_fail``
``flt_inj_done``         out   1     pulse, injection made, clears ARM
``reg_watchdog_limit``   in    32    ``WATCHDOG_LIMIT``
``reg_selftest_run``     in    1     ``SELFTEST.START``
``reg_inj_ctrl``,        in    32 x3 ``INJ_CTRL``, ``INJ_MASK``, ``INJ_ADDR``
``reg_inj_mask``,
``reg_inj_addr``
``spad_inj_arm``,        out   1, 2, scratchpad injection request
``spad_inj_region``,           16,
``spad_inj_addr``,             5,
``spad_inj_group``,            32
``spad_inj_mask``
``spad_inj_done``        in    1     the scratchpad made the flip
``ls_selftest``          out   5     self-test pulse per pair
``jq_selftest``          out   1     self-test pulse of the job queue's controller comparator
``jq_st_mismatch``       in    1     that comparator's output during its walk
``ls_inject_cmp``        out   5     comparator input flip per pair
``ls_inject_shadow``     out   5     shadow injection per pair
``inj_chk_score``        out   1     fail the next score-array row check
``inj_chk_out``          out   1     fail the next output-array row check
======================== ===== ===== ==============================================================

Every output is a flop or a small decode of flops (``flt_hold``,
``ls_selftest``, the counter increments), gated by the build parameter. The
parameters are ``RZF_HAS_SAFETY`` and ``LS_BUILT`` (5 bits, one per pair,
``5'b11000`` for the softmax and normalizer pairs).

Checker
-------

``rzf_fault_chk`` is bound to every instance. It checks that the flush comes
only under a hold that was already high, that refetch and replay come more
than ``RZF_FLUSH_SETTLE`` cycles after the last flush, that the replay never
comes with pending set or with a refetch still owed its done, that only one
refetch is outstanding, that the hold falls only after ``rp_done``,
``jq_restarted``, ``eng_clear`` or four cycles after ``flt_reload``, that
``flt_reload`` comes more than ``RZF_FLUSH_SETTLE`` cycles after the flush
with no drain outstanding and no fill on offer, that ``flt_restart`` is a single pulse
that comes after the flush of its hold, with no drain outstanding in the
cycle before and none still unanswered, that hold and pending stay
and no refetch or replay comes while a restart is unanswered, that no step
but one flush leaves after the first cycle of a ``job_abort``, that
``flt_abort_done`` rises ``RZF_FLUSH_SETTLE + 1`` cycles after a flush (or
with ``flt_fatal``) and stays under the hold until ``eng_clear``, that the fatal
pair is always complementary outside reset and follows ``flt_fatal``, that
fatal stays until ``eng_clear`` and keeps hold and pending, that no step but
the fatal flush in its first two cycles runs while fatal and
``flt_abort_done`` falls with it, that a ``flt_rollback`` outside a hold (a
normalizer recovery) comes with no error pending, and that event classes,
self-test pulses and injection requests are valid and one-hot.

Verification
------------

The ``fault_mgr`` unit test drives the unit as the arrays, the pairs, the
scratchpad, the commit controller, the sequencer and the replay unit would,
and checks cycle numbers written from this page: the rollback of each of the
four sources, escalation to a head-slot refetch and to fatal with its cause,
the count restarting at a failure of another tile, tile-sum refetches of the
oldest uncommitted tile (two refetches and a score failure, fatal with class 2;
a refetch, a rollback that refetches the head slot and a second refetch, fatal
with class 6 from unit 2; a refetch in the cycle of a failure, counted first)
and of tiles fetched ahead or outside a job (not counted), three refused writes
on one tile for each kind of refusal (a plain rollback with a class 4 event, a
head-slot refetch, then fatal with class 4 from unit 8 or unit 10) and a
refusal with a softmax-pair mismatch in one cycle (unit 4), a failure during the settle time and
during the wait for ``rp_done``, two reports a cycle apart, ``eng_clear`` in
a rollback, reset in mid-rollback and in fatal, the event order with every
source in one cycle and with later arrivals, ECC logging and the refetch
target of Q and K/V double errors, the self-test of both built pairs passing
(no fill hold while the queue is busy, ``flt_fill_hold`` from the cycle after
the queue is seen idle through the cycle of the done), failing with a pair that never fires and with a mismatch at nine cycles,
normalizer mismatches (one count, event and status each, no hold, no
escalation after five of them, one in the cycle of a rollback start counted a
cycle later, one during a rollback that leaves its timing alone, none
counted without a job), each injection target with its delay, and the
watchdog at limits 1, 2 and 0 and without a job. For the sequencer pair it
checks the restart timing against a job-queue model that pulses
``eng_clear`` six cycles and ``jq_restarted`` with ``job_start`` twelve
cycles after ``flt_restart``, failures during a restart, a restart that waits 200 cycles
for ``jq_restarted`` through an ``eng_clear``, a restart during a rollback
and one joining a rollback in its hold cycle, a restart that waits for an
outstanding drain and then for a waiting drain command (with failures during
the wait), an ``eng_clear`` during that wait, a fatal input during a restart
(kept through the restart's ``eng_clear``, cleared by the next one) and a
mismatch without a job. The count per tile is checked with three mismatches
on one tile (the third fatal in the next cycle with class 9 and unit 1, no
third restart, the fatal flush in ``t + 2``, two class 4 events and a class
15 event), with a
restart, a rollback and a score failure on one tile (fatal at the score
failure with class 2), with three mismatches on three tiles of one job
(three restarts, not fatal), with one tile failing before and after two
restarts (fatal at the third), with a release in the cycle of the third
mismatch (a restart), with restarts that the job queue answers without a
``job_start``, and with a new job after two restarts, whose first two
mismatches restart it again. It checks read-DMA and write-DMA mismatches (counted,
no hold, never fatal) and three self-recovering pairs with the softmax pair
in one cycle (four counts in four cycles). The abort tests give up a
rollback with a refetch that is never answered, a rollback in its hold
cycle, one in its settle time (flushed again) and a restart before
``flt_restart``, and take a restart answered during an abort. Each is
checked against the abort's cycle table (one flush in ``A + 2``,
``flt_abort_done`` from ``A + 19``, both with the hold until ``eng_clear``)
with nothing more counted. They then send a failure of every source during
an abort (status bits only, no event, no count), failures after ``A`` and
after ``A + 19`` (no second flush), an ``eng_clear`` during the flush (no
``flt_abort_done``) and a fatal input during the flush and after it (no
second flush, ``flt_abort_done`` still in ``A + 19`` and kept), and check
that an abort without a failure raises no hold, flush or
``flt_abort_done``. In the cycle in which ``job_abort_due`` rises ahead of
``job_abort`` they send an output check failure (held from the next cycle,
flushed in ``A + 2``, no rollback, no count, no class 3 event,
``OUT_CHECKSUM`` set), a sequencer-pair mismatch (no restart, no count, no
class 4 event) and a write-DMA mismatch (no count, no event, no hold), and a
score failure one cycle earlier, which is counted and then given up, with
the abort's flush in place of its own.
The fatal tests send three write-DMA and three read-DMA mismatches, the
third with its fatal input (events 4, 4, 15 and two counts, nothing for a
later mismatch or drain check), three tile-sum refetches, the third with
``rd_sum_fatal`` (events 6, 6, 6, 15), and a failure in the hold cycle that
meets a fatal input (no event of its own). The restart model raises
``job_abort`` during its restarts as the job queue does. Each fatal input is checked
during a job and without one, with its cause, the class 15 event, the
``FAULT_STATUS`` bits, the fatal flush in ``t + 2`` and ``flt_abort_done``
in ``t + 19`` during a job (with ``flt_fatal`` and no flush without one),
the fatal state and ``flt_abort_done`` cleared by ``eng_clear``, fatal again
while the level stays, and a plain rollback afterwards. The escalation tests
check the fatal flush at every third failure, that ``eng_clear`` ends the
fatal state and that the next failure is a first failure again.
``fault_mgr_nosafety`` checks that every output rests with
``RZF_HAS_SAFETY = 0``, ``flt_abort_done`` included, also through an abort
decided with a score failure, and ``fault_mgr_pairs`` runs the self-test with all
five pairs built (the fill hold through the cycle of the done, one silent pair, and a mismatch of
another pair during a visit, the sequencer pair, that still restarts the
job). It also checks the end of the mask during a job: a sequencer-pair
mismatch in ``S + 140`` restarts the job at once, a level from ``S + 138``
to ``S + 141`` is taken in ``S + 140``, and one in ``S + 139`` alone is
masked. The checker was shown to fire on two planted errors
(a broken fatal pair and a settle time one cycle short), applied to copies of
the RTL.

The bench holds ``seq_rld_ok`` low except in the reload test, so every
other sequencer-pair mismatch takes the restart path. The reload test holds
``seq_rld_ok`` and ``seq_fill_idle`` high and no drain outstanding, and
checks the cycle table above with ``W = t + 2`` and ``P = t + 19``: one
flush, ``flt_reload`` in ``P``, the hold and ``flt_err_pending`` falling in
``P + 5``, no restart, refetch or replay, and one class 4 event. It then
drops ``seq_rld_ok`` during the settle time and expects ``flt_restart`` in
``t + 19`` instead of the reload. The buffers abandoned with the reload
(``flt_reload_drop_*``) are not checked here. The reload path also runs in
the top-level sequencer-pair cases, and its stand-in in ``seq_reload``
follows the cycle table above.

Not covered here: the saturation of the event counts. The unit in the top
level is tested by the top-level cases (Verification).
