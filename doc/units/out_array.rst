Output array
============

The output array (``rzf_out_array``) computes
``O_new = alpha O_old + P V_t`` for one 16-row sub-block per slice and
writes it to the O bank ``wrbank``, one O word (16 rows x 4 columns) per
cycle, so a slice takes ``d/4`` cycles. Its 16 x 16 PEs are arranged as 16
rows by four groups of four columns. A group takes two consecutive O words
at a time and alternates between them cycle by cycle, so each PE column
carries two output columns and each column's add chain has a two-cycle loop.
The four groups take the word pairs in turn, and together they accept one O
word and put one out every cycle. The chain of every column starts from
``alpha (*) O_old``, formed by 64 FP32 multipliers as the word arrives from
the O bank ``rdbank``, or from ``+0`` in the first slice of a sub-block.

==================== ==========================================================
module               contents
==================== ==========================================================
``rzf_out_array``    instances below, the 16 x 16 PE grid, O write register
``rzf_out_ctrl``     P buffer states, V tile loads, word issue, pair timing
``rzf_out_pbuf``     three P buffers with alphas, row drivers
``rzf_out_vregs``    two V operand sets, pair registers, column drivers
``rzf_out_base``     64 ``rzf_fp32_mul`` for ``alpha (*) O_old``, hold register
``rzf_out_pe``       one PE: products, ``rzf_dot4``, add chain
``rzf_p16_mul4``     four exact P16 x BF16 products for ``rzf_dot4``
==================== ==========================================================

``rzf_dot4``, ``rzf_acc_add`` and ``rzf_lzc`` are shared with the score
array, and ``rzf_fp32_mul`` is the shared FP32 multiplier.

P buffers
---------

Rows of ``p`` fill three buffers, one slice each, 16 P16 values and the
``alpha`` of every row. The command is taken from row 0. ``p_ready`` is high
while the buffer being filled is free or partly filled. A full buffer runs
once its V tile is loaded and the buffer before it has issued all its words.
A buffer is free again once the drivers have read it for the last time,
eight cycles after its last word was granted.

We keep three buffers because two cannot hold the slice period. A slice's
buffer is in use from its first row (16 cycles of filling), through ``d/4``
cycles of issue, to eight cycles after its last grant. With two buffers that
is more than two slice periods at ``d`` of 48, 64 and 80 (at ``d = 64``, 40
cycles against 32), and the array would lose up to eight cycles per slice.

Word issue and pairs
--------------------

The running buffer issues its ``d/4`` O words in order, one per cycle. For
a continuing slice each word is an O read of address ``32 s + w`` in bank
``rdbank`` and counts once it is granted. A first slice reads nothing, and
each of its words counts at once. Words ``2n`` and ``2n + 1`` form a pair,
and pair ``n`` of the job goes to group ``n mod 4``. Everything a pair does
is timed from the cycle ``x`` in which its second word is granted:

============ ================================================================
cycle        step
============ ================================================================
earlier      first word granted, its V columns copied into the group's
             pair registers one cycle later
``x + 1``    second word's V columns copied, group driver step 0
``x + 2``    PE inputs, eight cycles: first word key group 0, second word
             key group 0, first word key group 1, and so on
``x + 3``    second word's ``O_old`` arrives and goes into the multipliers
``x + 5``    first word's base reaches the adders, straight from the
             multipliers or from the hold register
``x + 6``    second word's base reaches the adders
``x + 8``    last driver read, and the P buffer is released after the last pair
``x + 13``   first word's ``O_new`` on the PEs, ``x + 14`` the second word's
``x + 14``   ``o_wr_en`` for the first word, ``x + 15`` for the second
``x + 16``   ``oa_done`` with the tag, after the last pair of the slice
============ ================================================================

Because both words of a pair must reach the PEs one cycle apart, the first
word's ``alpha (*) O_old`` is kept in a hold register when a missing grant
delays the second word. A missing grant thus costs one cycle and nothing
else. Pairs start at least two cycles apart and a group's pairs at least
eight, so the groups never overlap and the write port carries at most one
word per cycle.

PE pipeline
-----------

The PE has the stages of the score PE: drivers, products (16 x 8
significand products), align, round (``T_g``) and the two add stages. A
slot that starts a column's chain adds ``T_0`` to the base on the adder's
``in_base`` input instead of to the loop value. The two columns of a pair
alternate in the two-stage loop, so each chain meets its own previous sum,
and the chain order
``(((base (+) T_0) (+) T_1) (+) T_2) (+) T_3`` is kept exactly.

Unit synthesis of ``rzf_out_pe`` alone at 480 MHz on the ASAP7 slow corner
(same flow as the score PE) gives a worst setup slack of 147 ps, in the align
stage, for 901 um^2. ``rzf_fp32_mul``, timed alone the same way, has 619 ps
of slack. The PE run is ``make -f syn/pe/pe.mk synth-unit-pe``, which does
not include ``rzf_fp32_mul``.

V tiles
-------

A ``vtile`` command is taken whenever no other load is pending, and loads
``16 x ceil(d/32)`` word pairs through the V read port (pair ``64 + 4j + p``
holds columns ``32p`` to ``32p + 31`` of key ``j``). The set must first be
free of the tile it holds, two tiles back.

Unlike the score array, the output array sees a tile's slices long after
the tile command, because they arrive through the softmax. We therefore
number tiles in the array itself. Tile commands are numbered in the order
they are taken, and slices by the changes of operand set in the P stream,
since the sequencer gives consecutive tiles different sets. Both counts restart at ``job_start``. A
load of tile ``m`` starts once the P stream has reached tile ``m - 1`` and
no buffer still waiting to issue holds a slice of tile ``m - 2``, and a
slice of tile ``m`` issues only when its set holds tile ``m``. The first
load word lands after the last V copy of the old tile, because
``RZF_SPAD_RD_LAT`` is at least 3.

Ports beyond the contract
-------------------------

============= === ===== ====================================================
port          dir width meaning
============= === ===== ====================================================
``job_start`` in  1     restarts the tile numbering (contract signal from
                        the job queue)
``oa_busy``   out 1     a PE group runs a pair this cycle (the ``PERF_OUT``
                        and ``PERF_MACS`` event)
============= === ===== ====================================================

The V and O read data ports are named ``v_rd_data`` and ``o_rd_data``.

Checksum column
---------------

The output checksum column of the safety layer is not built yet. It is
planned as one more PE pair per row fed with ``vsum`` and ``vabs`` in place
of V, with products rounded with R32 (``rzf_dot4`` with ``PROD_W = 24`` and
``EXP_BIAS = 150``). Its bases ``alpha (*) C`` and ``alpha (*) A`` would come
from the same alpha registers of the P buffer as the 64 multipliers of
``rzf_out_base``.

Corner cases
------------

* A first slice never drives ``o_rd_en``, and its chains start from ``+0``.
* While ``rst_n`` is low, and until the first clock edge after it rises,
  ``p_ready`` and ``vtile_ready`` are low and no read, write or ``oa_done``
  is asserted.
* ``eng_clear`` returns every control register, the V set states included,
  to its reset state. It must only come while the array is idle.
* The V columns beyond ``d`` that a word pair carries at ``d`` of 48, 80 and
  112 are loaded and never used.

Verification
------------

The ``pe_out`` test runs column pairs through ``rzf_out_pe`` with the base
from ``rzf_fp32_mul``, alternating as in the array, against vectors from the
reference model, random and directed. The ``out_array`` test runs the whole
array at ``d`` of 32, 48, 64 and 128 with behavioural V and O ports (fixed
``RZF_SPAD_RD_LAT``, random missing grants) and checks every O write and
every ``oa_done`` against O states the model computes slice by slice. Tile
commands go out as early as the sequencer may send them. Each ``d`` runs a
reset in mid-slice, a clean run of four back-to-back tiles that measures
the slice period at every tile change (0 extra cycles at every ``d``), and a
stress run with missing grants and gaps in the P stream. The bound checker
``rzf_out_array_chk`` checks the handshakes, the P row order, the O read
and write streams of every slice, ``oa_done`` order and timing, the pair
spacing and group use, and the quiet ports in reset.
