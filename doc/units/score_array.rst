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

==================== ==========================================================
module               contents
==================== ==========================================================
``rzf_score_array``  instances below and the 16 x 16 PE grid
``rzf_score_ctrl``   slice queue, Q read cursor, feed, K tile loads, capture
``rzf_score_stage``  two Q staging buffers and the row drivers
``rzf_score_kregs``  two K operand sets and the column drivers
``rzf_score_drain``  score buffer, final adds, output FIFO
``rzf_score_pe``     one PE: products, ``rzf_dot4``, accumulation
``rzf_bf16_mul4``    four exact BF16 products for ``rzf_dot4``
``rzf_dot4``         dot4 of the Numerics chapter, product width a parameter
``rzf_acc_add``      two-stage FP32 add with R32, used in loops
``rzf_lzc``          leading-zero count tree
==================== ==========================================================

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
169 ps on the stage A path of the accumulation loop, for 659 um^2. The run is
``make -f syn/pe/pe.mk synth-unit-pe`` with ``FLOW_HOME`` set. Placement and
routing of the array were not run.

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

Ports beyond the contract
-------------------------

=========== === ===== ======================================================
port        dir width meaning
=========== === ===== ======================================================
``sa_busy`` out 1     the PEs take a valid element group this cycle (the
                      ``PERF_SCORE`` and ``PERF_MACS`` event)
=========== === ===== ======================================================

The Q and K read data ports are named ``q_rd_data`` and ``k_rd_data``.

Checksum columns
----------------

The two checksum columns of the safety layer are not built yet. They are
planned as two more PE columns fed from the row drivers, with ``rzf_dot4``
built with ``PROD_W = 24`` and ``EXP_BIAS = 150`` behind a front end that
rounds each BF16 x FP32 product with R32. Their partial sums would be
captured beside the score buffer and added by two more drain adders, and the
drain row would grow by two values.

Corner cases
------------

* While ``rst_n`` is low, and until the first clock edge after it rises,
  ``slc_ready`` and ``ktile_ready`` are low and no read or ``sc_valid`` is
  asserted.
* ``eng_clear`` returns every control register, the operand set
  generations included, to its reset state. It must only come while the
  array is idle, because the output FIFO is not cleared by it.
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

The ``score_array`` test runs the whole array at ``d`` of 32, 48, 64 and 128
with a behavioural scratchpad port (fixed ``RZF_SPAD_RD_LAT``, random missing
grants) and checks every score row and command against the model. Each ``d``
runs a reset in mid-slice, a clean run of four back-to-back tiles that
measures the slice period at every tile change, and a stress run with
missing grants, ``sc`` backpressure and gaps between slices. The bound
checker ``rzf_score_array_chk`` checks the handshakes, slice order and row
numbering, the queue, staging and credit bounds and the quiet ports in
reset.
