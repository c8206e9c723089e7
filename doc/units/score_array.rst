Score array
===========

The score array (``rzf_score_array``) computes the 16 x 16 FP32 scores
``S = Q_s K_t^T`` of one slice in ``d/4`` cycles and hands them to the
softmax one row per cycle. It is a grid of 16 x 16 directly fed PEs. Every
cycle a row driver gives each PE row four elements of its query row, and a
column driver gives each PE column four elements of its key, so PE ``(r, j)``
builds the score of query row ``r`` against key ``j`` four products at a
time. The K tile sits in operand registers, and while slices run only Q is
read from the scratchpad.

===================== ==========================================================
module                contents
===================== ==========================================================
``rzf_score_array``   instances below, the 16 x 16 PE grid, the checksum columns,
                      the Q row flags and parity checks, the K port arbiter
``rzf_score_ctrl``    slice queue, Q read cursor, feed, set generations,
                      capture, flush
``rzf_tile_loader``   K tile command, pair reads of the load, landing pipe
                      (the same module loads V in the output array)
``rzf_score_stage``   two Q staging buffers and the row drivers, with parity
``rzf_score_kregs``   two K operand sets and the column drivers
``rzf_score_bias``    bias read queue, three bias row buffers
``rzf_score_sums``    ``ksum``, ``kabs`` and the tile flag of both operand sets,
                      the tile-sum column registers
``rzf_score_drain``   score buffer, final adds, output FIFO
``rzf_score_check``   row check of the score checksum and the slice report
``rzf_score_pe``      one PE: products, ``rzf_dot4``, accumulation
``rzf_score_csum_pe`` one checksum PE: rounded BF16 x FP32 products,
                      ``rzf_dot4``, accumulation
``rzf_bf16_mul4``     four exact BF16 products for ``rzf_dot4``
``rzf_dot4``          dot4 of the Numerics chapter, product width a parameter
``rzf_acc_add``       two-stage FP32 add with R32, used in loops
``rzf_lzc``           leading-zero count tree
===================== ==========================================================

The parameter ``RZF_HAS_SAFETY`` (default 1) builds the checksum columns, the
tile sum registers, the checksum part of the tile load and the row check.
With 0 none of them exist, ``sa_chk_valid`` stays low, and the array reads,
computes and drains exactly as it did before the safety layer. The flush
works in both builds.

The parameter ``RZF_HAS_BIAS`` (default 1) builds the bias reads, the bias
row buffers and the bias field of the output FIFO. With 0 none of them
exist, the K port carries only tile loads, and ``sc_bias`` is 0 whatever
the job asks for.

Slices and Q
------------

Slices are taken into a four-entry queue. A read cursor walks the queue and
asks for one Q word per cycle. Q word ``32 s + 8 g + c`` of buffer ``qbuf``
holds rows ``4g`` to ``4g + 3`` of sub-block ``s`` for chunk ``c``, so the
cursor reads the four row groups of chunk 0, then of chunk 1, and so on up
to chunk ``d/16 - 1``. The words land in two staging buffers of 16 rows x
16 elements, one chunk each. Once all four words of a chunk have landed the
feed spends four cycles on the buffer, elements ``4m`` to ``4m + 3`` of every
row in cycle ``m``, and then turns to the other buffer.

A read into a staging buffer is only issued once the chunk before it in that
buffer has started to feed. Its data lands ``RZF_SPAD_RD_LAT`` cycles after
the grant, which is after the fourth feed cycle as long as the latency is at
least 3. In steady state the cursor works four to eight cycles ahead of the
feed, one read per cycle, and one missing grant in that window costs
nothing.

We start chunks only on even cycles. Inside a slice every gap is then even,
which the PE's two-slot accumulation loop needs (see below). A missing
grant that does delay a chunk therefore costs two cycles.

K tiles
-------

A ``ktile`` command is taken whenever no other load is pending. Each operand
set carries a one-bit generation that moves on with every command for the
set, and each queued slice records the generation of its set when it is
taken. A slice taken in the same cycle as a command for its set belongs to
the new tile, because the sequencer sends the command before the tile's first
slice.

The load starts once no queued slice of the set's old generation remains.
A slice leaves the queue when its last chunk starts to feed. The load then
reads ``16 x ceil(d/32)`` word pairs through the K read port (pair
``4j + p`` holds elements ``32p`` to ``32p + 31`` of key ``j``) and writes
them into the set as they land. A slice feeds only when its set holds its
generation. The first load word lands after the last feed cycle of the old
tile's last slice, again because ``RZF_SPAD_RD_LAT`` is at least 3.

At ``d = 48``, 80 and 112 the last pair of each key also holds the chunk
beyond ``d``. It is loaded with the rest and never fed.

With the safety layer the same load goes on through the tile sums of the
slot (Architecture, Scratchpad ports): ``d/16`` pairs of ``ksum`` from pair
192, ``d/16`` pairs of ``kabs`` from pair 200, and the flag pair 210. The
tile's flag is the OR of the non-finite flag (bit 0) and the K flush flag
(bit 1), because a ``ksum`` or ``kabs`` that flushed can miss by more than
any tolerance covers. Each pair holds 16 FP32 values, element
``16i + n`` of pair ``i`` at bits ``32n + 31 .. 32n``. A load at ``d = 128``
thus takes 81 reads instead of 64, and one at ``d = 32`` takes 21 instead of
16. The set counts as loaded only after the flag pair has landed.

PE pipeline
-----------

Each PE sees the elements of one cycle as one slot. A slot flows through
these stages, one per cycle:

============ ========================================================================
stage        work
============ ========================================================================
drivers      row and column drivers pick four elements of the row and of the key
products     four 8 x 8 significand products, exponent sums, classes,
             largest exponent and the shift of each product
align        shift with 8 guard bits (truncating), signed sum and its magnitude
round        normalize and round with R32, giving the dot4 term ``T``
add A        FP32 add of ``T`` and the slot's partial sum (exponent compare,
             alignment with sticky bit, significand add)
add B        normalize and round with R32, flush below ``2^-126``
============ ========================================================================

The two add stages form a loop, in which the output register of stage B is
the partial-sum input of stage A. A new slot enters every cycle, so the loop
holds two partial sums, one in each stage, and each is updated every second
cycle, which is exactly the order ``acc[t mod 2]`` of the Numerics chapter.
The first two slots of a slice add to ``+0`` instead of the loop value. An
empty slot adds ``-0``, which leaves every value unchanged (``+0`` included),
so gaps of two cycles between element groups keep both partial sums intact.

After the slot with the last element group, the two final partial sums
appear on the PE output in the fifth and sixth cycle after the slice's last
feed cycle, whatever follows in the PE, and the score buffer takes them
there.

Unit synthesis of the PE alone at 480 MHz on the ASAP7 slow corner (RVT, SS
libraries, Yosys with ``abc`` mapping for 1,875 ps, OpenSTA at 2,083 ps,
inputs and outputs timed as flop to flop) gives a worst setup slack of
233 ps for 661 um^2. The run is ``make -f syn/pe/pe.mk synth-unit-pe`` with
``FLOW_HOME`` set. Placement and routing of the array were not run.

The slot flags that enter the grid (``sa_pe_valid`` and ``sa_pe_first``,
with ``sa_pe_start`` for the Q row flags) are held in one flop per PE row,
so each flop drives the 16 PEs and the two flag registers of its row. Every
copy takes the same input and is reset and flushed with the others, so the
copies always agree, and the bound checker asserts that they do. The copies
carry the ``keep`` attribute, because synthesis would otherwise merge flops
with the same input back into one. With a single flop for the whole grid the
unit missed by 3,533.8 ps in the whole-design netlist, since before
placement nothing buffers a net of 256 loads.

Bias rows
---------

On a job whose descriptor has the ``BIAS`` flag set (``RZF_DF_BIAS`` in the
FLAGS word, read from ``job_desc`` like ``d``), every slice brings 16 rows
of 16 BF16 bias values. They sit in the slice's slot (the slot field of the
slice command), row ``r`` of sub-block ``s`` in word ``256 + 16s + r``, so
the eight word pairs ``128 + 8s`` to ``128 + 8s + 7`` hold the slice's rows,
pair ``128 + 8s + i`` with row ``2i`` in its low word and row ``2i + 1`` in
its high word.

``rzf_score_bias`` keeps the slot and sub-block of every accepted slice in
an eight-entry queue, in slice order, and reads the head slice's eight pairs
into the next free one of three row buffers. A buffer counts as used from
the slice's last read until the drain has read its row 15. The drain takes
a slice's first row only once all eight pairs of its buffer have landed, and
then reads the bias row from the buffer in the same cycle as the score row
from the bank. The bias row goes through the two drain adder stages beside
the scores and enters the output FIFO with them, so ``sc_bias`` belongs to
the row on ``sc_data`` in every cycle.

We use three buffers because with two, the reads of slice ``n`` could start
only once slice ``n - 2`` has drained, which is also when slice ``n`` may
claim its score bank, and the eight reads would then often delay its drain.
With three, the reads of slice ``n`` start as soon as slice ``n - 3`` has
drained, at least two slice periods before slice ``n`` drains. The queue never holds more than six slices (four in the
slice queue and two in the score banks).

The K read port serves the tile loads and the bias reads. When both ask in
one cycle they take turns, and the turn changes only with a granted read,
so a refused read stays on the port and is asked for again in the next
cycle. Without ``BIAS`` the bias side never asks, and the arbiter passes
the port and its grant straight to the tile loads. In the unit test with bias, ideal grants and ideal
neighbours, the slice period is unchanged at every ``d`` and tile change
(Verification below).

On a job without ``BIAS`` no slice is queued for bias reads, the drain
does not wait, and ``sc_bias`` is 0.

Score buffer and drain
----------------------

The score buffer has two banks, each holding both partial sums of all 256
PEs for one slice. A slice claims the next bank in turn when its last chunk
starts to feed, and that chunk waits while the bank is still being drained.
Its two capture cycles fill the bank, which is then drained one row per cycle.
The 16 pairs of partial sums of a row go through 16 adders (``rzf_acc_add``,
two stages) that form ``s = acc[0] (+) acc[1]``, and the row enters an
8-entry FIFO that drives ``sc``. A row is read from its bank only when the
FIFO is sure to have room for it, counting the rows already in the adders,
so ``sc`` backpressure never stalls the adders. The bank is free once its
row 15 has been read.

With ``sc_ready`` always high the first row of a slice is on ``sc`` 11
cycles after the slice's last feed cycle, and rows follow one per cycle.
Measured in the unit test with ideal neighbours, slices leave exactly
``max(d/4, 16)`` cycles apart, across tile changes too, at ``d`` of 32, 48,
64 and 128.

Checksum columns
----------------

Each row of the grid has two checksum PEs (``rzf_score_csum_pe``) beside its
16 score PEs. The first computes ``cs = q . ksum``, the second
``ca = |q| . kabs``, with the schedule of the score PE and each BF16 x FP32
product rounded with R32 before dot4 (``W = 24``), as Numerics, Score
checksum defines them. A BF16 times FP32 product needs an 8 x 24 multiply
and its rounding before dot4 can compare exponents, which is more than the
products stage of a score PE holds. We therefore give the checksum PE its
operands one cycle early, Q from the selects in front of the row drivers and
``ksum`` or ``kabs`` from a column register, and let its first register hold
the raw 32-bit significand products in place of a driver register.

The column registers take their four elements of ``ksum`` and ``kabs`` one
cycle before the elements are fed, selected by the operand set and element
group of the next feed cycle (``sa_fc_set_next``, ``sa_fc_group_next`` from
the control). This keeps the 64:1 select of the tile sums out of the
multiplier's cycle. The sums are never written in the cycle in which they
are selected for a feed, because a slice feeds only after its set's flag
pair has landed and a new load's sums land long after the last feed cycle
of the set's old tile. The results are therefore those of a select in the
feed cycle itself.

============ ========================================================================
stage        work
============ ========================================================================
products     Q drivers' selects and the column registers, four 8 x 24
             significand products, exponent sums, classes
R32          R32 of each product (overflow to infinity, flush below
             ``2^-126``), largest exponent and the shift of each product
align        as in the score PE
round        as in the score PE, giving the term
add A, add B as in the score PE
============ ========================================================================

The partial sums therefore leave on the same cycles as those of the score
PEs, and the same two capture cycles write them into the score buffer bank
beside the scores. The drain reads them with the row and adds each pair in
two more ``rzf_acc_add``. An FP32 ``ksum`` or ``kabs`` element with a zero
exponent field reads as zero. The read DMA never writes such a value,
because every tile sum is an R32 result.

The same unit synthesis of ``rzf_score_csum_pe`` (``syn/pe/run_pe.sh`` with
its four source files) gives a worst setup slack of 107 ps, on the R32
stage, for 1,162 um^2. Its input ports are timed as flops there, and the
paths from them to the product register have 486 ps of slack. That margin
has to hold the 8:1 select of Q in front of the PE, which the unit run does
not contain. The tile-sum select has its own cycle in front of the column
registers, which drive 16 rows each. Neither path was timed in an array
run.

The array forms each Q row's non-finite flag from the elements its row
driver holds while the slice feeds, so exactly the ``d`` elements of the
row take part. The flag of a slice is complete two cycles after its last
feed cycle and is captured into the slice's bank then. The tile's flag is
copied into the bank when the slice claims it, from the operand set the
slice uses.

Q parity
--------

The checksum columns take Q from the same staging buffers as the PE rows,
so a Q element disturbed between the scratchpad and the grid would change
scores and checksums alike and pass the row check. The scratchpad therefore
sends ``q_rd_par`` with every Q word, bit ``k`` the XOR of data bits
``64k + 63 .. 64k``, which is one four-element group of one row. The staging
buffers keep the four parity bits of each row beside its chunk, and the row
driver register takes the group's bit with the group. In the next cycle
the array compares the XOR of the 64 driver bits with the stored bit, for
every row and every valid element group.

A mismatch sets the row's parity error flag, which collects the slice like
the Q row flag, is captured into the slice's bank at the same time, and
travels with the drained row to the row check. A row with a parity error
fails there whatever its flags and values, so the slice reports
``sa_chk_fail``. Without the safety layer ``q_rd_par`` is ignored and no
parity bit is stored.

Row check
---------

Every row that leaves the drain adders also enters the row check
(``rzf_score_check``), in the same cycle in which it is pushed into the
output FIFO. The check never stalls, so ``sc`` backpressure reaches it only
through the drain, and the ``sc`` stream keeps its timing. One FP32 operation
is done per stage:

============ ========================================================================
cycle        work
============ ========================================================================
0 to 8       ``sum16`` of the 16 scores (four levels of two-stage adds) into ``ss``
1            ``ca (*) 2^-17``, an exponent decrement that flushes below ``2^-126``
2 to 3       ``(+) 2^-116``, giving the tolerance
8 to 10      ``ss (-) cs``
10           comparison of ``|ss (-) cs|`` with the tolerance, as integers of
             the magnitudes
11           slice report after row 15
============ ========================================================================

A row passes when the difference is within the tolerance. It is skipped, and
counts as passing, when its Q row or the K tile is flagged or the tolerance
is infinite or NaN. Where the tolerance is finite and ``ss`` is an
infinity, ``ss`` enters the subtraction as the largest finite value of its
sign (``0x7F7FFFFF`` or ``0xFF7FFFFF``). The clamp needs no tolerance,
because a row with a tolerance that is not finite is skipped anyway. It
puts about four gate levels (the compare with the infinity, then one gate
per bit) between the last ``sum16`` register and the subtraction's first
stage, which has not been synthesized. A row with a Q parity error (Q parity above) fails,
skipped or not. With a finite tolerance a NaN or infinite difference
fails, because its magnitude is above every finite value. A negative
tolerance, which only a corrupted ``kabs`` can produce, fails every row.

``sa_chk_valid`` pulses one cycle after row 15 of a slice is compared, with
the slice's tag on ``sa_chk_tag`` and ``sa_chk_fail`` high when any of its 16
rows failed. Both are only meaningful while ``sa_chk_valid`` is high. Slices
are reported in the order they were accepted. With ``sc_ready`` always high
the report comes 10 cycles after row 15 is first offered on ``sc``.

``inj_chk_score`` (a one-cycle request) makes the next row that is compared
fail, whatever its values and flags, so the slice holding that row reports a
failure. A request in a cycle in which a row is compared applies to that row.
Otherwise it waits for the next row, across a flush, and only ``rst_n`` and
``eng_clear`` cancel it.

Flush
-----

``flt_flush`` (one-cycle pulse) squashes every slice in the array and leaves
it idle with the job's constants untouched. In the cycle after it:

* the slice queue, the Q read cursor, the staging counts, the feed and the
  capture pipe are empty, so no partial sum of a squashed slice is captured,
* every pending tile command and load is dropped and both operand sets are
  marked unloaded, so every slice after the flush needs a new ``ktile``,
* the landing pipes of the Q and K ports are empty, so read data that
  returns after the flush for a request made before it is never written,
* both score buffer banks are free, the drain adders and the row check hold
  no row, and no report is made for a squashed slice,
* the bias read queue, the bias reads in flight and all three bias row
  buffers are empty, so the slices sent again read their bias rows anew,
* the rows still in the output FIFO are popped without being offered on
  ``sc``, one per cycle.

``slc_ready``, ``ktile_ready``, ``sc_valid`` and ``sa_chk_valid`` are low in
the cycle of the flush, so nothing is transferred or reported in it, and a
row on offer on ``sc`` is withdrawn. A report that was due in that cycle is
dropped with its slice, which is then run again. The values inside the PEs
are not cleared: a new slice starts
both partial sums from ``+0``, and it cannot feed before a new tile load has
finished, long after the PE pipelines have emptied.

Ports beyond the contract
-------------------------

=========== === ===== ======================================================
port        dir width meaning
=========== === ===== ======================================================
``sa_busy`` out 1     the PEs take a valid element group this cycle (the
                      ``PERF_SCORE`` and ``PERF_MACS`` event)
=========== === ===== ======================================================

The safety layer adds these ports, from Architecture, Safety layer:

================= === ===== ======================================================
port              dir width meaning
================= === ===== ======================================================
``flt_flush``     in  1     pulse from the fault manager: squash every slice
                            (Flush above)
``inj_chk_score`` in  1     pulse from the fault manager: the next compared row
                            fails
``sa_chk_valid``  out 1     pulse: the slice's 16 rows are checked
``sa_chk_tag``    out 4     the reported slice's tag
``sa_chk_fail``   out 1     at least one row of the slice failed
================= === ===== ======================================================

Without the safety layer ``inj_chk_score`` is ignored and the three report
outputs are 0.

The bias rows and the Q parity add these ports, from Architecture, Unit
interfaces:

============ === ===== ======================================================
port         dir width meaning
============ === ===== ======================================================
``q_rd_par`` in  16    with ``q_rd_data``: bit ``k`` the XOR of data bits
                       ``64k + 63 .. 64k``; ignored without the safety layer
``sc_bias``  out 256   with ``sc_data``: BF16 bias of key ``j`` at bits
                       ``16j + 15 .. 16j``; 0 on a job without ``BIAS`` and
                       without ``RZF_HAS_BIAS``
============ === ===== ======================================================

``k_rd_slot`` and ``k_rd_pair`` also address bias pairs 128 to 191 on a job
with ``BIAS``. The Q and K read data ports are named ``q_rd_data`` and
``k_rd_data``.

Corner cases
------------

* While ``rst_n`` is low, and until the first clock edge after it rises,
  ``slc_ready`` and ``ktile_ready`` are low and no read or ``sc_valid`` is
  asserted.
* ``eng_clear`` returns every control register, the operand set
  generations included, to its reset state. It must only come while the
  array is idle, because the output FIFO is not cleared by it.
* A flush during a tile load abandons it. The load's remaining read data is
  dropped on arrival, and the set stays unloaded until a new ``ktile``.
* A score that is NaN, infinite or flushed follows the Numerics chapter
  bit for bit, including ``-0`` partial sums.

Verification
------------

Three PE-level tests check the arithmetic against vectors written by the
reference model: ``pe_dot4`` runs ``rzf_dot4`` behind each of its three
product front ends (the checksum front end built from the FP32 multiplier),
``pe_score`` runs whole slices of random ``d`` through ``rzf_score_pe`` with
gaps and two-cycle bubbles, and ``pe_out`` covers the output PE. Directed
inputs (cancellation, truncated small terms, subnormal inputs, NaN,
infinities, infinity times zero, overflow, values either side of
``2^-126``) are listed in ``dv/tests/cases/pe_directed.json``; their
expected values come from the model as well.

``pe_csum`` runs whole slices through ``rzf_score_csum_pe`` in the same
way, with the model's ``score_checksum.txt`` vectors and directed cases of
its own (product overflow and flush, rounding up to ``2^-126``, a rounding
carry into the exponent, ties, NaN and infinite operands, infinity times
zero or a denormal, cancellation, truncated small terms).

The ``score_array`` test runs the whole array at ``d`` of 32, 48, 64 and 128
with a behavioural scratchpad port (fixed ``RZF_SPAD_RD_LAT``, random missing
grants) and checks every score row and command against the model. Each ``d``
runs a reset in mid-slice, a clean run of four back-to-back tiles that
measures the slice period at every tile change, and a stress run with
missing grants, ``sc`` backpressure and gaps between slices.

The slots also hold ``ksum``, ``kabs`` and the flag word, and every check
report is compared with the model's ``score_check`` result for the slice.
Slot 0 is clean, slot 1 has an infinite K element and is flagged, slot 2
has a wrong ``ksum`` element but is flagged (by the non-finite flag at
``d`` of 32 and 64, by the K flush flag at 48 and 128, with the V flush flag
random), and slot 3 has the same wrong element without a flag, so its slices fail where the model says so. A few Q
rows hold a NaN or an infinity within ``d``. Tile sums beyond ``d`` hold
values that would fail the check if they were fed. A check failure
requested before the clean run must fail exactly its first slice. The
stress run is cut by two flushes, one while its fourth slice feeds and one
after its fifteenth slice is taken, in a cycle in which a score row waits on
``sc``. The read data in flight at a flush is replaced by junk. Nothing may
come out for 40 cycles after a flush, and the slices that had not left the
array in full and been reported are then sent again and must be bit-exact.

In the clean run one Q read of the sixth slice has the low significand bit
of one element flipped at the port, with ``q_rd_par`` formed from the word
before the flip. That slice's report must fail and every other report must
match the model. Its scores are not compared, because they are wrong by
design. With the parity comparison removed in a copy of the array, the
flipped slice passes its check at every ``d``, so only the parity catches
this flip.

The test is built four times:

========================== ====== ================ ====== ==============================
test                       safety ``RZF_HAS_BIAS`` job    bias check
========================== ====== ================ ====== ==============================
``score_array``            1      1                no     ``sc_bias`` 0, no bias reads
``score_array_plain``      0      0                BIAS   ``sc_bias`` 0, no bias reads
``score_array_bias``       1      1                BIAS   every row against the slot
``score_array_bias_plain`` 0      1                BIAS   every row against the slot
========================== ====== ================ ====== ==============================

The slot model holds random bias rows for every slot and sub-block. With
bias, every ``sc_bias`` row is compared with the row of its slice's slot
and sub-block, through the missing grants, backpressure and flushes of the
run, with the next tile's load sharing the K port. The stress run's slices
take the sub-blocks in random order across all four slots. A K read of any
word the test does not expect (bias pairs included, on a run without bias
rows) fails the test. Without the safety layer no report may come and the
K port may read only K words and bias rows.

With bias and ideal grants the slice period is unchanged at every ``d``
and tile change. The clean run then takes 16 to 24 cycles longer than
without bias, because the first slice drains only after its bias rows and
the first tile load share the K port.

The bound checker ``rzf_score_array_chk`` checks the handshakes, slice order
and row numbering, one check report per accepted slice in order and none for
a squashed slice, the queue, staging and credit bounds, the quiet ports in
reset and in the cycle of a flush, the K port addresses (bias pairs only on
a job with ``BIAS``), and a zero ``sc_bias`` without bias rows.
``rzf_score_bias_chk``, bound to ``rzf_score_bias``, checks that at most six
slices wait for bias reads, that reads go only into a free buffer, that the
drain takes rows only from a full buffer, and that a job without ``BIAS``
makes no bias reads.

Two properties of the design are not observable from the ports in these
tests and were not checked on their own. A non-finite Q or K element always
makes the row's ``ca`` infinite or NaN, so the Q row flag and the data-driven
tile flag never decide a row that the tolerance would not already skip.
Only the flag word of slot 2, set without any non-finite data, shows that
the tile flag is used.
