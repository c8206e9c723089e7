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
With the safety layer (``RZF_HAS_SAFETY``, default 1) a checksum column
forms ``Cx`` and ``Ax`` of every row, a row check compares them with the
sums of the O rows as they are written, and the slice writes the observed
sums ``C`` and ``A`` to its row-state copy. The safety layer also checks the
parity ``p_par`` that comes with every P row on every P value where it
enters a PE row and on every ``alpha`` where the O base multipliers take it.

======================== ======================================================
module                   contents
======================== ======================================================
``rzf_out_array``        instances below, the 16 x 16 PE grid, O write register
``rzf_out_ctrl``         P buffer states, V tile numbers, word issue, pair
                         timing, slice spacing
``rzf_tile_loader``      V tile command, pair reads of the load, landing pipe
                         (the same module loads K in the score array)
``rzf_out_pbuf``         three P buffers with alphas and parity, row drivers,
                         checksum row read
``rzf_out_vregs``        two V operand sets with their ``vsum``, ``vabs`` and
                         flag, pair registers, column drivers
``rzf_out_base``         64 ``rzf_fp32_mul`` for ``alpha (*) O_old``, hold
                         register
``rzf_out_pe``           one PE: products, ``rzf_dot4``, add chain
``rzf_p16_mul4``         four exact P16 x BF16 products for ``rzf_dot4``
``rzf_out_cksum``        checksum pass: CA reads, operand registers, checksum PE
``rzf_out_checksum_pe``  ``Cx`` and ``Ax`` of one row a cycle
``rzf_out_check``        row sums, row check, CA writes, ``oa_done``
``rzf_out_rowsum``       sum of one O row over the slice's words
``rzf_out_parity``       parity checks of the row drivers and alphas, one
                         mark per P buffer
======================== ======================================================

``rzf_dot4``, ``rzf_acc_add`` and ``rzf_lzc`` are shared with the score
array, and ``rzf_fp32_mul`` is the shared FP32 multiplier.

P buffers
---------

Rows of ``p`` fill three buffers, one slice each, 16 P16 values and the
``alpha`` of every row, and with the safety layer the row's 17 bits of
``p_par``. The command is taken from row 0. ``p_ready`` is high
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

The chain start flag of each column group has one copy per band of four PE
rows (``oa_drv_first``, 16 flops), so each flop drives 16 PEs. The copies of
a group take the same input and always agree, which the bound checker
asserts, and they carry the ``keep`` attribute so that synthesis does not
merge them. With one flop per group (64 loads) the flag met its budget by
only 140.7 ps in the whole-design netlist.

V tiles
-------

A ``vtile`` command is taken whenever no other load is pending, and loads
``16 x ceil(d/32)`` word pairs through the V read port (pair ``64 + 4j + p``
holds columns ``32p`` to ``32p + 31`` of key ``j``). With the safety layer
three more pairs follow: ``vsum`` (pair 208, words ``RZF_SLOT_VSUM_WORD``
and the next), ``vabs`` (pair 209) and the flag word (pair 210, word ``RZF_SLOT_FLAG_WORD``), into the same
operand set. The tile's flag is the OR of the non-finite flag (bit 0) and
the V flush flag (bit 2). The set must first be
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

================== === ===== ===================================================
port               dir width meaning
================== === ===== ===================================================
``job_start``      in  1     restarts the tile numbering (contract signal from
                             the job queue)
``oa_busy``        out 1     a PE group runs a pair this cycle
``flt_flush``      in  1     pulse from the fault manager: squash every slice
``inj_chk_out``    in  1     pulse: the next row checked fails
``ca_rd_en``       out 1     CA read request
``ca_rd_copy``     out 2     row-state copy (``rdbank``)
``ca_rd_row``      out 7     row ``16 s + r``
``ca_rd_gnt``      in  1     grant, always equal to the request
``ca_rd_data``     in  64    ``{A, C}``, ``RZF_RS_RD_LAT`` cycles after the
                             request
``ca_wr_en``       out 1     CA write
``ca_wr_copy``     out 2     row-state copy (``wrbank``)
``ca_wr_row``      out 7     row ``16 s + r``
``ca_wr_data``     out 64    ``{A, C}`` = ``{Sa, So}``
``oa_done_fail``   out 1     with ``oa_done``: a row of the slice failed
``p_wr_par``       in  1     with every P row: parity of ``p_cmd``'s write bank
                             and sub-block
``o_wr_par``       out 1     with every O write: ``p_wr_par`` of its slice
``ca_wr_par``      out 1     with every CA write: ``p_wr_par`` of its slice
================== === ===== ===================================================

The array never recomputes the place parity. ``p_wr_par`` is stored with the
command of the slice's first P row, travels with the bank and sub-block
through the pair-event pipeline to the O write register and through the
``oa_done`` fields to the row check's CA write register, so a place
disturbed anywhere on that path fails the scratchpad's check (Architecture,
Write place parity). The word of an O write and the row of a CA write
within the sub-block are the array's own and are not covered.

The V and O read data ports are named ``v_rd_data`` and ``o_rd_data``. The
parameter ``RZF_HAS_SAFETY`` (default 1) builds the checksum column and the
row check. With 0 the CA outputs and ``oa_done_fail`` are 0, ``inj_chk_out``
and the CA inputs are unused, no ``vsum``, ``vabs`` or flag word is loaded,
slices are not spaced, ``p_par`` is neither stored nor checked, and
``oa_done`` comes one cycle after the last O write as before.

Checksum column and row check
-----------------------------

The checksum column and the row check work on one row per cycle, so each
takes 16 cycles per slice. To keep them from overlapping, the control grants
the first word of a slice at least 16 cycles after the first word of the
slice before, and likewise for the last words. A slice period is at least 16
cycles anyway (16 P rows), so this costs nothing in a steady stream. After
a stall it can delay a slice by up to 16 cycles.

The checksum pass of a slice begins three cycles after the grant of its
first word (cycle ``f``), so that the O base multipliers have taken the
slice's alphas first. Row ``r`` is handled as follows:

============== ===============================================================
cycle          step
============== ===============================================================
``f + 3 + r``  CA read of row ``16 s + r`` in copy ``rdbank`` (none for a first
               slice)
``f + 5 + r``  ``{A, C}`` returns; the row's P values and alpha are read from
               the P buffer, and ``C`` and ``A`` (``+0`` for a first slice)
               go into the PE operand registers
``f + 6 + r``  checksum PE input, with ``vsum``, ``vabs`` and the flag of the
               slice's operand set
``f + 20 + r`` ``Cx`` and ``Ax`` stored in the slice's entry
============== ===============================================================

The P buffer row and the operand set are read long before they can change:
a buffer is refilled from ``f + 16`` at the earliest (row ``r`` at
``f + 16 + r``), and the checksum words of the next tile in the same set
land at least 27 cycles after ``f``, behind its V words.

The checksum PE multiplies each P16 value by ``vsum`` and ``vabs`` of its
key with 32 ``rzf_fp32_mul`` (R32), feeds the rounded products to eight
``rzf_dot4`` (``PROD_W = 24``, ``EXP_W = 8``, ``EXP_BIAS = 150``), and adds
the four terms of each to ``alpha (*) C`` and ``alpha (*) A`` on an unrolled
chain of four ``rzf_acc_add``, in the order of the output PE. A first slice
multiplies alpha by ``+0``, as the model does, so a NaN alpha gives a NaN
``Cx``. Two entries of 16 rows hold ``Cx``, ``Ax`` and the flag, because the
next slice's pass can finish before this slice's check starts.

Every O word written also goes into 32 row sums (``So`` and ``Sa`` of 16
rows). A row sum adds the four elements of a word pairwise and then
together (``b``), adds ``b`` of words ``4k`` and ``4k + 1`` and of words
``4k + 2`` and ``4k + 3``, adds those two into the chunk's ``sum16``, and adds
the chunks in order. This is the ``sum16`` tree of Numerics, and the first
chunk's sum is taken as it is rather than added to zero, which would turn
``-0`` into ``+0``. The adders run at their two-cycle latency from the write
(``b`` after 4 cycles, the chunk after 8), so the slice's sums are complete
10 cycles after its last O write (``w``).

From ``w + 11`` the check takes one row per cycle. In cycle ``w + 11 + r`` it
writes ``C = So`` and ``A = Sa`` of row ``r`` to copy ``wrbank`` (the port
shows the write one cycle later), and computes
``|So (-) Cx|`` and ``(Ax (*) 2^-17) (+) 2^-116`` in six cycles. A row fails
when the tolerance is finite, the tile is not flagged and the difference is
not at most the tolerance (a NaN difference fails). An infinite ``So``
enters the subtraction as the largest finite value of its sign
(``0x7F7FFFFF`` or ``0xFF7FFFFF``), while ``C`` is written with ``So`` as
summed. The clamp needs no tolerance, because a row with a tolerance that
is not finite is skipped anyway, and its four gate levels sit in front of
the operand register of the subtraction, behind the row select. ``oa_done`` and
``oa_done_fail`` follow the last row's result at ``w + 33``, which is 32
cycles later than without the safety layer.

The CA row-state ports rely on the timing of the row-state file: a read is
always granted (``ca_rd_gnt`` equals ``ca_rd_en``) and returns ``{A, C}``
(``A`` in bits 63 to 32) exactly ``RZF_RS_RD_LAT`` (2) cycles after the
request, and a write is performed at the end of the cycle in which
``ca_wr_en`` is high. The array reads copy ``rdbank`` and writes copy
``wrbank``, which are never the same copy in a slice, and a slice's reads
come after the previous slice of its sub-block has committed, so they never
meet a write to the same row. The Scratchpad unit page names the word
``{C, A}`` with ``C`` in bits 63 to 32, while the Scratchpad ports table of
the Architecture chapter names it ``{A, C}``. We follow the Architecture
chapter. The scratchpad stores the word as it is, so only the array depends
on the order.

``inj_chk_out`` makes the next row that enters the check fail, whatever its
flag and tolerance. A request while a slice's rows are being checked fails
that slice's next row. A request that arrives while no row is being checked
stays armed until the next row, across a flush, and is cleared only by
``rst_n`` and ``eng_clear``.

P and alpha parity
------------------

A P value or an ``alpha`` that changes after the softmax has formed it
feeds the PEs and the checksum column alike, so the row check would pass
it. It is therefore checked against ``p_par`` (bit ``j`` the XOR of the 24
bits of P value ``j``, bit 16 the XOR of the 32 bits of ``alpha``), which
the buffer keeps beside the row.

* Each row driver register holds four P values of its row for one PE group,
  and a parity register beside it takes the four matching bits in the same
  cycle. In the cycle after every load (``x + 2`` to ``x + 9`` of a pair) the
  16 rows x 4 values of each group are checked, which covers every P value
  of every row twice in each pair, once for each of its words.
* The 16 alphas that the O base multipliers take for a granted word
  (``RZF_SPAD_RD_LAT`` cycles after its grant, also in a first slice, whose
  base is ``+0``) are checked against bit 16 of their rows.

Each check reduces to one bit per group (or one for the alphas) in a
register, tagged with the P buffer it read. The bit sets the buffer's mark,
and the mark clears when the buffer's next slice is granted its first word.
The control's write completion of a slice (its internal ``oa_done``) carries
the buffer, and the mark of that buffer goes with it into the row check,
where it makes every row of the slice fail. ``oa_done_fail`` of the slice
is then high. The last P value of a slice is checked at ``x + 9`` of its last
pair and marked at ``x + 11``, five cycles before the completion at
``x + 16``. The buffer is released at ``x + 9`` and must take 16 P rows
before its next first word, so the mark still holds when it is read. The
bound checker holds this order as ``a_par_mark_held``.

The checksum column reads the P values and ``alpha`` of its row through its
own port of the buffer without a parity check. A fault there changes only
``Cx`` and ``Ax``, and the row check catches it like any other difference
between ``O`` and its checksum.

Flush
-----

``flt_flush`` clears, in one cycle, the P buffer states and pointers, the
word issue, the pair and group pipelines, the O write register, the V load
state (a pending tile command is dropped and both operand sets count as
unloaded), the tile numbering, the slice spacing counters, the checksum
pass, the row sums, the row check and the parity marks. Data that returns
from the scratchpad
after the flush is ignored, because every read is tracked by a valid
pipeline that the flush clears. ``p_ready`` and ``vtile_ready`` are low in
the flush cycle, so nothing offered in that cycle is taken and lost. The
job's constants come from ``job_desc`` and are not held in the array. The
next tile command after a flush is tile 0 of the restarted numbering. The
flush works the same without the safety layer.

Corner cases
------------

* A first slice never drives ``o_rd_en``, and its chains start from ``+0``.
* While ``rst_n`` is low, and until the first clock edge after it rises,
  ``p_ready`` and ``vtile_ready`` are low and no read, write or ``oa_done``
  is asserted.
* ``eng_clear`` returns every control register, the V set states included,
  to its reset state. It must only come while the array is idle.
* A tile with its flag set skips the comparison of every row, and so does a
  row whose tolerance is infinite or NaN. Both count as passing. An infinity
  or NaN in V reaches ``C`` and ``A`` through ``So`` and ``Sa`` and keeps the
  tolerance of the sub-block's rows non-finite until its next first slice.
* The V columns beyond ``d`` that a word pair carries at ``d`` of 48, 80 and
  112 are loaded and never used.

Verification
------------

The ``pe_out`` test runs column pairs through ``rzf_out_pe`` with the base
from ``rzf_fp32_mul``, alternating as in the array, against vectors from the
reference model, random and directed, after checking that the PE's chain
start flags stay clear in reset. The ``pe_out_checksum`` test streams rows
through ``rzf_out_checksum_pe`` with random gaps and compares ``Cx`` and
``Ax`` bit for bit with the model's FP32 operations and dot4 in the order of
Numerics, Output checksum, over 3,000 random rows and directed rows (all P
zero, NaN and infinite sums, infinities of both signs, a NaN alpha on a first
slice, ``-0`` state, overflow, flushed products, exact cancellation,
truncation in dot4).

The ``out_array`` test runs the whole array at ``d`` of 32, 48, 64 and 128
with behavioural V, O and CA ports (fixed ``RZF_SPAD_RD_LAT`` and
``RZF_RS_RD_LAT``, random missing V and O grants). Every tile has its own V
data, ``vsum``, ``vabs`` and flag, and a slot serves the tile of the last
tile command taken for it. Like the sequencer's scoreboard, the testbench
sends the P rows of a slice only after the previous slice of its sub-block
has reported ``oa_done``. The test checks every O write, every CA write
(copy, row and ``{A, C}``) and every ``oa_done`` with its tag and
``oa_done_fail`` against values the model computes slice by slice. Each
``d`` runs a reset in mid-slice, a clean run of four back-to-back tiles that
measures the slice period at every tile change (0 extra cycles at every
``d``), a stress run with missing grants, gaps in the P stream, tiles with a
NaN and an infinity in V, a tile flagged as a flagged K would flag it, and
one ``inj_chk_out`` while a slice's rows are checked (exactly that slice must
fail), then a flush in mid-slice followed by normal slices that must be bit
exact. The generator prints how many rows are compared and how many skipped
(about 1,400 and 600 per ``d``).

Two slices of each ``d`` carry a parity fault: one fraction bit of one
non-zero P value is flipped on ``p_data`` in a stress-phase slice, and one
fraction bit of one non-zero ``alpha`` on ``p_alpha`` in an after-flush slice
that is not a sub-block's first, while ``p_par`` stays that of the correct
values. The expected O writes and row-state writes are the model's for the
flipped value, and the generator reports that the output checksum passes
every one of these slices, so only the parity check can fail them. Each
must fail, and every other slice except the injected one must pass. The
test requires the 8 parity failures and the 4 injected ones.
The testbench drives ``p_wr_par`` as the parity of the write bank and
sub-block of ``p_cmd``, inverted for every slice with tag 3, and checks
``o_wr_par`` of every O write and ``ca_wr_par`` of every CA write against
the parity its slice was given, so a bit formed again from the fields
inside the array would fail on the slices with tag 3.
``out_array_nosafety`` runs the same
scenario with ``RZF_HAS_SAFETY = 0`` and requires no CA traffic and no
failure report.

The bound checker ``rzf_out_array_chk`` checks the handshakes, the P row
order, the O read and write streams of every slice, the CA read and write
streams (16 rows in order, the right copies, reads without gaps), ``oa_done``
order and timing, the pair spacing and group use, the quiet ports in reset
and in the flush cycle, the stability of ``p_par`` with the rest of
``p``, that no P buffer starts its next slice before the write completion
of its last one (``a_par_mark_held``) and that every completion names a
buffer that awaits one (``a_done_pbuf_awaited``), and, as ``a_same_alpha``, that the alpha the
checksum column takes for a row equals the alpha the O base multipliers took
for that row of the same P buffer. The history behind it is a register per
buffer and row, written by the O multipliers and invalidated when the P
buffer row is written again, so the property is a single implication over
registered state. ``a_sums_steady`` checks that a tile's checksum words
never land in an operand set whose ``vsum`` and ``vabs`` a checksum row has
still to read. Both run in simulation only so far.
