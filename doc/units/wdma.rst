Write DMA
=========

The write DMA (``rzf_wdma``) turns the normalizer's beats into AXI4 write
bursts at the addresses of the Interface chapter's memory layouts, and writes
the job queue's completion records. A beat's address is computed first, then
its bytes are rotated into bus lanes and merged with the bytes before it,
and the resulting 64-byte bus beats are collected into bursts in a buffer. A
burst goes to ``AW`` only when all of its beats are in the buffer, so ``W``
never waits on the normalizer once a burst has started.

==================== ===============================================================
module               contents
==================== ===============================================================
``rzf_wdma_addr``    ``nw`` input, beat data FIFO, six-stage address pipeline
``rzf_wdma_pack``    lane rotation, open partial beat, output register pair
``rzf_wdma_buf``     burst building, 512-beat buffer, burst queue, ``W`` read side
``rzf_wdma``         ``AW`` and ``W`` registers, outstanding count, responses,
                     completion records, ``wr_idle``
==================== ===============================================================

Addresses
---------

An output row starts at ``O_BASE + h * O_HEAD_STRIDE + i * O_ROW_STRIDE``
and beat ``b`` of the row carries its bytes ``64b`` to ``64b + 63``. A
log-sum-exp group of ``nw_rows`` values starts at
``LSE_BASE + h * LSE_HEAD_STRIDE + 4 * i``. The same pipeline serves both,
with the base and strides chosen by ``nw_kind`` (and a row stride of 4 for
the log-sum-exp). The address bits above 39 are dropped, so each partial
product is cut to the bits that land below bit 40.

===== =========================================================================
stage work
===== =========================================================================
1     base and strides selected from ``job_desc``, and the run length (64
      bytes, 32 for the last beat of a BF16 row with ``d mod 32 = 16``,
      ``4 * nw_rows`` for a log-sum-exp group)
2     ``row * stride`` as three 16 x 16 and one 8 x 8 partial products,
      ``head * stride`` as two 16 x 16
3     cross products added (24 bits), ``64 * beat`` added to the low product,
      head offset formed
4     upper part of the row offset, and base plus head offset
5     row offset
6     beat address
===== =========================================================================

The pipeline never stalls. Its results go into an eight-entry FIFO next to
the beat data FIFO, and ``nw_ready`` (a flop) is granted only while the data
FIFO has room for every beat accepted so far, so both FIFOs always take what
arrives. At one beat per cycle the data FIFO holds seven beats, which keeps
``nw_ready`` high.

Packing
-------

Each input is a run of up to 64 bytes at a 4-byte aligned start address.
The first packer stage rotates the run by whole 4-byte words into the lanes
of its bus beat, builds the word masks for that beat and for the next one
(when the run spills over), and compares the start address with the end of
the previous run. The second stage keeps one open, partly filled beat. A run
that starts where the open beat ends is merged into it. The beat is sent when
it is full, when the next run is not contiguous, or at the end of a drain
(``nw_eod``). A run that fills its beat and spills over leaves the rest as the
new open beat. At most one beat leaves per cycle, so a non-contiguous start
or an end of drain with a spill costs one cycle.

For example, take BF16 rows of ``d = 48`` (96 bytes) at a row stride of 96,
starting 16 bytes into a beat. The row's first input (64 bytes) fills lanes
16 to 63 of one beat, which is sent, and lanes 0 to 15 of the next, which
stays open. The second input (32 bytes) adds lanes 16 to 47. The next row
starts at lane 48 and carries on in the same stream.

Strobes are kept per 4-byte word and widened to ``wstrb`` at the output.

Bursts
------

Bus beats are written in order into a 512-entry buffer of two one-port banks
(even and odd entries), each of two 256 x 256 data macros and one 256 x 32
macro for the word masks. A beat joins the open burst when its address
follows the previous beat's and it does not start a 4 KiB page. The burst is
closed by a beat that does not join, by the last beat of a page (which also
bounds a burst to 64 beats) and by the beat that ends a drain. Each closed
burst is queued (16 entries) with its address, length and whether it ends a
drain.

The read side streams the beats of each burst whose ``AW`` has been loaded,
one per cycle, through a four-entry FIFO into the ``W`` register. When a read
and a write meet on the same bank in a cycle, the read goes first and the
write waits a cycle. Since both pointers then move one entry per cycle, they
stay on opposite banks until one of them pauses.

Bus side
--------

A queued burst is loaded into the ``AW`` register when it is free and fewer
than eight bursts are loaded and unanswered. Each load also records the
burst's address and kind in an eight-entry response tracker and its length
for the read side, so ``W`` may start before ``AW`` is accepted. Responses
come in order (ID 0). A response to a data burst with ``SLVERR`` or
``DECERR`` pulses ``wr_err`` with the burst address, and draining goes on. A
response to the burst that holds a drain's last beat pulses
``wr_drain_done``, whatever its code.

A completion record is taken only when the write DMA is idle (``cpl_ready``
is ``wr_idle``), so every earlier data write has its response. It is loaded
straight into the ``AW`` and ``W`` registers as a one-beat burst with all
strobes, and its response pulses ``cpl_done``, with ``cpl_err`` for
``SLVERR`` or ``DECERR``. ``wr_idle`` is a flop, high when no beat is in the
pipeline, the packer or the buffer and no burst is loaded or unanswered.

Abort and clear
---------------

From the cycle after ``job_abort`` or ``eng_clear`` rises, and for as long
as either is high, ``nw_ready`` is low. The input FIFOs and the packer are
emptied, queued bursts are dropped, and the buffer's write pointer goes back
to the end of the last loaded burst. Bursts already
loaded are sent in full and answered, so no burst is left half written. A
beat the packer has already offered to its output register is taken before
the packer clears, so that the offer is never withdrawn. A completion record
is not affected.

Ports beyond the contract
-------------------------

None. The write DMA uses ``O_BASE``, ``O_ROW_STRIDE``, ``O_HEAD_STRIDE``,
``LSE_BASE``, ``LSE_HEAD_STRIDE``, ``d`` and ``OUT_FP32`` from ``job_desc``,
and ``nw_last`` to find the half beat that ends a BF16 row with
``d mod 32 = 16``.

Corner cases
------------

* Rows merge only when exactly contiguous. Rows with gaps between them go in
  separate runs, but consecutive bus beats of such rows still join one burst,
  with strobes marking the gaps.
* A drain restarted from its first row (after a normalizer rollback) is not
  contiguous with what was sent before, so the open burst is closed and the
  rows are written again.
* Rows of two heads that overlap in memory are written in the order they
  arrive.

Verification
------------

``wdma_write`` drives the write DMA with the beats of whole drains against an
AXI write slave with random ``AW`` and ``W`` backpressure, response latency
and ``SLVERR`` on an address range. The expected memory image is computed in
the testbench from the Interface chapter's layouts, and memory is compared
byte for byte, strobes included. It covers BF16 and FP32 rows at 16-byte
aligned starts, head-major and interleaved layouts, rows of ``d = 48``,
bursts across 4 KiB pages, log-sum-exp groups with partial rows at 4-byte
starts, twelve random layouts, ``SLVERR`` on data and on a record, aborts in
the middle of a drain (only bytes of the image may be written), a reset in
the middle of traffic, record ordering (a record's ``AW`` only after every
data response) and ``wr_drain_done`` (every byte of the drain in memory when
it pulses). On 512 beats of head-major ``d = 128`` rows with the bus always
ready and 40 cycles of response latency, the input stalled for 7 cycles and
the last ``W`` beat came 597 cycles after the first input beat.
``rzf_axi_wr_chk`` and ``rzf_wdma_chk`` are bound to every instance.
