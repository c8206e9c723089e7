Softmax statistics unit
=======================

The softmax unit (``rzf_softmax``) takes one row of 16 scores per cycle from
the score array and sends one row of 16 P16 probabilities with its rescale
factor ``alpha`` to the output array. On the way it scales the scores by
``c``, adds the scaled bias in a job with ``BIAS``, masks them, finds the new row maximum together with the row's old
``m``, runs 16 exp2 lanes for ``p`` and a 17th for ``alpha``, rounds to P16
and sums the row into the new ``l``, which it writes back to the row state.
Every step follows the Softmax and Exp2 sections of the Numerics chapter.

The datapath is one pipeline of 31 register stages (34 with the bias
hardware) that moves as a whole. It holds only for the output skid buffer or
for a row-state word that has not come back yet, so with ``p_ready`` high and
row state on time it takes a new row in every cycle.

=================== ======= ==================================================
parameter           default meaning
=================== ======= ==================================================
``RZF_HAS_BIAS``    0       builds the bias add; with 0 ``sc_bias`` is unused
                            and the BIAS flag is not decoded
``RZF_HAS_SAFETY``  1       builds the ``p_par`` parity; with 0 ``p_par`` is 0
=================== ======= ==================================================

===================== =========================================================
module                contents
===================== =========================================================
``rzf_softmax``       stage valids, job constants, row-state queues, max,
                      P16, output skid and command queue
``rzf_fifo_clear``    flop FIFO with a synchronous clear, for the command and
                      both row-state queues
``rzf_skid_clear``    two-entry output skid buffer with a synchronous clear
``rzf_softmax_mask``  key-tail and causal masks of a row, three stages
``rzf_exp2``          one exp2 lane, five stages
``rzf_softmax_sum``   ``sum16`` tree and ``(alpha (*) l_old) (+) sum16``
``rzf_fp32_mul``      shared FP32 multiplier, three stages (``s (*) c`` and,
                      with the bias hardware, ``b (*) LOG2E``)
``rzf_fp32_add``      shared FP32 adder, three stages (the bias add,
                      ``x (-) m_new`` and the sum tree)
===================== =========================================================

The two queue modules are primitives. ``rzf_fifo`` and ``rzf_skid`` are
built on them with the clear tied low, so that their other users keep their
port lists. We chose this over a clear port on ``rzf_fifo`` and ``rzf_skid``
themselves, because Verilog-2005 has no default value for an input port and
every existing instance would have had to connect it.

Pipeline
--------

A row enters stage 0 in the cycle after its ``sc`` transfer. The table
gives the stages without the bias hardware. With it, stages 4 to 6 are the
bias add and every later stage moves up by three, so masking is stage 7 and
``l_new`` leaves stage 33.

========== ================================================================
stage      work
========== ================================================================
0          scores, row, sub-block, write copy, ``key_base``, ``row_pos``;
           with the bias hardware the bias row, or zeros for a job without
           ``BIAS``
1 to 3     ``s (*) c`` in 16 multipliers, ``b (*) LOG2E`` in 16 more with the
           bias hardware; the masks beside them
(4 to 6)   bias hardware only: ``(s (*) c) (+) (b (*) LOG2E)`` in 16 adders,
           the masks delayed beside them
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
after its ``sc`` transfer, 35 with the bias hardware.

The slice command travels in a queue rather than with every row: row 0
pushes it on ``sc`` and row 15 pops it on ``p``. The queue needs one entry for
every slice that has a row in the pipeline or the skid, and one for the slice
whose row 0 arrives. Four entries cover the 33 rows of the pipeline and the
skid. The bias hardware raises that to 36 rows, which can span four slices
(for example 1 + 16 + 16 + 3 rows), so that build has eight entries. With
four it would refuse ``sc`` for two cycles in every third slice.

The mask and the row-state word stay in step with the bias add. The masks
are formed in stages 1 to 3 as before and wait three stages in a delay line,
and the row-state word is taken at the masking stage, so the eight-entry
row-state queues still suffice: at most eight rows (stages 0 to 7) hold an
entry.

Job constants
-------------

At ``job_start`` the unit takes ``SCALE``, ``LEN_K``, ``CAUSAL_OFFSET``, the
CAUSAL flag and, with the bias hardware, the BIAS flag from ``job_desc`` and
computes ``c = scale (*) LOG2E``. A
subnormal ``scale`` reads as a zero of its sign. ``sc_ready`` stays low for
five cycles from ``job_start``, until ``c`` is in place. ``eng_clear`` drops the
constants as well, so the unit waits for the next ``job_start``. A flush
keeps the constants and computes ``c`` again from the scale it holds (see
Flush below).

Bias
----

With the bias hardware each key's score gets its BF16 bias ``b`` from
``sc_bias`` as Numerics, Softmax step 1 defines it:
``x = (s (*) c) (+) (b (*) LOG2E)``. The bias is widened to FP32 by
appending 16 zero bits, and the multiplier reads a zero exponent field as a
zero of its sign, which is the BF16 denormals-are-zero rule. The product
runs in parallel with ``s (*) c`` and the sum takes one adder of three
stages, so no stage holds both a multiply and an add. A NaN of either
product becomes the canonical NaN in the adder.

A job without ``BIAS`` uses the same pipeline with ``b`` forced to ``+0`` at
stage 0, whatever ``sc_bias`` carries. Then ``b (*) LOG2E = +0`` and the
adder returns ``s (*) c`` bit for bit, except that ``-0 (+) +0 = +0``. Step
3 turns that ``-0`` into ``+0`` anyway, so every result equals that of the
unit without the bias hardware, and only the latency differs. The
throughput stays at one row a cycle.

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
slice ``(t, s)``. In terms of ``sc`` that is 32 cycles (35 with the bias
hardware) in which the pipeline moves between row 15 of ``(t, s)`` and
row 0 of ``(t+1, s)``. A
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

The scale, lengths, offset and flags are kept, and ``c`` is computed
again from the held scale, so ``sc_ready`` stays low for five cycles from
the flush, as after ``job_start``. Recomputing gives the same bits, and in
a lockstep pair it also repairs a ``c`` flop that a fault has changed. The
fault manager waits ``RZF_FLUSH_SETTLE`` (16) cycles before the replay, so
the recompute costs nothing. A flush while no job constants are loaded
(after reset or ``eng_clear``) leaves the unit waiting for ``job_start``.

P and alpha parity
------------------

With the safety layer the unit forms ``p_par`` as the row leaves the last
stage and stores it in the output skid beside the row: bit ``j`` is the XOR
of the 24 bits of P value ``j`` on ``p_data``, and bit 16 the XOR of the 32
bits of ``p_alpha``. In the lockstep pair both copies form it and the
comparator covers it with the rest of ``p``, so a fault between the
comparator's view and the output array's point of use is caught by the
array's parity check. For example, a row with ``p_0 = 0x3F8000`` (1.0) and
every other P value and ``alpha`` zero has ``p_par = 0x00001``, because
``0x3F8000`` has seven one bits. Without the safety layer ``p_par`` is 0.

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
``sc_bias``      256   the row's 16 BF16 bias values beside ``sc_data``, key
                       ``j`` at bits ``16j+15 .. 16j``; read only with the bias
                       hardware and in a job with ``BIAS``
``rs_rd_gnt``    1     grant of the ML read; a missing grant delays the row,
                       which is safe although the port is always granted
``rs_rd_ml``     64    ``{l, m}`` of the ML read
================ ===== =========================================================

Special cases
-------------

* A masked key is ``-inf`` whatever its score and bias, NaN included.
* A NaN bias on a visible key makes ``x`` NaN and so the row NaN. An
  infinite bias makes ``x`` infinite of its sign unless the scaled score is
  the opposite infinity, which gives NaN. A BF16 bias that is subnormal
  reads as a zero of its sign.
* A sum ``(s (*) c) (+) (b (*) LOG2E)`` below ``2^-126`` flushes to a zero of
  its sign, and a ``-0`` sum becomes ``+0`` at the masking stage.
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
the same testbench on the lockstep pair (see the lockstep page). Every P
row's ``p_par`` is checked against the parity of the model's P values and
``alpha``.

``softmax_bias`` and ``softmax_pair_bias`` run the same testbench on builds
with ``RZF_HAS_BIAS = 1`` and add four jobs with ``BIAS``: random scores and
biases over eight sub-blocks at full rate, a job of special biases (NaN of
both signs, infinities, ``-0``, BF16 subnormals, values that overflow once
scaled, and NaN biases on keys hidden by the key tail and the causal mask),
a job of scores and biases near ``2^-126`` whose sums flush to zeros of
either sign, and a job with stalls and a flush in mid-slice. Every job
without ``BIAS``, in every build, carries random bias bit patterns (NaN
included) on ``sc_bias`` that must have no effect, so these jobs check that
the bias build gives exactly the results of the plain unit. The vector
generator fails unless the bias jobs contain masked and visible NaN biases,
flushed sums and ``-0`` sums. The full-rate jobs must see no stall on
``sc``.
``softmax_fp32`` checks the shared adder and multiplier against the model's
FP32 operations. ``rzf_softmax_chk`` holds the handshake, row order,
occupancy, write-before-P and flush properties, and binds the queue checker
to ``rzf_fifo_clear`` and ``rzf_skid_clear`` with the clear treated as a
reset.
