Softmax statistics unit
=======================

The softmax unit (``rzf_softmax``) takes one row of 16 scores per cycle from
the score array and sends one row of 16 P16 probabilities with its rescale
factor ``alpha`` to the output array. On the way it scales the scores by
``c``, masks them, finds the new row maximum together with the row's old
``m``, runs 16 exp2 lanes for ``p`` and a 17th for ``alpha``, rounds to P16
and sums the row into the new ``l``, which it writes back to the row state.
Every step follows the Softmax and Exp2 sections of the Numerics chapter.

The datapath is one pipeline of 31 register stages that moves as a whole. It
holds only for the output skid buffer or for a row-state word that has not
come back yet, so with ``p_ready`` high and row state on time it takes a new
row in every cycle.

===================== =========================================================
module                contents
===================== =========================================================
``rzf_softmax``       stage valids, job constants, row-state queues, max,
                      P16, output skid and command queue
``rzf_softmax_queue`` flop FIFO with a synchronous clear, for the command and
                      both row-state queues
``rzf_softmax_skid``  two-entry output skid buffer with a synchronous clear
``rzf_softmax_mask``  key-tail and causal masks of a row, three stages
``rzf_exp2``          one exp2 lane, five stages
``rzf_softmax_sum``   ``sum16`` tree and ``(alpha (*) l_old) (+) sum16``
``rzf_fp32_mul``      shared FP32 multiplier, three stages
``rzf_fp32_add``      shared FP32 adder, three stages
===================== =========================================================

Pipeline
--------

A row enters stage 0 in the cycle after its ``sc`` transfer.

========== ================================================================
stage      work
========== ================================================================
0          scores, row, sub-block, write copy, ``key_base``, ``row_pos``
1 to 3     ``s (*) c`` in 16 multipliers; the masks beside them
4          masked keys to ``-inf``, ``-0`` to ``+0``
5          maxima of four groups of four (every pair compared at once);
           old ``m`` and ``l`` from the row-state queue
6          ``m_new`` over the four maxima and the old ``m``, NaN if any
           operand is NaN
7 to 9     ``x (-) m_new`` in 16 adders, ``m_old (-) m_new`` in the 17th
10 to 14   17 exp2 lanes
15         P16 rounding; ``p`` and ``alpha`` forced to ``+0`` where
           ``m_new = -inf``
16 to 30   ``sum16`` tree (four adder levels) and ``alpha (*) l_old`` beside
           it, then the final add into ``l_new``
========== ================================================================

When a row leaves stage 30 it enters the skid buffer that drives ``p``, and
in the same edge the registered row-state write of ``{l_new, m_new}`` is set
up. So a row's write is on ``rs_wr_*`` in the cycle its P row first shows on
``p``. Since the output array fills a whole P buffer before it starts a
slice, the row-state writes of a slice are done before its output slice
starts, and before ``oa_done``. Without stalls a row is on ``p`` 32 cycles
after its ``sc`` transfer.

The slice command travels in a four-entry queue rather than with every row:
row 0 pushes it on ``sc`` and row 15 pops it on ``p``. Four entries cover the
33 rows that the pipeline and the skid can hold.

Job constants
-------------

At ``job_start`` the unit takes ``SCALE``, ``LEN_K``, ``CAUSAL_OFFSET`` and
the CAUSAL flag from ``job_desc`` and computes ``c = scale (*) LOG2E``. A
subnormal ``scale`` reads as a zero of its sign. ``sc_ready`` stays low for
five cycles from ``job_start``, until ``c`` is in place. ``eng_clear`` drops the
constants as well, so the unit waits for the next ``job_start``. A flush
keeps the constants and computes ``c`` again from the scale it holds (see
Flush below).

Masks
-----

Key ``j`` of row ``r`` is visible when ``key_base + j < L_k`` and, with the
causal mask, when ``key_base + j <= row_pos + r + offset``. The mask module
computes both limits relative to ``key_base`` in 35-bit signed arithmetic,
so positions near ``2^32`` and negative offsets need no special case, and
turns each into a 16-bit mask with one compare per key.

Row state
---------

A row that is not in the first slice of its sub-block pushes a read request
(copy ``rdbank``, row ``16 sub + r``) into an eight-entry queue at its
``sc`` transfer. The queue drives ``rs_rd_en`` and pops on ``rs_rd_gnt``, and
the word that comes back ``RZF_RS_RD_LAT`` cycles later goes into a second
eight-entry queue. Stage 4 takes the row's word from there on its way to
stage 5, and the pipeline holds while the word is missing. With the read
granted at once the word is there a cycle before stage 4 needs it. A
first-slice row reads nothing and takes ``m = -inf``, ``l = +0``.

Because a request is made from the ``sc`` transfer, and the register file
returns the old word to a read in the cycle of a write, the first read of
slice ``(t+1, s)`` must come at least one cycle after the last write of
slice ``(t, s)``. In terms of ``sc`` that is 32 cycles in which the
pipeline moves between row 15 of ``(t, s)`` and row 0 of ``(t+1, s)``. A
sequencer that releases ``(t+1, s)`` once row 15 of ``(t, s)`` has shown on
``p`` always meets it, since the score array needs ``d/4`` more cycles.

Flush
-----

``flt_flush`` is the rollback's one-cycle pulse from the fault manager. In
its cycle ``sc_ready`` is low, and at its edge the unit drops every row in
flight: the stage valids of the whole pipeline (the exp2 lanes and the sum
tree included), the command queue, both row-state queues, the output skid
and the pending-read shift register. A row-state write that would follow
in the next cycle is not made. So from the cycle after the flush ``p``,
``rs_wr_*`` and ``rs_rd_*`` stay idle until new ``sc`` rows arrive.

A row-state read granted in the flush cycle or in the ``RZF_RS_RD_LAT``
cycles before it returns its word in the flush cycle or later. That word
never reaches the queue, because the flush empties the queue and clears the
shift register that marks returning words, so the first read of the re-run
gets its own word.

Two things still happen in the flush cycle itself. A row-state write on
``rs_wr_*`` in that cycle is performed, and it belongs to a working copy
that the rollback discards. A P row on ``p`` can still be taken, and the
output array, flushed in the same cycle, drops it.

The scale, lengths, offset and CAUSAL flag are kept, and ``c`` is computed
again from the held scale, so ``sc_ready`` stays low for five cycles from
the flush, as after ``job_start``. Recomputing gives the same bits, and in
a lockstep pair it also repairs a ``c`` flop that a fault has changed. The
fault manager waits ``RZF_FLUSH_SETTLE`` (16) cycles before the replay, so
the recompute costs nothing. A flush while no job constants are loaded
(after reset or ``eng_clear``) leaves the unit waiting for ``job_start``.

Exp2 lane
---------

The lane splits the work of the Exp2 section into five stages of roughly one
multiply each.

======= ====================================================================
stage   work
======= ====================================================================
1       specials; fixed point with 26 fraction bits (shift, then negate for
        a negative argument); ``n``, ``i``, ``r``
2       ``t1 = r * C2 >> 26``, ``r * C1``, the table entry
3       ``v = (r * C1 + r * t1) >> 26``, which is ``r * (C1 + t1) >> 26``
4       ``EXP2_TAB[i] * (2^26 + v)`` as two partial products, split at bit 12
        of ``v``
5       their sum ``M``, and beside it ``M + 2^29`` and ``M + 2^30``; rounding
        picks one of the three, then the exponent and the range
======= ====================================================================

Rounding by selection keeps the increment off the end of the adder, which
is what lets stage 5 close. ``syn/exp2/run.sh`` synthesizes the lane alone
with Yosys for the ASAP7 RVT cells and times it with OpenSTA at the slow
corner and 2083 ps. It needs ``FLOW_HOME``. Before placement it reports a
worst slack of +374 ps, on the high partial product of stage 4.

Ports beyond the contract
-------------------------

================ ===== =========================================================
port             width meaning
================ ===== =========================================================
``sc_bias``      256   the row's 16 BF16 bias values beside ``sc_data``; read by
                       nothing until the bias stream lands
``rs_rd_gnt``    1     grant of the ML read; a missing grant delays the row,
                       which is safe although the port is always granted
``rs_rd_ml``     64    ``{l, m}`` of the ML read
================ ===== =========================================================

Special cases
-------------

* A masked key is ``-inf`` whatever its score, NaN included.
* A row with a NaN score, or a NaN old ``m``, gets ``m_new`` canonical NaN and
  so NaN ``p``, ``alpha`` and ``l``.
* A ``+inf`` score makes ``m_new = +inf``; ``+inf (-) +inf`` is NaN, so the
  row becomes NaN.
* A row with every key masked so far keeps ``m = -inf`` and ``l = +0``:
  stage 15 forces ``p`` and ``alpha`` to ``+0``.
* A new maximum 130 binades above the old one gives ``alpha = +0`` from the
  lane's flush below ``2^-126``.
* Scores are never subnormal (they come out of R32), and the multipliers
  read a zero exponent field as zero.
* ``rst_n`` in the middle of a slice drops every row in flight and both row
  state queues; the next job starts from ``job_start``.
* ``flt_flush`` in the middle of a slice drops the same, and the job goes on
  without a new ``job_start``.

Verification
------------

``exp2_lane`` compares the lane bit for bit with the model's ``exp2.txt``
and with a dense sweep written through the model (every table index, the
neighbours of -127, -126, 0 and 128, random arguments and random bit
patterns), with random stalls, and reports the worst relative error against
``2^y`` in double precision over ``[-126, 0]``, which must stay within
``2^-21``. ``softmax_slices`` runs whole slice sequences from the model's
softmax steps through the unit against a register-file model of the row
state: random scores with eight sub-blocks at full rate, causal masks with
negative and positive offsets and a ragged key tail, a new maximum 130
binades up, NaN and infinite scores, one sub-block over six tiles, a reset
in mid-slice, and random stalls on ``p``, bubbles on ``sc`` and missing read
grants. Two jobs are flushed in mid-slice, each in a cycle in which a
row-state read is granted, and then run again in full without a new
``job_start``; for 16 cycles after each flush nothing may show on ``p`` or
the row-state ports. Engine clears fall between jobs. ``softmax_pair`` runs
the same testbench on the lockstep pair (see the lockstep page).
``softmax_fp32`` checks the shared adder and multiplier against the model's
FP32 operations. ``rzf_softmax_chk`` holds the handshake, row order,
occupancy, write-before-P and flush properties, and binds the queue checker
to ``rzf_softmax_queue`` and ``rzf_softmax_skid`` with the clear treated as
a reset.
