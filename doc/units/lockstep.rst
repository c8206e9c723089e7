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
``rzf_ls_cmp``       XOR of the two sides and a registered two-level OR tree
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

``ls_selftest`` is ORed into the tree behind the XOR, so it raises
``ls_mismatch`` for exactly one cycle, ``RZF_LS_CMP_LAT`` cycles later,
whatever the vectors and ``cmp_enable``. ``ls_inject_cmp`` flips bit 0 of
``cmp_main`` ahead of the XOR, so it acts like a real one-bit difference:
masked while ``cmp_enable`` is low, and cancelled when bit 0 already
differs.

================= ===== ======= ===============================================
port              dir   width   meaning
================= ===== ======= ===============================================
``clk``           in    1       clock
``rst_n``         in    1       asynchronous reset, active low
``cmp_enable``    in    1       compare; low masks every difference
``cmp_main``      in    WIDTH   main copy's outputs, delayed
``cmp_shadow``    in    WIDTH   shadow copy's outputs
``ls_selftest``   in    1       force a mismatch for one cycle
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

``rzf_softmax_pair`` has the ports of ``rzf_softmax`` and four more.
With ``RZF_HAS_SAFETY = 1`` it holds the main copy ``u_main``, the shadow
copy ``u_shadow``, one delay line on the shadow's inputs, one on the main
copy's outputs and one comparator. With ``RZF_HAS_SAFETY = 0`` it holds the
main copy alone, ``ls_mismatch`` is 0 and the three test inputs are unused.

==================== ===== ===== ============================================
port                 dir   width meaning
==================== ===== ===== ============================================
``ls_mismatch``      out   1     the copies disagree, ``RZF_LS_CMP_LAT``
                                 cycles after the compared outputs differ
``ls_selftest``      in    1     one-cycle pulse, force a mismatch
``ls_inject_cmp``    in    1     one-cycle pulse, flip bit 0 of the
                                 comparator's main-side input
``ls_inject_shadow`` in    1     one-cycle pulse, flip bit 0 of the shadow's
                                 ``sc_data`` (key 0, mantissa bit 0)
==================== ===== ===== ============================================

Shadow inputs
   Every input of the main copy goes through the input delay line:
   ``sc_data`` first, then ``job_desc``, ``job_start``, ``eng_clear``,
   ``flt_flush``, ``sc_valid``, ``sc_row``, ``sc_cmd``, ``sc_bias``,
   ``p_ready``, ``rs_rd_gnt`` and ``rs_rd_ml``, 1947 bits. The shadow reads
   no row state of its own. It takes the word that the main copy's read
   returned, two cycles later, which is exactly when its own read of the
   same row would have returned.

Reset
   The shadow's reset is asserted with ``rst_n`` and released
   ``RZF_LS_DELAY`` edges later through ``rzf_reset_sync``, so it leaves
   reset on the same input stream as the main copy, two cycles late. The
   comparator's ``cmp_enable`` is a delay line of the same depth fed with
   1, which rises once both sides show the state after reset. Before that
   the output delay line still holds its reset zeros.

Compared outputs
   All outputs of the main copy, 587 bits: ``sc_ready``, ``p_valid``,
   ``p_row``, ``p_data``, ``p_alpha``, ``p_cmd``, ``rs_rd_en``,
   ``rs_rd_copy``, ``rs_rd_row``, ``rs_wr_en``, ``rs_wr_copy``,
   ``rs_wr_row`` and ``rs_wr_ml``. Each payload is ANDed with its valid or
   enable before it is delayed or compared. The data flops of the unit carry
   no reset and hold whatever the last row left, which differs between the
   copies after reset although no receiver ever reads it. Ten groups of the
   comparator are used.

For example, a flop of the main copy that flips in cycle ``t`` and changes
``p_data`` from edge ``t`` shows on the delayed side after edge ``t + 2``
and raises ``ls_mismatch`` after edge ``t + 4``. The same flip in the shadow
raises it after edge ``t + 2``.

The unit needs no state restore after a mismatch. The rollback's
``flt_flush`` reaches both copies, the shadow two cycles later, and returns
both to idle with ``c`` recomputed from the scale they hold (see the
softmax unit's page). A fault in a main-copy pipeline flop or in ``c`` is
therefore gone after the flush. A fault in the held scale, lengths or
offset of one copy stays until the next ``job_start``, and every re-run
raises ``ls_mismatch`` again until escalation ends the job.

Irreversible actions
~~~~~~~~~~~~~~~~~~~~

The Safety layer section of the Architecture chapter asks for row-state
writes to be performed only with compared addresses and enables. The
softmax pair does not do this yet. ``rs_wr_*`` comes from the main copy
without delay, because the softmax's row-state write of a row must land no
later than the cycle its P row shows (the order that the read-after-write
distances of the sequencer rely on). A wrong write from a faulty main copy
lands in the working copy of the row state, which the rollback that follows
``ls_mismatch`` discards, but a misdirected write that hits a committed copy
is caught only by the scratchpad's check against the commit record, not by
the pair. Taking the writes from compared outputs would delay them by
``RZF_LS_DELAY + RZF_LS_CMP_LAT`` (4) cycles, and the output array would
have to hold a slice until its last row-state write is compared.

Normalizer pair
~~~~~~~~~~~~~~~

The normalizer pair is not built. Its beats to the write DMA are
irreversible, so ``nw`` must be driven from compared outputs. The pair would
hold the main copy's ``nw`` beats in a queue of ``RZF_LS_DELAY +
RZF_LS_CMP_LAT`` (4) entries plus the round trip of ``nw_ready`` and release
a beat to the write DMA only once the comparator has passed the cycle in
which the beat left the main copy. ``nw_ready`` of both copies then comes
from the queue's room rather than from the write DMA. On a mismatch the
queue is dropped and the normalizer reloaded, and the drain restarts from
its first row.

Verification
------------

``lockstep`` runs delay lines of depth 1, ``RZF_LS_DELAY`` and 3, and
comparators of 587 and 4096 bits against a cycle model of their timing. A
walking one over every bit of both comparators must give exactly one cycle
of ``ls_mismatch`` at the specified latency, and each bit one rise. The test
also covers the self-test with the enable high and low, the comparator
injection (masked by the enable, cancelled by a real difference in bit 0),
a reset in the middle of a difference followed by disagreeing vectors while
the enable chain is still low, and 20,000 cycles of random differences,
self-tests, injections and enables.

``softmax_pair`` is the ``softmax_slices`` testbench on the pair
(``RZF_SOFTMAX_PAIR``). Every slice sequence must come out bit-exact
against the model with ``ls_mismatch`` low throughout, including a reset
and two flushes in mid-slice and three engine clears between jobs. It then
pulses ``ls_selftest`` and ``ls_inject_cmp`` while the pair is idle, each of
which must give exactly one cycle of ``ls_mismatch``. Last it flips the
shadow's score input on a row that the model shows to be sensitive to that
bit, and forces bit 10 of the main copy's ``c`` for one cycle. Each must
raise ``ls_mismatch``. After the forced flop the testbench
flushes the pair and runs the job again, bit-exact and without a mismatch.

``rzf_lockstep_chk`` is bound to every ``rzf_ls_cmp``. It requires
``ls_mismatch`` to equal the masked difference, self-test and injection of
``RZF_LS_CMP_LAT`` cycles before, which also keeps it low while the two
sides agree. That the shadow drives nothing is structural: its outputs
reach only the comparator.
