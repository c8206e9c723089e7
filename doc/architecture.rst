Architecture
============

Ruzizi-FA computes ``softmax(Q K^T * scale + bias) V`` for every query head
of a job and writes the normalized output, and optionally the per-row
log-sum-exp, back to memory. Scores and probabilities never leave the block.
A 128-row query block stays resident while K and V stream through in 16-key
tiles; each tile is used against the eight 16-row sub-blocks of the query
block. One tile against one sub-block is a *slice*, and we schedule, check
and commit in slices throughout.

The method follows the tiled online softmax of *Bumblebee: A Fused
Flash-Attention Co-processor for Edge Transformers* (section III, partial
maximum and sum renormalization) and its observation that short matrix
products alternating with softmax want a directly fed MAC array rather than a
systolic one. Its binarized projections, 14-bit format and tile shape are
not used here.

The block has one clock ``clk`` and one asynchronous active-low reset
``rst_n``, released through ``rzf_reset_sync``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - unit
     - modules
     - job
   * - register file and job queue
     - ``rzf_regs``, ``rzf_jobq``
     - AXI4-Lite slave, descriptor ring, descriptor prefetch and check,
       completion records, interrupt, counters
   * - read DMA
     - ``rzf_rdma``
     - AXI4 reads: descriptors, Q blocks, K/V tiles, bias; epoch tags; tile
       checksums on arrival
   * - write DMA
     - ``rzf_wdma``
     - AXI4 writes: output rows, log-sum-exp, completion records
   * - scratchpad
     - ``rzf_spad``
     - ECC banks, row-state register file, arbitration, scrubbing
   * - tile sequencer and commit controller
     - ``rzf_seq``, ``rzf_commit``
     - job loops, fills, slice issue, in-order commit, drains
   * - score array
     - ``rzf_score_array``
     - 16 x 16 PEs, ``S = Q_s K_t^T``, score buffer
   * - softmax statistics unit
     - ``rzf_softmax``
     - masks, scale, row max, exp2, P16, alpha, row sums
   * - output array
     - ``rzf_out_array``
     - 16 x 16 PEs, ``O = alpha O + P V``
   * - normalizer
     - ``rzf_norm``
     - ``O / l``, output rounding, log-sum-exp
   * - replay unit
     - ``rzf_replay``
     - re-issue of the uncommitted slices after a rollback
   * - lockstep shadow and comparator
     - ``rzf_ls_delay``, ``rzf_ls_cmp``, ``rzf_softmax_pair``,
       ``rzf_norm_pair``
     - delay lines, comparators and the pairs built from them
   * - fault manager
     - ``rzf_fault``
     - error collection, retry, escalation, watchdogs, injection, fault
       collector port
   * - FP8 converter
     - ``rzf_fp8``
     - E4M3 to BF16 on the read path

Job loops
---------

A job loops over K/V heads, then query blocks, then key tiles, then the
active sub-blocks of the block. With grouped queries (``G`` query heads per
K/V head) a query block holds ``128/G`` consecutive queries of each of the
``G`` heads: sub-block ``s`` belongs to query head ``h_kv * G + s div (8/G)``
and covers the 16 queries starting at
``b * 128/G + (s mod (8/G)) * 16`` of that head, for block ``b``. One K/V
stream thus serves every head of the group.

A sub-block is *active* in a tile when at least one of its rows can see at
least one key of the tile. Without a causal mask every sub-block with a row
below ``L_q`` is active in every tile below ``L_k``. With the causal mask the
active tiles of a sub-block form a prefix of the key range, ending at the
tile that holds key ``min(row_pos + 15, L_q - 1) + offset`` (clamped to the
key range), so rows at or beyond ``L_q`` never pull in a tile; tiles beyond
it are skipped. The prefix can be empty, in which case the
sub-block issues no slice and is drained as fully masked.

Slice pipeline
--------------

Each slice passes through three compute stages and a commit stage:

1. Score: ``S = Q_s K_t^T`` (16 x 16 FP32) in ``d/4`` cycles.
2. Softmax: one row of 16 scores per cycle, 16 cycles per slice.
3. Output: ``O_new = alpha O_old + P V_t`` in ``d/4`` cycles.
4. Commit: the slice is checked and committed in issue order.

The slice period is ``max(d/4, 16)`` cycles. Stages overlap across slices,
and in steady state the score array works on slice ``n+2`` while the softmax
does ``n+1`` and the output array ``n``. There is no bubble at sub-block,
tile or block boundaries once the pipeline is full.

Slice ``(t, s)`` depends on ``(t-1, s)`` through the row state and ``O`` of
sub-block ``s``. With eight active sub-blocks that dependency lies eight
slices back and never stalls; with fewer, the sequencer interlocks on a
per-sub-block scoreboard. A slice waits until the previous slice of its
sub-block, in this block or the one before, has committed. That covers both
read-after-write distances: the softmax needs one cycle between the last
row-state write of ``(t, s)`` and the first read of ``(t+1, s)``, because the
register file returns the old word to a read in the cycle of a write, and
the output array needs every ``O`` write of ``(t, s)`` done.

Unit interfaces
---------------

Every interface between units is listed here. Widths and field positions are
localparams in ``rtl/include/rzf_params.vh``. A handshake is ``valid`` and
``ready`` with the transfer in a cycle where both are high; ``valid`` never
waits for ``ready`` and the payload is stable while ``valid`` waits.

Job configuration
~~~~~~~~~~~~~~~~~

The job queue holds the running job's descriptor and presents it to every
unit as ``job_desc`` (1024 bits, word ``i`` at bits ``32i+31 .. 32i``) with
``job_active`` high from job start until its completion record is issued.
Units decode the fields they need with the positions in ``rzf_desc.vh``.
``job_start`` pulses for one cycle when ``job_desc`` becomes valid.

``job_abort`` (level) asks every unit to stop starting work for the running
job: the sequencer issues no slice, fill or drain, the read DMA issues no
read, and the write DMA accepts no new beat. Outstanding AXI transactions
complete. ``eng_clear`` (one-cycle pulse) returns every datapath unit to its
reset state. It comes only once every AXI transaction has completed and the
arrays hold no slice of the job: either every issued slice has committed
(``seq_idle``) or the fault manager has flushed the arrays and let the
flush settle (``flt_abort_done``, Fault manager, Abort and Fatal). Commands that were
offered and not taken (a fill or drain of the sequencer, of the sequencer
pair's release queues or of the normalizer's drain slots) and the beats that
the closed write DMA refuses are discarded by the clear. After a job restart
or a fatal fault the sequencer may still hold uncommitted slices that the
clear discards.

==================== ====== ===== ==============================================
signal               from   width meaning
==================== ====== ===== ==============================================
``job_desc``         jobq   1024  running descriptor
``job_active``       jobq   1     a job is running
``job_start``        jobq   1     first cycle of a job
``job_abort``        jobq   1     stop starting work
``eng_clear``        jobq   1     synchronous clear of datapath state
``seq_done``         seq    1     pulse: every slice committed and every drain
                                  written (its ``wr_drain_done`` seen)
``seq_idle``         seq    1     nothing issued and not yet completed; during
                                  ``job_abort`` a fill or drain that waits to be
                                  taken does not count
``rd_idle``          rdma   1     no read outstanding or buffered, and no fill
                                  taken in this cycle
``wr_idle``          wdma   1     no write outstanding or buffered
==================== ====== ===== ==============================================

Descriptor fetch and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dsc_req`` (jobq to rdma, handshake, ``dsc_req_addr`` 40 bits) asks for one
128-byte descriptor; the read DMA has at most one descriptor read in flight,
because the response carries no tag. ``dsc_rsp`` (rdma to jobq, valid only, two beats of
``dsc_rsp_data`` 512 bits with ``dsc_rsp_last`` on the second, and
``dsc_rsp_err`` on either) returns it. ``cpl`` (jobq to wdma, handshake,
``cpl_addr`` 40 bits, ``cpl_data`` 512 bits) writes a completion record; the
write DMA issues it only after every earlier data write has its response,
and pulses ``cpl_done`` (with ``cpl_err``) on its own response.

Error reports to the job queue: ``rd_err`` and ``wr_err`` pulses with a
40-bit address from the DMAs; ``spad_uncorrectable`` from the scratchpad;
``cmt_timeout`` from the commit controller; ``nrm_nan``, ``nrm_overflow``
and ``nrm_masked`` (count increment, 5 bits) from the normalizer, which
pulses them once per drain, one cycle after the drain's last beat enters its
output buffer. A BF16 output that rounds to infinity counts as overflow.

Fills
~~~~~

The sequencer asks the read DMA for data with ``fill`` (handshake):

==================== ===== ==============================================
field                width meaning
==================== ===== ==============================================
``fill_kind``        2     0 Q block, 1 K/V tile (K, V, bias and checksums)
``fill_buf``         2     Q buffer (0, 1) or K/V slot (0 to 3)
``fill_kv_head``     16    K/V head
``fill_block``       32    query block index within the head group
``fill_tile``        28    key tile index (keys ``16 t`` to ``16 t + 15``)
``fill_epoch``       4     the buffer's epoch at request time
==================== ===== ==============================================

The read DMA answers each fill, in any order, with ``fill_done`` (valid
only) carrying ``fill_done_kind``, ``fill_done_buf``, ``fill_done_epoch``
and ``fill_done_nonfinite`` (128 bits, one per Q row, or bit 0 for a tile).
The sequencer owns the epoch of every buffer and presents them as
``buf_epoch_q`` (2 x 4 bits) and ``buf_epoch_kv`` (4 x 4 bits). The read
DMA writes a returning beat only if its tag equals the buffer's current
epoch, and otherwise accepts and drops it; a ``fill_done`` whose epoch is
stale is ignored by the sequencer.

Slice and tile commands
~~~~~~~~~~~~~~~~~~~~~~~

The sequencer issues slices to the score array (``slc``, handshake) with
this command (``RZF_CMD_*``), which travels with the data from unit to unit:

==================== ===== ==============================================
field                width meaning
==================== ===== ==============================================
``tag``              4     slice number modulo 16, in issue order
``sub``              3     sub-block
``first``            1     first slice of the sub-block in this block:
                           start from ``m = -inf``, ``l = 0``, ``O = 0``
                           and read no state
``last``             1     last active tile of the sub-block in this block
``qbuf``             1     Q buffer
``slot``             2     K/V slot of the tile
``opset``            1     operand register set holding the tile
``rdbank``           2     O bank and row-state copy to read
``wrbank``           2     O bank and row-state copy to write
``key_base``         32    position of the tile's key 0
``row_pos``          32    position of the sub-block's row 0 in its head
==================== ===== ==============================================

Before the first slice of each tile the sequencer sends a tile command to
each array (``ktile`` to the score array, ``vtile`` to the output array,
handshakes with ``slot`` and ``opset``). An array loads the tile from its
slot into operand register set ``opset`` as soon as every slice still using
that set has finished, and a slice waits until its set is loaded. The
sequencer sends the tile command for tile ``t+1`` once the first slice of
tile ``t`` is issued and the tile's fill is done, so the load overlaps the
slices of tile ``t``. Consecutive tiles always use different operand sets,
and a tile command is sent no later than the first slice of its tile; the
output array relies on both, because it numbers tiles by the change of
operand set in the stream of P rows.

Scores, probabilities and completions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sc`` (score array to softmax, handshake): one row per transfer, rows 0 to
15 in order, ``sc_row`` (4 bits), ``sc_data`` (16 FP32 scores, key ``j`` at
bits ``32j+31 .. 32j``) and ``sc_cmd``. With the bias stream, ``sc_bias``
carries the row's 16 BF16 bias values beside the scores (key ``j`` at bits
``16j+15 .. 16j``); it is zero for a job without ``BIAS``. The score array
reads the bias rows of slice ``(t, s)`` from the tile's slot through its K
read port, two rows per pair read (pair address ``128 + 8s + r/2`` holds rows
``r`` and ``r+1``), after the slice is issued and before its first row
drains. The K read port serves the tile loads and these reads. A job without
``BIAS`` makes no bias reads.

``p`` (softmax to output array, handshake): one row per transfer, rows 0 to
15 in order, ``p_row``, ``p_data`` (16 P16 values of 24 bits, the top 24 bits
of their FP32 encoding, key ``j`` at bits ``24j+23 .. 24j``), ``p_alpha``
(FP32), ``p_cmd`` and, with the safety layer, ``p_par`` (17 bits: bit ``j``
is the XOR of the 24 bits of P value ``j``, bit 16 the XOR of the 32 bits of
``p_alpha``).

The score array keeps a double-buffered score buffer that holds both
partial sums of every PE; the final ``acc[0] (+) acc[1]`` is done by 16
shared adders as the rows drain, which gives the same bits as a per-PE add.
The output array keeps three P buffers: a buffer stays busy for its 16 fill
cycles, the ``d/4`` cycles of the slice and the tail of the PE pipeline,
which at ``d`` = 48 to 80 is longer than two slice periods.

``oa_done`` (output array to commit controller, valid only) with
``oa_done_tag``: every ``O`` write of the slice has been performed. The
softmax's row-state writes of a slice always finish before its output
slice starts.

Scratchpad ports
~~~~~~~~~~~~~~~~

Every read port has a request (``*_rd_en`` and an address) and a grant
``*_rd_gnt`` in the same cycle; a granted read returns corrected data exactly
``RZF_SPAD_RD_LAT`` cycles later. A requester must accept a missing grant as
a bubble. The arrays are refused in the cycle in which the scratchpad writes
back a corrected word, when the K and V reads meet on one slot (they take
turns), and for an O read that meets an O write to the same bank. The
row-state ports are always granted. After ``rst_n`` and after
``eng_clear`` the scratchpad sweeps every bank to zero for 256 cycles
(``spad_init_busy``), and no O write may arrive during the sweep.

================ ============= ============================================================
port             user          request and data
================ ============= ============================================================
Q read           score array   ``q_rd_buf``, ``q_rd_addr`` (8 bits); 1024 bits: rows
                               ``4g .. 4g+3`` of one chunk, row ``4g+i`` at bits
                               ``256i+255 .. 256i``; with the safety layer
                               ``q_rd_par`` (16 bits, bit ``k`` the XOR of data
                               bits ``64k+63 .. 64k``, formed from the corrected
                               word in the decoder's cycle)
K read           score array   ``k_rd_slot``, ``k_rd_pair`` (8 bits); 512 bits, word
                               ``2p`` low, ``2p+1`` high
V read           output array  ``v_rd_slot``, ``v_rd_pair``; as K read
O read           output array  ``o_rd_bank``, ``o_rd_addr`` (8 bits); 2048 bits
O write          output array  ``o_wr_en``, ``o_wr_bank``, ``o_wr_addr``, ``o_wr_data`` (2048)
drain read       normalizer    ``n_rd_bank``, ``n_rd_addr``; 2048 bits
ML read          softmax       ``rs_rd_copy``, ``rs_rd_row`` (7 bits); ``{l, m}`` 64 bits
                               after ``RZF_RS_RD_LAT``
ML write         softmax       ``rs_wr_en``, ``rs_wr_copy``, ``rs_wr_row``, ``rs_wr_ml``
state read       normalizer    ``n_rs_en``, ``n_rs_copy``, ``n_rs_row``; ``{l, m}`` and,
                               with the safety layer, ``n_rs_ca`` (``{A, C}`` of the
                               same row) after ``RZF_RS_RD_LAT``
CA read          checksum      ``ca_rd_en``, ``ca_rd_copy``, ``ca_rd_row``; ``{A, C}``
CA write         checksum      ``ca_wr_en``, ``ca_wr_copy``, ``ca_wr_row``, ``ca_wr_data``
DMA write        read DMA      handshake ``dw``: ``dw_region`` (Q or K/V), ``dw_buf``,
                               ``dw_addr`` (11 bits), ``dw_data`` (512 bits, two words);
                               ``dw_tag_buf``, ``dw_tag_addr``, the same place on flops
                               of their own, for the check bits
================ ============= ============================================================

Every scratchpad word is 256 data bits protected as four SECDED(72,64)
codewords whose bits are interleaved: data bit ``i`` belongs to codeword
``i mod 4``, and check bit ``j`` of codeword ``c`` is stored at position
``4j + c`` of the 32-bit check word, so an upset of up to four adjacent cells
in either macro is at most one bit per codeword. The code is a Hsiao code:
data bits 0 to 55 take the 56 weight-3 bytes in ascending order as their
columns of the check matrix, data bit ``56 + k`` takes ``8'h1F`` rotated
left by ``k``, and check bit ``j`` has the unit column ``1 << j``. Any
non-zero syndrome that matches no column is reported as uncorrectable. The
address-qualified check bits of the safety layer take even-weight columns,
which no stored bit has, and each codeword has its own (Scratchpad unit
page).

Word layouts:

* Q buffer: row ``r`` (0 to 127) of a query block, chunk ``c`` (elements
  ``16c`` to ``16c+15``, one 256-bit word, element ``e`` at bits
  ``16e+15 .. 16e``) is in bank ``(r + c) mod 4`` at address
  ``8 * (r div 4) + c``. A Q read at address ``a`` returns the four rows of
  that group for chunk ``a mod 8``, rotated back into row order. A DMA write
  of two words carries chunks ``c`` and ``c+1`` of one row (``dw_addr`` is
  ``8 * r + c``), which always land in two different banks.
* K/V slot: 512 words of 256 bits, word ``w`` in bank ``2 * slot + (w mod 2)``
  at address ``w div 2``. K key ``j`` chunk ``c`` is word ``8j + c``, V key
  ``j`` chunk ``c`` is word ``128 + 8j + c``, the bias row ``r`` of
  sub-block ``s`` is word ``256 + 16s + r``, ``ksum`` and ``kabs`` are words
  384 and 400 onward (eight FP32 per word), ``vsum`` and ``vabs`` words 416
  and 418 onward, and the flag word 420 (the non-finite flag in bit 0 and
  the K and V flush flags in bits 1 and 2). A DMA write carries one word
  pair (``dw_addr`` is the pair address ``w div 2``).
* O bank: word address ``32 s + g`` holds rows 0 to 15 of sub-block ``s``
  and columns ``4g`` to ``4g+3``, element (row ``r``, column ``4g + k``) at
  bits ``32(4r + k) + 31 .. 32(4r + k)``. The eight ECC banks of an O bank
  each hold two rows.
* Row state: copy ``k`` (0 to 2, tied to O bank ``k``), row ``16s + r``.

Drains
~~~~~~

``drn`` (sequencer to normalizer, handshake): ``drn_bank``, ``drn_sub``,
``drn_head`` (query head), ``drn_row_pos`` (position of row 0),
``drn_rows`` (5 bits, rows below ``L_q``, 1 to 16) and ``drn_empty`` (write
the rows as fully masked without reading the bank). ``nw`` (normalizer to
write DMA, handshake) carries output beats: ``nw_kind`` (0 output row, 1
log-sum-exp group), ``nw_head``, ``nw_row`` (position), ``nw_beat`` (3 bits,
64-byte beat of the row), ``nw_last`` (last beat of the row or group),
``nw_eod`` (last beat of the drain), ``nw_rows`` (the drain's ``drn_rows``, on every beat) and ``nw_data`` (512 bits, row bytes ``64b`` to
``64b + 63``, or 16 FP32 log-sum-exp values). The write DMA turns rows into
bursts at the addresses of the Interface chapter and pulses ``wr_drain_done``
when the last write of a drain has its response; responses arrive in order,
so these pulses come in drain order.

With the safety layer the normalizer checks the final ``O`` of each row
before it forms the row's output (Drain check in the Numerics chapter). The
state read that fetches ``m`` and ``l`` also returns ``C`` and ``A`` of the
row, and the drain read's words are summed as they arrive, so the check
costs no extra read. A failing check holds the output of the failing rows
back, and the normalizer pair re-drains the sub-block from its first row,
reading the bank again. The bank is still retained then, because the
sequencer releases an ``O`` bank only on the drain's ``wr_drain_done``,
which follows the drain's last beat. A persistent failure escalates like
any other re-drain: the third re-drain of one drain raises
``nrm_redrain_fatal``.

Commit and rollback
-------------------

Within a query block each sub-block's state (its ``O`` region and its row
state) exists in two copies. A slice reads the committed copy and writes the
working copy. A slice commits only when it is complete, its checks passed and
no error is pending, and commits happen in issue order. Slice ``(t, s)`` may
write its working copy only after ``(t-1, s)`` has committed, so at most two
slices of a sub-block are uncommitted. Across query blocks the same rule
holds for every region: an ``O`` bank or row-state copy may be written only
after every earlier slice that reads it has committed.

Safety layer
------------

The safety layer is a build option (``RZF_HAS_SAFETY``). This section states
its rules and the interfaces between its parts. Which parts the RTL has today
is listed in the README.

Delayed lockstep
   The sequencer with its commit controller, the DMA address generators, the
   softmax unit and the normalizer each run as a pair. The shadow copy sees
   the main copy's inputs, SRAM read data included, two cycles late; the main
   copy's outputs are delayed two cycles and compared with the shadow's. The
   shadow drives nothing.

Irreversible actions
   Commit-record updates, AXI requests and write data, slot and bank
   releases, completions, interrupts and fault-collector outputs are taken
   from compared outputs only. Scratchpad writes of ``O`` and row state are
   performed only with compared places, which carry parity from the
   comparator to the bank port (see Write place parity), and the scratchpad
   refuses any write to an ``O`` region or row-state copy that the commit
   record marks as holding committed state. A misdirected write is therefore
   either refused or lands in a working copy that the rollback discards.

Address-qualified check bits
   Q and bias words are encoded with a tag of their word address folded
   into the check bits: the tag bits take part in the SECDED parity
   equations as extra data bits that are not stored, with columns of the
   check matrix distinct from those of the stored bits. Neither tag is taken
   from the nets that address the RAM. A write folds the tag of the place
   its requester intended, which a DMA write brings from the read DMA's
   write register on flops of its own (``dw_tag_buf``, ``dw_tag_addr``) and
   a write-back, scrub or initialization write takes from its own request.
   A read is checked against the tag of the place its reader asked for,
   which travels in the read port's own pipeline and is folded in when the
   data returns from the RAM, and the Q pipeline carries one parity bit over
   that place on to the output steering. A word that the RAM address took
   elsewhere, on the write or on the read, then shows up as an uncorrectable
   error and is never corrected: the tag columns have even weight, so their
   syndromes never match a stored column, and they are chosen so that every
   tag difference up to all 11 bits gives a non-zero syndrome in at least
   three of the four codewords. The destination fields of the read DMA's
   trackers carry parity from the sequencer's compared request to the
   unpacker.

Rollback scope
   A checksum failure, a deadline miss or a mismatch in the sequencer or
   softmax pair squashes the uncommitted slices and re-runs them. The DMA
   address generators and the normalizer are reloaded only on a mismatch of
   their own pair or, for the normalizer, a failing drain check. Then
   every incomplete fill is abandoned (its epoch moves on) and issued again,
   and a drain restarts the sub-block from its first row. Because the write DMA issues ``AW`` only once the whole burst's data
   is buffered, a burst is never left half written. The write DMA skips the
   beats of a restarted drain that bursts already formed before the
   mismatch hold, so each output row is written once (see DMA pairs). A compute rollback
   never touches a drain in progress, because drains read committed state
   only.

Checksums
   The score and output checksums and their tolerances are in the Numerics
   chapter. The output checksum restarts from the observed row sums after
   every passing check, so its tolerance covers one slice's rounding however
   long the sequence is.

Checks and completion
~~~~~~~~~~~~~~~~~~~~~

The score array checks every row of a slice as the row leaves its score
buffer and reports the slice once, after its sixteenth row:

================= ===== ==================================================
signal            width meaning
================= ===== ==================================================
``sa_chk_valid``  1     pulse, the slice's sixteen rows are checked
``sa_chk_tag``    4     the slice's tag
``sa_chk_fail``   1     at least one row failed
================= ===== ==================================================

The output array extends ``oa_done`` with ``oa_done_fail``. With the safety
layer, ``oa_done`` means that every ``O`` write and every checksum row-state
write of the slice has been performed and every row has been checked, and
``oa_done_fail`` is high when at least one row failed. A skipped row counts
as passing in both reports. Without the safety layer there is no
``sa_chk_valid`` and ``oa_done_fail`` is 0.

Both arrays take the K/V tile's non-finite flag from the slot's flag word
when they load the tile, the score array ORed with the K flush flag and the
output array with the V flush flag. The score array forms each Q row's non-finite flag
itself from the Q elements it reads during the slice. The output array does
not see the Q row flags. It needs none: a NaN or infinity in a Q row either
makes the row's tolerance ``Ax`` non-finite, which suspends the comparison,
or sends every score of the row to ``-inf``, which leaves ``O``, ``C`` and
``A`` exactly zero, so the comparison passes.

The commit controller counts a slice as complete when its ``oa_done`` has
arrived without ``oa_done_fail`` and, with the safety layer, its
``sa_chk_valid`` has arrived without ``sa_chk_fail``. A failing report is
never counted as complete; the fault manager sees the same report and starts
a rollback.

Fault manager
~~~~~~~~~~~~~

The fault manager (``rzf_fault``) collects every error, holds it in two
sticky flops whose OR stops commits, and runs the rollback. Its inputs are
the check reports above, ``cmt_timeout``, ``ls_mismatch`` (one bit per pair,
bit ``u - 1`` for unit ``u`` of the injection table), the scratchpad's error
reports (``spad_err_single``, ``spad_err_double`` with region and address,
and ``spad_wr_refused`` for a write refused by the guard of committed
regions or by its place parity, which starts a rollback with class 4, with
``spad_wr_refused_par`` to tell the two apart), ``rd_sum_refetch`` from the
read DMA (its tracker parity errors and R split differences included), the
fatal inputs ``rd_sum_fatal``, ``rd_rec_fatal`` and ``nrm_redrain_fatal``,
and the activity used by the job watchdog (``cmt_valid`` and every AXI
handshake).

======================= ====== ===== =======================================================
signal                  to     width meaning
======================= ====== ===== =======================================================
``flt_err_pending``     commit 1     an error is pending, nothing commits
``flt_hold``            replay 1     the sequencer's slices and tile commands are held
``flt_abort_done``      jobq   1     the flush of an abort or a fatal fault has settled
``flt_flush``           arrays 1     pulse: squash every slice in the score array, the
                        commit               softmax pair and the output array
``flt_refetch``         seq    1     pulse: fill the buffer again with a new epoch
``flt_refetch_kind``    seq    1     0 Q buffer, 1 K/V slot
``flt_refetch_buf``     seq    2     Q buffer or slot
``seq_refetch_done``    fault  1     pulse from the sequencer: that fill is done
``flt_replay``          replay 1     pulse: re-issue the uncommitted slices
``rp_done``             fault  1     pulse from the replay unit: every re-issued slice and
                                     tile command has been accepted
``flt_fatal``           jobq,  1     level: end the job with status FATAL, issue nothing;
                        wdma         the write DMA stays closed to the normalizer until
                                     the engine reset
======================= ====== ===== =======================================================

A rollback runs in this order:

1. An error event sets the pending flops and raises ``flt_hold`` in the
   same cycle in which it is registered.
2. One cycle later ``flt_flush`` pulses. The score array, both copies of
   the softmax pair and the output array drop every slice they hold, their
   operand sets included, and return to their idle state without clearing
   the job's constants. The commit controller marks every uncommitted entry
   as not issued and keeps the commands for the replay.
3. The fault manager waits ``RZF_FLUSH_SETTLE`` (16) cycles, so that
   scratchpad reads and writes already in flight have finished.
4. If the escalation step asks for it, ``flt_refetch`` names the buffer, and
   the fault manager waits for ``seq_refetch_done``.
5. ``flt_replay`` pulses and the pending flops clear. The replay unit
   re-issues every uncommitted slice in tag order, with the tile command of
   each tile before its first slice, and then the sequencer's tile commands
   that are still ahead of it.
6. On ``rp_done`` the hold is released and the sequencer continues where it
   stopped.

An error during steps 2 to 6 starts again at step 1. This is the "fault
during rollback" case, and it counts as a further failure.

Escalation counts the failures of the oldest uncommitted key tile, named by
its job-wide index (the compared commits that released a K/V slot since the
job or its restart began), whatever their source: a checksum failure, a
deadline miss, a refetching double-bit error, a tile-sum refetch of the
tile's own fill, a pair mismatch that rolls back and a sequencer-pair reload
or restart all count. The first re-runs. The second
refetches the slot of the oldest uncommitted slice and re-runs (a restart
re-reads every buffer anyway). The third is fatal. Failures on different
tiles of one job are counted apart, so three unrelated upsets of a long job
are all recovered. A double-bit error read from a Q buffer or a
K/V slot that a retained slice uses refetches that buffer at once and then
re-runs. A double-bit error in ``O``, the row state or the commit record ends
the job with the UNCORRECTABLE status without a rollback.

The read DMA forms the tile sums on a branch of its own, which registers the
R beats at the AXI port in a skid of its own beside the data branch's. The
two skids are compared every cycle, and a difference (data, ID, response,
last or valid) abandons and fetches again every fill in progress, so an
upset of either register never reaches the scratchpad or a sum. From the
skids on, the two branches share no flop, and an upset in one of them
shows as a difference between the written tile and its sums at the
checks. The sums are accumulated twice and compared when the tile is
complete. On a mismatch the read DMA fetches the whole tile again before
its ``fill_done`` and pulses ``rd_sum_refetch``, so a bad sum never reaches
a check.

Fatal means: ``flt_fatal`` rises and stays, nothing more is issued (within
the bound of Interface, AXI master rules), the arrays are flushed as for an
abort, every outstanding AXI transaction completes, the job completes with
status FATAL, the dual-rail pair goes to ``p = 1, n = 0``, ``STATUS.FATAL``
and ``IRQ_STATUS.FATAL`` are set, and the cause is logged. The job queue
takes no further descriptor until ``rst_n`` or an engine reset clears the
fatal state. The engine reset waits for the outstanding AXI transactions and
for ``flt_abort_done``, like any other. The job watchdog and a configuration
parity error are fatal at once.

The read DMA escalates a tile-sum mismatch like a rollback: the third
refetch of one fill without a passing comparison in between raises
``rd_sum_fatal``, which is fatal. Its own recoveries (planner-pair
mismatch, tracker parity, R split difference) escalate by fill as well: the
third recovery that finds the same fill still open raises
``rd_rec_fatal``, which is fatal with class 10 in ``FAULT_CAUSE``. The read
DMA then stops by itself until ``eng_clear``. It halts as on an abort and
no longer recovers or reports a pair mismatch, tracker parity error or R
split difference, so a stuck pair fault cannot keep the job from draining,
and the job ends FATAL like any other. The
normalizer pair likewise raises ``nrm_redrain_fatal`` on the third re-drain
of one drain, whatever caused the re-drains, and the write DMA raises
``wr_redrain_fatal`` on the third address-generator mismatch of one drain,
which is fatal with class 10 from unit 3 in ``FAULT_CAUSE``.

A failing drain check is recovered inside the normalizer pair and starts no
rollback. The pair pulses ``nrm_chk_redrain`` once per failing check, and the
fault manager counts each pulse during a job as an event of class
OUT_CHECKSUM (3), the class of the output check, and sets
``FAULT_STATUS.OUT_CHECKSUM`` as a failing slice check does. A pulse during
an abort or while the engine is fatal sets the status bit only. It is not a
rollback: commits go on meanwhile, and ``FAULT_RECOVERED`` does not count
it.

The job queue's running descriptor copy is the one the sequencer reloads and
restarts from, so its SECDED reports reach the fault manager: a corrected single-bit
error (``jq_ecc_corrected``) counts in ``FAULT_CORRECTED``, is logged in
``FAULT_ECC_ADDR`` with region 4 and the codeword, and raises an event of
class 1; an uncorrectable one (``jq_ecc_uncorrectable``) ends the job with
``UNCORRECTABLE``, sets ``FAULT_STATUS.UNCORRECTABLE``, is logged the same
way and raises an event of class 7.

Every event of the Fault classes table of the Interface chapter (classes 1
to 8 and 15) produces one fault-collector event with its class. Events that
meet in one cycle are queued and leave one per cycle in the order corrected
ECC, checks, lockstep, deadline, refetch, uncorrectable data, self-test and
fatal.

Replay
~~~~~~

The replay unit (``rzf_replay``) sits on the ``slc``, ``ktile`` and
``vtile`` channels between the sequencer and the arrays. While
``flt_hold`` is high it accepts nothing from the sequencer and presents
nothing to the arrays, so a command the sequencer offers simply waits. It
reads the commands of the uncommitted slices from the commit controller's
queue, which keeps the whole ``slc`` command with ``slc_entry``,
``slc_tile_end`` and ``slc_block_end`` for every tag until its commit. The
commit controller sees the re-issued slices on the same handshake as any
other and re-arms their deadlines.

The replay unit remembers the last two tile commands that each array has
accepted from the sequencer. Future slices of the sequencer use one of
those two tiles, and the slices being re-issued use those or the tile
before. After the re-issued slices it therefore sends again those of the two
that come after the last tile it re-issued, in their original order: none
when that tile was the newer one, the newer one when it was the older one,
and both otherwise (also when no slice was re-issued).

Lockstep pairs
~~~~~~~~~~~~~~

A pair is a wrapper around two instances of the unit, ``rzf_ls_delay`` lines
of ``RZF_LS_DELAY`` (2) cycles on every input of the shadow and every output
of the main copy, and an ``rzf_ls_cmp`` comparator. The comparator XORs the
two output vectors and reduces the result through a registered OR tree, so
``ls_mismatch`` rises ``RZF_LS_CMP_LAT`` (2) cycles after the delayed
outputs differ. Each pair takes three test inputs: ``ls_selftest`` starts
the comparator's self-test walk (below), ``ls_inject_cmp`` flips bit 0 of
the comparator's main-side input for one cycle, and ``ls_inject_shadow``
changes the shadow copy, or the shadow's side of the comparator, so that a
compared output differs whatever the data:

=========== ==================================================================
pair        shadow injection
=========== ==================================================================
sequencer   the lowest bit of the first shadow input that its unit page names
read DMA    the planner shadows see ``halt`` inverted until their pair reports
            or is flushed
write DMA   the shadow sees ``nw_valid`` inverted in the first cycle in which
            it is ready
softmax     bit 0 of the first P element of the next P row that the shadow
            offers, on the shadow's side of the comparator
normalizer  bit 0 of the data of the next beat that the shadow offers, on the
            shadow's side of the comparator
=========== ==================================================================

A flip of a data input would not always do. The softmax flushes scores that
underflow once scaled and replaces masked ones, and the normalizer flushes
or ignores zero, subnormal, masked and NaN elements, so both copies could
stay equal (a zero score or a masked row, for example). The softmax and
normalizer shadows offer outputs only while they work, so their flip is
held until the next P row or beat, also across a flush of the pair, and a
clear that reaches the shadow drops it. A shadow injection therefore always
gives a mismatch, at the latest with the next P row, the read DMA's next
fill or the normalizer's next drain.

Self-test runs while the queue is idle. The fault manager pulses
``ls_selftest`` of each built pair in turn and then the self-test of the job
queue's controller comparator, and masks the unit under test from the error
path. A pulse starts a walk of ``RZF_LS_ST_STEPS`` (128) steps in the
comparator, one per cycle from the cycle after the pulse. Step ``k`` below
64 flips main-side bit ``k`` of every 64-bit group at once, and step
``64 + j`` flips bit 0 of group ``j`` alone, so every XOR, every OR node of
each group and every input of the second level sees a difference. The
comparator checks every flipped group flop one cycle after its step and
``ls_mismatch`` one cycle later, and when any check failed it holds
``ls_mismatch`` high for ``RZF_LS_ST_REPORT_LEN`` (4) cycles from cycle
``RZF_LS_ST_REPORT`` (133) after the pulse. Pulses during a walk and its
report (``RZF_LS_ST_CYCLES``, 140 cycles) are ignored. The fault manager
passes a comparator when its unit reports a mismatch within eight cycles of
the pulse and nothing in cycles 133 to 139, raises event class 8 for it and
records it in ``SELFTEST``, and ends with ``SELFTEST_PASS`` when every built
comparator passed and ``SELFTEST_FAIL`` otherwise. A recovery of the unit
must not hide a failed walk's report, so from cycle 1 to cycle 139 after its
pulse the write DMA, the read DMA and the normalizer pair pass their
comparator's output level on ``ls_mismatch``, and outside that window the
report of a recovery as usual. In the write DMA and
normalizer pairs the walk's mismatches start the pair's own recovery, as
any mismatch does, which drops nothing and counts towards no limit. The
read DMA starts one recovery at the pulse, which counts for no fill, and
holds its planners flushed through the walk (DMA pairs, Recovery). In the
sequencer pair the walk's mismatches fail only their own cycles and block
nothing after them (Sequencer pair, Self-test).

The self-test does not stop the job queue from taking a descriptor, but from
the cycle the self-test starts to the cycle of its done the fault manager
holds the sequencer's fills and drains (``flt_fill_hold``). A job taken
meanwhile starts its fills and drains when the self-test ends, so no work of
a job passes a comparator during any walk, and a real fault in the job is
recovered as at any other time. The drains are held as well because a block
without key tiles drains without a fill. The read DMA, the arrays, the
softmax and the normalizer act only on fills, slices and drains, and a
completion record leaves the write DMA outside its compared stream.

Operand and configuration parity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Values that feed an array and its checksum column alike would pass the check
however they were disturbed, so they carry parity from their checked source
to their point of use. Each Q bank forms the parity of its corrected word
from the decoder's output, in the decoder's own cycle, and registers it
beside the word. It travels with the word through the bank's read register,
the rotation, ``q_rd_par`` and the score array's staging buffers, and the
score array checks each four-element group where it enters a PE row. So
every register between the decoder and the PE row that holds a Q element
also holds its parity. K, V and ``O`` words need none after the decoder,
because the checksum of their array is built from values stored elsewhere
(the tile sums and the row state), so a disturbed K, V or ``O`` word fails
the score or output check of its slice. The softmax pair forms ``p_par`` in the main copy's output register (the
comparator covers it), and the output array keeps it with each row in the P
buffer and checks every P value where it enters a PE row and ``alpha`` where
the rescale takes it. A parity error fails the row check of its slice
(``sa_chk_fail`` or ``oa_done_fail``), so it is recovered by the rollback like
a checksum failure.

The register file keeps one parity bit per configuration register (every RW
register of the register map except ``INJ_CTRL``, ``INJ_MASK`` and
``INJ_ADDR``, whose values are meant to change the datapath), written with the
register and checked every cycle. A mismatch raises ``reg_par_err`` to the
fault manager, which is fatal with class CONFIG_PARITY. The job queue's
running descriptor copy carries parity per 32-bit word in the same way and
reports into the same input.

The job queue's control state decides which descriptor runs, where its
record goes and what the record says, and a single upset there could end a
job with status OK and a wrong record or ring index. With the safety layer
the job queue therefore runs two copies of its controller on the same inputs
and compares every flop of the two every cycle through an ``rzf_ls_cmp``
comparator. The covered state is the four ring indices, the queue and fetch
flags, the running job's state, flags, counts and record fields, the record
awaiting its response and the events to the register file. A difference
sets ``jq_ctl_err`` ``RZF_LS_CMP_LAT + 1`` (3) cycles after it appears, and
the flag holds until ``rst_n``, because the engine reset is run by the very
state that failed. The job queue reports it into the same configuration
parity input, so it is fatal with class 15 from unit 9 and sets
``FAULT_STATUS.CONFIG_PARITY``. The comparator takes part in the self-test
like a pair's. During its walk and report the job queue passes its output to
the self-test (``jq_st_mismatch``) instead of setting ``jq_ctl_err``.

Write place parity
~~~~~~~~~~~~~~~~~~

The place of an ``O`` or row-state write is its ``O`` bank or row-state
copy and its sub-block. Both come from the slice command, which the softmax
pair compares: the softmax's ML writes leave the pair with their copy and
row, and ``p_cmd`` carries the write bank and sub-block on to the output
array, which forms the place of its ``O`` and CA writes from it. The pair
forms one even parity bit per write from the same nets its comparator takes:

* ``rs_wr_par`` over ``rs_wr_en``, ``rs_wr_copy`` and ``rs_wr_row``, in
  every cycle.
* ``p_wr_par`` over the write bank and sub-block of ``p_cmd``. The output
  array keeps it with the slice and sends it as ``o_wr_par`` with every
  ``O`` write and as ``ca_wr_par`` with every CA write.

The scratchpad recomputes the parity at its bank port, on the nets that
select the RAM or the row, in the cycle of the write. A write that fails is
refused like a write into a committed region and reported on
``spad_wr_refused``, so it starts a rollback with class 4. An ML parity
error without an ML write (an enable lost on the way) is reported the same
way. A fault inside the main copy ahead of the parity shows as a lockstep
mismatch instead, and is refused as well when it points into a committed
region.

The word of an ``O`` write, the row of a CA write within its sub-block and
the enables of both are formed by the output array, which has no second
copy, and carry no parity. A disturbance of these stays inside the slice's
working region, and the output check sees its row sums.

Sequencer pair
~~~~~~~~~~~~~~

``rzf_seq_pair`` holds two copies of the sequencer with its commit
controller (``rzf_seq`` and ``rzf_commit``) in the pair structure below. The
pair passes ``seq_done`` to the job queue only from the compared stream,
``RZF_LS_DELAY + RZF_LS_CMP_LAT`` cycles late and only without a mismatch, so
no completion record is written for a job whose copies disagree. The
commits and the slot and bank releases that leave the pair (``cmt_cmp_*``,
taken by the scratchpad's write guard and the fault manager) come from the
compared stream in the same way, and a commit or release made in the four
cycles before an ``eng_clear`` or in its cycle is dropped with it. Inside the
pair each sequencer still takes its own commit controller's releases as they
are made, so its slot, Q buffer and ``O`` bank free lists lose no cycles. A
wrong release of the main copy can then start a refill or a slice on a live
slot or bank, but the write guard keeps the bank's committed regions until
the compared release, and the mismatch reloads the pair before anything
that used the slot or bank can commit.

Fill requests and drain commands leave from the compared stream as well,
through a small release queue for each (``rzf_ls_release``). The main copy's
command enters the queue in the cycle the main copy hands it over, and the
main copy's ready is the queue's room. The shadow sees that ready through
its input delay line like every other input, so the copies stay in step. A
command is offered to the read DMA or the normalizer only once the
comparison of the cycle it was made in has passed, ``RZF_LS_DELAY +
RZF_LS_CMP_LAT`` cycles later, and a failed comparison drops it with every
command behind it. ``eng_clear`` drops them all. An offered command stays
offered until it is taken, also when a queue finds one of its own flops
flipped, so the queues keep the handshake rule with ``eng_clear`` as the
only withdrawal. Each queue holds ``RZF_LS_DELAY + RZF_LS_CMP_LAT + 1``
commands, which covers the wait with one command per cycle, so a queue fills
only when its consumer stalls. A faulty main copy can therefore neither
fetch into a retained slot nor send a drain with a wrong head, position or
bank to the write DMA. The slices, tile commands, replay port and status
levels still leave from the main copy as they are made. They act only on
state inside the engine, which the reload rebuilds (Sequencer pair page,
Outputs left uncompared).

Reload record
   Each copy presents a checkpoint of its position as a compared output:
   the oldest block whose drains are not all handed out, with its planner
   position, the drain cursor inside it, the position of the oldest
   uncommitted slice in issue order (block, key tile, the tile's job-wide
   number and the sub-blocks still to commit in that tile), and the state
   and epoch of every K/V slot and Q buffer. The pair keeps the reload
   record, three SECDED(72,64) words, and writes it from the main copy's
   checkpoint in the cycle in which the matching commits would leave as
   ``cmt_cmp_*``: four cycles late and only with a passing comparison, no
   mismatch since the last job start or reload and no ``eng_clear`` window.
   A faulty copy therefore cannot write the record, and the words written
   last stay until a newer checkpoint has compared. The record and the
   write guard see exactly the same commits, so every slice behind the
   record's position is committed in the guard and every slice at or past
   it is not.

Reload
   A mismatch of this pair is recovered by reloading both copies from the
   record. The fault manager raises ``flt_hold`` and ``flt_flush`` as for a
   rollback, holds the sequencer's fill cursors, waits until the pair's
   drain queue is empty and every drain that left the pair has its
   ``wr_drain_done`` (``seq_drains_idle``, no new drain starts while an
   error is pending), waits ``RZF_FLUSH_SETTLE`` cycles and until the
   pair's fill queue is empty, and pulses ``flt_reload``. The main
   copy takes the pulse with the record's words at once and the shadow two
   cycles later through its input delay line. Each copy then recomputes the
   job's constants from the descriptor copy, plans again from the record's
   oldest block, drops every uncommitted slice and every pending drain from
   its commit controller, and issues again from the oldest uncommitted slice.
   Slots and Q buffers that the record shows full are kept and reused
   without a fill, because they are SECDED-protected and epoch-tagged; every
   other buffer is abandoned with a new epoch and filled again by the
   cursors. The scratchpad, the write guard, the ``O`` banks and the row
   state are left alone, since committed state is there. The job queue does
   not restart the job, and nothing is written twice except the working
   copies of the slices that were uncommitted.

   The reload re-runs at most one slice per sub-block, so at most two key
   tiles. What it loses is the work of those slices, the hold with its waits
   for drains and the settle time, and the planning of at most four blocks
   again. The requirement allows 1,200 lost cycles per recovery; the
   top-level case ``ls_seq_reload_long`` measures it.

Restart
   The whole-job restart stays for the cases that the record cannot vouch
   for: a drain command that the record shows as made but that the release
   queue dropped (it waited for room in a full queue across the record's
   last checkpoint, or it failed its parity in the queue), a record without
   a checkpoint of the running job (a mismatch within four cycles of
   ``job_start``), and a record word with an uncorrectable error. A drain
   whose comparison passed is in the record and is waited for, and one that
   the queue dropped at its verdict is made again by the reloaded copy
   (Sequencer pair, Reload record). A fill request handed out in the same
   window does not need a restart: the reload then keeps no buffer and
   fills every one again. The restart works as before. The fault manager
   pulses ``flt_restart`` after the drain wait, the job queue stops issuing,
   waits until every outstanding AXI transaction has completed, pulses
   ``eng_clear``, waits for the scratchpad's sweep and starts the running
   job again from its descriptor copy, with the same job number and without
   a completion for the first run. It then pulses ``jq_restarted``, and the
   fault manager clears the pending flops and the hold. Output rows already
   written are written again with the same bytes. A restart costs the work
   done so far in the job and does not meet the limit of 1,200 lost cycles
   for a long job.

A reload or a restart counts as one recovered lockstep fault and as a
failure of the oldest uncommitted tile (Fault manager). A mismatch that is
the third failure of its tile is fatal instead, with cause class 9 in
``FAULT_CAUSE``, so a pair that keeps failing cannot re-run a job without
end. The second failure of a tile also abandons the slot of the oldest
uncommitted tile in the reload, which is the escalation's refetch.

DMA pairs
~~~~~~~~~

The read DMA's request planner (``rzf_rdma_plan``) and the write DMA's
address generator (``rzf_wdma_addr``) each run as a pair inside their DMA.
An ``AR`` or ``AW`` request leaves only from the compared stream, so it
waits ``RZF_LS_DELAY + RZF_LS_CMP_LAT`` cycles beyond the main copy, and a
request whose comparison failed is never issued. A read-DMA pair mismatch
abandons every incomplete fill: the beats of requests already issued are
dropped when they return, and each such fill is planned again from its first
request. A write-DMA pair mismatch discards every beat that has not passed
the comparison and pulses ``wr_redrain``, on which the normalizer pair
restarts that drain from its first row as after a mismatch of its own. Bursts
already formed from compared beats are still written. The write DMA counts
the bus beats of the drain in progress that closed bursts hold, and when the
restarted drain arrives behind its drop mark it skips that many bus beats
before it builds bursts again, so each output row is written exactly once.
The normalizer pair retires a drain only once its last beat has passed the
comparison (``wr_drain_taken``). Neither pair starts a rollback; the fault
manager counts the event. The third write-DMA mismatch of one drain raises
``wr_redrain_fatal`` (see Fault manager). The
third read-DMA recovery that finds the same fill open is fatal
(``rd_rec_fatal``), so a stuck planner fault cannot replan without end. The
destination fields of every read tracker (region, buffer, word address)
carry parity from the planner's compared request to the scratchpad write. A
parity error there, or a difference between the two R skids, drops the
beat, abandons the fill as above and counts as a refetch (class 6).

Injection
~~~~~~~~~

The injection registers of the Interface chapter drive these targets: the
scratchpad write flip (target 1), a comparator input (target 2) and a shadow
input (target 4) of the pair named by the unit field, and one failing
checksum comparison (target 3) in the score array (unit 6) or the output
array (unit 7). The fault manager waits for the next slice issue, then the
delay of ``INJ_CTRL[31:16]`` cycles, and then sends a one-cycle request:
``inj_chk_score`` or ``inj_chk_out`` makes the next row that the array checks
fail, and the pair inputs are as above. ``INJ_CTRL.ARM`` clears when the
request is sent.
