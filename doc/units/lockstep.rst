Lockstep pairs
==============

A lockstep pair runs a second copy of a unit two cycles behind the first.
The main copy drives every output of the pair. The shadow copy sees every
input of the main copy, scratchpad read data and grants included,
``RZF_LS_DELAY`` (2) cycles late and drives nothing. The main copy's outputs
are delayed by the same two cycles and compared with the shadow's, so a
fault that disturbs either copy shows as a difference on the compared
outputs. The delay keeps a single disturbance of the clock or supply from
hitting both copies in the same state.

Every pair is built from the same two modules, and the softmax pair is the
first user.

==================== ==========================================================
module               contents
==================== ==========================================================
``rzf_ls_delay``     delay line, ``DEPTH`` flops per bit, reset to zero
``rzf_ls_cmp``       XOR of the two sides, a registered two-level OR tree and
                     the self-test walk
``rzf_softmax_pair`` two ``rzf_softmax``, their delay lines and the comparator
==================== ==========================================================

Delay line
----------

``rzf_ls_delay`` is a shift register of ``DEPTH`` stages on ``WIDTH`` bits
with an asynchronous reset to zero. Its output shows the input of ``DEPTH``
rising edges ago, and zero for the first ``DEPTH`` edges after reset.

================ ===== ======= ==============================================
port             dir   width   meaning
================ ===== ======= ==============================================
``clk``          in    1       clock
``rst_n``        in    1       asynchronous reset, active low
``delay_in``     in    WIDTH   input
``delay_out``    out   WIDTH   input of ``DEPTH`` edges ago
================ ===== ======= ==============================================

============= ================ ===============================================
parameter     default          meaning
============= ================ ===============================================
``WIDTH``     1                bits
``DEPTH``     2                stages, at least 1; pairs use ``RZF_LS_DELAY``
============= ================ ===============================================

Comparator
----------

``rzf_ls_cmp`` XORs ``cmp_main`` with ``cmp_shadow`` and masks the result
with ``cmp_enable``. The first register level ORs each group of 64
difference bits into one flop, and the second ORs up to 64 group flops into
``ls_mismatch``. A difference on the inputs in the cycle before edge ``k``
therefore shows on ``ls_mismatch`` after edge ``k + 1``: inputs that come
from flops and differ from edge ``k - 1`` raise ``ls_mismatch`` two cycles
later, which is ``RZF_LS_CMP_LAT``, and it stays high for as many cycles as
the difference lasts.

A fan-in of 64 per level is the XOR and three levels of 4-input gates, which
leaves most of the 2.08 ns cycle to wire delay across a wide vector. Two
levels of 64 cover 4096 bits, and a wider comparator fails elaboration
(``rzf_ls_cmp_error_width_over_4096_bits``). A wider pair would need a third
level and so a different ``RZF_LS_CMP_LAT``.

``ls_inject_cmp`` flips bit 0 of ``cmp_main`` ahead of the XOR, so it acts
like a real one-bit difference: masked while ``cmp_enable`` is low, and
cancelled when bit 0 already differs.

Self-test
~~~~~~~~~

An ``ls_selftest`` pulse in cycle 0 starts a walk through the tree, so that
a stuck XOR or OR node cannot stay latent behind the other inputs of its
level. The walk flips bits of ``cmp_main`` ahead of the XOR, like the
injection, from two registered masks (a member mask of 64 bits and a group
mask), so the compare path gains one gate on flop outputs and its latency
stays ``RZF_LS_CMP_LAT``.

============= ==================================================================
cycle         walk
============= ==================================================================
1 to 64       step ``k = cycle - 1``: bit ``k`` of every group (64 ``g + k``,
              where it exists), so each group flop must be set
65 to 128     step ``64 + j``: bit 0 of group ``j`` alone (none beyond the last
              group), so each input of the second level must raise
              ``ls_mismatch``
3 to 130      each step's group flops are checked one cycle after the step and
              ``ls_mismatch`` one cycle after that; a group flop that stays low,
              or ``ls_mismatch`` low after a step that flipped anything, fails
              the walk
133 to 136    ``ls_mismatch`` is held high if the walk failed
============= ==================================================================

The walk and its report take ``RZF_LS_ST_CYCLES`` (140) cycles, and a pulse
in that time is ignored. ``cmp_enable`` is not forced, so a comparator whose
enable is stuck low fails its walk as well. While the vectors agree,
``ls_mismatch`` of a healthy comparator is high from cycle 3 to cycle
``66 + GROUPS`` and low in the report window. A real difference in the same
cycle as a step can cancel the flip of that bit, and one in any cycle of the
walk looks like the walk's own, so the walk is meant for an idle pair. The
fault manager starts it with the queue idle, but a job may start while it
runs. A pair whose own logic acts on ``ls_mismatch`` must therefore hand
nothing out on a verdict inside the walk and must not keep the walk's
mismatches as a fault, as the sequencer pair does (Sequencer pair,
Self-test). For example, the write DMA's comparator of 564 bits has nine
groups, the last of 52 bits. Steps 52 to 63 flip bits of the first eight
groups only, and ``ls_mismatch`` falls after cycle 75.

================= ===== ======= ===============================================
port              dir   width   meaning
================= ===== ======= ===============================================
``clk``           in    1       clock
``rst_n``         in    1       asynchronous reset, active low
``cmp_enable``    in    1       compare; low masks every difference
``cmp_main``      in    WIDTH   main copy's outputs, delayed
``cmp_shadow``    in    WIDTH   shadow copy's outputs
``ls_selftest``   in    1       start the self-test walk
``ls_inject_cmp`` in    1       flip bit 0 of ``cmp_main`` for one cycle
``ls_mismatch``   out   1       registered, the difference of two cycles ago
================= ===== ======= ===============================================

============= ======== ===================================================
parameter     default  meaning
============= ======== ===================================================
``WIDTH``     64       compared bits, 1 to 4096
============= ======== ===================================================

Softmax pair
------------

``rzf_softmax_pair`` has the ports and parameters of ``rzf_softmax``
(``RZF_HAS_BIAS``, default 0, and ``RZF_HAS_SAFETY``, default 1) and six
more ports. Both parameters pass to every copy. With ``RZF_HAS_SAFETY = 1``
it holds the main copy ``u_main``, the shadow copy ``u_shadow``, one delay
line on the shadow's inputs, one on the main copy's outputs and one
comparator. With ``RZF_HAS_SAFETY = 0`` it holds the main copy alone,
``ls_mismatch`` and ``p_par`` are 0 and the three test inputs are unused.

==================== ===== ===== ============================================
port                 dir   width meaning
==================== ===== ===== ============================================
``ls_mismatch``      out   1     the copies disagree, ``RZF_LS_CMP_LAT``
                                 cycles after the compared outputs differ
``ls_selftest``      in    1     one-cycle pulse, force a mismatch
``ls_inject_cmp``    in    1     one-cycle pulse, flip bit 0 of the
                                 comparator's main-side input
``ls_inject_shadow`` in    1     one-cycle pulse, flip bit 0 of the first P
                                 element of the next P row the shadow
                                 offers, on the comparator's shadow side
``p_wr_par``         out   1     parity of ``p_cmd``'s write bank (bits
                                 16:15) and sub-block (bits 6:4)
``rs_wr_par``        out   1     parity of ``rs_wr_en``, ``rs_wr_copy`` and
                                 ``rs_wr_row``, in every cycle
==================== ===== ===== ============================================

Shadow inputs
   Every input of the main copy goes through the input delay line:
   ``sc_data`` first, then ``job_desc``, ``job_start``, ``eng_clear``,
   ``flt_flush``, ``sc_valid``, ``sc_row``, ``sc_cmd``, ``sc_bias``,
   ``p_ready``, ``rs_rd_gnt`` and ``rs_rd_ml``, 1947 bits. The shadow reads
   no row state of its own. It takes the word that the main copy's read
   returned, two cycles later, which is exactly when its own read of the
   same row would have returned.

Shadow injection
   The pair holds the flip from the ``ls_inject_shadow`` pulse until the
   shadow offers a P row (its ``p_valid``), and in that cycle flips bit 0
   of the row's first P element on the comparator's shadow side, so the
   comparison fails whatever the row holds. A flip of a score would not do,
   because the softmax flushes scores that underflow once scaled and
   replaces masked ones. For example, a zero score with its lowest exponent
   bit flipped is 2^-126, which the scale multiply flushes to zero. A flush
   of the pair leaves the flip held, and an ``eng_clear`` that reaches the
   shadow drops it. A pulse between two jobs therefore lands on the first
   P row of the next job, even when that row is fully masked and all zero.

Reset
   The shadow's reset is asserted with ``rst_n`` and released
   ``RZF_LS_DELAY`` edges later through ``rzf_reset_sync``, so it leaves
   reset on the same input stream as the main copy, two cycles late. The
   comparator's ``cmp_enable`` is a delay line of the same depth fed with
   1, which rises once both sides show the state after reset. Before that
   the output delay line still holds its reset zeros.

Compared outputs
   All outputs of the main copy, 604 bits: ``sc_ready``, ``p_valid``,
   ``p_row``, ``p_data``, ``p_alpha``, ``p_cmd``, ``p_par``, ``rs_rd_en``,
   ``rs_rd_copy``, ``rs_rd_row``, ``rs_wr_en``, ``rs_wr_copy``,
   ``rs_wr_row`` and ``rs_wr_ml``. Each payload is ANDed with its valid or
   enable before it is delayed or compared. The data flops of the unit carry
   no reset and hold whatever the last row left, which differs between the
   copies after reset although no receiver ever reads it. Ten groups of the
   comparator are used.

``p_par`` is formed inside each copy ahead of its output register and
leaves the pair from the main copy. Because the comparator sees it together
with ``p_data`` and ``p_alpha``, a fault in the main copy's P row or its
parity raises ``ls_mismatch``, and a fault after the pair's output reaches
the parity check of the output array.

For example, a flop of the main copy that flips in cycle ``t`` and changes
``p_data`` from edge ``t`` shows on the delayed side after edge ``t + 2``
and raises ``ls_mismatch`` after edge ``t + 4``. The same flip in the shadow
raises it after edge ``t + 2``.

The unit needs no state restore after a mismatch. The rollback's
``flt_flush`` reaches both copies, the shadow two cycles later, and returns
both to idle with ``c`` recomputed from the scale they hold (see the
softmax unit's page). A fault in a main-copy pipeline flop or in ``c`` is
therefore gone after the flush. A fault in the held scale, lengths, flags or
offset of one copy stays until the next ``job_start``, and every re-run
raises ``ls_mismatch`` again until escalation ends the job.

The test also checks ``p_wr_par`` of every P row against the write bank and
sub-block of the expected command, and ``rs_wr_par`` in every cycle against
the parity of ``rs_wr_en``, ``rs_wr_copy`` and ``rs_wr_row``.

``softmax_pair_bias`` runs the softmax pair test on a build with
``RZF_HAS_BIAS = 1``, with the jobs with ``BIAS`` of the softmax unit's
page added, and with the same fault-free and fault checks.

Irreversible actions
~~~~~~~~~~~~~~~~~~~~

The Safety layer section of the Architecture chapter asks for row-state
writes to be performed only with compared places. ``rs_wr_*`` comes from
the main copy without delay, because the softmax's row-state write of a row
must land no later than the cycle its P row shows (the order that the
read-after-write distances of the sequencer rely on). Taking the writes
from the delayed compared stream would delay them by
``RZF_LS_DELAY + RZF_LS_CMP_LAT`` (4) cycles, and the output array would
have to hold a slice until its last row-state write is compared.

Instead the pair forms ``rs_wr_par`` and ``p_wr_par`` from the very nets
its comparator takes, and the scratchpad checks them at its bank port
(Architecture, Write place parity). A fault between the comparator tap and
the bank fails that check and the write is refused. A fault inside the main
copy ahead of the tap keeps the parity consistent and is caught by the
comparison, four cycles after the write has been performed. Such a write
lands in the working copy of the row state, which the rollback that follows
``ls_mismatch`` discards, or it is refused by the scratchpad's check against
the commit record when it points into a committed copy.

Verification
------------

``lockstep`` runs delay lines of depth 1, ``RZF_LS_DELAY`` and 3, and
comparators of 587 and 4096 bits against a cycle model of their timing,
which includes its own model of the walk's flips and of its failure report.
A walking one over every bit of both comparators must give exactly one cycle
of ``ls_mismatch`` at the specified latency, and each bit one rise. The test
also covers the self-test walk with the enable high (``ls_mismatch`` high
in each of cycles 3 to 66 and low in the report window) and low (the report
window high), together with six comparators of the widths in the design
(451, 128, 564, 604, 601 and 469 bits), each of which must pass its walk;
the comparator injection (masked by the enable, cancelled by a real
difference in bit 0); a reset in the middle of a difference followed by
disagreeing vectors while the enable chain is still low; and 20,000 cycles
of random differences, self-tests, injections and enables.

``lockstep_planted`` (``dv/unit/lockstep/planted.py``) applies each
deliberate test bug of the table below to a copy of ``rzf_ls_cmp.v`` in the
build folder, builds the testbench on the copy without the bound checker
and runs only the self-test with ``+planted``. Every comparator (the eight
widths above) must hold its report window high. These bugs are never part
of the product.

======================== ========================================================
deliberate test bug      change in the copy
======================== ========================================================
``xor_stuck``            XOR of bit ``WIDTH / 2`` stuck at 0
``xor_stuck_last``       XOR of the last bit, in the last group, stuck at 0
``group_or_stuck``       OR node over members 32 to 63 of group 0 stuck at 0
``group_out_stuck``      first-level OR of the last group stuck at 0
``final_or_input_stuck`` second-level OR input of the last group stuck at 0
======================== ========================================================

``softmax_pair`` is the ``softmax_slices`` testbench on the pair
(``RZF_SOFTMAX_PAIR``). Every slice sequence must come out bit-exact
against the model with ``ls_mismatch`` low throughout, including a reset
and two flushes in mid-slice and three engine clears between jobs. It then
pulses ``ls_selftest`` and ``ls_inject_cmp`` while the pair is idle, which
must give the walk's ``64 + GROUPS`` cycles and exactly one cycle of
``ls_mismatch``.

Shadow injections follow, with two more jobs from the vector generator
(``inject.hex``): one of all-zero scores, and one with the causal mask at
offset -8 on a single key tile, so that rows 0 to 7 of its first sub-block
see no key. Each injection must meet exactly one P row of the shadow and
give exactly one cycle of ``ls_mismatch``, and the P rows stay bit-exact
throughout.

* After a random number of P rows of the first job (random scores).
* While the pair is idle, ahead of each of the two extra jobs. No mismatch
  may follow for 40 cycles, and the flip must then meet the job's first P
  row, which is uniform in the first job and all zero in the second.
* In mid-job, after the scores have stopped and no P row has shown for two
  cycles, one cycle after a flush of the pair. The flip must still be held
  when the flush reaches the shadow and meet the first P row of the job's
  re-run.
* While idle, followed by an ``eng_clear``. The flip must meet no P row of
  the next job, which must run without a mismatch.

A job without an injection runs after the two extra jobs, also without a
mismatch. Last the testbench forces bit 10 of the main copy's ``c`` for one
cycle, which must raise ``ls_mismatch``, then flushes the pair and runs the
job again, bit-exact and without a mismatch.

``rzf_lockstep_chk`` is bound to every ``rzf_ls_cmp``. It requires
``ls_mismatch`` to equal the masked difference of ``RZF_LS_CMP_LAT`` cycles
before, taken on the main side after the walk's flip and the injection, or
the walk's failure report of one cycle before, which also keeps it low while
the two sides agree and no walk runs. That the shadow drives nothing is structural: its outputs
reach only the comparator.

Normalizer pair
---------------

``rzf_norm_pair`` holds two ``rzf_norm``, their delay lines, a comparator, a
queue for the beats of the main copy and a log of the drains whose last beat
the write DMA has not yet passed through its own comparison. The
normalizer's beats to the write DMA and its status pulses are irreversible,
so the pair takes them from compared outputs only. A beat leaves the pair
once the comparator has passed the cycle in which it left the main copy and
the cycle after it, which carries the drain's status. On a mismatch the pair
recovers by itself. It drops what it holds, flushes both copies, tells the
write DMA to drop the open part of the drain and drains every sub-block
still in the log again from its first row. Then it reports the mismatch to
the fault manager, which only counts it (see the fault manager's page). The
scratchpad reads come from the main copy directly, because a read changes
nothing.

With ``RZF_HAS_SAFETY = 0`` the pair holds the main copy alone with
``ls_flush`` tied low, ``nw_drop``, ``ls_mismatch`` and
``nrm_redrain_fatal`` are 0, and ``wr_redrain``, ``wr_drain_taken``,
``wr_held`` and the test inputs are unused.

Ports
~~~~~

The pair has the ports of ``rzf_norm`` without ``ls_flush``, and nine
more.

===================== ===== ===== ================================================
port                  dir   width meaning
===================== ===== ===== ================================================
``nw_drop``           out   1     pulse to the write DMA, drop the part of the
                                  drain in progress that is not yet in a closed
                                  burst
``wr_redrain``        in    1     pulse from the write DMA, recover as after a
                                  mismatch of the pair, without a report
``wr_drain_taken``    in    1     pulse from the write DMA, the oldest drain's
                                  last beat has passed its comparison
``wr_held``           in    1     level from the write DMA, it holds a beat
                                  that it has neither compared nor discarded
``nrm_redrain_fatal`` out   1     pulse with the ``nw_drop`` of the third
                                  recovery that presents the same drain again
``ls_mismatch``       out   1     one-cycle pulse in the first cycle of a
                                  recovery; in the walk window the
                                  comparator's output
``ls_selftest``       in    1     one-cycle pulse, start the comparator's walk
``ls_inject_cmp``     in    1     one-cycle pulse, flip bit 0 of the
                                  comparator's main-side input (``nrm_masked``
                                  bit 0)
``ls_inject_shadow``  in    1     one-cycle pulse, flip bit 0 of the data of
                                  the next beat that the shadow offers, on
                                  the comparator's shadow side
===================== ===== ===== ================================================

The other ports keep their meaning, with two changes in timing. A beat on
``nw`` comes six cycles after the main copy produced it, and the status
pulses (``nrm_nan``, ``nrm_overflow``, ``nrm_masked``) come one cycle after
the write DMA first takes the drain's last beat. ``drn_ready`` is low while
the pair recovers or presents logged drains again, and while the log is
full.

Shadow inputs and compared outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The input delay line carries ``n_rd_data`` first, then ``job_desc``,
``job_start``, ``eng_clear``, the main copy's ``ls_flush``, the main copy's
``drn_valid`` and drain command, ``n_rs_gnt``, ``n_rs_ml``, ``n_rd_gnt`` and
the main copy's ``nw_ready``, 3203 bits. The main copy's drain command is the
one the pair presents to it, from the sequencer or from the log, so the
shadow sees the same replays two cycles late.

The injected flip is held from the pulse until the shadow offers a beat
(its ``nw_valid``) and goes into bit 0 of that beat's data on the
comparator's shadow side, so the comparison fails in that cycle whatever
the beat holds. A flip of an input element would not do, because the
normalization flushes or ignores zero, subnormal, masked and NaN elements.
For example, a zero ``O`` element with its lowest exponent bit flipped is
2^-126, which flushes to zero once divided by ``l``. A flush of the pair
leaves the flip held, and an ``eng_clear`` that reaches the shadow ends it.
A pulse while the pair is idle therefore takes effect with the next
drain.

The compared outputs are ``drn_ready``, ``n_rs_en``, ``n_rs_copy``,
``n_rs_row``, ``n_rd_en``, ``n_rd_bank``, ``n_rd_addr``, ``nw_valid``, the
571 bits of the ``nw`` payload, ``nrm_nan``, ``nrm_overflow`` and
``nrm_masked``, 601 bits in ten comparator groups. Each payload is ANDed with
its valid or enable, and reset is handled as in the softmax pair: the shadow
leaves reset ``RZF_LS_DELAY`` edges late through ``rzf_reset_sync``, and
``cmp_enable`` rises through a delay line of the same depth.

Beat queue
~~~~~~~~~~

The main copy's ``nw_ready`` is a flop of the pair, high while the staging
register and the eight-entry queue have room for one more beat. A beat taken
from the main copy in cycle ``t`` moves as follows.

=========== ================================================================
cycle       step
=========== ================================================================
``t``       the beat leaves the main copy
``t + 1``   staging register; a status pulse of the main copy in this cycle
            belongs to this beat, the drain's last
``t + 2``   in the queue
``t + 5``   ``ls_mismatch`` of the comparator is low, so cycles ``t`` and
            ``t + 1`` compared equal; the beat may move to the output register
``t + 6``   offered on ``nw``
=========== ================================================================

Five beats are in the staging register and the queue at one beat per cycle,
so ``nw_ready`` of the main copy stays high and the pair keeps one beat per
cycle. Once in the output register a beat is offered until the write DMA
takes it, as the handshake requires. Its status, if it is a drain's last
beat, is pulsed one cycle after it is taken. The wait of five cycles rather
than ``RZF_LS_DELAY + RZF_LS_CMP_LAT`` (4) is needed because the main copy
pulses the status one cycle after the drain's last beat, and the last beat
must not leave before its status has been compared.

Recovery
~~~~~~~~

The drain log has 16 entries. A drain is written to it when the main copy
accepts it from the sequencer, and it is retired on ``wr_drain_taken``, when
its last beat has passed the write DMA's comparison. Retiring it when the
write DMA takes the last beat would be too early: the write DMA holds beats
for four cycles or more before its comparison, and a mismatch there discards
them, so the tail of a drain already retired would be lost. A mismatch seen
by the comparator in cycle ``M``, or a ``wr_redrain`` pulse in cycle ``M``,
starts a recovery:

1. In cycle ``M`` the pair raises ``ls_flush`` of the main copy, empties the
   staging register and the queue, and stops presenting drains. The shadow
   sees the flush two cycles later. ``ls_mismatch`` pulses in cycle ``M``
   if the comparator reports, and not for ``wr_redrain`` alone, which the
   write DMA reports itself. A comparator report that comes while a
   recovery on ``wr_redrain`` is pending still pulses ``ls_mismatch`` once.
2. The pair waits until the comparator has been low and ``wr_redrain``
   absent for three cycles after the last of them, so that the comparisons
   of the cycles before the flush are over, until the output register
   is empty, and until ``wr_held`` is low. A beat that is
   already in the output register has been compared and is handed over.
   Waiting for ``wr_held`` makes every beat handed over either compared by
   the write DMA, with its drain's ``wr_drain_taken`` already seen, or
   discarded there, so the oldest drain in the log is exactly the first
   one with a beat that was not written.
3. In the cycle ``G`` in which all hold, the flush ends. ``nw_drop`` pulses
   in ``G + 1``, and the pair presents every drain still in the log again, in
   order, before it takes any new drain from the sequencer. A
   ``wr_drain_taken`` in cycle ``G`` retires its drain before the log is
   read again.

The oldest drain in the log is the one whose beats were leaving. Its beats
that were already handed over are dropped by the write DMA, or written a
second time with the same bytes if they were already closed into a burst.
After a recovery on the pair's own mismatch the later drains in the log had
not handed over any beat. After a ``wr_redrain`` they may have, and the
write DMA has discarded those beats, so they are presented again in full.
A drain's status is pulsed only with the first hand-over of its last beat,
so it counts once per drain however often the drain is presented. The pair
keeps a second pointer into the log for this, the drain after the last one
whose status went out. The drain's O
bank and row-state copy stay live throughout, because the sequencer releases
them only on the drain's ``wr_drain_done``.

For example, take drains A and B in the log, A's first 20 beats handed over
and B's state reads under way, when a forced flop of the main copy changes a
drain read address in cycle ``M - 4``. The pair flushes both copies in
cycle ``M``, hands over the beat waiting in the output register (one of A's
beats, which was compared), and from cycle ``G`` (``M + 4`` at the earliest,
later while the difference lasts) presents A again, then B. The write DMA
drops A's beats that are not yet in a closed burst. A is drained again from
its first row, state reads included, and B from the start.

A fault that makes every attempt mismatch, such as a flip in a copy's job
constants, is not ended by the pair. Each attempt pulses ``ls_mismatch`` and
is counted. The pair counts the recoveries that present the oldest drain in
the log again (a recovery with an empty log presents nothing and is not
counted) and clears the count when that drain is retired. A recovery
counts when the pair's own mismatch or its drain check started it. One that
only ``wr_redrain`` started is counted by the write DMA (DMA pairs page).
The third such recovery, and every later one, pulses ``nrm_redrain_fatal``
together with its ``nw_drop``, and the fault manager ends the job. The pair
itself goes on presenting the drain.

The comparator's self-test walk holds the comparator's output high for
about 75 cycles, and a job can run meanwhile (Fault manager, Self-test).
The pair recovers from the walk as from any mismatch, because no beat can
pass the comparator during the walk. It keeps the walk's window,
``RZF_LS_ST_CYCLES`` cycles from an accepted ``ls_selftest`` pulse, and a
recovery that only mismatches in that window caused is not counted towards
``nrm_redrain_fatal``. A ``wr_redrain``, a failing drain check or a mismatch
outside the window during the same recovery makes it count. In the window
``ls_mismatch`` is the comparator's output itself (``ls_raw``), so the
fault manager sees the walk's first mismatch and a failed walk's report in
cycles 133 to 136 even while a recovery is pending.

``eng_clear`` empties the log, the queue and the output register and
flushes both copies (the shadow two cycles later), so a beat that waits for
the write DMA is withdrawn. This is the one case in which an offer on
``nw`` is withdrawn. It comes after an abort, when ``job_abort`` has held
the write DMA closed, and the beat belongs to the aborted job. A recovery
that is still pending then ends without presenting anything, because the log
is empty.

Verification of the normalizer pair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``norm_pair`` drives the pair with the sub-blocks of ``norm_drain``, from
the model's normalizer rows, into a write DMA model that checks every beat
in drain order and, on ``nw_drop``, goes back to the first beat of the drain
in progress. The model reports ``wr_drain_taken`` four cycles after it takes
a drain's last beat and holds ``wr_held`` high for three cycles after every
beat, as the write DMA's comparison does. Every status pulse must come the
cycle after a drain's last beat is taken and match the model in drain order.
Jobs without a fault, for every head dimension in BF16 and FP32 with
log-sum-exp on and off, partial and empty drains and random stalls, must
show no mismatch and no drop and a beat in every cycle at full rate. Jobs
with back-to-back drains then take one fault each: a one-cycle force of the
main copy's pass word index in mid-drain, a shadow input pulse while the
shadow reads a first pass, a comparator flip at the cycle of a drain's last beat and at the
cycle of its status, and a one-cycle force of the main copy's ``nrm_masked``
in the status cycle. Each must give exactly one ``ls_mismatch`` pulse, at
least one drop, and every drain delivered once and bit-exact with its status
counted once. Two jobs take a ``wr_redrain`` pulse three beats into a drain,
which must give no ``ls_mismatch``, at least one drop and every drain
delivered once. Two jobs take a comparator flip on the first beat of the
main copy in each of three attempts of a drain, which must give three
``ls_mismatch`` pulses, one ``nrm_redrain_fatal`` pulse and every drain
delivered once, the stuck drain on its fourth attempt. No other job may
raise ``nrm_redrain_fatal``. Three jobs take a single ``ls_inject_shadow``
pulse, before the first drain or at a random cycle in mid-job, and five
more take one on drains whose row 0, which holds the first element of every
``O`` word, has a zero ``O`` (four jobs, from model rows with ``O`` = 0) or
is fully masked (one job). Each injection must give exactly one
``ls_mismatch``. Two jobs take the self-test walk in mid-drain followed,
after the walk's window, by a comparator flip on each of the next two
presentations of the re-drained drain, which must give two ``ls_mismatch``
outside the window and no ``nrm_redrain_fatal``. In every walk window
``ls_mismatch`` must equal the comparator's output, show a report within
eight cycles of the pulse and, for a healthy comparator, none in cycles 133
to 139, as the fault manager requires. Two jobs are ended by ``eng_clear`` while beats wait
at a write DMA that is never ready, one of them with a ``wr_redrain``
pending: nothing may be offered afterwards, and the next job must run as
usual. Last, a self-test pulse and a comparator flip while idle must each
give one drop and no beat, the flip one report, and a walk whose comparator
has its failure flag held set, with a comparator flip in the two cycles
before its report, must show the report in cycles 133 to 139. ``norm_pair_single`` runs the
jobs without faults and one ``eng_clear`` job on the pair built with
``RZF_HAS_SAFETY = 0``. The write DMA's side of the drop is verified in
``wdma_write``.

``rzf_norm_pair_chk`` is bound to every pair. It requires that a beat on
``nw`` is never withdrawn and stays stable while it waits, except by
``eng_clear``, after which nothing may be on offer, that ``nw_drop``
never comes with a beat on offer, that status pulses follow a drain's last
beat by one cycle, and that ``ls_mismatch`` comes with ``drn_ready`` low
and, outside the walk window, is a one-cycle pulse. Two planted errors, applied to copies of the RTL, made
``norm_pair`` fail: a release one cycle early (caught by the forced status)
and a missing ``nw_drop``.
