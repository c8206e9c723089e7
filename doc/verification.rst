Verification
============

The top-level testbench runs whole jobs through ``rzf_top`` and compares
every byte the engine writes with the reference model. A Python driver
builds each case from fixed seeds, asks the model for the expected writes
and completion records, runs the simulation and then checks the result, so
expected values never come from the design.

Top-level testbench
-------------------

``tb_rzf_top`` instantiates the engine with its three build parameters and
surrounds it with models of the SoC. The testbench is compiled with
Verilator (``--timing --assert --x-initial unique``) and every run starts
from a random initial state (``+verilator+rand+reset+2``).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - part
     - what it does
   * - AXI4 memory
     - Sparse memory loaded from an image file. Read data returns after a
       fixed latency (200 cycles by default), in any order across IDs and
       with the beats of different IDs interleaved. Every channel (AR, R,
       AW, W, B) has random backpressure. Address ranges can be marked to
       answer with ``SLVERR``. Every accepted write beat is dumped with its
       cycle, address, strobes and data when the run ends.
   * - protocol monitor
     - Part of the memory. It fails the run on a burst that is not INCR with
       64-byte beats and the fixed cache and protection bits, on more than
       64 beats or a 4 KiB crossing, on a read ID reused while outstanding,
       more than 16 reads or 8 writes outstanding, a write ID other than 0,
       a ``WLAST`` in the wrong place, strobes below an unaligned start
       address, a gap in ``W`` inside a burst, and on a valid dropped or a
       payload changed before its ready.
   * - host
     - Executes a script of AXI4-Lite accesses: register writes and reads
       with expected values and responses, polling, doorbells, interrupt
       service (wait on ``irq``, read and clear ``IRQ_STATUS``), descriptor
       writes into memory, ``rst_n`` pulses and performance counter reads.
   * - reset window
     - While ``rst_n`` is low and for two cycles after it rises, every
       ready and valid output, ``irq`` and ``fc_event_valid`` must be low
       and the fatal pair must read ``p = 0, n = 1``.
   * - fault collector
     - Checks that the fatal pair is always complementary and that the
       event class is defined. In fault-free runs any event or fatal
       indication fails the run.
   * - watchdog
     - Fails the run when the script has not finished after a cycle budget
       that the driver derives from the job sizes.

A flop whose random initial value already reads as reset sees no reset
edge, so it would keep a random state until its first clock. To avoid
that, the testbench first clocks the design for four cycles with ``rst_n``
high, assertions off and the memory held in reset, so that the reset
synchronizer reaches its released state. Only then is ``rst_n`` asserted,
and every reset flop sees the edge. The port checks and assertions start
one cycle later.

Plusargs
~~~~~~~~

=================================== =========== ==================================================
plusarg                             default     meaning
=================================== =========== ==================================================
``+script=``                        (required)  host script
``+mem_image=``                     none        memory image (``M`` lines) and error ranges (``E``)
``+mem_dump=``, ``+mem_trace=``     none        write dump, and a trace of AR, AW, B and read errors
``+rd_latency=``                    200         cycles from AR to the first beat
``+wr_latency=``                    16          cycles from the last W beat to B
``+ar_ready_pct=`` and the others   80          per-cycle probability of ready (AR, AW, W) or
                                                of presenting a beat (R, B)
``+slverr_rd_lo=``, ``_hi=``        none        read error range (also ``slverr_wr_*``)
``+poison=``                        ``ff``      value of bytes never loaded
``+max_cycles=``                    1,000,000   watchdog
=================================== =========== ==================================================

Bytes that the image does not load read as the poison value, so a beat
around a tensor row carries BF16 NaNs in the bytes the engine must drop.

Flow of a case
--------------

The driver (``dv/tests/run_top.py``) builds the testbench once per build
configuration and reuses the binary for every case of that configuration.
For each case it:

1. draws the tensors from the case's seed and lays them out at 40-bit
   addresses above 4 GiB, head-major or strided, with optional gaps between
   rows and bases that are 16-byte but not 64-byte aligned;
2. writes the descriptors into the ring and runs the model on each job at
   its ring index;
3. writes the host script, which programs the ring, rings the doorbell,
   waits for the head or the interrupt and checks ``IRQ_STATUS``,
   ``JOBS_DONE``, ``LAST_STATUS`` and ``STATUS`` against what the Interface
   chapter and the model's records imply;
4. runs the simulation and reads back the log, the write dump and the
   trace.

A case then passes only if all of these hold:

* the simulation finished with no testbench error;
* every output and log-sum-exp byte equals the model's, bit for bit;
* every completion record equals the model's, except ``CYCLES``, which must
  be non-zero and no larger than the simulated cycles;
* no byte outside the outputs and completion records of the case's jobs was
  written (the gaps between output rows stay untouched);
* every read beat lies on a line around a row that the job needs, a bias
  block, or the descriptor ring, and no K/V tile is read beyond the last
  one that a row of a computed 16-row sub-block can see (rows past ``L_q``
  count, as they do for the active prefix);
* every output of a job with finite results is within ``2^-8`` of the
  probability-weighted mean of ``|V|`` for its row, measured with the
  model's FP64 reference.

For Gaussian inputs the driver also prints the share of outputs within one
BF16 ulp of the FP64 result, and for every checked job the worst error as a
fraction of the bound. Each case prints one line, and the run closes with
``N passed, M failed``.

Running
~~~~~~~

============================ ===============================================================
command                      runs
============================ ===============================================================
``make test``                every directed and CI throughput case as its own test
                             (``top_<case>``), next to the unit tests
``make top-test``            the directed cases in one run, one line each
``make top-perf``            the short throughput runs
``make top-perf-full``       the full-size throughput runs (long; not part of CI)
``run_top.py NAME ...``      chosen cases; names may be shell patterns
============================ ===============================================================

A build of the testbench with the RTL takes about 13 minutes per
configuration with two build jobs, and the full and lean configurations
are both needed. Most cases then run in under two seconds of simulation;
``lq900_lk1000`` takes about 45 seconds and the CI throughput runs 9 to 13
seconds. The full-size throughput runs take about 7 minutes (``d = 128``)
and 4 minutes (``d = 64``) of simulation, plus 1 to 2 minutes in the model.

The driver keeps each case's script, image, log, dump and trace under
``build/toptb/cases/<case>/`` together with the simulator command line, so
a failing case can be rerun by hand.

Directed cases
--------------

Jobs use Gaussian BF16 data and ``scale = 1/sqrt(d)`` unless the table says
otherwise. Sizes are kept small, because a top-level run is slow.

The status column gives the result of the last full run against the RTL.
Before the RTL existed, the cases also ran against a throw-away stand-in
for ``rzf_top`` that replays the model's writes, which showed that the
checks accept correct output and reject a flipped, missing or stray byte.

.. list-table::
   :header-rows: 1
   :widths: 24 60 16

   * - case
     - covers
     - status
   * - ``regs_reset``, ``regs_reset_lean``
     - reset value of every register in both builds; ``SLVERR`` and 0 on
       unmapped offsets
     - pass
   * - ``regs_access``
     - byte strobes, field masks, writes to read-only and unmapped offsets,
       ``RING_SIZE`` clamping, ring registers ignored while enabled,
       ``DOORBELL_ERROR`` and its interrupt, safety registers
     - pass
   * - ``d32`` ... ``d128``
     - every head dimension from 32 to 128 (24 queries, 40 keys)
     - pass
   * - ``causal_off0``, ``causal_off_pos``
     - causal mask with offsets 0 and +20, ragged query and key tails
     - pass
   * - ``causal_off_m16``, ``masked_rows``
     - offsets -16 and -20: rows with no visible key, fully masked output,
       ``MASKED_COUNT``
     - pass
   * - ``causal_off_m128``
     - ``L_q = 256``, ``L_k = 128``, offset -128: a whole query block of
       sub-blocks with an empty prefix
     - pass
   * - ``key_padding``, ``query_ragged``, ``single_query_key``
     - ``L_k`` not a multiple of 16, ragged query tail, one query and one
       key
     - pass
   * - ``group_g1`` ... ``group_g8``
     - ``G`` = 1, 2, 4 and 8, one or two K/V heads
     - pass
   * - ``nan_inputs``, ``inf_inputs``
     - NaN and infinities in Q, K and V; NaN and overflow status bits; no
       fault-collector event
     - pass
   * - ``underflow_v``
     - V near ``2^-110`` with one key 21 binades above the rest, so most
       products flush
     - pass
   * - ``overflow``
     - every V element is the largest BF16, so the output overflows to
       infinity and the record's ``OVERFLOW`` bit is set
     - pass
   * - ``alpha_underflow``
     - the row maximum rises by about 130.6 binades in the second tile, so
       ``alpha`` flushes to zero
     - pass
   * - ``tiles_odd``, ``tiles_even``, ``tiles_odd_g2``
     - back-to-back query blocks with odd and even tile counts
     - pass
   * - ``review_gauss_d64``, ``review_gauss_d128``
     - design review row 1: Gaussian data with 1,024 keys, share within one
       ulp
     - pass (99.9% within one ulp)
   * - ``review_vector``, ``review_vector_tiles``
     - design review row 1: ``q = (1, 1, 0, ..)``, ``k1 = 0``,
       ``k2 = (-5.5, -2^-6, 0, ..)``, ``v1 = 0``, ``v2 = 1`` against the
       bound; the second case puts the two keys in different tiles
     - pass (error 0.13 of the bound)
   * - ``nan_then_clean``, ``nan_then_m16``, ``nan_then_m128``
     - a job that leaves NaN in the O banks followed by a clean job, and by
       jobs with offsets -16 and -128 (design review row 3)
     - pass
   * - ``out_fp32``, ``no_lse``
     - FP32 output; no log-sum-exp and no interrupt request
     - pass
   * - ``layout_strided``, ``layout_strided_gap``, ``layout_head_gap``
     - strided and head-major layouts, gaps between rows, bases off the
       64-byte grid, rows that cross beats and 4 KiB pages
     - pass
   * - ``fp8_inputs``, ``fp8_k_only``, ``fp8_nan``
     - E4M3 inputs, and E4M3 NaN codes in Q, K and V
     - fail: outputs differ from the model
   * - ``bias_shared``, ``bias_heads``
     - one shared bias plane, and one per head with a causal mask; padding
       entries hold NaN and must have no effect
     - fail: outputs differ from the model
   * - ``lean_basic``
     - a job on the build without FP8, bias and safety layer
     - pass
   * - ``ring_multi``
     - four different jobs posted with one doorbell
     - pass
   * - ``ring_wrap``
     - five jobs through a two-slot ring, each posted when its slot frees
     - pass
   * - ``stop_on_error``
     - ``STOP_ON_ERROR``: the queue halts after the failing job with
       ``HALT``, nothing completes while halted, ``RESUME`` continues
     - pass
   * - ``desc_*`` (32 cases)
     - one case per descriptor rule of the Interface chapter: head
       dimension, group size, zero sizes, each kind of reserved bit, each
       alignment rule, each short row stride, and BIAS and E4M3 on the
       build without them. The job reads only its descriptor and writes
       only its completion record.
     - pass
   * - ``slverr_read``, ``slverr_write``
     - ``SLVERR`` on a K read and on an output write: status, ``ERR_ADDR``
       equal to a failing burst, ``LAST_ERR_ADDR``, and a clean job after it
     - pass
   * - ``rst_idle``, ``rst_mid``
     - ``rst_n`` while idle and in the middle of a job, with a register read
       presented in the first cycle after ``rst_n`` rises; reset values; the
       abandoned job writes no completion record; a clean job afterwards
     - pass
   * - ``engine_reset_idle``, ``engine_reset_mid``
     - engine reset while idle and in the middle of a job: ``RESETTING``,
       a doorbell during the reset is overwritten, other registers are
       served, no AXI transaction is left open, kept and cleared registers,
       and a doorbell in the first cycle after the reset ends
     - pass
   * - ``lq900_lk1000``
     - design review row 11: ``L_q = 900``, ``L_k = 1,000``, no mask, two
       heads, so a block with only sub-block 0 active is followed by the
       next head's first block
     - pass
   * - ``random_0`` ... ``random_11``
     - small jobs with every option drawn from a fixed seed
     - 6 and 11 pass; the ten with bias or E4M3 inputs fail

Throughput
----------

The throughput runs use an ideal memory (no backpressure, 200-cycle read
latency), head-major layout and BF16 output. Each run reports the
utilization from the counters, ``PERF_MACS * 1024 / (2048 * PERF_BUSY)``,
and from the cycles between the doorbell and the completion record's
response, counting ``2 * H * L_q * L_k * d`` useful multiply-accumulates.
Both must reach the target.

.. list-table::
   :header-rows: 1
   :widths: 20 42 10 28

   * - case
     - size
     - target
     - status
   * - ``perf_ci_d128``
     - CI: 256 queries, 512 keys, one K/V head, ``G = 2``, ``d = 128``
     - 85%
     - pass (counters 87.8%, cycles 86.8%)
   * - ``perf_ci_d64``
     - as above, ``d = 64``
     - 75%
     - pass (counters 77.0%, cycles 75.3%)
   * - ``perf_full_d128``
     - 1,024 queries, 1,024 keys, eight query heads, ``G = 2``,
       ``d = 128``
     - 85%
     - pass (counters 93.6%, cycles 92.5%)
   * - ``perf_full_d64``
     - as above, ``d = 64``
     - 75%
     - pass (counters 83.2%, cycles 81.3%)

Planned cases for the safety layer
----------------------------------

These cases wait for the lockstep pairs, the checksum columns and the fault
manager. Each comes from the design review and is to run as an injection on
a fault-free job, which must then finish bit-exact with the fault counted as
recovered.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - injection and expected outcome
   * - misdirected row-state write
     - flip the main copy's row-state write index from sub-block 5 to 1
       while slice ``(t, 5)`` is in the softmax and ``(t, 1)`` has committed;
       the write is refused or lands in a working copy, and the job recovers
   * - misdirected O write
     - the same for an O bank write address; the job recovers instead of
       going fatal after three failures
   * - Q address flip
     - flip a bit of the scratchpad's Q read address for one cycle during a
       score slice; the address-qualified check bits report an
       uncorrectable word and the rows are refetched
   * - Q fill row flip and misplaced bias block
     - flip the row index of a read-DMA tracker during a Q fill, and the
       destination of a bias block; both are caught at the point of use
   * - checksum failure during a drain
     - fail a score check in block ``b+1`` while block ``b`` drains at
       ``d = 128`` with a 64-beat write burst half sent; the burst completes,
       the drain is not restarted by the compute rollback, and every row
       lands at its own address
   * - DMA mismatch with a fill half requested
     - mismatch the read-DMA pair during a K/V fill; the fill is abandoned
       with a new epoch, issued again, and the job finishes without the
       watchdog
   * - long sequence, late accumulator flip
     - 16,384 keys at ``d = 128``; flip an output accumulator bit late in
       the job so that one output moves by ``2^-7`` of the row's mean
       ``|V|``; the output check fails and the slice re-runs
   * - non-finite inputs
     - E4M3 and BF16 NaN, infinite inputs, and ``V = 2^-110`` with a key 21
       binades up; zero false alarms
   * - FP8 converter flip
     - flip the data converter's output register on an E4M3 job; the
       duplicated checksum branch catches it

What the testbench does not check
---------------------------------

* After a bus error, the rule that the engine issues no new request for
  the job is not checked. ``ERR_ADDR`` is only checked to be the address of
  a burst that received the error.
* ``CYCLES`` in the completion record is only checked for being non-zero
  and within the run.
* ``INDEX`` is compared with the ring index modulo ``2^(n+1)``, the value
  that ``RING_HEAD`` and ``RING_TAIL`` use.
* The safety layer's injection, self-test, scrubbing and watchdog are not
  exercised by these cases. Every case runs fault-free and fails on any
  fault-collector event.
