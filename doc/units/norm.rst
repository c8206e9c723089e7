Normalizer
==========

The normalizer (``rzf_norm``) drains one sub-block per ``drn`` command. It
reads the final ``m`` and ``l`` of the 16 rows, computes ``recip(l)`` and
the log-sum-exp of each row, reads the sub-block's O words, scales and rounds
them, and sends the rows to the write DMA in row order, one 64-byte beat per
cycle, followed by the log-sum-exp group. Every step follows the Normalizer
section of the Numerics chapter. With the safety layer it also checks each
row's ``O`` against the row's ``C`` before the row is sent (Drain check in
the Numerics chapter).

An O word holds 16 rows by four columns, while a beat holds one row, so the
unit transposes through buffers. It reads a sub-block in passes: each pass
reads all ``d/4`` words and keeps the rows of the pass, eight rows for BF16
output and four for FP32. A pass then yields exactly as many beats as it
took reads (``8 * ceil(d/32)`` or ``4 * d/16``, at least ``d/4``), so reads
and beats keep pace. Four pass buffers let the next passes fill, and wait
for their check, while one is sent.

==================== ==========================================================
module               contents
==================== ==========================================================
``rzf_norm``         slots, state reads, pass reads, emission, status
``rzf_norm_state``   ``recip``, log-sum-exp and row flags, 20 stages
``rzf_norm_recip``   seed table, two Newton steps, scaling by ``2^-E``
``rzf_norm_newton``  one Newton step, nine stages
``rzf_norm_log2``    fixed-point ``lg(l)`` rounded to FP32, 14 stages
``rzf_norm_scale``   32 multipliers ``O (*) recip``, BF16 rounding
``rzf_norm_buffer``  four buffers of eight 32 x 64-bit ``rzf_sram_1p`` banks
``rzf_out_rowsum``   row sum of the output array, eight of them for the check
==================== ==========================================================

Drains
------

An accepted drain takes one of eight slots, which hold its command, the
``recip``, log-sum-exp and flags of its rows, and its progress.
``drn_ready`` is low while all eight are taken, before the first
``job_start`` and from an ``eng_clear`` to the next ``job_start``. Drains run through three engines in order, each working on
its own slot.

State
   For each slot the engine reads ``{l, m}`` of rows ``16 sub`` to
   ``16 sub + 15`` from copy ``drn_bank``, one row per granted cycle. Each
   word passes ``rzf_norm_state`` and lands in the slot's table 22 cycles
   after its grant. The same read returns ``{A, C}`` of the row (port
   ``n_rs_ca``); ``C`` goes into the slot's table at once and the tolerance
   ``(A (*) 2^-17) (+) 2^-116`` five cycles later. An empty drain reads
   nothing.

Passes
   Once all 16 rows of a slot are in, the engine takes the next free buffer
   and reads O words ``32 sub`` to ``32 sub + d/4 - 1`` of bank ``drn_bank``.
   The cycle that claims the buffer already issues the first read, so passes
   follow each other without a gap. A drain has ``ceil(drn_rows / 8)`` passes
   for BF16 and ``ceil(drn_rows / 4)`` for FP32. With the check, a buffer
   whose words are all written waits for its pass's check before it counts
   as full. An empty drain's passes read nothing and are full at once.

Emission
   The engine takes the full buffers in order and sends the pass's rows
   below ``drn_rows``, every beat of each. After the drain's last pass comes
   the log-sum-exp group if LSE is set. The slot is released when the
   drain's last beat enters the output skid buffer.

Eight slots keep the state engine far enough ahead at ``d = 32`` with BF16
output, where a drain lasts only 17 beats; four would leave a few idle
cycles per four drains. The fourth buffer pays for the check: a buffer now
turns over in ``2P + 17`` cycles for a pass of ``P`` reads, nine more than
without the check, and at ``d = 32`` (``P = 8``) only four buffers keep a
beat in every cycle.

Pass datapath
-------------

======== ===================================================================
cycle    work
======== ===================================================================
0        drain read granted
3        the O word arrives
4        the pass's rows and their ``recip`` registered (stage n0)
5 to 7   32 multipliers; in cycle 7 BF16 rounding and the buffer write
3 to 13  the word enters the eight row sums; the pass's sums are taken at
         ``r + 10`` after the return ``r`` of its last word
14, 15   ``S (-) C`` for the eight rows
16       comparison; a passing pass makes its buffer full
======== ===================================================================

The cycles of the check count from the grant of the pass's last word.

For the buffer the word's share is cut into eight 64-bit units. For BF16
unit ``u`` is row ``u`` of the pass with four columns; for FP32 it is row
``u / 2`` with the two columns of half ``u mod 2``. A beat is eight 64-bit
pieces of one row. Unit ``u`` of word ``g`` goes to bank ``(u + K) mod 8``,
and beat piece ``q`` of the pass's row ``i`` is read from bank
``(q + R) mod 8``:

================ ======================= ====================== ===============
output           ``K``                   ``R``                  address
================ ======================= ====================== ===============
BF16             ``g mod 8``             ``i``                  ``4 i + b``
FP32             ``2 (g mod 4)``         ``2 i``                ``8 i + b``
================ ======================= ====================== ===============

Here ``b`` is the beat, ``g div 8`` (BF16) or ``g div 4`` (FP32). The units
of one word, and the pieces of one beat, always fall into eight different
banks, so every bank sees one write per word and one read per beat, and a
buffer is never written and read in the same cycle.

Beats
-----

A row beat carries row bytes ``64 b`` to ``64 b + 63`` of the output row
(element ``c`` at bytes ``2c`` or ``4c``). Bytes past the end of the row, in
the last beat when ``2d`` is not a multiple of 64, are zero. A NaN row has
canonical NaN in every element and a fully masked row has ``+0``. The
log-sum-exp group holds the 16 FP32 values, ``-inf`` for fully masked rows
and ``+0`` for rows at or beyond ``drn_rows``.

============ ===================================================================
field        value
============ ===================================================================
``nw_row``   ``drn_row_pos + r`` for row beats, ``drn_row_pos`` for the group
``nw_beat``  beat of the row, 0 for the group
``nw_last``  last beat of the row, always set for the group
``nw_eod``   the group, or the last row's last beat without LSE
``nw_rows``  ``drn_rows`` on every beat of the drain
============ ===================================================================

The beat leaves a one-entry register (stage e1) for a skid buffer that drives
``nw``. The buffer read happens one cycle before e1 and its data stays on
the bank outputs while e1 waits for the skid buffer. With ``nw_ready`` high
and the drains queued, a beat leaves in every cycle once the first pass is
full.

Status
------

The unit pulses ``nrm_nan`` if any element of a drain's rows or any of its
log-sum-exp values was NaN, ``nrm_overflow`` if any output element was
infinite, and sets ``nrm_masked`` to the number of its fully masked rows
below ``drn_rows``, an empty drain counting every row. BF16 overflow to
infinity counts as an infinite output.

The status is collected as the beats enter the skid buffer and travels with
the drain's last beat, so it is pulsed one cycle after that beat leaves on
``nw``. The Unit interfaces section of the Architecture chapter places the
pulse one cycle after the last beat enters the skid buffer. We pulse it when
the beat leaves instead, because the lockstep pair must tie every status
pulse to its drain's last beat, and with one-beat drains two drains can end
inside the skid buffer before the first of them has left. The job queue only
counts the pulses, so it sees no difference.

Drain check
-----------

Eight ``rzf_out_rowsum`` instances sum the rows of the pass, one each: for
BF16 row ``u`` of the pass, for FP32 row ``u`` for ``u`` below 4 (the other
four sums are unused). The word position drives their hold and total
enables exactly as in the output array's check, so the sums are bit for bit
the output array's ``So``. When the pass's last word has gone through, each
sum is compared with its row's ``C`` and tolerance. A row is checked when it
lies below ``drn_rows`` and its tolerance is finite, and it fails when the
magnitude of the difference is not at most the tolerance (a NaN difference
fails).

If every checked row passes, the buffer becomes full and is sent as usual.
Otherwise the buffer stays held, nothing of the pass is sent, and
``nrm_chk_fail`` pulses one cycle later. The unit itself does nothing more:
the lockstep pair treats the pulse like a mismatch of its own, flushes both
copies and presents the drain again, so the bank is read a second time. A
unit built without the check (parameter ``CHECK`` 0, the pair without the
safety layer) ignores ``n_rs_ca`` and sends every buffer once its words are
written.

Flush
-----

``ls_flush`` returns the unit to idle in the next cycle and keeps the job's
constants, so no ``job_start`` is needed before the next drain. Every slot,
state read, pass, buffer and the beat in stage e1 are dropped, read data
still on its way is ignored, and the status of the drain in progress is
lost. While ``ls_flush`` is high ``drn_ready``, ``n_rs_en``, ``n_rd_en`` and
``nw_valid`` are low, so an offer on ``nw`` can be withdrawn. The skid
buffer is emptied rather than cleared. It is read out with its output
forced ready, and a beat still waiting in stage e1 is pushed into it and
read out too, because the skid buffer has no clear. Everything stays held
until the skid buffer is empty, which takes at most three cycles after
``ls_flush`` falls. The lockstep pair drives ``ls_flush`` to recover from a
mismatch, and a unit without a pair ties it low.

``eng_clear`` flushes in the same way and also forgets the job, so the next
drain waits for ``job_start``. It matters after an abort. ``job_abort``
closes the write DMA, so the drain in progress stops with a beat on offer
and the rest in the buffers and slots, and the job queue pulses
``eng_clear`` before it offers the record. Without the flush that drain
would go out once ``job_abort`` falls, after the record and into the next
job.

Special cases
-------------

* ``m`` or ``l`` NaN: NaN row, NaN log-sum-exp.
* ``l = +0``: fully masked row.
* ``l`` infinite: ``recip = +0``, so the row is ``O (*) +0``.
* ``drn_empty``: the rows are fully masked, and neither the row state nor the
  O bank is read.
* A pass whose rows all lie at or beyond ``drn_rows`` is neither read nor
  sent.

Ports beyond the contract
-------------------------

The read ports follow the scratchpad's naming for enables, grants and data:

================ ===== ========================================================
port             width meaning
================ ===== ========================================================
``n_rs_en``      1     state read request
``n_rs_gnt``     1     state read grant; a missing grant repeats the request
``n_rs_ml``      64    ``{l, m}`` of the state read
``n_rs_ca``      64    ``{A, C}`` of the same row, same timing
``n_rd_en``      1     drain read request
``n_rd_gnt``     1     drain read grant; a missing grant repeats the request
``n_rd_data``    2048  the O word of the drain read
``ls_flush``     1     drop every drain and return to idle (see Flush)
``nrm_chk_fail`` 1     pulse: a pass failed its drain check and is held
``nrm_rd_first`` 1     the O word on ``n_rd_data`` is taken in this cycle and
                       belongs to a drain's first pass, so its first element
                       (row 0, column ``4g``) is used
================ ===== ========================================================

Verification
------------

``norm_state`` checks ``recip`` and ``lg`` against the model's
``recip_lg.txt`` and the log-sum-exp and row flags against
``normalizer_row.txt``. ``norm_drain`` builds sub-blocks from the model's
normalizer rows, places their O words and row state in a scratchpad model,
and checks every beat, group and status pulse: every head dimension from 32
to 128 in BF16 and FP32, with and without log-sum-exp, partial and empty
drains, NaN, masked and overflowing rows, and random stalls on ``nw`` and
both read ports. At full rate it requires a beat in every cycle from the
first beat on, and every job must show ``d/4`` pulses of ``nrm_rd_first``
per non-empty drain. Twice a job is cleared with ``eng_clear`` while a beat
waits at a write side that is never ready: nothing may be offered or
requested from the clear cycle on, no slot may stay taken, and the next job
must run as usual. Every row's ``C`` and ``A`` come from the model's sums of
the row's ``O``, and the test fails on any ``nrm_chk_fail``. It ties
``ls_flush`` low. The flush is exercised through the
lockstep pair in ``norm_pair`` (see the Lockstep pairs page).
``rzf_norm_chk`` holds the handshake, beat order, slot and buffer
properties. A flush or ``eng_clear`` may withdraw an offer and restarts its
beat order, it must silence ``drn_ready``, both read requests and ``nw_valid``
in its own cycle, and a status pulse must follow a drain's last beat on
``nw`` by one cycle.
