Sequencer pair
==============

The sequencer pair (``rzf_seq_pair``) runs the tile sequencer and its commit
controller in delayed lockstep. Each copy is one ``rzf_seq`` and one
``rzf_commit``, wired to each other as in the top level: the commit
controller's ``cmt_*`` outputs drive the sequencer, and the sequencer's
``drn_valid``, ``drn_bank`` and ``drn_block_last`` drive the commit
controller's drain queue. Each copy's ``err_pending`` also drives its
sequencer's ``drn_hold``, so no drain starts while an error is pending. The
main copy drives every output of the pair. The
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
``u_in_delay``      input delay line, 1960 bits
``u_out_delay``     output delay line, 451 bits
``u_cmp``           comparator, 451 bits in eight groups
``u_done_delay``    ``seq_done`` of the main copy, four cycles
=================== ============================================================

Ports
-----

The pair has the ports of both units less the ones they drive in each other,
with the sequencer's slice and tile-command ports renamed to the names of the
top-level nets (``seq_slc_*``, ``seq_ktile_*``, ``seq_vtile_*``). The commit
controller's ``slc_*`` inputs keep their names, because they come from the
replay unit's output and not from the sequencer. ``err_pending``,
``cfg_deadline_margin``, ``rec_flip``, ``rec_rd_idx`` and ``rec_rd_data`` are
the commit controller's. Four ports are new.

==================== ===== ===== ==================================================
port                 dir   width meaning
==================== ===== ===== ==================================================
``ls_mismatch``      out   1     the copies disagree, ``RZF_LS_CMP_LAT`` cycles
                                 after the compared outputs differ
``ls_selftest``      in    1     one-cycle pulse, force a mismatch
``ls_inject_cmp``    in    1     one-cycle pulse, flip bit 0 of the comparator's
                                 main-side input (``cmt_replay_block_end``)
``ls_inject_shadow`` in    1     one-cycle pulse, flip the shadow's ``job_start``
==================== ===== ===== ==================================================

``seq_done`` changes its timing. It is the main copy's ``seq_done``
``RZF_LS_DELAY + RZF_LS_CMP_LAT`` (4) cycles late, and it is suppressed when
``ls_mismatch`` is high in that cycle or has been high since the last
``job_start`` or ``eng_clear``. Every other output is the main copy's own,
without delay.

Shadow inputs
-------------

The input delay line carries, in this order: ``job_start``, ``job_active``,
``job_abort``, ``eng_clear``, ``fill_ready``, ``job_desc``, ``fill_done``
with its kind, buffer, epoch and non-finite flags, ``flt_refetch`` with its
kind and buffer, ``seq_slc_ready``, ``seq_ktile_ready``, ``seq_vtile_ready``,
``drn_ready``, ``cfg_deadline_margin``, ``err_pending``, the commit
controller's ``slc_*`` inputs, ``oa_done`` with tag and fail,
``sa_chk_valid`` with tag and fail, ``flt_flush``, ``wr_drain_done``,
``rec_flip`` and ``rec_rd_idx``.

``ls_inject_shadow`` flips ``job_start``, the first of them. A spurious
``job_start`` restarts the shadow's planner and drain queue whether a job is
running or not, so every injection changes the shadow's outputs within a
few cycles (three in the unit test, against two for a comparator flip). A
flip of a handshake or report input would often meet a cycle in which the
input is ignored and test nothing.

Compared outputs
----------------

All outputs of both units of the main copy are compared, ``seq_done`` first
and ``cmt_replay_block_end`` last, 451 bits. Each payload is ANDed with its
valid before the delay line and the comparator: the fill, slice, tile-command
and drain fields with their valid, the commit fields (``cmt_tag`` to
``cmt_qbuf``) with ``cmt_valid``, ``cmt_bank`` with ``cmt_bank_release``, the
head slot and Q buffer with ``cmt_head_valid`` and the replay command with
``cmt_replay_valid``. The commit controller's slice queue carries no reset,
so an invalid replay or head field differs between the copies after reset.
The levels (``seq_idle``, the buffer epochs, the stall events,
``rec_rd_data``, ``cmt_drain_room``, ``cmt_drains_idle``, ``cmt_halted``,
``cmt_timeout``, ``cmt_uncorrectable``, ``cmt_rec_corrected``) are compared
as they are.

Reset and completion
--------------------

Reset works as in the softmax pair. The shadow's reset is asserted with
``rst_n`` and released ``RZF_LS_DELAY`` edges later through
``rzf_reset_sync``, and ``cmp_enable`` rises through a delay line of the
same depth fed with 1.

A mismatch is recovered by restarting the job (Architecture, Sequencer pair),
and the job queue must not complete a job whose copies disagreed. The main
copy's ``seq_done`` reaches the comparator two cycles after it leaves the
copy and its comparison shows on ``ls_mismatch`` two cycles after that, so
the pair takes ``seq_done`` from a four-cycle delay line and gates it with
``ls_mismatch``. A mismatch also sets a blocking flop that holds ``seq_done``
low until the next ``job_start`` or ``eng_clear``, because by the time the
main copy finishes the copies may agree again, for example after a
comparator flip or a fault that disturbed one handshake. The restart clears
the flop with its ``eng_clear``. A self-test pulse while the queue is idle
sets it too, and the next ``job_start`` clears it.

For example, the main copy pulses ``seq_done`` in cycle ``t``. It is compared
in ``t + 2``, and the pair passes it on in ``t + 4`` unless ``ls_mismatch``
is high in ``t + 4`` or was high in any cycle since the job started.

The four extra cycles delay the job's record and the start of the next job by
four cycles. Slices, fills and drains are not delayed.

Without the safety layer
------------------------

With ``RZF_HAS_SAFETY = 0`` the pair holds the main copy alone.
``seq_done`` is the sequencer's own, ``ls_mismatch`` is 0 and the test
inputs are unused.

Irreversible actions
--------------------

The Safety layer section of the Architecture chapter asks for commit-record
updates, slot and bank releases and completions to come from compared
outputs. The pair does this for ``seq_done`` only. Commits, releases, fill
requests, drain commands and the replay port leave from the main copy
directly, because taking them from the compared stream would add four cycles
to every commit and fill and to the read-after-write distances that the
scoreboard relies on.

A wrong output of the main copy is caught by the comparator four cycles
later. The fault manager then holds the engine, so nothing commits, and the
job queue restarts the job, which clears every unit and runs the job again
from its descriptor, so rows already written are written again. A wrong slot
release can start a refill early, but the refill's read takes far longer
than the four cycles in which the slices that still use the slot could
commit. A wrong drain command is not covered in the same way. The restart
waits until every drain handed out has been written (Fault manager, Job
restart), so a wrong drain accepted by the normalizer before the mismatch is
written in full. Rows inside the job's output are written again by the
restart, but a drain whose head or position was disturbed writes its rows at
that position. Taking the drain commands from the compared stream would
close this gap. The handshake then needs a small queue in the pair that
releases a command only after its comparison, and the restart has to wait
for the drains that left that queue rather than for those the main copy
handed out.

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
releases.

Then one fault per job, each followed by an ``eng_clear`` as in a restart:
a comparator flip 40, 500 and 900 cycles into a job and in the cycle in
which the main copy's ``seq_done`` is compared, and a shadow flip 5, 300 and
800 cycles into a job. Each comparator flip must give exactly one cycle of
``ls_mismatch``, two cycles after the flip, and each shadow flip must raise
``ls_mismatch`` no earlier than that. No job with a fault may pass
``seq_done``. A shadow flip, a comparator flip and a self-test while idle
follow, and a last job with refetches must run without a mismatch after
all these clears.

``seq_pair_single`` runs the jobs without faults on the pair built with
``RZF_HAS_SAFETY = 0``, with ``seq_done`` undelayed.

``rzf_seq_chk`` and ``rzf_commit_chk`` are instantiated on the pair's
outputs, which are the main copy's, and ``rzf_lockstep_chk`` is bound to the
comparator. The shadow gets no checker in this test, because an injection
makes it diverge on purpose.

Two planted errors, applied to copies of the RTL, made ``seq_pair`` fail: a
``seq_done`` not gated by ``ls_mismatch`` (caught by the flip at
``seq_done``) and a ``seq_done`` without the blocking flop (caught by the
flips in mid-job).

The stand-in of ``seq_sched`` expected the refetch to end at its fill's
answer when the buffer was released by a commit in the same cycle. The
sequencer ends it at the release, one cycle sooner, and the copy of the
stand-in here accepts the earlier of the two.
