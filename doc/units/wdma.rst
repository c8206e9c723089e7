Write DMA
=========

The write DMA (``rzf_wdma``) turns the normalizer's beats into AXI4 write
bursts at the addresses of the Interface chapter's memory layouts, and writes
the job queue's completion records. A beat's address is computed first, then
its bytes are rotated into bus lanes and merged with the bytes before it,
and the resulting 64-byte bus beats are collected into bursts in a buffer. A
burst goes to ``AW`` only when all of its beats are in the buffer, so ``W``
never waits on the normalizer once a burst has started. With the safety
layer the address generator runs as a lockstep pair, and the packer takes
only beats that the pair's comparator has passed (see Lockstep pair).

====================== =============================================================
module                 contents
====================== =============================================================
``rzf_wdma_addr``      ``nw`` input, beat data FIFO, six-stage address pipeline
``rzf_wdma_addr_pair`` main and shadow address generator, delay lines, comparator
``rzf_wdma_pack``      lane rotation, open partial beat, output register pair
``rzf_wdma_buf``       burst building, 512-beat buffer, burst queue, ``W`` read side
``rzf_wdma``           comparator wait, compared queue, pair recovery, ``AW`` and
                       ``W`` registers, outstanding count, responses, completion
                       records, ``wr_idle``
====================== =============================================================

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

From the cycle after ``job_abort``, ``eng_clear`` or ``flt_fatal`` rises,
and for as long as any of them is high, ``nw_ready`` is low. The input FIFOs, the compared queue
and the packer are emptied, queued bursts are dropped, and the buffer's
write pointer goes back to the end of the last loaded burst. Bursts already
loaded are sent in full and answered, so no burst is left half written. A
beat the packer has already offered to its output register is taken before
the packer clears, so that the offer is never withdrawn. A completion record
is not affected.

After a fatal fault the job queue ends the job without an ``eng_clear``, so
``job_abort`` falls when the record is offered while the normalizer may still
hold beats of the drain it was sending. ``flt_fatal`` keeps the write DMA
closed until the engine reset, whose ``eng_clear`` also drops those beats in
the normalizer, so nothing of the job is written after its record.

Drop
----

``nw_drop`` (one-cycle pulse) discards the part of the drain in progress that
has not yet been closed into a burst. The normalizer pair sends it when it
restarts a drain from its first row after a mismatch. Every beat it has
passed on was compared, so nothing wrong is ever written, but without the
drop the partial beat and the open burst of the old attempt would be written
and then written again by the restarted drain. The restarted drain's leading
beats that closed bursts already hold are skipped (see Skip), so every byte
of the drain is written once.

The drop applies to the beats taken before the pulse. It marks the next beat
taken (in the same cycle or later) and travels with it through the address
pipeline, so beats of an earlier drain that are still on their way are
written as usual. When the marked run reaches the packer, the open bus beat
is discarded instead of being sent, and the next bus beat sent carries the
mark on. When that beat reaches the buffer, the write pointer goes back to
the first beat of the open burst, and the open burst is discarded. This takes
one cycle. Bursts that were closed before the marked beat arrived stay
queued and are written, and so are bursts already loaded into ``AW``.

Because a drain's last beat closes its burst and flushes the packer's open
beat, the open beat and the open burst always belong to the drain in
progress. For example, with BF16 rows of ``d = 64`` at a 4 KiB page start, a
drop after eleven beats of a drain discards all eleven from the open burst.
With rows that cross a page end, the burst that closed at the page end stays
and its beats are skipped when the drain comes again.

Skip
----

The buffer counts the bus beats of the drain in progress as they arrive
(``buf_drain_pos``) and keeps the count at the last burst that closed
(``buf_drain_formed``), that is how many of the drain's leading bus beats
closed bursts hold. Both restart at 0 with every drain's last beat and with
a flush. A bus beat with the drop mark is beat 0 of the drain presented
again. Beats whose position is below ``buf_drain_formed`` are taken and
dropped without a write, and the first beat at or beyond it starts a new
burst, as it did the first time.

The restarted drain produces the same bus beats as the first attempt: the
normalizer sends the same compared beats, the packer starts the drain with
no open beat both times (the previous drain's last beat flushed it, and the
drop discards it), and a closed burst always ends at a bus-beat boundary. A
burst that closed at a page end, or because the next beat did not follow, is
therefore not written twice. For example, take FP32 rows of ``d = 128``
(8 KiB per drain, two bursts of 64 beats) at a page start: a mismatch while
the first burst is half sent on ``W`` and the second is being filled keeps
the first, discards the open second burst, and the restarted drain skips its
first 64 bus beats. The count takes nine bits, enough for the 16 rows of
``d = 128`` in FP32 with a misaligned start and the log-sum-exp beat.

A drop while nothing is open changes nothing, and a drop still waiting for
its next beat is cleared by ``job_abort`` and ``eng_clear``.

Lockstep pair
-------------

With ``RZF_HAS_SAFETY = 1`` (the default) ``rzf_wdma_addr_pair`` holds two
address generators. The main copy takes the ``nw`` beats, and the shadow
runs two cycles behind on delayed copies of every input, the beat data
included. The main copy's outputs, delayed by the same two cycles, feed both
the comparator and the rest of the write DMA, so a beat is passed on exactly
as it was compared. The beat then waits ``RZF_LS_CMP_LAT`` cycles more and
enters an eight-entry compared queue only if the comparator is low in that
cycle. The packer reads from that queue, so the buffer, ``AW`` and ``W`` see
nothing that was not compared, and a burst whose comparison failed is never
issued.

=========== ================================================================
cycle       step
=========== ================================================================
``t``       the beat leaves the main copy
``t + 2``   on the compared stream, and at the comparator
``t + 4``   leaves the comparator wait; ``ls_mismatch`` of the comparator is
            low, so the beat enters the compared queue
``t + 5``   earliest cycle in which the packer takes it
=========== ================================================================

The main copy's ``out_ready`` is a flop, high while fewer than eight beats
are counted from the main copy's handshake to the packer (in the delay line,
the wait and the queue). The queue therefore never overflows, and with four
beats in flight at one beat per cycle it keeps the packer supplied. On the
throughput case of the testbench the last ``W`` beat comes five cycles
later than without the pair, the latency of the comparison, and the input
stalls no more often (see Verification).

The compared outputs are the main copy's ``nw_ready``, ``busy``,
``out_valid`` and the 561 bits of the beat (address, run length, ``eod``,
the drop mark and the data), ANDed with ``out_valid``, 564 bits in nine
comparator groups. The shadow's inputs are ``nw_valid`` first, then
``job_desc``, the flush, the other ``nw`` fields, ``nw_drop`` and
``out_ready``. Reset is handled as in the other pairs: the shadow leaves
reset ``RZF_LS_DELAY`` edges late through ``rzf_reset_sync``, and
``cmp_enable`` rises through a delay line of the same depth.

=====================  ===== ================================================
port                   dir   meaning
=====================  ===== ================================================
``ls_mismatch``        out   one-cycle pulse, the cycle after the comparator
                             first reports; in the walk window the
                             comparator's output
``ls_selftest``        in    one-cycle pulse, start the comparator's walk
``ls_inject_cmp``      in    one-cycle pulse, flip bit 0 of the comparator's
                             main-side input (bit 0 of the beat data)
``ls_inject_shadow``   in    one-cycle pulse, flip the shadow's ``nw_valid``
                             in the first cycle in which it is ready
``wr_redrain``         out   pulse with ``ls_mismatch``, to the normalizer
                             pair, present the drain again
``wr_drain_taken``     out   pulse, a drain's last beat has entered the
                             compared queue
``wr_held``            out   level, a beat taken on ``nw`` has not yet been
                             compared or discarded, or a recovery is under
                             way
``wr_redrain_fatal``   out   pulse with the ``wr_redrain`` of the third
                             recovery of one drain and of every later one
=====================  ===== ================================================

A flip of the shadow's ``nw_valid`` adds a beat to the shadow or takes one
away in a cycle in which the shadow is ready. The flip is therefore held
from the pulse to the first such cycle, so that it always has an effect,
unless a flush reaches the shadow first.

Recovery
~~~~~~~~

A mismatch seen in cycle ``M`` starts a recovery inside the write DMA:

1. From cycle ``M`` both copies are flushed (the shadow two cycles later),
   no beat enters the compared queue, and the beats still in the delay line
   and the wait are discarded as they arrive. ``ls_mismatch`` and
   ``wr_redrain`` pulse in ``M + 1``. Every beat offered on ``nw`` from
   ``M`` on is taken and discarded, until ``nw_drop`` comes.
2. The flush is held until the comparator has been low for
   ``RZF_LS_DELAY + RZF_LS_CMP_LAT + 2`` (6) cycles and the main copy is
   empty. ``wr_held`` stays high until then.
3. The normalizer pair, which started its own recovery on ``wr_redrain``,
   waits for ``wr_held`` to fall, pulses ``nw_drop`` and presents again
   every drain that ``wr_drain_taken`` has not reported, from its first
   row. The discard ends with that ``nw_drop``, and the drop mark travels
   with the first beat as described in Drop.

Beats in the compared queue were compared before ``M`` and go on. Closed
bursts among them, and bursts already in the buffer's queue, are written
once: the restarted drain's beats that they hold are skipped (see Skip). The
open part of the oldest drain is discarded by the drop mark.
No burst is half written, because ``AW`` is loaded only with the whole
burst in the buffer. A drain is reported taken only once its last beat has
passed the comparison, and every beat after that one belongs to a later
drain, so no drain's tail is lost and none is completed twice.
``wr_drain_done`` and ``cpl_done`` come from the bus responses of bursts
that were compared, and ``wr_idle`` is low throughout a recovery.

Note that the discard of step 1 ends only with ``nw_drop``. The write DMA
therefore relies on the normalizer pair to answer every ``wr_redrain``, and
the two must be built and connected together.

A stuck fault in either copy makes every presentation of the drain mismatch.
The write DMA counts the recoveries that start while it holds a beat of a
drain (``wr_held`` high in the cycle before), so a self-test or a shadow
flip while idle is not counted, and it clears the count when a drain's last
beat passes the comparison (``wr_drain_taken``) and on a flush. The third
counted recovery, and every later one, pulses ``wr_redrain_fatal`` with its
``wr_redrain``, and the fault manager ends the job (fatal class 10, unit 3).
A recovery that starts within ``RZF_LS_ST_CYCLES`` (140) cycles of an
accepted ``ls_selftest`` pulse comes from the comparator's walk and is not
counted. It still runs, because no beat can pass the comparator during the
walk, so a job taken while the self-test runs only loses time. In that
window, cycles 1 to 139 after the pulse, ``ls_mismatch`` is the comparator's
output itself rather than the recovery's pulse, because a recovery that is
still settling when a failed walk reports in cycles 133 to 136 starts no
new one and would hide the report from the fault manager.
The write DMA itself goes on with the recovery until the job's abort. A
fault that holds the comparator high starts no new recovery, so the drain
waits and the job watchdog ends the job.

With ``RZF_HAS_SAFETY = 0`` the pair holds the main copy alone, the packer
takes its outputs directly with no delay, ``ls_mismatch``, ``wr_redrain``,
``wr_held`` and ``wr_redrain_fatal`` are 0, and ``wr_drain_taken`` pulses
when a drain's last beat leaves the address generator.

Ports beyond the contract
-------------------------

``nw_drop`` (see Drop), ``flt_fatal`` (see Abort and clear), and the ports
of the lockstep pair (see Lockstep pair). The write DMA uses ``O_BASE``, ``O_ROW_STRIDE``, ``O_HEAD_STRIDE``,
``LSE_BASE``, ``LSE_HEAD_STRIDE``, ``d`` and ``OUT_FP32`` from ``job_desc``,
and ``nw_last`` to find the half beat that ends a BF16 row with
``d mod 32 = 16``.

Corner cases
------------

* Rows merge only when exactly contiguous. Rows with gaps between them go in
  separate runs, but consecutive bus beats of such rows still join one burst,
  with strobes marking the gaps.
* A drain restarted from its first row after a normalizer mismatch is
  announced by ``nw_drop``. Without it the restarted rows would not be
  contiguous with what was sent before, so the open burst would be closed,
  written, and written again, and the skip would not start.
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
the middle of a drain (only bytes of the image may be written), two fatal
ends in the middle of a drain (``flt_fatal``, then ``job_abort`` until idle,
then a beat offered beside the record: ``nw_ready`` must stay low and no data
burst may follow the record until the engine reset), a reset in
the middle of traffic, record ordering (a record's ``AW`` only after every
data response) and ``wr_drain_done`` (every byte of the drain in memory when
it pulses). It also drops drains in mid-drain and sends them again from
the first beat, with ``AW`` accepted 30 % of the time so that earlier drains
are still queued: four drains of 2 KiB at page starts, four layouts crossing
page ends with log-sum-exp groups, and four random layouts. Memory must
equal the image with every byte written exactly once, ``wr_drain_done`` must
pulse once per drain, and the completion record must follow every data
response. A copy of the buffer that ignores the drop, a deliberate test bug,
fails the page-start cases with bytes written twice. On 512 beats of head-major ``d = 128`` rows with the bus always
ready and 40 cycles of response latency, the input stalled for 5 cycles and
the last ``W`` beat came 602 cycles after the first input beat (7 and 597
without the safety layer).

The testbench acts as the normalizer pair on ``wr_redrain``: it stops,
waits for ``wr_held`` to fall, pulses ``nw_drop`` and sends again every
drain that ``wr_drain_taken`` has not reported. Four jobs of six 4 KiB
drains at page starts (each drain one 64-beat burst, ``AW`` ready 80 % and
``W`` 70 % of the time) take one fault each, a comparator flip or a shadow
flip, in the cycle in which 32 beats of a 64-beat burst have been sent on
``W`` and beats are still to come. Two more jobs take a shadow flip in the
second half of such a burst, in a cycle in which the shadow is not ready.
Four jobs of four 8 KiB FP32 drains (two 64-beat bursts each) take a
comparator flip or a shadow flip when 32 beats of a burst have been sent.
Each must give exactly one
``ls_mismatch`` and one ``wr_redrain``, memory must equal the image with
every byte written exactly once (every row at its own address, once), and
``wr_drain_done`` must pulse once per drain. Over the run the buffer must
have skipped beats of a drain presented again. Two more jobs of 8 KiB
drains take a comparator flip with a burst half sent and one more a few
cycles into each of the next two presentations of the same drain. They must
give three ``ls_mismatch``, three ``wr_redrain`` and exactly one
``wr_redrain_fatal``, together with the third, and the drain written once on
its fourth presentation. A last job of four 8 KiB drains holds the
shadow's ``nw_valid`` inverted (``ls_inject_shadow`` high) from the middle
of a burst until the first ``wr_redrain_fatal``, which must come with the
third ``wr_redrain`` of the hold. Each ``ls_mismatch`` must come with its
``wr_redrain``, and once the input is released the drains must be written
once each. On seed 1 the hold gave three reports. One more job of four 8 KiB
drains takes the self-test walk with a burst half sent and, after the
walk's window, a comparator flip a few cycles into each of the next two
presentations of the drain. It must give two ``ls_mismatch`` outside the
window and three ``wr_redrain`` but no ``wr_redrain_fatal``, and the drains
written once each. Another takes a walk whose comparator has its failure
flag held set, with a comparator flip in the two cycles before its report.
It must show the report in cycles 133 to 139 and no ``ls_mismatch`` outside
the window, and write the drains once each. In every walk window
``ls_mismatch`` must equal the comparator's output and show a report within
eight cycles of the pulse, and a healthy walk none in cycles 133 to 139. Every other job must show
no ``ls_mismatch``, no ``wr_redrain`` and no ``wr_redrain_fatal``.
``wdma_write_single`` runs the same testbench on the build without the
safety layer, where the fault jobs must show no report.

``rzf_axi_wr_chk`` and ``rzf_wdma_chk`` are bound to every instance, and
``rzf_lockstep_chk`` to the comparator. ``rzf_wdma_chk`` also requires that
a beat enters the compared queue only with the comparator low and outside a
recovery, that the beats entering it never outnumber the beats that the main
copy handed over four or more cycles before, that the packer takes no more
beats than entered the compared queue, that ``AW`` loads a data burst only
after the packer has taken a beat, and that ``ls_mismatch`` is a one-cycle
pulse (always 0 without the safety layer), and that ``nw_ready`` is low in
the cycle after ``job_abort`` or ``flt_fatal`` is high.
