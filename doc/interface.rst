Interface
=========

This chapter specifies what software and the SoC see of Ruzizi-FA: the ports
of ``rzf_top``, reset behaviour, the register map, the job descriptor and
completion record, the memory layouts and the status codes. It is the
contract for the testbench and the reference model; the arithmetic is in the
Numerics chapter.

Ports
-----

All ports are synchronous to ``clk``. Every output is driven from a flop
(registered) unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 24 6 6 64

   * - name
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - engine clock, 480 MHz target
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released internally through a two-flop
       synchronizer
   * - ``s_axil_aw{valid,ready}``, ``s_axil_awaddr``, ``s_axil_awprot``
     - in/out
     - 1, 1, 12, 3
     - AXI4-Lite write address (register space of 4 KiB; ``awprot`` ignored)
   * - ``s_axil_w{valid,ready}``, ``s_axil_wdata``, ``s_axil_wstrb``
     - in/out
     - 1, 1, 32, 4
     - AXI4-Lite write data
   * - ``s_axil_b{valid,ready}``, ``s_axil_bresp``
     - out/in
     - 1, 1, 2
     - AXI4-Lite write response
   * - ``s_axil_ar{valid,ready}``, ``s_axil_araddr``, ``s_axil_arprot``
     - in/out
     - 1, 1, 12, 3
     - AXI4-Lite read address
   * - ``s_axil_r{valid,ready}``, ``s_axil_rdata``, ``s_axil_rresp``
     - out/in
     - 1, 1, 32, 2
     - AXI4-Lite read data
   * - ``m_axi_ar{valid,ready}``, ``m_axi_arid``, ``m_axi_araddr``,
       ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``,
       ``m_axi_arcache``, ``m_axi_arprot``
     - out/in
     - 1, 1, 4, 40, 8, 3, 2, 4, 3
     - AXI4 read address. ``arsize`` is always 6 (64 bytes), ``arburst``
       always INCR, ``arcache`` 0011, ``arprot`` 000.
   * - ``m_axi_r{valid,ready}``, ``m_axi_rid``, ``m_axi_rdata``,
       ``m_axi_rresp``, ``m_axi_rlast``
     - in/out
     - 1, 1, 4, 512, 2, 1
     - AXI4 read data; beats of different IDs may interleave
   * - ``m_axi_aw{valid,ready}``, ``m_axi_awid``, ``m_axi_awaddr``,
       ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``,
       ``m_axi_awcache``, ``m_axi_awprot``
     - out/in
     - 1, 1, 4, 40, 8, 3, 2, 4, 3
     - AXI4 write address. ``awid`` is always 0, so responses return in
       order. ``awsize`` 6, ``awburst`` INCR, ``awcache`` 0011, ``awprot``
       000.
   * - ``m_axi_w{valid,ready}``, ``m_axi_wdata``, ``m_axi_wstrb``,
       ``m_axi_wlast``
     - out/in
     - 1, 1, 512, 64, 1
     - AXI4 write data
   * - ``m_axi_b{valid,ready}``, ``m_axi_bid``, ``m_axi_bresp``
     - in/out
     - 1, 1, 4, 2
     - AXI4 write response
   * - ``irq``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero
   * - ``fc_event_valid``, ``fc_event_class``
     - out
     - 1, 4
     - fault-collector event: a one-cycle pulse per event of the Fault
       classes table (classes 1 to 8 and 15), with its class (see
       `Fault classes`_)
   * - ``fc_fatal_p``, ``fc_fatal_n``
     - out
     - 1, 1
     - dual-rail fatal indication: ``p = 0, n = 1`` while healthy,
       ``p = 1, n = 0`` after a fatal fault; any other pair is itself a fault
       indication for the collector

AXI master rules
~~~~~~~~~~~~~~~~

Every burst is INCR with 64-byte beats, at most 64 beats, and never crosses a
4 KiB boundary. Reads use IDs 0 to 15 with at most one read outstanding per
ID, so at most 16 reads are outstanding. Writes use ID 0 with at most 8
write bursts outstanding (address accepted, response not yet received). The
write DMA issues ``AW`` only when the whole burst's data is buffered, and it
sends the data of a burst without gaps once ``W`` has started, so a burst
never waits on the engine. Write data may precede its address. Partial beats
use ``wstrb``; read beats are always whole and the engine ignores the bytes
it did not ask for.

Response errors. ``SLVERR`` and ``DECERR`` on a read or write end the current
job with a bus-error status (`Status codes`_) and record the address of the
failing burst. The engine issues no new request for that job, waits for
every outstanding read and write of the job to complete, then writes the
completion record.

No ``AR`` or ``AW`` of the job other than its completion record has its valid
rise more than four cycles after the error response, the rise of
``fc_fatal_p`` or the write that starts an engine reset (descriptor fetches
excepted after a bus error).

Reset
-----

``rst_n`` resets the whole block. While it is asserted, and until the
synchronized reset is released two clock cycles after it rises, no port
accepts a transfer and every valid output is low: ``s_axil_awready``,
``wready``, ``arready``, ``bvalid``, ``rvalid``, ``m_axi_arvalid``,
``awvalid``, ``wvalid``, ``rready``, ``bready``, ``irq`` and
``fc_event_valid`` are 0, and ``fc_fatal_p = 0``, ``fc_fatal_n = 1``. Every
register takes its reset value. An AXI4-Lite request presented in the first
cycle after ``rst_n`` rises is accepted once the synchronized reset is
released, and is served normally.

``rst_n`` must be asserted together with the reset of the master port's
interconnect, or while no transfer of the master port is outstanding (for
example after an engine reset has completed).

Engine reset (``CTRL.ENGINE_RESET``) is the software reset. The AXI4-Lite
port keeps working throughout. The engine stops issuing new AXI requests
(within the bound of `AXI master rules`_), completes every outstanding read
(data is accepted and dropped) and every outstanding write (the data of every
issued ``AW`` is sent and every response is taken), then clears the datapath, the job queue's state and the sequencer
and returns to idle. ``STATUS.RESETTING`` reads 1 from the write that starts
the reset until it is done. Engine reset:

* clears ``RING_HEAD`` and ``RING_TAIL`` to 0, ``STATUS.HALTED`` and the
  running and prefetched descriptors; the running job is abandoned without a
  completion record;
* keeps ``CTRL.ENABLE``, ``CTRL.STOP_ON_ERROR``, the ring base and size,
  ``IRQ_ENABLE``, ``IRQ_STATUS``, every fault, watchdog, scrub and injection
  setting, the fault logs and counters, and the performance counters.

Register writes other than to ``CTRL`` are served normally during an engine
reset; a write to ``CTRL`` during it is ignored with ``OKAY``. A doorbell (``RING_TAIL``) written during it is overwritten by the
clear. A second ``ENGINE_RESET`` while one is in progress has no effect.
After an engine reset the block is in the same state as after ``rst_n``
apart from the kept items.

Register map
------------

Registers are 32 bits wide at 4-byte aligned offsets. Byte strobes are
honoured: a write changes only the bytes whose strobe is set. A read of an
unmapped offset returns 0 with ``SLVERR``; a write to it is ignored with
``SLVERR``. A write to a read-only register is ignored with ``OKAY``. The
slave serves one write and one read at a time, each independently; a read
and a write accepted in the same cycle see the read return the value before
the write. Fields not listed read 0 and ignore writes. Access types: RO
read-only, RW read-write, W1C write one to clear, W1S write one to set (reads
as described), RC read to latch (see the counters).

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

=========== ====================== ====== ============ ==========================================================
offset      name                   access reset        fields
=========== ====================== ====== ============ ==========================================================
``0x000``   ``ID``                 RO     ``525A4641`` ASCII "RZFA"
``0x004``   ``VERSION``            RO     ``00010000`` major [31:16], minor [15:0]
``0x008``   ``BUILD_CFG``          RO     build        [0] FP8 converter present, [1] bias stream present,
                                                       [2] safety layer present, [11:8] K/V slots (4),
                                                       [23:16] largest head dimension / 16 (8)
``0x010``   ``CTRL``               RW     0            [0] ENABLE, [1] STOP_ON_ERROR, [2] ENGINE_RESET (W1S,
                                                       reads 1 while the reset runs), [3] RESUME (W1S, reads 0)
``0x014``   ``STATUS``             RO     ``00000010`` [0] BUSY, [1] HALTED, [2] RESETTING, [3] FATAL,
                                                       [4] QUEUE_EMPTY
``0x018``   ``IRQ_STATUS``         W1C    0            [0] JOB_DONE, [1] JOB_ERROR, [2] HALT, [3] FATAL,
                                                       [4] FAULT_EVENT, [5] DOORBELL_ERROR
``0x01C``   ``IRQ_ENABLE``         RW     0            same bits as ``IRQ_STATUS``
=========== ====================== ====== ============ ==========================================================

``BUSY`` is 1 while a descriptor is being fetched or waits prefetched, while
a job runs, and until its completion record has its write response.
``QUEUE_EMPTY`` is 1 when ``RING_HEAD = RING_TAIL`` and nothing is running.
``FATAL`` is sticky until ``rst_n`` or the end of an engine reset.

Descriptor ring
~~~~~~~~~~~~~~~

=========== ====================== ====== ============ ==========================================================
offset      name                   access reset        fields
=========== ====================== ====== ============ ==========================================================
``0x020``   ``RING_BASE_LO``       RW     0            [31:7] base address bits [31:7]; [6:0] read 0
``0x024``   ``RING_BASE_HI``       RW     0            [7:0] base address bits [39:32]
``0x028``   ``RING_SIZE``          RW     1            [3:0] ``n``, the ring holds ``2^n`` descriptors,
                                                       ``1 <= n <= 12``
``0x02C``   ``RING_HEAD``          RO     0            [12:0] index of the next descriptor to complete
``0x030``   ``RING_TAIL``          RW     0            [12:0] doorbell: one past the last posted descriptor
``0x034``   ``JOBS_DONE``          RO     0            completed jobs, wrapping
``0x038``   ``LAST_STATUS``        RO     0            word 0 of the last completion record
``0x03C``   ``LAST_ERR_ADDR_LO``   RO     0            address of the last bus error, bits [31:0]
``0x040``   ``LAST_ERR_ADDR_HI``   RO     0            [7:0] bits [39:32]
=========== ====================== ====== ============ ==========================================================

Head and tail are indices modulo ``2^(n+1)``; descriptor ``i`` sits at
``RING_BASE + (i mod 2^n) * 128``. The ring is empty when
``RING_HEAD = RING_TAIL`` and full when they differ by exactly ``2^n``.
Software posts descriptors by writing them to memory and then writing the new
tail. The engine takes descriptors in order while ``CTRL.ENABLE`` is 1, the
queue is not halted, and ``RING_HEAD != RING_TAIL``. It may fetch the next
descriptor while a job runs. ``RING_HEAD`` advances by one when a job's
completion record has its write response.

Meeting cases:

* A tail write that would put more than ``2^n`` descriptors in the ring
  (``(tail - head) mod 2^(n+1) > 2^n``) is ignored and sets
  ``IRQ_STATUS.DOORBELL_ERROR``.
* A written tail is taken modulo ``2^(n+1)`` (bits above ``n`` are
  dropped).
* A tail write in the same cycle as a head advance: both take effect; the
  occupancy check uses the head before the advance, so software that only
  ever posts into free slots is never refused.
* Writes to ``RING_BASE_*`` or ``RING_SIZE`` are ignored (``OKAY``) while
  ``CTRL.ENABLE`` or ``STATUS.BUSY`` is 1. An accepted write to
  ``RING_SIZE`` sets ``RING_HEAD`` and ``RING_TAIL`` to 0. A value of ``n``
  outside 1 to 12 is clamped into that range.
* Clearing ``CTRL.ENABLE`` while a job runs lets that job complete; a
  prefetched descriptor is dropped and fetched again when the queue resumes.
* With ``STOP_ON_ERROR`` set, a job that completes with a status other than
  OK halts the queue (``STATUS.HALTED``, ``IRQ_STATUS.HALT``) after its
  record is written and the head has advanced past it. Writing
  ``CTRL.RESUME`` clears ``HALTED`` and the queue continues. A ``RESUME``
  written while the halt is pending, before the failed job's record has its
  response, has no effect.
* Descriptors that software changes after posting them are read at any
  time between the doorbell and their completion: the engine gives no
  guarantee about which contents it sees.

Interrupt
~~~~~~~~~

``IRQ_STATUS.JOB_DONE`` is set when a job whose descriptor has
``IRQ_ON_DONE`` completes, ``JOB_ERROR`` when any job completes with a status
other than OK, ``HALT`` when the queue halts, ``FATAL`` on a fatal fault,
``FAULT_EVENT`` on every fault-collector event and ``DOORBELL_ERROR`` as
above. Set bits stay until software writes 1 to them; a bit that is set by
hardware in the same cycle as software clears it stays set. ``irq`` is
``|(IRQ_STATUS & IRQ_ENABLE)``, registered.

Faults and safety
~~~~~~~~~~~~~~~~~

These registers exist in every build; with the safety layer omitted they
read 0 and ignore writes, except ``FAULT_STATUS.UNCORRECTABLE`` and
``FAULT_STATUS.DEADLINE``, which the memory system and the commit controller
set in every build.

=========== ====================== ====== ============ ==========================================================
offset      name                   access reset        fields
=========== ====================== ====== ============ ==========================================================
``0x100``   ``FAULT_STATUS``       W1C    0            [0] CORRECTED (ECC single-bit corrected),
                                                       [1] UNCORRECTABLE, [2] SCORE_CHECKSUM, [3] OUT_CHECKSUM,
                                                       [4] LOCKSTEP, [5] DEADLINE, [6] WATCHDOG,
                                                       [7] CONFIG_PARITY, [8] FATAL, [9] SELFTEST_PASS,
                                                       [10] SELFTEST_FAIL, [11] REFETCH
``0x104``   ``FAULT_CAUSE``        RO     0            [3:0] class of the most recent event, [11:8] class of
                                                       the fatal fault, [23:16] unit that detected the latter
``0x108``   ``FAULT_CORRECTED``    RO     0            count of corrected ECC errors, saturating
``0x10C``   ``FAULT_RECOVERED``    RO     0            count of recoveries: rollbacks, sequencer-pair reloads
                                                       and restarts, and recoveries of the DMA and normalizer
                                                       pairs, saturating
``0x110``   ``FAULT_REFETCHED``    RO     0            count of refetches, saturating
``0x114``   ``FAULT_ECC_ADDR``     RO     0            [23:16] region, [15:0] word address of the last ECC
                                                       error (regions below)
``0x118``   ``WATCHDOG_LIMIT``     RW     ``00000100`` job watchdog: a job that makes no slice commit and no
                                                       AXI transfer for this many times 1,024 cycles is fatal;
                                                       0 disables
``0x11C``   ``DEADLINE_MARGIN``    RW     ``00000100`` cycles allowed beyond a slice's pipeline latency
``0x120``   ``SCRUB_INTERVAL``     RW     ``00000400`` cycles between scrub reads; 0 disables the scrubber
``0x124``   ``SELFTEST``           RW     0            [0] START (W1S, reads 1 while running),
                                                       [13:8] PASS and [21:16] FAIL, one bit per
                                                       comparator (RO, below)
``0x128``   ``INJ_CTRL``           RW     0            [0] ARM (cleared by hardware when the flip is made),
                                                       [3:1] target, [15:8] unit, [31:16] delay in cycles
                                                       after the next slice issue
``0x12C``   ``INJ_MASK``           RW     0            bit mask XORed into the target word
``0x130``   ``INJ_ADDR``           RW     0            [15:0] word address, [23:16] region, [28:24] bit
                                                       group (scratchpad target only)
=========== ====================== ====== ============ ==========================================================

Injection targets: 1 scratchpad write (``INJ_MASK`` is XORed into the
32-bit group ``INJ_ADDR[28:24]`` (0 to 8) of the 288 stored bits of the next
write to that region and word address), 2 comparator input of the lockstep pair named by
``unit``, 3 checksum comparison (forces one failing comparison), 4 shadow
copy of the pair named by ``unit`` (a change that the pair's comparison
sees whatever the data). Units: 1 sequencer, 2 read DMA, 3 write
DMA, 4 softmax, 5 normalizer, and for target 3 only, 6 score array and 7
output array. An injection is a single event; the engine
recovers from it as from a real fault, and the fault counters and
``FAULT_STATUS`` record it.

``FAULT_CAUSE`` names the unit of a fatal fault with the numbers of the
injection table (1 to 7) and these: 0 the fault manager (watchdog), 8 the
scratchpad for a write refused because its region holds committed state, 9
the register file or the job queue (configuration parity) and 10 the
scratchpad for a write refused because its place failed its parity.

``FAULT_ECC_ADDR`` regions: 0 Q buffers, 1 K/V slots, 2 ``O`` banks, 3 row
state (word addresses of the scratchpad), and 4 the job queue's running
descriptor copy, where the word address is the SECDED codeword (0 to 15, 64
descriptor bits each).

Self-test visits every lockstep comparator in turn while the engine is idle,
the five pairs and then the job queue's controller comparator. Each
comparator walks a difference through every XOR and every OR node of its
tree and checks its group flops and its output at every step (see the
Lockstep pairs section of the Architecture chapter). A comparator passes
when its report shows the walk and no failure. Without starting a recovery
the self-test sets ``SELFTEST_PASS`` when every built comparator passed and
``SELFTEST_FAIL`` otherwise, and it raises one event of class 8 for each
comparator that passed. Starting it while a job runs waits until the queue
is idle.

=== ========================================= ===========================
bit comparator                                PASS / FAIL bit
=== ========================================= ===========================
0   sequencer pair                            8 / 16
1   read-DMA planner pairs (both comparators) 9 / 17
2   write-DMA address-generator pair          10 / 18
3   softmax pair                              11 / 19
4   normalizer pair                           12 / 20
5   job queue's controller comparison         13 / 21
=== ========================================= ===========================

Both fields clear when a self-test starts and keep their values after it.
A comparator that is not built shows neither bit.

Performance counters
~~~~~~~~~~~~~~~~~~~~

64-bit counters, counting while ``CTRL.ENABLE`` is 1. Reading a ``_LO`` word
latches the matching ``_HI`` word, so a ``LO`` then ``HI`` read pair is
consistent. Writing 1 to ``PERF_CTRL[0]`` clears all of them.

=========== ========================== ====== =========================================================
offset      name                       access meaning
=========== ========================== ====== =========================================================
``0x200``   ``PERF_CTRL``              W1S    [0] clear all counters (reads 0)
``0x208``   ``PERF_BUSY_LO/HI``        RC/RO  cycles with ``STATUS.BUSY``
``0x210``   ``PERF_SCORE_LO/HI``       RC/RO  cycles in which the score array computes
``0x218``   ``PERF_OUT_LO/HI``         RC/RO  O words that the output array writes
``0x220``   ``PERF_STALL_KV_LO/HI``    RC/RO  issue cycles lost waiting for a K/V tile
``0x228``   ``PERF_STALL_Q_LO/HI``     RC/RO  issue cycles lost waiting for a Q block
``0x230``   ``PERF_STALL_BANK_LO/HI``  RC/RO  issue cycles lost to O bank or row-state interlocks
``0x238``   ``PERF_STALL_WR_LO/HI``    RC/RO  cycles the normalizer waits on the write DMA
``0x240``   ``PERF_MACS_LO/HI``        RC/RO  multiply-accumulates done by the two arrays, in units
                                              of 1,024 (``PERF_SCORE + PERF_OUT``)
=========== ========================== ====== =========================================================

A cycle of the score array and an O word of the output array are each 1,024
multiply-accumulates. A slice is 16 x 16 x ``d`` multiply-accumulates in each
array, so it adds ``d/4`` to ``PERF_SCORE`` and to ``PERF_OUT`` and ``d/2``
to ``PERF_MACS``. Slices that a rollback or a restart runs again are counted
again, because the arrays do that work again. A slice cut short counts the
score-array cycles and the O words it had completed.

Sustained throughput in the Targets is ``PERF_MACS * 1024 / (2048 *
PERF_BUSY)``: the share of the 2,048 multipliers that did useful work over
the busy cycles.

Job descriptor
--------------

A descriptor is 128 bytes, 32 little-endian words, at a 128-byte aligned
address in the ring.

====== ======================= ============================================================================
word   name                    fields
====== ======================= ============================================================================
0      ``FLAGS``               [7:0] head dimension ``d``, [11:8] group size ``G``, [16] CAUSAL,
                               [17] BIAS, [18] Q_E4M3, [19] K_E4M3, [20] V_E4M3, [21] OUT_FP32,
                               [22] LSE, [23] IRQ_ON_DONE; other bits must be 0
1      ``KV_HEADS``            [15:0] ``H_kv``, the number of K/V heads; other bits must be 0
2      ``LEN_Q``               ``L_q``, queries per head
3      ``LEN_K``               ``L_k``, keys per head
4      ``CAUSAL_OFFSET``       signed ``offset``: key ``j`` is visible to query ``i`` when ``j <= i + offset``
5      ``SCALE``               FP32 score scale (usually ``1/sqrt(d)``)
6, 7   ``Q_BASE``              40-bit address, word 7 bits [7:0]
8, 9   ``K_BASE``              as above
10, 11 ``V_BASE``              as above
12, 13 ``O_BASE``              as above
14, 15 ``LSE_BASE``            as above
16, 17 ``BIAS_BASE``           as above
18, 19 ``COMPLETION``          address of the completion record
20     ``Q_ROW_STRIDE``        bytes between consecutive queries of a head
21     ``Q_HEAD_STRIDE``       bytes between query heads
22     ``K_ROW_STRIDE``        bytes between consecutive keys
23     ``K_HEAD_STRIDE``       bytes between K/V heads of K
24     ``V_ROW_STRIDE``        as ``K_ROW_STRIDE`` for V
25     ``V_HEAD_STRIDE``       as ``K_HEAD_STRIDE`` for V
26     ``O_ROW_STRIDE``        bytes between output rows
27     ``O_HEAD_STRIDE``       bytes between output heads
28     ``LSE_HEAD_STRIDE``     bytes between the log-sum-exp vectors of two query heads
29     ``BIAS_HEAD_STRIDE``    bytes between bias planes of two query heads; 0 shares one plane
30     ``TAG``                 software cookie, echoed in the completion record
31     reserved                must be 0
====== ======================= ============================================================================

The job computes, for every query head ``h`` in ``0 .. H_kv*G - 1`` and its
K/V head ``h div G``, the attention of its ``L_q`` queries over the ``L_k``
keys. ``G`` consecutive query heads share one K/V head.

Descriptor errors. The job completes with status ``DESC_ERROR`` and touches
no memory other than its completion record when any of these holds:

* ``d`` is not one of 32, 48, ..., 128, or ``G`` is not 1, 2, 4 or 8;
* ``H_kv``, ``L_q`` or ``L_k`` is 0, or a reserved bit or word is non-zero
  (bits [31:8] of every address high word are reserved);
* BIAS, or any E4M3 flag, is set in a build without that feature;
* an address of Q, K, V or O, or a row or head stride of those tensors, is
  not a multiple of 16; ``LSE_BASE`` or ``LSE_HEAD_STRIDE`` (with LSE set)
  is not a multiple of 4; ``BIAS_BASE`` or ``BIAS_HEAD_STRIDE`` (with BIAS
  set) is not a multiple of 64; ``COMPLETION`` is not a multiple of 64;
* a row stride of Q, K, V or O is smaller than one row (``d`` elements).

Head strides are not checked: heads may overlap, and a zero head stride reads
the same data for every head. Where output rows or log-sum-exp entries of a
job overlap in memory, the order of their writes is free, so which value
remains is unspecified. A descriptor rejected for a misaligned
``COMPLETION`` has its record written at ``COMPLETION`` with bits [5:0]
cleared.

Memory layouts
--------------

Element ``e`` of query ``i`` of query head ``h`` is at
``Q_BASE + h * Q_HEAD_STRIDE + i * Q_ROW_STRIDE + e * s``, with ``s = 2`` for
BF16 and ``s = 1`` for E4M3. K and V use their own bases and strides with the
K/V head ``h div G`` and key ``j``. A head-major layout packs the rows of one
head (row stride = row size); a strided layout interleaves heads (row stride
= heads times row size, head stride = row size). Both are supported; the
throughput targets assume head-major with rows of 64-byte multiples.

Output element ``c`` of query ``i`` of head ``h`` is written at
``O_BASE + h * O_HEAD_STRIDE + i * O_ROW_STRIDE + c * t`` with ``t = 2``
(BF16) or 4 (FP32 with OUT_FP32). Only bytes of output rows are written; the
gaps between rows are left alone.

With LSE set, the FP32 log-sum-exp of query ``i`` of head ``h`` is written at
``LSE_BASE + h * LSE_HEAD_STRIDE + 4 * i``.

With BIAS set, the BF16 bias of query ``i`` of head ``h`` and key ``j`` is at
``BIAS_BASE + h * BIAS_HEAD_STRIDE + (floor(i/16) * NKB + floor(j/16)) * 512
+ (i mod 16) * 32 + (j mod 16) * 2``, with ``NKB = ceil(L_k / 16)``. So the
bias of one 16 x 16 slice is one 512-byte block, stored key-block-major
within each row group of 16 queries. Blocks whose 16 queries all lie at or
beyond ``L_q`` are not read; other entries for padding positions
(``i >= L_q`` or ``j >= L_k``) are read but have no effect.

The engine reads every element of Q, K, V and the bias that the job needs,
and no key at or beyond ``L_k`` or query at or beyond ``L_q`` (whole 64-byte
beats around the rows are read, and the extra bytes dropped). A job reads no
K/V tile beyond the causal diagonal of every query it computes.

Completion record
-----------------

The engine writes one 64-byte record (one beat) at ``COMPLETION`` after every
data write of the job has its response.

====== ======================== ==========================================================================
word   name                     fields
====== ======================== ==========================================================================
0      ``STATUS``               [7:0] status code, [8] NAN, [9] MASKED_ROWS, [10] OVERFLOW,
                                [11] RECOVERED, [12] CORRECTED
1      ``TAG``                  the descriptor's ``TAG``
2      ``INDEX``                [12:0] the descriptor's ring index
3      ``MASKED_COUNT``         fully masked rows written (saturating)
4, 5   ``ERR_ADDR``             40-bit failing address (bus errors), 0 otherwise
6      ``CYCLES``               clock cycles from taking the descriptor to offering the record, saturating
7      ``RECOVERIES``           count of recoveries during the job: rollbacks, sequencer-pair reloads and
                                restarts, and recoveries of the DMA and normalizer pairs, saturating
8 - 15 reserved                 0
====== ======================== ==========================================================================

``NAN`` is set when any written output or log-sum-exp is NaN. ``MASKED_ROWS``
is set when ``MASKED_COUNT`` is non-zero. ``OVERFLOW`` is set when any
written output is infinite. Rows at or beyond ``L_q`` are neither written nor
counted.

``CYCLES`` counts the clock edges after the one at which the engine takes the
descriptor, up to and including the one at which it offers the record for
writing. A descriptor taken at edge 100 whose record is offered at edge
1,937 therefore reports 1,837. A restarted job is counted as one job, its
restart included. The count stops at ``0xFFFFFFFF``. The record's memory
write follows the offer by a few cycles, which are not counted.

Status codes
------------

====== ================= ======================================================================
code   name              meaning
====== ================= ======================================================================
0x00   ``OK``            the job completed and every output was written
0x01   ``DESC_ERROR``    the descriptor was rejected; no data was read or written
0x02   ``READ_ERROR``    a read returned SLVERR or DECERR; ``ERR_ADDR`` holds the burst address
0x03   ``WRITE_ERROR``   a write returned SLVERR or DECERR; ``ERR_ADDR`` holds the burst address
0x04   ``UNCORRECTABLE`` a double-bit error in data that cannot be refetched (committed O or
                         row state)
0x05   ``TIMEOUT``       a slice missed its deadline (in builds without the safety layer)
0x06   ``FATAL``         the engine went fatal during the job
====== ================= ======================================================================

After a job with an error status, which outputs were written is unspecified.
When an error meets another error in the same job the first one detected is
reported; errors detected in the same cycle rank FATAL, UNCORRECTABLE,
READ_ERROR, WRITE_ERROR, TIMEOUT.

Two failures have no completion record of their own. A descriptor fetch that
returns an error response writes no record: ``LAST_STATUS`` shows
``READ_ERROR`` with the descriptor's address in ``LAST_ERR_ADDR``, the head
advances past it, and ``JOB_ERROR`` (and ``HALT`` under ``STOP_ON_ERROR``)
follow as for any failed job. A completion record whose own write fails
shows ``WRITE_ERROR`` in ``LAST_STATUS`` with the record's address in the
same way.

Fault classes
-------------

====== ===================================================
class  event
====== ===================================================
1      ECC single-bit error corrected
2      score checksum failure, recovered
3      output checksum failure, recovered
4      lockstep mismatch, or a scratchpad write refused for a committed region
       or its place parity, recovered
5      slice deadline missed, recovered
6      refetch of a tile or Q rows
7      uncorrectable data, job ended
8      comparator self-test fired (not a fault)
9      third failure of one key tile, the third a sequencer-pair mismatch
       (``FAULT_CAUSE`` only, never an event)
10     third recovery of a DMA on one transfer: for the read DMA (unit 2),
       three planner mismatches, tracker parity errors or R split
       differences that find the same fill incomplete; for the write DMA
       (unit 3), three address-generator mismatches on one drain
       (``FAULT_CAUSE`` only, never an event)
15     fatal
====== ===================================================

An event of classes 2 to 5, and its count in ``FAULT_RECOVERED`` and
``RECOVERIES``, come when the recovery starts. An abort of the job decided
in the following cycles gives that recovery up.

A fatal fault stops slice issue and new AXI requests (within the bound of
`AXI master rules`_), drains every outstanding AXI transaction, asserts the
dual-rail fatal pair, sets ``STATUS.FATAL`` and ``IRQ_STATUS.FATAL``, and
completes the running job with status ``FATAL``.
``rst_n`` or an engine reset clears it. An upset in the job queue's own
control state is the exception. It is reported as ``CONFIG_PARITY`` (fatal
class 15, unit 9) and held until ``rst_n``, so an engine reset makes the
engine fatal again at once.
