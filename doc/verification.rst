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
       fixed latency (200 cycles by default) or one drawn per burst from a
       range, in any order across IDs and
       with the beats of different IDs interleaved. Every channel (AR, R,
       AW, W, B) has random backpressure. Address ranges can be marked to
       answer with ``SLVERR`` on every beat of a burst that touches them,
       only on the N-th burst of their side that touches them, or, for
       reads, only on the beats whose line they touch. Other ranges answer
       reads after a latency of their own (a burst that overlaps such a
       range takes its latency). Every
       accepted write beat is dumped with its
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
       A step can also change the share of cycles with ``W`` ready, to hold
       a drain open.
   * - reset window
     - While ``rst_n`` is low and for two cycles after it rises, every
       ready and valid output, ``irq`` and ``fc_event_valid`` must be low
       and the fatal pair must read ``p = 0, n = 1``.
   * - fault collector
     - Logs every event with its class and cycle, and the first cycle of
       the fatal indication. Checks that the fatal pair is always
       complementary, that it stays at ``p = 1, n = 0`` once there until
       ``rst_n`` or the first engine reset after it, and that the event
       class is defined. In fault-free runs
       any event or fatal indication fails the run.
   * - slice counter
     - Counts handshakes on the sequencer's ``slc`` interface, so that a
       script can time an injection to a given slice. The count only
       times injections and never decides a result.
   * - bit-flip injector
     - Only in the ``full_flip`` build. Flips one bit of a flop from a
       generated list for one cycle, at a chosen cycle after the first
       doorbell or a pair's self-test pulse, or holds that bit at a value
       for a range of cycles (see `Bit flips`_).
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
``+mem_image=``                     none        memory image (``M`` lines) and error ranges
                                                (``E W|R lo hi``, with ``beat`` at the end for
                                                single read beats or ``burst N`` for the N-th
                                                burst only)
``+mem_dump=``, ``+mem_trace=``     none        write dump, and a trace of AR, AW, B and read errors
``+trace_beats``                    off         add every read beat taken to the trace (``RB``)
``+rd_latency=``                    200         cycles from AR to the first beat
``+rd_latency_max=``                none        draw the latency of each burst from
                                                ``rd_latency`` to this
``+wr_latency=``                    16          cycles from the last W beat to B
``+ar_ready_pct=`` and the others   80          per-cycle probability of ready (AR, AW, W) or
                                                of presenting a beat (R, B)
``+slverr_rd_lo=``, ``_hi=``        none        read error range (also ``slverr_wr_*``)
``+poison=``                        ``ff``      value of bytes never loaded
``+max_cycles=``                    1,000,000   watchdog
``+flip_index=``                    none        flop of the flip list to flip (``full_flip`` only)
``+flip_bit=``, ``+flip_delay=``    0, 1,000    bit to flip, and cycles from the first doorbell
``+flip_element=``                  0           element of an array in the flip list, row-major
``+flip_slices=``                   0           count the delay from this many slice issues
``+flip_read_beats=``               0           or read data beats instead of the doorbell
``+flip_on_change``                 off         then wait for the flop to take a new value
``+flip_burst_id=``, ``_lo=``,      none        then wait for the first beat (not the last) of
``_hi=``                                        a burst on this ID from a request in [lo, hi)
``+flip_when=``                     none        then wait for an event: a read granted on a
                                                scratchpad port (``q_read``, ``k_read``,
                                                ``v_read``, ``o_read``, ``n_read``), a V unit
                                                in the tile-sum tree's third level
                                                (``v_tree_s3``), the read DMA's write of a K/V
                                                slot pair (``kv_pair_write``) or a row in the
                                                softmax stage that holds ``m_new``
                                                (``sm_row``)
``+flip_when_unit=``                0           buffer, slot or O bank of a read event, pair
                                                address of ``kv_pair_write``, softmax copy of
                                                ``sm_row`` (0 main, 1 shadow)
``+flip_when_lag=``                 0           cycles from the event to the flip (2 puts a read
                                                in its bank's word register, checked)
``+flip_quiet=``                    0           cycles from the flip with every assertion off
``+flip_selftest=``                 0           count the delay from the ``ls_selftest`` pulse
                                                of this pair (1 to 5, as in ``INJ_CTRL``)
``+flip_hold=``, ``+flip_value=``   0, 0        hold the bit at the value for this many cycles
                                                instead of flipping it once
``+bias_rd_flip=``                  none        flip this RAM address bit of a bias pair read
``+bias_rd_reads=``                 0           after this many bias pair reads
``+if_log``                         off         log the unit-interface transfers (``full_flip``
                                                only), for the landing checks of flip cases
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
* every completion record equals the model's, with ``RECOVERED``,
  ``CORRECTED`` and ``RECOVERIES`` as the case expects (zero unless a
  fault is injected);
* ``CYCLES`` fits the port events that enclose its two instants. The
  descriptor is taken after the doorbell, at least three cycles after the
  descriptor's last read beat (the two check stages and the take), after
  the responses an earlier completed job waited for before its record, and
  before the job's first data read. The record is offered after the job's last data write response,
  after the last read beat of a job that ended in an error, and no later
  than its ``AW``. One cycle of margin is allowed at each end. The check
  stays a window, because the specification gives no fixed delay from the
  take to the first data read or from the record to its ``AW``;
* the fault-collector events, counted per class, ``FAULT_STATUS``,
  ``FAULT_CORRECTED``, ``FAULT_RECOVERED``, ``FAULT_REFETCHED`` and the
  fatal pair are as the case expects, and ``FAULT_CAUSE[3:0]`` is the class
  of the last event seen on the port. A case without an expectation must
  see none of them, which makes every fault-free case a check for false
  alarms;
* after a bus error, ``ERR_ADDR`` (all 64 bits of words 4 and 5) and
  ``LAST_ERR_ADDR`` both equal the address of the burst that received the
  first error response, that burst overlaps the error range the case gave
  the memory, and no ``AR`` or ``AW`` whose valid rises more
  than four cycles after that response is issued before the completion
  record, apart from descriptor reads. Four cycles is the specification's
  bound (Interface, AXI master rules);
* no job issues an ``AW`` or writes a ``W`` beat of its outputs or
  log-sum-exp after the ``AW`` of its completion record, whatever the
  job's status;
* after the fatal indication, no ``AR`` or ``AW`` other than the victim's
  completion record has its valid rise more than four cycles later, up to
  the engine reset that clears the fatal state, and without such a reset no
  job behind the victim reads its inputs or writes its record;
* after an engine reset is written, no ``AR`` or ``AW`` has its valid rise
  more than four cycles later until ``STATUS.RESETTING`` reads 0, and the
  job it abandons writes nothing after that;
* no byte outside the outputs and completion records of the case's jobs was
  written (the gaps between output rows stay untouched);
* every read beat lies on a line around a row that the job needs, a bias
  block, or the descriptor ring, and no K/V tile is read beyond the last
  one that a row of a computed 16-row sub-block can see (rows past ``L_q``
  count, as they do for the active prefix);
* every output ``(i, c)`` of a job with finite results is within
  ``2^-8 * sum_j p_j |V_jc|``, the first term of Numerics (Output bound),
  of the model's FP64 reference, in every row;
* every log-sum-exp of such a job is within the bound of Numerics
  (Log-sum-exp bound), against the same reference.

For Gaussian inputs the driver also prints the share of outputs within one
BF16 ulp of the FP64 result, and for every checked job the worst error of
the outputs and of the log-sum-exp as a fraction of their bounds. Each case prints one line, and the run closes with
``N passed, M failed``.

Running
~~~~~~~

============================ ===============================================================
command                      runs
============================ ===============================================================
``make test``                the CI set of directed, safety and CI throughput cases
                             (marked ``"ci": true``), each as its own test (``top_<case>``),
                             next to the unit tests
``make test-full``           every directed, safety and CI throughput case, next to the
                             unit tests (not part of CI)
``make top-test``            the directed cases in one run, one line each
``make top-safety``          the safety cases in one run
``make top-inject``          the bit-flip cases on the ``full_flip`` build (not part of CI)
``make top-inject-hier``     chosen cases (``INJECT_CASES``) on the hierarchical flip build
``make top-perf``            the short throughput runs
``make top-perf-full``       the full-size throughput runs (long; not part of CI)
``run_top.py NAME ...``      chosen cases; names may be shell patterns
============================ ===============================================================

The testbench is built with each score PE, output PE, FP32 multiplier and
output row sum as a Verilator hierarchical block, so each is compiled once;
a build then takes 4 to 6 minutes per configuration with three build jobs,
against over 20 minutes flattened, and the full and lean configurations are
both needed. The bit-flip build flattens them, because a force cannot reach
into a hierarchical block. Most cases run in two to four seconds of
simulation; ``lq900_lk1000`` takes about 140 seconds and the CI throughput
runs 25 to 35 seconds. The full-size throughput runs take about 22 minutes
(``d = 128``) and 15 minutes (``d = 64``) of simulation on a loaded
machine, plus 1.5 to 3 minutes in the model.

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
     - pass
   * - ``bias_shared``, ``bias_heads``
     - one shared bias plane, and one per head with a causal mask; padding
       entries hold NaN and must have no effect
     - pass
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
       and ``LAST_ERR_ADDR`` equal to the first failing burst, no request
       after the abort, and a clean job after it
     - pass
   * - ``abort_wr_drain_lean``
     - build without FP8, bias and safety layer, ``d = 64``, 128 queries and
       48 keys, BF16 output: ``SLVERR`` on the first output burst, so the
       job ends while rows are still draining
     - pass
   * - ``abort_rd_drain``, ``abort_rd_drain_lean``
     - two K/V heads, ``d = 64``, 128 queries and 96 keys, FP32 output:
       ``SLVERR`` on the first beat of a K read of the second head while the
       first head's rows drain, on both builds, then a clean job
     - pass
   * - ``abort_fatal_drain``
     - two K/V heads, ``d = 128``, FP32 output, ``W`` ready in 3% of cycles
       from the first output beat, and three comparator injections into the
       write DMA pair, each armed after the event of the one before. The
       third ends the job with ``FATAL``; two class-4 events and two
       recoveries are expected, with nothing issued after the fatal
       indication but the record
     - pass
   * - ``abort_reset_drain``
     - engine reset after 40 output beats with ``W`` ready in 3% of cycles,
       so that a drain is open: nothing of the abandoned job is written after
       the reset ends, and a clean job follows
     - pass
   * - ``rd_err_chain_hang``
     - one descriptor reproduced word for word (``FLAGS`` 0x00000430,
       ``L_q = 20``, ``L_k = 7``, rows 0x60 apart, K rows across a 4 KiB
       boundary) with read latencies from 20 to 60 cycles, ``SLVERR`` on the
       first beat of the first data burst, the two-beat K burst that ends at
       that boundary; the record must carry ``READ_ERROR`` and the burst's
       address, and the next job must run
     - pass
   * - ``rd_err_chain_lean``
     - build without the safety layer, ``d = 80``, ``G = 4``, 33 queries and
       56 keys, latencies from 20 to 60 cycles: ``SLVERR`` on the last beat of
       the V burst that ends at a 4 KiB boundary inside the rows (beat 23 of
       the sixth data burst)
     - pass
   * - ``rd_err_stop_lean``
     - build without the safety layer, a job right after ``rst_n`` with
       ``FLAGS`` 0x00410230 and tensors 192 bytes below a 4 KiB boundary, a
       20-cycle read latency: ``SLVERR`` on the last of the three beats of
       the first Q burst, which arrives while the scratchpad is still being
       cleared after reset; no request may follow the error by more than
       four cycles
     - pass
   * - ``rd_err_family_*`` (36 cases)
     - both builds, ``d`` of 48, 80 and 112, ``G = 4``, tensors placed 192
       bytes below a 4 KiB boundary, latencies from 20 to 60 cycles:
       ``SLVERR`` on the first, a middle or the last beat of a Q or K burst
       at the first 4 KiB boundary inside the tensor's rows. A burst never
       crosses 4 KiB, so the line after the boundary is always a first
       beat and the line before it a last beat. Not in the CI set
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
   * - ``reset_fetch_idle_*`` (11 cases), ``reset_fetch_prefetch_*`` (7),
       ``reset_fetch_drain_*`` (6)
     - engine reset written around the last beat of a descriptor fetch,
       whose two beats come back to back after 40 cycles: from four cycles
       before to six after the last beat of job 0's fetch with the queue
       idle, from three before to three after the last beat of job 1's
       prefetch while job 0 runs, and right after job 1's ``AR`` with the
       beats 30 to 120 cycles late, so that job 0's drain ends before or
       after the fetch. ``RESETTING`` must read 1 right after the write
       while a job runs, and end with both ring indices at 0 and the queue
       empty. Nothing may be requested from four cycles after
       the write until software posts again, no input of job 0 or job 1 is
       read after that bound and neither writes its record, and the job then
       posted at index 0 is fetched once and runs bit-exact. The job queue's
       clear came four cycles after the last beat or later in every case
     - pass
   * - ``abort_drains_*`` (38 cases)
     - bus errors, engine resets and descriptor ECC errors that end a job
       while its drains queue behind slow write responses, on both builds
       (below)
     - pass
   * - ``lq900_lk1000``
     - design review row 11: ``L_q = 900``, ``L_k = 1,000``, no mask, two
       heads, so a block with only sub-block 0 active is followed by the
       next head's first block
     - pass
   * - ``random_0`` ... ``random_11``
     - small jobs with every option drawn from a fixed seed
     - pass

``top_directed_abort_drains.json`` ends a job while its drains queue behind
slow write responses. Most cases hold the write responses back
(``wr_latency``), so that a drain that the sequencer offers waits to be
taken while the write DMA still holds earlier bursts. During ``job_abort``
such an offered fill or drain does not keep ``seq_idle`` low (Architecture,
Unit interfaces), so the job queue can clear the engine once the outstanding
transactions have completed. A job that meets a bus error must then end as
Interface, Response errors says: every outstanding read and write answered,
nothing requested after the error's bound, and a record with the bus-error
status and the failing burst's address. A job that an engine reset abandons
writes nothing after the reset, and a descriptor double-bit error ends the
job with ``UNCORRECTABLE``. In every case the next job must run bit-exact.

A write error can name a burst by its place instead of an address. The
entry ``"error": {"side": "W", "burst": N}`` fails the job's N-th data
write, counted over its outputs and log-sum-exp, through the image line
``E W lo hi burst N`` over the job's output span, and the bus-error check
then requires that burst to be the first one that failed. Two optional
checks show that a case met the state it is about. ``writes_open`` requires
a data write response of the first job after its abort began (its first
error response, the engine reset or its first fault event).
``error_writes_exact`` compares every output byte that the aborted job wrote
in a burst with an ``OKAY`` response with the model. Every case but the
random ones uses ``writes_open``, and every case but the engine resets uses
``error_writes_exact``. The job behind the victim has ``d = 48``, 24 queries
and 40 keys.

============================================== =============================================
case                                           job and abort
============================================== =============================================
``abort_drains_lean_d128_wN``                  build without FP8, bias and safety layer,
                                               ``d = 128``, ``G = 8``, 32 queries and 16
                                               keys, FP32 output, write responses after 40
                                               cycles: ``SLVERR`` on data burst N (1, 2 or 3)
``abort_drains_causal_wN``                     ``d = 64``, ``G = 8``, 44 queries and 15 keys,
                                               causal offset 12, FP32 output, a fixed seed,
                                               write responses with no added latency: as
                                               above
``abort_drains_slow_b100_wN``                  ``d = 64``, ``G = 8``, 64 queries and 16 keys,
                                               FP32 output, write responses after 100
                                               cycles: as above
``abort_drains_bf16_b100_wN``                  ``d = 64``, ``G = 1``, 64 queries and 16 keys,
                                               BF16 output, write responses after 100
                                               cycles: as above
``abort_drains_read_error``, ``_lean``         two K/V heads, ``d = 64``, 128 queries and 96
                                               keys, FP32 output, ``W`` ready in 30% of
                                               cycles, write responses after 100 cycles:
                                               ``SLVERR`` on the read beat of K row 80 of
                                               head 1
``abort_drains_read_error_g8``, ``_lean``      the job of ``abort_drains_slow_b100_wN``:
                                               ``SLVERR`` on the read beat of Q row 48
``abort_drains_engine_reset``, ``_lean``       the two-head job, ``W`` ready in 3% of cycles
                                               from the first write beat: engine reset after
                                               40 write beats
``abort_drains_engine_reset_g8``, ``_lean``    the ``G = 8`` job: engine reset after 40
                                               write beats
``abort_drains_desc_ecc``, ``_g8``             the two-head and the ``G = 8`` job on the
                                               default build: bits 0 and 1 of codeword 1 of
                                               the job queue's running descriptor copy
                                               flipped after 40 write beats, one class 7
                                               event, ``FAULT_ECC_ADDR = 0x00040001``
``abort_drains_random_full_N``,                eight cases per build (N from 0 to 7): two
``abort_drains_random_lean_N``                 random jobs, ``SLVERR`` on data burst 1, 2 or
                                               3 of the first, write responses after 0 to
                                               250 cycles and presented in 80% or 100% of
                                               cycles
============================================== =============================================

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
     - pass (counters 87.3%, cycles 86.3%)
   * - ``perf_ci_d64``
     - as above, ``d = 64``
     - 75%
     - fail (counters 72.1%, cycles 70.3%): the output check delays every
       commit, and the next slice of a sub-block waits for it
   * - ``perf_full_d128``
     - 1,024 queries, 1,024 keys, eight query heads, ``G = 2``,
       ``d = 128``
     - 85%
     - pass (counters 93.3%, cycles 92.3%)
   * - ``perf_full_d64``
     - as above, ``d = 64``
     - 75%
     - pass (counters 77.3%, cycles 75.5%)
   * - ``perf_ci_d80``, ``perf_ci_d96``, ``perf_ci_d112``
     - CI size as above, ``d = 80``, 96 and 112
     - none
     - counters 58.8%, 85.1% and 58.5%, cycles 57.7%, 83.8% and 57.7%
       (two state copies, see below)

The short runs at ``d = 80``, 96 and 112 (``top_perf_ci_dsweep.json``,
part of ``make top-perf``) measure the sizes between the two targets. The
figures above are from the tree before the third state copy (``make
top-perf``, design as of commit ``81b9a5f``). At ``d = 80`` and ``d = 112`` the
issue point waits for a K/V slot or tile command in 19.3% and 28.4% of the
cycles and the score array waits for a K tile in 15.2% and 15.4%, against
2.0% and 6.8% at ``d = 96``, so these two sizes are held back by the K/V
fills rather than by the commit latency. The cause has not been traced.

Cycle accounting
~~~~~~~~~~~~~~~~

A probe (``tb_perf_probe``, bound into ``rzf_top``) counts every cycle in
which a job is running and prints the breakdown under each throughput case
of ``make top-perf`` and ``make top-perf-full``. A case whose log lacks the
breakdown fails. Each cycle is put in exactly one class per stage, by the
first condition that is missing:

============================ ===================================================
stage                        classes
============================ ===================================================
sequencer issue point        issued, offered but the score queue is full,
                             replay hold, cursor between tiles or blocks,
                             period not elapsed, Q buffer, K/V slot or tile
                             commands, sub-block scoreboard, ``O`` bank, 16-slice
                             limit, abort
score array feed             feeding, no slice in its queue (split further by
                             the sequencer's class), Q chunk not landed, K tile
                             not loaded, score buffer not free, odd phase
softmax                      rows taken, refused, none offered, on ``sc`` and on
                             ``p``
output array                 word granted, no full P buffer, V tile not loaded,
                             check spacing, ``O`` read not granted
normalizer and read port     drains and beats taken and stalled, fills, ``AR``
                             and ``R`` beats taken and stalled
============================ ===================================================

Its first line is the share of the multipliers' work. It gives the cycles
in which the score array computes (``sa_busy``) and the ``O`` words that the
output array writes (``o_wr_en``), each as a share of the cycles with a job
running. The second is what ``PERF_OUT`` counts (Interface, Performance
counters), and the output array writes at most one word per cycle.

It also gives the latency from a slice's issue to its score check, its
``oa_done`` and its commit, the gap from a sub-block's commit to the next
issue of that sub-block, and the number of flushes. With eight active
sub-blocks at ``d = 64`` the commit of ``(t, s)`` must be seen within
eight periods (128 cycles) of its issue for the scoreboard to cost nothing,
so the issue-to-commit latency is the figure to compare against it.

The short throughput cases of ``make top-perf`` (256 queries by 512 keys,
one K/V head, G = 2, safety on) give the breakdown below on the current
tree. No change to the issue conditions has been made since, so there is
no "after" column yet.

=============================================== ============== ==============
figure                                          ``d = 64``     ``d = 128``
=============================================== ============== ==============
score array feeding                             70.1%          87.1%
score array: no slice in its queue              16.1%          9.6%
score array: K tile not loaded                  9.3%           0.8%
score array: Q chunk not landed                 3.8%           2.0%
issue point: period not elapsed                 61.3%          81.6%
issue point: sub-block scoreboard               19.3%          4.7%
issue point: Q buffer not filled                4.2%           3.6%
issue point: K/V slot or tile commands          3.6%           1.9%
issue point: cursor between tiles or blocks     2.3%           2.5%
output array: no full P buffer                  29.9%          not read
issue to commit, mean and largest (cycles)      167.5, 222     not read
sub-block commit to its next issue, mean        3.7 cycles     not read
=============================================== ============== ==============

At ``d = 64`` a slice takes 167.5 cycles on average from its issue to its
commit, against the 128 cycles that eight sub-blocks give it, and that is
the sub-block scoreboard's 19.3% at the issue point: slice ``(t + 1, s)``
waits for the commit of ``(t, s)``. Part of the latency is the output
check, which reports ``oa_done`` 33 cycles after the last ``O``
write of a slice (Output array page). The fix that the architecture points
to is a further copy of the state a slice writes (a fourth ``O`` bank and
row-state copy), so that ``(t + 1, s)`` need only wait for ``(t - 1, s)``;
it has not been built. The cause of the K-tile stalls (9.3%) has not been
traced.

The table has no column for the third state copy yet. On a first build
of it, which is not on this tree, the short runs stopped at two bound checkers (softmax and normalizer)
that still allowed three row-state copies and drain banks, in the first
job that reached bank 3. With both checkers corrected, ``perf_ci_d64``
gave 71.2% by the counters and 69.5% from doorbell to completion and
``perf_ci_d128`` 87.4% and 86.4% on that build. The copy rule held the
issue point in no cycle, but the score array waited for its next K tile in
21.7% of the cycles (9.3% before), the mean issue-to-commit latency grew to
196.7 cycles and the tile window cost 4.1% of the cycles.

With the sequencer pair's fills and drains released only after their
comparison (Sequencer pair, Release queues), ``make top-perf`` gives 86.9%
by the counters and 85.9% from doorbell to completion at ``d = 128``, and
70.7% and 69.0% at ``d = 64``, against 87.6% and 86.6%, and 71.1% and 69.5%,
on the tree before. The queues never filled in these runs (no fill or drain
offered and not taken), so the loss is the four cycles that every fill and
drain now waits. It shows at the issue point as a longer wait for a K/V slot
(1.9% to 2.4% at ``d = 128``, 3.6% to 4.1% at ``d = 64``) and at ``d = 64``
as more K-tile stalls in the score array (9.3% to 9.8%), because a slot's
refill now takes four cycles more from its release to its first beat.
Asking for the refill earlier might hide this. It has not been tried.

The counter cases (``top_perf_ci_counters.json``, in CI) clear the counters
with ``PERF_CTRL``, run one job on a memory without backpressure and read
the counters back. ``PERF_SCORE`` and ``PERF_OUT`` must read ``d/4`` per
slice and ``PERF_MACS`` ``d/2`` per slice, since a slice is ``16 x 16 x d``
multiply-accumulates in each array. The slices come from the model's
schedule. The cases are one slice at ``d`` of 32, 64 and 128, a ragged job of
nine slices, a grouped job of 32 slices and a causal job with skipped
tiles.

Safety cases
------------

These cases run in CI with the directed ones (``top_safety.json``). The
first six are fault-free jobs chosen for non-finite and extreme values, so
they check that the checksum comparisons raise no false alarm, and the
model confirms that none of its own comparisons fails on them. The others
inject one fault or more through the registers into a fault-free job. An
injection case turns the scrubber off (``SCRUB_INTERVAL = 0``), so that a
planted ECC error is found by its reader alone and counted once, and it
programs ``INJ_MASK``, ``INJ_ADDR`` and ``INJ_CTRL`` before the doorbell.
The delay in ``INJ_CTRL`` counts from the next slice issue. A later
injection is armed once a number of fault-collector events has been seen,
once a number of slices has been issued or once ``RING_HEAD`` has passed a
number of jobs (``after_jobs``), and a re-arm with an unchanged
mask and address writes only ``INJ_CTRL``, which takes four cycles. Every
case reads the fault registers at the end and ``INJ_CTRL.ARM`` must have
cleared.

Unless the table says otherwise the job must still finish bit-exact, with
``RECOVERED`` set and ``RECOVERIES`` equal to ``FAULT_RECOVERED``. The
status column is the result of the last run against the top level with the
safety layer, in the default build (every option in).

.. list-table::
   :header-rows: 1
   :widths: 22 38 30 10

   * - case
     - job and injection
     - expected
     - status
   * - ``nan_inf_qkv``
     - NaN and both infinities in Q, K and V, in different tiles
     - no event, bit-exact
     - pass
   * - ``inf_q_causal_ragged``
     - an infinite Q element and an infinite V element, causal, ragged
       query and key tails
     - no event, bit-exact
     - pass
   * - ``underflow_v_d128``
     - ``V`` near ``2^-110`` with one key 21 binades up, ``d = 128``, three
       tiles
     - no event, bit-exact
     - pass
   * - ``alpha_underflow_late``
     - the row maximum rises by about 130.6 binades in the fourth tile,
       causal with a ragged tail
     - no event, bit-exact
     - pass
   * - ``causal_ragged_g2``, ``causal_ragged_neg``
     - causal ragged tails with ``G = 2``, and with offset -9 so that the
       first rows see no key
     - no event, bit-exact
     - pass
   * - ``inj_score_check``
     - target 3, unit 6, delay 0: the first checked score row fails
     - one class 2 event, one rollback
     - pass
   * - ``inj_out_check``
     - target 3, unit 7, delay 0
     - one class 3 event, one rollback
     - pass
   * - ``inj_softmax_cmp``, ``inj_softmax_shadow``
     - target 2 and target 4, unit 4, mask 1, delays 30 and 45 (while the
       first slice's scores enter the softmax; the shadow injection waits
       for the shadow's next P row, so any delay gives one mismatch, as the
       ``shadow_softmax_at_*`` cases show)
     - one class 4 event, one rollback
     - pass
   * - ``inj_spad_single_kv``
     - target 1, K/V word 0 of slot 0, one bit; 8 tiles, so the slot is
       written again after the first slice issue
     - one class 1 event, ``FAULT_CORRECTED = 1``, ``CORRECTED`` in the
       record, ``FAULT_ECC_ADDR = 0x00010000``, no rollback
     - pass
   * - ``inj_spad_double_kv``
     - as above with bits 0 and 4, two bits of codeword 0
     - one class 6 event, one refetch and one rollback
     - pass
   * - ``inj_spad_double_o``
     - target 1, O bank 0 word 0, bits 0 and 4
     - status ``UNCORRECTABLE``, one class 7 event, no rollback,
       ``FAULT_ECC_ADDR = 0x00020000``
     - pass
   * - ``inj_last_tile_norm``, ``inj_drain_score_check``
     - ``d = 128``, 144 queries, so the last block has one sub-block; the
       output or score check of the job's last slice fails while the
       first block drains
     - one class 3 or class 2 event, one rollback, and no output byte
       written twice (the drain is not restarted)
     - pass
   * - ``inj_rollback_fault``
     - a failing score check, then a softmax comparator flip armed on
       the first event, so that it lands while the replay re-issues
       slices
     - class 2 and class 4 events, two rollbacks, the second with a
       refetch of the oldest slot
     - pass
   * - ``inj_third_fatal``
     - three failing score checks of the oldest tile, each armed on the
       previous event, and a second job behind it
     - status ``FATAL``, two rollbacks and one refetch, fatal pair at
       ``p = 1, n = 0``, ``STATUS.FATAL``, ``IRQ_STATUS.FATAL``; no
       request after the fatal indication but the record, and the second
       job never read nor completed
     - pass
   * - ``selftest_idle``
     - ``SELFTEST.START`` while idle, then a clean job
     - six class 8 events (one per built comparator, the five pairs and the
       job queue's), ``FAULT_STATUS`` exactly ``SELFTEST_PASS``, no rollback
     - pass
   * - ``jq_desc_single``
     - ``d = 64``, 64 queries and keys; the testbench flips bit 0 of
       codeword 1 of the job queue's running descriptor copy after two
       slice issues
     - bit-exact outputs, one class 1 event, ``FAULT_CORRECTED = 1``,
       ``CORRECTED`` in the record, ``FAULT_ECC_ADDR = 0x00040001``
     - pass
   * - ``jq_desc_double``
     - as above with bits 0 and 1 of codeword 1 (one 32-bit word, so its
       parity holds)
     - status ``UNCORRECTABLE``, one class 7 event,
       ``FAULT_ECC_ADDR = 0x00040001``
     - pass
   * - ``ls_wdma_burst_half_once``
     - ``ls_wdma_burst_half`` with the byte-write count of the memory
       model: ``W`` held after 20 write beats, a write-DMA comparator flip at
       the next slice issue
     - one class 4 event, bit-exact outputs, no output byte written twice
     - pass
   * - ``ls_wdma_stuck_fatal``
     - ``d = 128``, 256 queries, 128 keys; after 8 write beats the
       testbench holds bit 6 of the write DMA's main address-generator
       stage 6 at 1 (``wdma_stuck``)
     - status ``FATAL`` with class 10 from unit 3 in ``FAULT_CAUSE``, two or
       three class 4 events
     - pass
   * - ``misdirect_ml_write``
     - ``d = 64``, 128 queries, 64 keys; the testbench forces the softmax
       main copy's ``rs_wr_row`` for one cycle, in the first ML write of
       sub-block 5 whose copy holds the latest commit of sub-block 1, so
       that the write goes to sub-block 1 (``top_safety_wrpar.json``)
     - the write refused in the next cycle, then ``ls_mismatch`` during
       the rollback: two class 4 events, two rollbacks, the second with a
       refetch of the oldest slot
     - pass
   * - ``misdirect_o_write``
     - as above for the output array's ``o_wr_addr``, after the place
       parity was formed, in the first O write of sub-block 5 into the bank
       that holds the latest commit of sub-block 1
     - the write refused for its place parity and its committed region,
       one class 4 event, one rollback
     - pass

A few outcomes are not fixed by the Architecture and Interface chapters,
and the cases accept either reading:

* whether the refetch that escalation adds to the second rollback raises
  its own class 6 event;
* whether the third failure of a tile raises its class 2 event and a class
  15 event besides the fatal pair;
* whether a double-bit error in a K/V slot, which is refetched, also sets
  ``FAULT_STATUS.UNCORRECTABLE``.

Every other count is exact.

The lockstep cases of the sequencer and DMA pairs (``ls_seq_*``,
``ls_rdma_*``, ``ls_wdma_*``) inject a comparator input (target 2) or a
shadow input (target 4) at four points of a job, chosen by the job's shape
and the injection timing: mid-tile (eight sub-blocks, armed after three
slices), at a commit (one sub-block, so each slice issues right after the
previous one commits), during a drain (armed after eight write beats while
the next block still issues) and during a fill (one burst per K/V row,
armed after twelve read requests). Each expects one class 4 event and an
exact output, with every written beat compared with the model
(``every_write_exact``). A sequencer-pair mismatch reloads the pair from
its record, or restarts the job when the record cannot back a reload
(``RECOVERIES`` 1 either way); a DMA-pair mismatch recovers inside the DMA.
``ls_seq_cmp_bank_release`` flips the sequencer pair's comparator input in
the cycle in which the main copy releases an O bank. The testbench
deposits that flip into the fault manager's injection flop, which drives
the pair's ``ls_inject_cmp`` for the cycle as a register injection would.
A force on the pair's own ``ls_inject_cmp`` port is not seen by the
comparator in the Verilator build, because the port is inlined (a small
model of the same connection shows it), and with that force the case ended
bit-exact with no event. The operation now fails unless the pair's
mismatch follows within three cycles.
``ls_seq_shadow_fill`` makes its shadow flip the same way. A register
injection waits for the next slice issue, which in this job comes 2,166
cycles after the twelfth read, when every fill read has returned. So
after the twelfth read the testbench waits for a cycle in which a data
read of the job is open at the AXI ports (its ``AR`` taken and its last
``R`` beat not yet), and deposits the flip into the fault manager's
``ls_inject_shadow`` flop in that cycle. A fault-free copy of the job
follows, and the case fails above 1,200 lost cycles or above two re-run
slices, which are two key tiles of this one-sub-block job. On this tree
the flip fell in cycle 312 with ten data reads open, its event came in
cycle 316, and the job lost 264 cycles (9,116 against 8,852) and re-ran no
slice, which is 0.48 key tiles by the campaign's measure.
``ls_seq_restart_limit`` flips the sequencer pair's comparator input three
times in one job, each re-arm on the previous event, and expects two
recoveries (two class 4 events, ``RECOVERIES`` 2), then status ``FATAL`` with
``FAULT_CAUSE`` class 9 and unit 1, and the second job never run.
``ls_seq_reload_long`` runs one job of ``L_k = 2,048`` (1,024 slices at
``d = 64``) twice, and flips the sequencer pair's shadow input 900 slices
into the second. Besides the exact output it takes the lost cycles as the
second job's ``CYCLES`` less the first's and fails above 1,200, the
requirement's limit. On this tree it lost 438 cycles (24,111 against
23,673, ``make build/unit/top_ls_seq_reload_long/result``).
``ls_rdma_fill_half`` and ``ls_wdma_burst_half`` place the mismatch inside
a half-requested fill (with the watchdog at its shortest useful limit) and a
half-sent 64-beat burst. The fill cases of the DMA pairs and
``ls_wdma_burst_half`` hold the state that their trigger found until the
injection request has gone out at the next slice issue. From the trigger on,
the memory model returns reads only after 1,000 cycles (``hold_reads``) or
takes no ``W`` beat (``hold_writes``), and it goes back to its own timing
once the testbench has seen the request (``wait_inject``, then
``release``). The DMA fill cases are armed at the second slice issue
instead of after twelve read requests, so that the fill requested at that
issue is still outstanding at the next one. Without the hold the read DMA
of these jobs has finished its fills two tiles ahead whenever a slice
issues. Their landing checks then require a data read that
was issued before the event and whose own last beat came after it
(``read_open``), and a 64-beat burst with beats sent both before and after
the cycle of the injection request (``write_burst``). ``selftest_five_pairs`` runs the self-test
and reads ``SELFTEST`` with every PASS bit set and no FAIL bit,
``fatal_engine_reset`` ends a job fatal on its third failure and then
checks that an engine reset brings the block back for a clean job, and the
``bias_*`` directed cases draw the bias stream with E4M3 inputs, causal
masks, ragged tails and G = 4 and 8. The status of each case is in the test
summary of ``make test-full``, and of ``make test`` for the cases of the CI
set.

Lockstep cases
~~~~~~~~~~~~~~

The lockstep cases above reach a pair through its comparator input or a
shadow input. The cases of ``top_safety_pairs.json`` upset a state register
inside one copy instead, as a particle strike would, and they add the
escalation and recovery-cost cases of the safety requirements. They run on
the default build with the other safety cases.

The testbench operation ``ls_flip NAME BIT TRIGGER WAIT LIMIT`` inverts one
bit of a named register of either copy. The register keeps the inverted
value until its own logic next loads it, so a counter or pointer stays
wrong and a pipeline stage carries the wrong value on. The flip waits for an
event of the job and then, if asked, for live state:

======= ============================================ ==========================================
value   ``TRIGGER``                                  ``WAIT``
======= ============================================ ==========================================
0       at once                                      nothing, the flip comes with the trigger
1       the main copy's next commit (``cmt_valid``)  the register takes a new value
2       the next ``W`` beat taken by the memory      the copy's softmax stages 0 to 9 hold rows
        model
3       the next fill request
4       the next slice issue
5       the next commit of a sub-block's last slice
        in its block (``cmt_last``)
6       the next drain command taken by the
        normalizer (``drn``)
======= ============================================ ==========================================

A new value alone does not show that a softmax stage holds a row, because
the stage registers also load in cycles without one. The softmax pipeline
moves as a whole and takes no row while it holds (Softmax statistics unit,
Pipeline), so after ten ``sc`` transfers in ten consecutive cycles of that
copy, stages 0 to 9 hold rows. ``WAIT`` 2 waits for that. It uses the
copy's own ``sc`` handshake, which for the shadow is two cycles after the
main copy's. Before the trigger the flow waits for the point of the job as
for a register injection, by slices issued, write beats or read requests. A
trigger or wait that does not come within ``LIMIT`` cycles fails the case.
The registers are named as in the design's hierarchy, with ``main`` or
``shadow`` for the copy:

.. list-table::
   :header-rows: 1
   :widths: 28 52 10 10

   * - name
     - main copy's register (below ``u_dut``)
     - bit
     - wait
   * - ``seq_main_issue_tag``
     - ``u_seq.u_main_seq.u_issue.issue_tag`` (slice tag count)
     - 0
     - 0
   * - ``seq_main_commit_head``
     - ``u_seq.u_main_commit.commit_head`` (commit queue head)
     - 0
     - 0
   * - ``seq_main_drain_ptr``
     - ``u_seq.u_main_seq.drain_ptr`` (drain cursor in the block ring)
     - 0
     - 0
   * - ``seq_main_kvfill_tile``
     - ``u_seq.u_main_seq.u_fill.kvfill_tile`` (K/V fill cursor)
     - 0
     - 0
   * - ``rdma_main_plan_tile``, ``rdma_main_walk_row``
     - ``plan_tile`` and ``walk_row`` of ``u_main`` in the K/V planner pair
       ``u_rdma.u_issue.u_kv_stream.u_plan``
     - 0
     - 1
   * - ``wdma_main_addr_row``
     - ``u_wdma.u_addr_pair.u_main.addr_row_s1``
     - 0
     - 1
   * - ``softmax_main_m_new``
     - ``u_softmax.u_main.sm_m_new_s6`` (new row maximum)
     - 30
     - 1, and 2 at the commit point
   * - ``norm_main_rd_addr``
     - ``u_norm.g_pair.u_main.nrm_rd_addr`` (drain read address)
     - 0
     - 1

The shadow copies are ``u_shadow_seq`` and ``u_shadow_commit`` under
``u_seq.g_pair``, and ``g_pair.u_shadow`` in the other pairs. The write DMA's
address stages and the normalizer hold live state only while a drain runs,
so at the mid-tile and commit points their flip lands on the next drain.
Their fill point takes the two-block job of the drain point and flips on
the first new value after a fill request, while the second block's reads
are outstanding and the first block drains. The fill point of the read DMA
flips the row walk of a fill of which twelve reads have been requested. Each
flip case expects one class 4 event, ``RECOVERIES`` 1 and an exact output.
Every written beat is compared with the model as well
(``every_write_exact``), after a flip in the sequencer's main copy too,
because its drain commands leave the pair only once they have compared
(Sequencer pair, Irreversible actions).

The softmax flips at the commit point wait for a row in the stage
(``WAIT`` 2) after the commit. With ``WAIT`` 1 they met ``sm_m_new_s6`` in a
cycle in which the stage held no row, so they changed no output and raised
no mismatch.

``job_cost JOB REF CYCLES SLICES`` compares two jobs of one run that have the
same shape, the first with a fault and the second without. A job's span runs
from its first ``job_start`` to its ``seq_done``, so a restart stays inside
it, and the case fails when the faulty job takes more than ``CYCLES`` cycles
or issues more than ``SLICES`` slices beyond the fault-free one. The memory
model then answers at full rate, so that the two spans differ by the fault
alone. With one sub-block per tile two key tiles are two slices.

The sweep cases ``ls_seq_sweep_*`` look for a reload that waits for
something the pair will never send, such as a fill or drain command that
its release queue dropped. Each runs the same job twice (``d = 64``, 256
queries and 256 keys, so two blocks of eight sub-blocks over 16 key tiles
and 256 slices a job), with the memory model at full rate, and flips the
sequencer pair's shadow input once in the second job. The testbench
operation ``seq_shadow_at TRIGGER DELAY LIMIT`` waits for a trigger of the
``ls_flip`` table, then ``DELAY`` cycles more, and sets the fault manager's
injection flop for the pair's ``ls_inject_shadow`` for that one cycle, as
``seq_cmp_at_release`` does for the comparator. The pair's mismatch must
follow within 16 cycles. The flow waits for a slice count first, counted
from the start of the run, so the second job begins at slice 256:

=================== ============ ======================================== ===========
case                after slices trigger and delay                        landing
=================== ============ ======================================== ===========
``early``           256          first slice issue of the job, 2 cycles
``mid_tile``        299          next slice issue, 8 cycles (tile 5)
``commit``          328          next commit, 0 cycles
``before_drain``    376          next commit of a sub-block's last slice
                                 in block 0, 0 cycles
``after_drain``     376          next drain taken by the normalizer,
                                 3 cycles
``fill``            456          next fill request, 6 cycles              ``fill``
``last_tile``       504          next slice issue, 8 cycles (tile 15 of
                                 block 1)
``norm``            512          next drain taken after the last slice,   ``drain``
                                 20 cycles
=================== ============ ======================================== ===========

Every sweep case must end bit-exact, every written beat included, with one
class 4 event and ``RECOVERIES`` 1, before the cycle watchdog. The lost
cycles (the second job's ``CYCLES`` less the first's) are reported but not
checked, since a hang or a restart is what the sweep looks for.

The table gives each point of the safety requirements, the cases that cover
it and the result of the last run on the default build
(``make build/unit/top_<case>/result``, two at a time). Every case whose
sequencer pair reloads needs the release-queue checker to clear its block at
the end of a reload (Sequencer pair, Reload). Before that change every such
case stopped at ``a_release_compared`` with the first fill or drain made
after the reload. The sequencer-pair cases below ran with the change, the
cases of the other pairs before it, since it acts only after a reload.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - point
     - cases
     - result
   * - sequencer pair with commit controller, comparator and shadow input,
       mid-tile, commit, drain, fill
     - ``ls_seq_cmp_*``, ``ls_seq_shadow_*`` (``top_safety.json``)
     - pass
   * - sequencer pair, main-copy state register at the four points
     - ``ls_seq_main_flip_mid_tile``, ``_commit``, ``_drain``, ``_fill``
     - pass
   * - sequencer pair, shadow-copy state register at the four points
     - ``ls_seq_shadow_flip_*``
     - pass
   * - sequencer pair, shadow input at eight points of one job, no hang
     - ``ls_seq_sweep_*``
     - pass
   * - read DMA planner pair, both copies, comparator and shadow input
     - ``ls_rdma_cmp_*``, ``ls_rdma_shadow_*``, ``ls_rdma_fill_half``
     - pass
   * - read DMA planner pair, main and shadow state register at the four
       points
     - ``ls_rdma_main_flip_*``, ``ls_rdma_shadow_flip_*``
     - pass
   * - write DMA address pair, comparator and shadow input
     - ``ls_wdma_cmp_*``, ``ls_wdma_shadow_*``, ``ls_wdma_burst_half``
     - pass
   * - write DMA address pair, main and shadow state register at the four
       points
     - ``ls_wdma_main_flip_*``, ``ls_wdma_shadow_flip_*``
     - pass
   * - softmax pair, comparator and shadow input (first slice only)
     - ``inj_softmax_cmp``, ``inj_softmax_shadow``
     - pass
   * - softmax pair, main and shadow state register at the four points
     - ``ls_softmax_main_flip_*``, ``ls_softmax_shadow_flip_*``
     - pass
   * - normalizer pair, main and shadow state register at the four points
       (no other top-level case reaches this pair)
     - ``ls_norm_main_flip_*``, ``ls_norm_shadow_flip_*``
     - pass
   * - three mismatches of the sequencer pair on one tile: fatal, then an
       engine reset and a clean job
     - ``ls_seq_restart_limit`` (fatal, the second job never run),
       ``ls_seq_three_fatal_reset``
     - pass
   * - three mismatches of the softmax pair on one tile: fatal, then an
       engine reset and a clean job
     - ``ls_softmax_three_fatal_reset``
     - pass
   * - three mismatches on three tiles of one job: recovered
     - ``ls_seq_three_tiles``, ``ls_softmax_three_tiles``
     - pass
   * - a sequencer-pair mismatch late in a long job recovers within two
       key tiles and 1,200 lost cycles
     - ``ls_seq_late_long_cost``, ``ls_seq_reload_long``
     - pass: 723 cycles and one slice lost, and 438 cycles

The sweep's figures come from the same run. With eight sub-blocks a tile,
two key tiles are 16 slices.

============== ============ ==================
case           lost cycles  slices run again
============== ============ ==================
early          169          1
mid_tile       291          8
commit         247          9
before_drain   249          9
after_drain    428          8
fill           262          8
last_tile      223          8
norm           406          6
============== ============ ==================

``ls_seq_sweep_before_drain`` flips the shadow input in the cycle of the
main copy's commit of sub-block 0's last slice in block 0. The mismatch
follows three cycles later, so that commit never leaves the pair and the
reload re-runs the slice, as the record is meant to. The commit checker
``rzf_commit_chk`` watches the main copy's own commits, so at the reload it
lets go of the final ``O`` regions of those that never left the pair
(Commit unit, Checker and invariants). Without that, ``a_region_owner``
fails when the slice issues again, 23 cycles after the reload. The case
ends exact, every written beat included, with one class 4 event and
``RECOVERIES`` 1, and the job loses 249 cycles. The run issues
521 slices against 512, so nine are run again. The dropped slice is in the
last tile of block 0, and each other sub-block had at most one slice
uncommitted, so the nine lie in that tile and the first tile of block 1,
two key tiles (from the issue rules, not traced slice by slice).

The fatal cases check the dual-rail pair at ``p = 1, n = 0``, that no
request but the fatal job's record is issued after the fatal indication,
``FAULT_CAUSE`` (class 9 from unit 1 for the sequencer pair, class 4 from
unit 4 for the softmax pair), ``STATUS.FATAL`` and ``IRQ_STATUS.FATAL`` with
the interrupt line high, and after ``CTRL.RESET`` a second job that completes
bit-exact. The DMA and normalizer pairs recover by themselves and never
escalate by tile (Fault manager, Failure sources). Their own limits are the
class 10 cases ``ls_wdma_stuck_fatal`` and ``rdma_pair_stuck_fatal``.

``ls_seq_late_long_cost`` runs two jobs of ``d = 64``, 16 queries and 2,048
keys (128 tiles, one slice each) and flips the sequencer pair's comparator
input four cycles after slice 120 of the first. The pair reloads both
copies from the commit record (Architecture, Sequencer pair) and resumes at
the oldest uncommitted slice. The first job then takes 21,460 cycles and 129
slices against 20,737 cycles and 128 slices for the second, so it loses 723
cycles and re-runs one slice, within the requirement
(``make build/unit/top_ls_seq_late_long_cost/result``).

Escalation cases
~~~~~~~~~~~~~~~~

The cases of ``top_safety_escalation.json`` mix the failure sources that
count towards one key tile (Fault manager, Escalation), with tile-sum
refetches of the read DMA among them. They run on the default build with
the other safety cases.

A tile-sum mismatch is made by the testbench operation
``sum_flip SAME BIT SLOT LIMIT``. It inverts bit ``BIT`` of one K column
sum in the read DMA's accumulator copy A, in the first cycle in which a sum
of any set takes a new non-zero value, or with ``SAME`` set only the sum
flipped last. A set that is cleared for a refetch pass reads zero, so the
clear is not taken for live state, and ``SAME`` lands the second flip on
the refetch pass of the same fill. The copies then differ at the fill's
comparison. The operation waits for the ``rd_sum_refetch`` that follows and
fails the case unless it comes within ``LIMIT`` cycles and names slot
``SLOT``. Every case flips bit 27 (an exponent bit) after the first read
request, which meets the first K unit of tile 0.

.. list-table::
   :header-rows: 1
   :widths: 22 38 28 12

   * - case
     - injections
     - expected
     - status
   * - ``esc_sum_twice_score_fatal``
     - ``d = 64``, 32 queries, 64 keys and a second job; two tile-sum
       flips on the first fill of tile 0, then a failing score check at
       the next slice issue
     - two class 6 events, ``FAULT_REFETCHED = 2``, no rollback, then
       ``FATAL`` with class 2 from unit 6, ``SCORE_CHECKSUM`` set without
       a class 2 event, one class 15 event
     - pass
   * - ``esc_sum_seq_sum_fatal``
     - 48 keys; a tile-sum flip on tile 0, a sequencer-pair comparator
       flip four cycles after tile 0's first slice, then a tile-sum flip
       on the next fill
     - one class 4 event and ``RECOVERIES`` 1 for the reload, then
       ``FATAL`` at the second refetch with class 6 from unit 2, two class 6
       events and ``FAULT_REFETCHED = 2``
     - pass
   * - ``esc_sum_softmax_sum_fatal``
     - as above with a softmax-pair comparator flip (30 cycles after the
       slice issue) as the second failure
     - a rollback that refetches the head slot (class 4 and class 6
       events, ``RECOVERIES`` 1), then ``FATAL`` at the next tile-sum
       refetch with class 6 from unit 2, three class 6 events
     - pass
   * - ``esc_three_kinds_three_tiles``
     - ``d = 64``, 16 queries, 2,048 keys; a tile-sum flip on tile 0, an
       output check failure after 40 slices and a sequencer-pair
       comparator flip after 90, each on a tile of its own
     - bit-exact outputs, one event each of classes 6, 3 and 4,
       ``RECOVERIES`` 2 (the refetch is no rollback), ``FAULT_REFETCHED = 1``
     - pass
   * - ``esc_three_kinds_softmax``
     - as above with a softmax-pair comparator flip after 90 slices
     - as above
     - pass

These cases hold the counts exact as the Fault manager page gives them:
the failure that makes the unit fatal sends no class 2 to 5 event, a class
15 event follows, and the head-slot refetch of a second rollback raises its
own class 6 event. The ``esc_sum_*`` cases also expect the second job never
to run.

In ``esc_sum_seq_sum_fatal`` no slice is uncommitted at the fatal
indication, so the sequencer goes idle under ``job_abort``. The job queue
drops ``job_abort`` 22 cycles after the fatal indication, without an
``eng_clear``. The cursors must stay stopped until the next job or clear
(Tile sequencer, Job end and idle). A sequencer whose tile-command cursor
resumed there offered the next ``ktile`` and ``vtile`` commands one cycle
later, and ``rzf_seq_chk``'s ``a_idle_quiet`` stopped the run.

Three sequencer-pair mismatches on one tile and on three tiles are the
cases ``ls_seq_restart_limit`` and ``ls_seq_three_tiles`` (Lockstep cases)
and are not repeated here. Both pass.

Abort, self-test and injection-count cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases run on the default build with the other safety cases. They
check that a job always reaches its record when the engine ends it or
starts it at an unusual moment, and that every injection is counted exactly
once.

``top_safety_uncorr.json`` plants a double-bit error in ``O`` or the row
state with a scratchpad injection (bits 17 and 21 of group 0, both in
codeword 1) into a job of ``d = 32``, ``G = 4``, 32 queries, 116 keys, FP32
output and log-sum-exp, with a small job posted behind it. These are
middle mantissa bits of an FP32 element, so the output check of a slice
that reads the word can fail as well. The first job must end with status
``UNCORRECTABLE`` and its record, and the second must complete bit-exact.
Class 3 and class 6 events and rollbacks are allowed before the job ends,
because the specification leaves open how far the garbled word spreads
first. ``unc_o_w0_cw0`` flips bits 0 and 4 instead, also two bits of one
codeword but low enough to stay within the output check's tolerance, and
expects exactly one class 7 event. ``unc_o_w0_single`` flips bit 17 alone, which must be corrected on
the read like any single-bit error (class 1 event, ``CORRECTED`` in the
record, outputs bit-exact).

``top_safety_abort_edge.json`` makes a failing checksum comparison
(``INJ_CTRL`` target 3, unit 7 for the output check and unit 6 for the score
check) meet a bus error. The memory answers ``SLVERR`` on one read beat or on
the response of one output burst, taken within a few cycles of the failing
check report, and the job must end with ``READ_ERROR`` or ``WRITE_ERROR``,
the burst's ``ERR_ADDR`` and no request after the error's bound, and
``FAULT_STATUS`` must show the check's own bit. The DMA reports the error
to the job queue one cycle after the port shows it (Interface, Fault
classes, and Fault manager, Abort). An error response two cycles or one
cycle before the failing report is therefore decided as an abort no later
than the failure, and no class 2 or 3 event may be sent, with
``FAULT_RECOVERED`` and ``RECOVERIES`` at 0. From the report's own cycle on,
the rollback starts before the abort and is given up by it, so exactly one
class 2 or 3 event is sent and ``FAULT_RECOVERED`` and ``RECOVERIES`` read
1. The job behind it must complete bit-exact.

A case names the cycles from the failing report to the error response
(``coincide``), and fails when its run puts them anywhere else, so a change
of timing cannot turn it into a case about something else. The testbench
logs every failing check report (``TB CHECK_FAIL``), and the failing line or
burst was found from the per-beat trace (``+trace_beats``) of the same run
without the error, which takes the same course until the error is taken.
The suffix gives that distance: ``m2`` puts the error two cycles before the
report, ``1`` one cycle after it.

=========================== ============================================ =====================
case                        job and error                                error to report
=========================== ============================================ =====================
``abort_edge_rd_out_*``     ``d = 64``, 64 queries, 256 keys: one K or   -2, -1, 0, 1, 2, 4, 6
                            V read beat
``abort_edge_wr_out_*``     two K/V heads, 128 queries, 96 keys, output  -2, -1, 0, 1, 2, 4
                            rows 64 bytes apart so that each is a burst
                            of its own: the response of one row of head
                            0, which drains while head 1 computes
``abort_edge_rd_score_*``   two K/V heads, 128 queries, 256 keys, reads  -2, -1, 0, 1, 2, 4, 6
                            answered after 60 to 400 cycles and a fixed
                            seed: one K read beat of a later tile
``abort_edge_wr_score_*``   the job of ``abort_edge_wr_out_*`` with a    -2, -1, 0, 1, 2, 4, 6
                            fixed seed: the response of one row of head
                            0
=========================== ============================================ =====================

Score reports fall while the read DMA waits for a free K/V slot, which is
why the score family draws its read latencies from a wide range.

``top_safety_abort_flush.json`` aborts a job while slices of it are still in
the arrays or while a rollback is under way, and then runs fault-free jobs
behind it. The abort flushes the arrays and lets the flush settle, and the
job queue's ``eng_clear`` waits for ``flt_abort_done`` (Architecture, Unit
interfaces, and Fault manager, Abort), so no P row, ``O`` write or
``oa_done`` of the aborted job may reach the next one. Every case therefore
requires the jobs behind the victim to complete bit-exact with no checker
failure, and no fault-collector event may come after the victim has ended
(``quiet_after``). The end is the ``AW`` of the victim's completion record,
or, where an engine reset abandons the victim, the mark that the script
logs once the reset has ended and before it posts the next job
(``repost``).

For the engine resets the reset flow arms the case's injection before the
doorbell, waits for a number of fault-collector events (``events_before``)
and only then writes the reset. ``reset_lag`` bounds the cycles from the
first event to that write, so that the reset meets the recovery the event
started. The flow also reads ``IRQ_STATUS`` with the fault bits the case
expects.

====================================== ==================================================
case                                   victim and fault
====================================== ==================================================
``abort_flush_unc_o_w0``               the job of ``top_safety_uncorr.json`` (``d = 32``,
                                       ``G = 4``, 32 queries, 116 keys), bits 17 and 21
                                       of ``O`` word 0 (target 1, region 2), two
                                       fault-free jobs behind it
``abort_flush_o_*`` (12 cases)         ``d`` of 32, 64 and 128, ``G`` from 1 to 8, one or
                                       two K/V heads, BF16 or FP32 output: two bits of
                                       one codeword of an ``O`` word, at words in
                                       different banks and bit groups, armed with delays
                                       from 0 to 800 cycles, one or two jobs behind it
``abort_flush_rd_out``,                the job of the abort-edge family of the same name:
``abort_flush_rd_score``               an output (unit 7) or score (unit 6) check failure
                                       and ``SLVERR`` on one K read beat 1 to 8 cycles
                                       after the failing report (``coincide``), two jobs
                                       behind it
``abort_flush_wr_out``,                as above with ``SLVERR`` on the response of one
``abort_flush_wr_score``               output row of head 0
``abort_flush_reset_out``,             an output or score check failure, and an engine
``abort_flush_reset_score``            reset written 0 to 16 cycles after its event,
                                       then one job posted at index 0
``abort_flush_desc_out``,              an output or score check failure, and on its
``abort_flush_desc_score``             event bits 0 and 1 of codeword 1 of the job
                                       queue's running descriptor copy flipped, so that
                                       the descriptor error meets the rollback
====================================== ==================================================

An ``O`` case must end with status ``UNCORRECTABLE``, one or two class 7
events, ``FAULT_ECC_ADDR`` naming the word, and no rollback. The output
check that then fails on the garbled word may set
``FAULT_STATUS.OUT_CHECKSUM``, but it sends no class 3 event. The bus-error
cases end with ``READ_ERROR`` or ``WRITE_ERROR``, and the descriptor cases
with ``UNCORRECTABLE``, one class 7 event and
``FAULT_ECC_ADDR = 0x00040001``. Their failing report comes before the
abort, so each of them and each engine-reset case expects one class 2 or 3
event and one recovery in ``FAULT_RECOVERED``.

``top_safety_selftest.json`` rings the doorbell of a one-slice job 0, 13,
30 and 60 cycles after ``SELFTEST.START`` is written, with reads answered
after 20 cycles, so that the queue takes the job while the comparators are
walked. The job must complete bit-exact, and the self-test must end with
``SELFTEST = 0x3F00``, ``SELFTEST_PASS`` and six class 8 events.

``top_safety_walk.json`` puts a real fault next to a comparator's walk while
a job runs. The job's doorbell comes 13 cycles after ``SELFTEST.START``, so
the queue takes it during the sequencer pair's walk. The testbench operation
``wait_selftest UNIT DELAY LIMIT`` waits for cycle ``S + DELAY``, ``S``
being the last ``ls_selftest`` pulse of pair ``UNIT`` (numbered as in
``INJ_CTRL``), and ``pair_inject TARGET UNIT`` then sets the fault manager's
injection flop of that pair's comparator (target 2) or shadow input
(target 4) for one cycle, as ``seq_cmp_at_release`` does. It logs the first
mismatch within 16 cycles but does not require one. Every case expects the
job bit-exact, ``SELFTEST = 0x3F00`` and six class 8 events.

================================== ========================================================
case                               fault and expectation
================================== ========================================================
``walk_seq_shadow_at_N``           sequencer pair shadow at ``S + N`` (137, 141, 145), so
                                   its mismatch falls just after the pair's 140-cycle
                                   window, reads after 20 cycles: one class 4 event and one
                                   recovery
``walk_seq_cmp_at_N``              sequencer pair comparator at ``S + N`` (138, 142, 146),
                                   mismatch in ``S + 140`` to ``S + 148``: the job must
                                   end, with at most one class 4 event
``walk_rdma_shadow_at_N``          read-DMA pair shadow at ``S + N`` (20, 70, 120) of that
                                   pair's walk, a job of 32 queries and 128 keys: exactly
                                   one class 4 event and one recovery
``walk_rdma_cmp_twice_same_fill``  reads answered after 200 cycles, so the job's first fill
                                   is with the read DMA through that pair's walk, then two
                                   comparator injections (target 2, unit 2), at ``S + 150``
                                   and right after the next read request, which the first
                                   recovery issues again: not fatal, two or three class 4
                                   events
``walk_wdma_cmp_twice_after_walk`` W beats held from the doorbell to ``S + 170`` of the
                                   write-DMA pair's walk, two comparator injections (unit
                                   3) at ``S + 150`` and ``S + 170``: not fatal, two or
                                   three class 4 events
================================== ========================================================

A job taken during the self-test makes its first drain only after the
write-DMA pair's walk, so no case can hold a drain open through that walk.
The walk's own mismatches may or may not start a DMA recovery with its
class 4 event during a job, so the last two cases allow a third. They must
not count toward the limit of three recoveries of one transfer.

``top_safety_selftest_job.json`` arms a register injection with delay 0
right after the doorbell of a job that the queue takes during the sequencer
pair's walk, so that the request goes out with the job's first slice. The
``while_job`` step ``["arm", TARGET, UNIT, DELAY]`` programs ``INJ_MASK``,
``INJ_ADDR`` and ``INJ_CTRL`` as an injection case does. The job has
``d = 32``, 32 queries and 4 keys, and reads are answered after 2 cycles
without backpressure. Its first slice then issues in the softmax pair's
walk, and its first score row reaches that pair there. A job of ``d = 48``
with 96 queries and 64 keys issues its first slice only after the
normalizer pair's walk, too late for these cases. A job taken during the
self-test must be protected like any other (Fault manager, Self-test), so
every case expects one class 4 event, one recovery in ``FAULT_RECOVERED``
and in the record, the job bit-exact, ``SELFTEST = 0x3F00``,
``SELFTEST_PASS`` and six class 8 events.

===================================== ========================================================
case                                  injection and doorbell
===================================== ========================================================
``selftest_job_softmax_shadow_at_N``  softmax shadow input (target 4, unit 4), doorbell ``N``
                                      (0, 13, 30) cycles after ``SELFTEST.START``
``selftest_job_softmax_cmp_at_N``     softmax comparator input (target 2, unit 4), doorbell as
                                      above
``selftest_job_seq_shadow_at_13``     sequencer shadow input (target 4, unit 1), doorbell 13
                                      cycles after ``SELFTEST.START``
===================================== ========================================================

``top_safety_shadow.json`` arms a shadow-input injection (target 4) of the
softmax pair (unit 4) and of the normalizer pair (unit 5) at delays of 0,
5, 10, 150 and 300 cycles before two jobs of ``d = 48``, 96 queries and 64
keys. A shadow injection always gives a mismatch (Architecture, Lockstep
pairs), so each case expects one class 4 event and one recovery, counted
in ``FAULT_RECOVERED`` and in the ``RECOVERIES`` of one of the two records.

``top_safety_shadow_norm.json`` arms the same normalizer injection (target
4, unit 5, delay 0) before the doorbell of one job of ``d = 32`` whose first
drained row holds a value that the normalization drops. The flip lands on
row 0 of the drained sub-block, in column ``4g`` of the first word read, and
a shadow injection must give a mismatch whatever the value there. Every case
expects one class 4 event, one recovery and the job bit-exact.

===================================== ========================================================
case                                  job and the flipped element
===================================== ========================================================
``norm_shadow_zero_column``           32 queries and 32 keys, V zero in every column ``4g``
                                      (data ``v_zero_word_first``), so ``O`` is +0 there and
                                      the flipped value, 2^-126, flushes when scaled by
                                      ``recip(l)`` below 1
``norm_shadow_zero_by_mask``          causal offset 1 and V of keys 0 and 1 zero in the
                                      columns ``4g``, so query 0 sees only zero values there
``norm_shadow_zero_single_key``       causal offset 0 and V of key 0 zero in the columns
                                      ``4g``: query 0 sees key 0 alone, ``l = 1``, and the
                                      flipped value reaches the output unscaled
``norm_shadow_masked_row``            causal offset -1, so query 0 is fully masked
``norm_shadow_masked_block``          48 queries and 48 keys, causal offset -20: the first
                                      sub-block is fully masked, so its drain reads no
                                      ``O`` word, and queries 16 to 19 of the next one too
``norm_shadow_nan_row``               element 0 of queries 0 and 16 is NaN, so row 0 of
                                      either sub-block is a NaN row
===================================== ========================================================

``top_safety_shadow_softmax.json`` arms the softmax pair's shadow injection
(target 4, unit 4) on data where a flipped score would leave both copies
equal. With ``Q`` all +0 every score is zero, the scores of a row that sees
no key are replaced as masked, and a bias of -inf masks the scores it
covers. The
shadow's flip goes into the first P element of its next P row, on its side
of the comparator, and is held across a flush of the pair (Architecture,
Lockstep pairs), so every injection must still give exactly one class 4
event and one recovery, and every written beat must equal the model's
(``every_write_exact``). A job can set a whole tensor, or rows
``[first, end)`` and columns ``[first, end)`` of every head, to one value
(``fills``), which these cases use for the zero ``Q`` and the bias block.

==================================== =========================================================
case                                 job and injection
==================================== =========================================================
``softmax_shadow_zero_q_at_N``       ``d = 32``, 16 queries and 16 keys, ``Q`` all +0, delay
                                     ``N`` (0, 40)
``softmax_shadow_zero_q_d64_at_N``   as above with ``d = 64``, 64 queries and 64 keys
``softmax_shadow_masked_rows_at_N``  ``d = 32``, 16 queries and 16 keys, causal offset -8, so
                                     that rows 0 to 7 see no key, delay ``N`` (0, 40)
``softmax_shadow_bias_masked_block`` ``d = 32``, 16 queries and 32 keys, a shared bias of -inf
                                     over the first key tile
``softmax_shadow_in_rollback``       ``d = 32``, 32 queries and 64 keys, ``Q`` all +0: a score
                                     check failure, and the shadow injection armed on its
                                     event, so that it lands during the rollback
``softmax_shadow_across_flush``      as above, with the shadow injection armed as soon as the
                                     score check's request has been sent, just ahead of the
                                     rollback's flush
``softmax_shadow_between_jobs``      two jobs of ``d = 32``, 16 queries and 16 keys, the
                                     second with ``Q`` all +0 and its first K/V tile read
                                     after 1,000 cycles: armed once the first job has
                                     completed (``after_jobs``)
``softmax_shadow_held_to_next_job``  the same two jobs, armed before the doorbell with a delay
                                     of 1,000 cycles, so that the request comes between the
                                     jobs and the flip waits for the second job's first P
                                     row
``softmax_shadow_two_far_apart``     ``d = 64``, 16 queries and 256 keys, ``Q`` all +0: two
                                     injections, the second armed on the first one's event
                                     with a delay of 400 cycles
==================================== =========================================================

The two rollback cases expect class 2, 4 and 6 events, two recoveries and
one refetch (the second rollback refetches the head slot, Fault manager,
Escalation). The two cases of two jobs count the event and the recovery in
the second job's record, and ``softmax_shadow_two_far_apart`` expects two
class 4 events and two recoveries.

``top_safety_rdfatal.json`` arms read-DMA comparator injections (target 2,
unit 2) again as soon as each request has been sent
(``inject_until_fatal``), until the read DMA ends the job fatal. The job has
``d = 128``, 128 queries and 512 keys, reads return after 40 cycles and the
K and V rows of key tile 6 after 200. ``rdma_cmp_fatal_from_tile6`` starts
the injections at the first read request of tile 6 (``wait_ar_in``). The
request that made the unit fatal must send no class 2 to 5 event, and
``FAULT_RECOVERED`` and ``RECOVERIES`` must equal the class 4 events before
it. ``FAULT_CAUSE`` must name class 10 from unit 2.

Third state copy cases
~~~~~~~~~~~~~~~~~~~~~~

The cases of ``top_safety_copy3.json`` put a fault where the third copy of
each sub-block's state lets a slice run ahead of its predecessor's commit
(Architecture, Commit and rollback). Each runs the same job twice on the
default build, the second time with the fault, and must end bit-exact with
every written beat compared, with ``RECOVERIES`` 1, at most 1,200 lost
cycles (the second job's ``CYCLES`` less the first's) and a re-run that
spans at most two key tiles.

The re-run is measured from the slice log (``+slice_log``), which prints
every slice issue on ``slc``, every commit, flush and job start. A slice
runs again when its sub-block, rows and tile were issued before in the same
job. The slices that run again after one fault are issued one after another,
and their tiles, numbered in the order the job first issued them, must lie
within two consecutive key tiles. A case asks for this check with
``"tiles": {"max": 2}`` in its safety entry, and ``runs`` gives how many
recoveries must re-run slices. The check needs a victim job with one K/V
head, because it tells slices apart by rows and keys.

Two testbench operations place the faults:

``overlap_at KIND WHICH SUB LIMIT`` keeps the uncommitted slices in issue
order (commits are in order, a flush empties the list) and waits for a
slice issue behind an uncommitted slice. With ``WHICH`` 0 that is the
newest uncommitted slice of the issuing slice's own sub-block (``SUB``, or
any with 8), so ``(t-1, s)`` once ``(t, s)`` has issued. With ``WHICH`` 1 it
is the newest uncommitted slice of all when the issue starts the next tile
of the block, which is the last slice of the tile before. The fault is
deposited into the fault manager's injection flops, as a register injection
would make it:

====== ============================================ =============================
KIND   fault                                        report required
====== ============================================ =============================
0      softmax pair comparator flip, in the cycle   pair mismatch within 16
       of the issue                                 cycles
1      sequencer pair comparator flip, in the       pair mismatch within 3 cycles
       cycle of the issue
2      ``inj_chk_out`` in the cycle of the issue,   first failing ``oa_done``
       while the older slice has not reported       names the older slice
       ``oa_done``
3      ``inj_chk_score`` once the slice before the  first failing ``sa_chk``
       older one has reported its score check and   names the older slice
       the older one has not
====== ============================================ =============================

``arm_copy SUB REGION MASK LIMIT`` programs a scratchpad injection into the
copy that the next slice of sub-block ``SUB`` will write. Slice ``(t, s)``
writes the copy that ``(t-2, s)`` read, so once ``(t-1, s)`` has issued
behind a slice that read state, the operation arms ``INJ_ADDR`` for that
bank: the sub-block's first ``O`` word in ECC bank 0 (region 2), or the
``{l, m}`` word of its row 0 (region 3). The mask (hex 11) flips two bits
of one codeword. The slice behind then reads a double-bit error from a
working copy.

The cases were run with ``run_top.py --suite safety 'c3_*'`` (``make
top-safety`` runs them with the rest) on two trees: the design before the
third state copy (commit ``81b9a5f``) and a first build of the third
state copy, which is not on this tree, with these cases and the two
checker corrections below merged. Lost cycles and the re-run are
those of the second run of each case:

.. list-table::
   :header-rows: 1
   :widths: 24 34 21 21

   * - case
     - fault
     - before the third copy
     - third copy
   * - ``c3_softmax_prev_one_sub``
     - ``d = 64``, one sub-block, 256 keys; softmax pair comparator flip at
       the issue of ``(t, 0)`` with ``(t-1, 0)`` uncommitted
     - fail: no such issue
     - pass: 1 slice re-run in 1 key tile, no cycle lost
   * - ``c3_softmax_prev_two_subs``
     - as above with two sub-blocks (32 queries)
     - fail: no such issue
     - pass: 2 slices in 2 key tiles, 228 cycles
   * - ``c3_score_tile_last``
     - ``d = 64``, eight sub-blocks, 256 keys; score check failure of a
       tile's last slice after the next tile's first slice has issued
     - fail: an earlier timing failed the slice before it (8 slices in 2
       key tiles, 179 cycles)
     - pass: 10 slices in 2 key tiles, 158 cycles
   * - ``c3_o_working_double``, ``c3_rs_working_double``
     - eight sub-blocks; a two-bit error in the ``O`` copy or the row-state
       copy that ``(t, 3)`` writes
     - fail: UNCORRECTABLE
     - fail: UNCORRECTABLE, because the read came 88 cycles after the
       writer's commit
   * - ``c3_out_check_prev``
     - one sub-block; output check failure of ``(t-1, 0)`` after ``(t, 0)``
       has issued
     - fail: no such issue
     - fail: no such issue
   * - ``c3_seq_prev``
     - eight sub-blocks; sequencer pair comparator flip at the issue of
       ``(t, s)`` with ``(t-1, s)`` uncommitted
     - fail: no such issue
     - fail: bit-exact and 274 cycles, but 10 slices over 3 key tiles
   * - ``c3_drain_bank0`` to ``2``
     - ``d = 64``, 128 queries (two blocks), 128 keys; score check failure
       in tile 1, 2 or 3 of the second block while the first drains
     - tiles 1 and 2 pass (7 and 8 slices in 2 key tiles, 217 and 177
       cycles); tile 3 not run
     - tile 1 fails its landing (the event at cycle 7,428 comes before the
       first output beat); tiles 2 and 3 pass (10 slices in 2 key tiles,
       163 and 154 cycles)

On that build the data condition holds ``(t, s)`` until ``(t-1,
s)`` has reported ``oa_done``, which carries its output check, so
``c3_out_check_prev`` cannot find its fault point there. With that condition
the reader of a copy also reads it after the writer's commit in these jobs,
so ``c3_*_working_double`` reach the committed-state end (UNCORRECTABLE), as
the Fault manager section prescribes for committed words, and no top-level
case reaches a working-copy double-bit error. In ``c3_seq_prev`` the flip
came two cycles after the commit of the last slice of tile 3, on the issue
of tile 5's first slice. The reload restarted at that slice, whose commit
had not yet reached the commit record, so the re-run spanned tiles 3 to 5.

Bit flips
~~~~~~~~~

The ``inject`` suite (``top_inject.json`` and ``top_inject_flips.json``)
flips a flop inside the engine with a SystemVerilog ``force``.
``dv/tb/gen_flip_list.py`` reads the design's hierarchy from Verilator's
JSON dump and writes ``dv/tb/tb_flip_list.svh`` with the chosen flops, each
under a label that the cases use (``flip_flop``). A chosen variable that is
an unpacked array (an operand register set, a P buffer, the tile-sum
accumulators, the read trackers) is flipped one element at a time: the
case names the element with ``+flip_element``, counted row-major from 0,
so ``sa_kreg[1][5]`` of a ``[0:1][0:15]`` array is element 21. A flop
declared inside a generate block is named with the block's path. The list
is regenerated whenever the hierarchy changes, and the generator fails
when a chosen flop is missing. The flip is made just after a clock edge
and released just before the next, so the next edge samples the flipped
value and the flop then updates as usual, which is a single-event upset.

A hold (``+flip_hold``) keeps one bit at ``+flip_value`` for a number of
cycles, to model a stuck node where one flip is too short, such as a
comparator's group flop through a walk step. It is built from the same
one-cycle forces: in each cycle of the hold in which the flop holds the
other value, the testbench flips that bit for the cycle, so the other bits
and the next edge behave as the design makes them. A hold that never meets
the other value has changed nothing, and the run fails. With
``+flip_selftest`` the delay counts from a pair's ``ls_selftest`` pulse, so
such a case needs no job.

A flip that must meet one particular transfer waits for it instead of
counting cycles (``+flip_when``). After the arming by slices or read beats,
the testbench waits for the next scratchpad read granted on the named port
and buffer, or for the next V unit in the third level of the tile-sum tree,
and flips that many cycles later (``+flip_when_lag``). A read granted in
cycle ``G`` sits in its bank's word register in cycle ``G + 2``, so the
bank-word cases flip with a lag of 2, and the testbench fails the run when
the register then holds no read. The flip stays a one-cycle force of the
flop, so such a case still tests one upset, only placed where it matters.
The softmax cases wait for the stage valid of the stage that holds
``m_new`` (stage 9 with the bias hardware, Softmax unit page), because the
register can take a new value while that stage holds no row, and a flip
there changes nothing.

The cases of ``top_inject_holes.json`` use further triggers, each a
condition the testbench sees in the flip cycle:

=============== ===================================================================
``flip_when``   the flip falls in a cycle in which
=============== ===================================================================
``r_last``      the data branch's R skid presents the last beat of a burst whose
                request lies in the ``flip_burst`` window (a tensor, or
                ``descriptor`` for the descriptor ring)
``commit``      the main sequencer copy commits a slice (``cmt_valid``)
``bias_read``   a K-port read of a bias pair is granted
``o_write``     the output array writes an ``O`` word (``o_wr_en``)
``ca_write``    the output check writes a ``{A, C}`` row (``ca_wr_en``)
``fill_wait``   the sequencer pair offers a fill request that is not taken
``drain_wait``  the sequencer pair offers a drain command that is not taken
``drain_full``  the same, with the drain release queue full behind it
=============== ===================================================================

A flip into a register of a queue (an R skid, for example) breaks the
content rule of that queue's bound checker until the entry leaves, which
is the upset itself. Such a case sets ``+flip_quiet``, and every assertion
is then off for that many cycles from the flip. Verilator ignores the
scope list of ``$assertoff`` and turns every assertion off, so the window
covers all checkers and is kept short.

A flattened flip build did not finish within 50 minutes on the loaded
machine of this round. ``make top-inject-hier`` runs the same cases on a flip build that
keeps the hierarchical blocks of the CI build (the PEs, the FP32 multiplier
and the output row sum), with the bound checkers and the perf probe, and
compiles its C++ without optimization. On this tree it took 558 s to build
with ``RZF_BUILD_JOBS=2`` on a machine loaded about three times over, and a
flip case then took 48 to 377 s of simulation. A force cannot reach into a
hierarchical block, so the two chosen flops inside PEs (``score_acc`` and
``out_acc``) are taken out of that build's flip list, and a case that flips
one of them fails there. These are ``flip_score_acc_exp``,
``flip_score_acc_low``, ``flip_out_acc_exp``, ``flip_out_acc_low`` and
``flip_long_late_acc``, which need the flattened build. The
driver is ``campaign.py --cases``, which builds the case with the host flows
of ``run_top.py`` and checks it in exactly the same way.

On this tree ``make top-inject-hier INJECT_CASES='flip_* rdma_pair_stuck_fatal'``
ran 33 cases, and 20 passed as they stood. The five PE cases above failed
because their flop lies in a block, so they are unconfirmed on this tree.
``flip_softmax_shadow`` and ``flip_bias_write_addr`` missed the state they
aim at with the fixed cycles they used, and now wait for their events (see
the tables below). Both then passed on a second build, and so did
``flip_softmax_main`` with the same trigger. The three R skid cases
(``flip_rdma_r_data``, ``flip_rdma_r_sum_data`` and ``flip_rdma_r_sum_id``)
stopped at the skid's bound checker in the flip cycle. With a 32-cycle
``+flip_quiet`` window each gave one ``rd_par_err`` a cycle after the flip,
one class 6 event, and a bit-exact job. The two sequencer-pair cases of
``top_inject_seqout.json`` stopped at the bound checker of the release
queues, which kept a queue blocked after a mismatch until the next
``job_start`` or ``eng_clear``. The pair now reloads instead, and the
checker clears its block at the end of the fourth cycle after
``flt_reload``, as the pair does (Sequencer pair page, Reload). With it both
cases pass, and so do ``ls_seq_cmp_bank_release`` on the same build and the
``seq_pair`` and ``seq_pair_single`` unit tests.
``rdma_pair_stuck_fatal`` had no host flow with faults expected, so the
testbench took its events for false alarms. In the injection flow it fails
(below).

Each case runs a job of 64 queries and 256 keys at ``d = 64``. It passes
when the flip is caught with one event of the expected class and the job
finishes bit-exact, or when it is not caught and the outputs are unchanged
(for the low accumulator bits, within the ``2^-8`` bound). A case marked
live must also show an effect, either an event or a changed output, so
that a flip into an idle cycle cannot pass. Every other outcome is
reported as a miss with the flop's name. The flip cycles of the live cases
were chosen on the top level without the safety layer, where those flips
change the outputs; they must be checked again whenever the pipeline
timing changes.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - case
     - flop, bit and cycle after the doorbell
     - status
   * - ``flip_score_acc_exp``, ``flip_score_acc_low``
     - score PE (row 3, key 5) accumulator, bits 29 and 2, cycle 900
     - pass, but the flips change nothing: no cycle between 600 and 3,000
       was found at which this flop reaches the outputs
   * - ``flip_out_acc_exp`` (live)
     - output PE (row 2, column 7) accumulator, bit 30, cycle 2,300
     - fail without the safety layer: two output bytes change; pass on the
       full build of this tree
   * - ``flip_out_acc_low``
     - the same flop, bit 1, cycle 900
     - pass (no change)
   * - ``flip_softmax_main`` (live)
     - softmax row maximum, main copy (``sm_m_new_s6``), bit 30, in the
       first cycle after cycle 1,100 in which its stage holds a row
       (``+flip_when=sm_row``)
     - fail without the safety layer: 132 output bytes change; pass
       (``make top-inject-hier``), flip in cycle 1,142 and one lockstep
       event (class 4) 30 cycles later
   * - ``flip_softmax_shadow`` (live)
     - the same in the shadow copy
     - pass (``make top-inject-hier``), flip in cycle 1,160 and one
       lockstep event 28 cycles later. At the fixed cycle used before
       (1,142), the shadow's stage held no row on this tree, and the flip
       changed nothing
   * - ``flip_tile_sum`` (live)
     - copy A of the V tile-sum tree, third level (``s3_sum``), bit 27,
       in the first cycle after 600 read beats in which a V unit is in
       that level (``+flip_when=v_tree_s3``), so that the next adder
       level reads the flipped sum. The register takes new values on K
       units too, when nothing reads it, so a trigger on a change alone
       can meet a K unit
     - one tile-sum refetch (class 6), landing ``tile_sum``; pass
       (``make top-inject-hier``), flip in cycle 2,070 and the refetch
       85 cycles later

The cases of ``top_inject_flips.json`` name the events they expect, per
class, together with ``FAULT_RECOVERED`` and ``FAULT_REFETCHED``, and are
held to them instead of to one event. They also check where the flip
landed. With ``+if_log`` the testbench logs every transfer on the unit
interfaces of the Architecture chapter (slices, tile commands, score and P
rows, check reports, DMA writes, Q and K reads, fills, refetches and
uncorrectable reports) with its cycle. A transfer logged in cycle ``F`` is
made with the value that a flip printed with ``cycle=F`` holds, so a
register read in stage 1 at the flip was requested in cycle ``F - 1``.
Each case checks one of these landings:

================ =============================================================
landing          what the logs must show
================ =============================================================
``k_operand``    the last slice before the flip and a slice after it use the
                 flipped operand set for the same key tile
``q_operand``    a Q read granted in the eight cycles before the flip
``output_busy``  a P row taken in the 48 cycles before the flip and an
                 ``oa_done`` in the 96 cycles after it
``tile_sum``     a K or V burst of the job part-received at the flip (its
                 ``AR`` before, its last beat after), and a tile-sum refetch
                 after it
``k_write``      a DMA write of a K pair to a slot in the flip cycle
``q_read``       a Q read granted in cycle ``F - 1``, and an uncorrectable
                 Q report within eight cycles
``bias_write``   a DMA write of a bias pair (pairs 128 to 191) in the flip
                 cycle
``bias_burst``   a bias burst on the flipped tracker's ID part-received at
                 the flip, and a tracker parity error after it
``bank_q_read``  a read of buffer 0 (Q), slot 0 (K or V) or O bank 0 granted
and the others   on that port in cycle ``F - 2``, so that the flipped word
                 register holds it
================ =============================================================

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - case
     - flip and job
     - expected, and status
   * - ``flip_k_operand``
     - score K operand set 1, key 5 (``sa_kreg[1][5]``), exponent bit 6 of
       element 5, two cycles after the 22nd slice issue
     - one score check failure (class 2), one rollback; pass
   * - ``flip_q_operand``
     - Q operand of PE row 3 on its way from the scratchpad
       (``sa_feed_q[3]``), bit 29, five cycles after the eighth slice issue
     - one score check failure from the Q parity, one rollback; pass
   * - ``flip_p_buffer``, ``flip_alpha``
     - P buffer 1 row 3 (``oa_pb_data``, bit 20 of P value 0, and
       ``oa_pb_alpha``, bit 23), 41 cycles after the eighth slice issue,
       while the buffer holds slice 4's P rows
     - one output check failure from the P parity (class 3), one rollback;
       pass
   * - ``flip_p_operand``
     - P operand register of PE row 3 (``oa_drv_p_r[3][0]``), bit 20, 88
       cycles after the eighth slice issue
     - one output check failure, one rollback; pass
   * - ``flip_tile_ksum``, ``flip_tile_vsum``
     - copy A of the tile sums, set 0: ``ksum`` column 5 after 12 read
       beats, during the K burst of tile 0, and ``vsum`` key 5 after 200
       read beats, during its V burst; bit 27
     - one tile-sum refetch (class 6, ``FAULT_REFETCHED`` 1), no rollback;
       pass
   * - ``flip_fp8_k_data``
     - E4M3 job; the read DMA's write register (``dw_data``, after the data
       branch's converter), exponent bit 6 of element 3, in the cycle it
       writes a K pair
     - two or three score check failures, then the refetch of the slot
       (class 6) and a passing re-run; pass with two failures and one
       refetch
   * - ``flip_q_address``
     - the scratchpad's stage-1 Q read address (``q_addr_s1``), bit 0, one
       cycle after a Q read of buffer 0
     - an uncorrectable Q word and a refetch (class 6, one rollback); pass
   * - ``flip_bias_write_addr``
     - job with a bias plane; the read DMA's write-register address
       (``dw_addr``), bit 0, in the cycle in which it writes bias pair
       145 of a slot (``+flip_when=kv_pair_write``, unit 145)
     - the misplaced pair reads back as uncorrectable and is refetched;
       pass (``make top-inject-hier``), flip in cycle 573 and the refetch
       event in cycle 1,281. The fixed delay used before (518 cycles from
       the doorbell) met no bias write on this tree
   * - ``flip_bias_row_dest``
     - job with a bias plane; the row word address of the read tracker of
       ID 4 (``tk_dest_row[4]``), bit 3, just after the first beat of a
       bias burst on ID 4 (``+flip_burst_id=4``, with the bias plane's
       address window), so that the rest of the burst is steered by the
       flipped row
     - one tracker parity error, the fill fetched again (class 6,
       ``FAULT_REFETCHED`` 1), no rollback; pass (``make
       top-inject-hier``), parity error one cycle after the flip
   * - ``flip_bias_read_addr``
     - job with a bias plane; the RAM address of the even bank of the
       slot (data and check RAM), bit 0, in cycle 0 of the fifth bias pair
       read on the K port, so that the bank reads the neighbouring bias
       pair while the read port's pipeline keeps the place it asked for.
       No flop lies between the K port and the RAM address, and a force on
       that inlined input port does not take in the Verilator build, so the
       testbench deposits the words of the flipped address into the data
       and check RAM models' read registers in cycle 1, which is what the
       bank reads with the address flipped
     - the address-qualified check bits make the word uncorrectable (tag
       bit 1 differs), and the read is refetched or its slice fails its
       check and re-runs (class 6 or 2, at most one of each), bit-exact at
       the end; pass (``make top-inject-hier``) with an uncorrectable K/V
       report three cycles after the read and one refetch
   * - ``flip_q_bank_word``
     - the word register of Q buffer 0 bank 0 after its decoder
       (``g_ecc[0].u_bank.bank_rdata_s2``), bit 210, two cycles after a Q
       read of buffer 0 granted after the eighth slice issue (landing
       ``bank_q_read``)
     - the Q read parity, formed from the decoder's output, catches it at
       the score check (class 2), one rollback; pass (``make
       top-inject-hier``)
   * - ``flip_k_bank_word``, ``flip_v_bank_word``
     - the word register of K/V slot 0 bank 0, bit 14, two cycles after a
       K read, or a V read, of slot 0 (landings ``bank_k_read`` and
       ``bank_v_read``)
     - a score check failure (class 2) for K and an output check failure
       (class 3) for V, one rollback each; pass (``make top-inject-hier``)
   * - ``flip_o_bank_word``
     - the word register of O bank 0, ECC bank 0, bit 30, two cycles after
       the output array's read of O bank 0 (landing ``bank_o_read``)
     - an output check failure (class 3), one rollback; pass (``make
       top-inject-hier``)
   * - ``flip_o_read_drain`` (``top_inject_drain.json``)
     - 16 queries and 64 keys; the same register, bit 30, two cycles after
       the first normalizer read of O bank 0 after the fourth slice issue,
       which is pass 0 of the block's drain
     - the drain check fails and the normalizer pair drains again (class
       3, ``RECOVERIES`` 0), bit-exact; pass (``make top-inject-hier``)

The cases of ``top_inject_seqout.json`` flip a register of the sequencer
pair's main copy in the cycle in which it takes a new value, so that the
flip lands on a fill request or drain command that the main copy is handing
to its release queue (Sequencer pair, Release queues). Each must end with
one lockstep event (class 4), one recovery (a reload or a restart), every
output byte written equal to the model, and no byte written outside the
output:

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - case
     - flop, bit and cycle
     - expected
   * - ``flip_seq_drain_row_pos``
     - job of 256 queries and 16 keys at ``d = 32``; the main sequencer's
       ``drn_row_pos``, bit 20, at its first new value after the fourth
       slice, which would move the drain a million rows past the output
     - the drain is dropped in the release queue, one class 4 event, one
       recovery, bit-exact
   * - ``flip_seq_fill_buf``
     - job of 16 queries and 256 keys at ``d = 64``; the main sequencer's
       ``fill_buf``, bit 0, at its first new value after the fourth slice,
       which would fetch into the neighbouring buffer
     - the fill is dropped in the release queue, one class 4 event, one
       recovery, bit-exact

Both pass on this tree (``make top-inject-hier``). The drain flip falls in
cycle 1,046 and its lockstep event in cycle 1,051, and the fill flip in
cycle 1,659 with its event in cycle 1,664. The release queues themselves
are covered by the ``seq_pair`` unit test, whose comparator flips at a fill
and at a drain drop the command, and by ``rzf_ls_release_chk`` in the
top-level cases.

The cases of ``top_inject_release.json`` upset an entry of the release
queues themselves. The entries (``rel_entry`` of ``u_fill_release`` and
``u_drn_release``) are not among the chosen flops of the flip list, so the
testbench inverts one bit of the head entry, ``rel_entry[0]``, by a deposit
(``rel_flip``). It does so in the first cycle after the trigger in which
the head waits for its verdict (the queue holds a command and offers none)
or waits for the consumer (offered with the consumer's ready low). From the
flip on nothing may be offered until the pair's mismatch, which must come
within 16 cycles, and the recovery that follows must be a reload for a fill
and a restart for a drain (Sequencer pair, Release queues). Each case also
needs one class 4 event, one recovery and every written beat exact, and the
bound checkers stay on throughout:

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - case
     - job, queue, bit and trigger
     - result
   * - ``flip_seq_release_fill_verdict``
     - 16 queries and 256 keys at ``d = 64``; fill queue, bit 0, after the
       fourth slice, head waiting for its verdict
     - pass: flip in cycle 1,528 with one command held, mismatch four
       cycles later, event in 1,533 and ``flt_reload`` in 1,551
   * - ``flip_seq_release_fill_ready``
     - the same job; fill queue, bit 41, after the fourth slice, head
       offered with ``fill_ready`` low
     - fails: the read DMA took every fill in the first cycle it was
       offered, so the trigger was not met within 20,000 cycles
   * - ``flip_seq_release_drain_verdict``
     - 256 queries and 128 keys at ``d = 64``; drain queue, bit 0, after
       eight write beats, head waiting for its verdict
     - pass: flip in cycle 4,207, mismatch four cycles later, event in
       4,212 and ``flt_restart`` in 4,214
   * - ``flip_seq_release_drain_ready``
     - 256 queries and 16 keys at ``d = 128``; drain queue, bit 23, after
       the fourth slice, head offered with ``drn_ready`` low
     - pass: flip in cycle 2,326, mismatch in the next cycle, event in
       2,328 and ``flt_restart`` in 3,098

These results are the same, cycle for cycle, on the default build
(``run_top.py --suite inject``) and on the hierarchical flip build
(``make top-inject-hier``). For ``flip_seq_release_fill_ready`` the same job was also run with the
memory's ``AR`` ready at 3%, with a read latency of 3,000 cycles and with
the trigger armed at the doorbell, and a job of 256 queries and 64 keys
with ``AR`` ready at 3%. The fill port never waited in any of them.

``rdma_pair_stuck_fatal`` (``top_inject_rdma.json``) holds the read DMA's
``ls_inject_shadow`` high from cycle 200 after the doorbell and expects 3 to
12 class 4 events, then FATAL with class 10 from unit 2 in ``FAULT_CAUSE``.
On this tree the first three mismatches come in cycles 294, 318 and 342,
the fatal indication in cycle 342 and a class 15 event in cycle 343. The
class 4 events then go on every 24 cycles (2,927 by the watchdog at cycle
70,536), no slice is issued and no completion record is written, so the
``RING_HEAD`` poll times out. The stuck input is a force on a port of the
read DMA, which Verilator may inline, so part of this behaviour can come
from the force reaching only some of that port's loads. The case is listed
as failing.

Hole cases
~~~~~~~~~~

``top_inject_holes.json`` holds one flip case for each place where
reasoning about the design found a single upset that may escape or stall
the recovery. Each case expects what the Faults and safety rules ask for
every flip, a caught flip recovered bit-exact or an unchanged output, so a
case fails where the hole is real. The picks are at the end of the flip
list (``spad_k_slot``, ``score_bias_pair``, ``out_o_write_addr`` and the
others), so the indices of the older cases are unchanged. The cases ran
with ``make top-inject-hier INJECT_CASES='flip_hole_*'`` on this tree
(build 315 s with ``RZF_BUILD_JOBS=2``, cases 15 to 740 s each):

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - case
     - flip
     - outcome
   * - ``flip_hole_r_last_k``
     - R skid (data branch) bit 512, the last bit, on a K burst's last beat
     - ``rd_par_err`` and a class 6 event, then no progress until the
       testbench watchdog at 40,144 cycles: hole confirmed
   * - ``flip_hole_r_last_descriptor``
     - the same on the descriptor burst's last beat
     - ``rd_par_err`` and a class 6 event, then no slice and no write until
       the testbench watchdog: hole confirmed, the descriptor is not read
       again
   * - ``flip_hole_r_id_descriptor``
     - R skid bit 515 (ID bit 0) on the descriptor's last beat
     - ``rd_par_err``, a class 6 event, job bit-exact in 4,039 cycles: no
       hole for this bit
   * - ``flip_hole_r_id_k``
     - R skid bit 515 on a K burst's last beat
     - the wrong burst ends (the read DMA's checker flags a fill done on a
       busy ID), then no progress until the testbench watchdog: hole
       confirmed
   * - ``flip_hole_guard_window``
     - ``o_wr_en`` two cycles after a commit of the main sequencer copy
     - a class 3 event and a bit-exact job: the guard does not refuse the
       write, but the output check catches it
   * - ``flip_hole_k_slot``, ``flip_hole_v_slot``
     - ``k_slot_s2`` or ``v_slot_s2`` bit 0 in cycle 2 of a slot 0 read
     - a class 2 (K) or class 3 (V) event and a bit-exact job: the slice
       checks catch a word read from the wrong slot, no hole
   * - ``flip_hole_bias_pair``
     - ``sa_br_pair`` bit 0 in the cycle of a granted bias read
     - no event, status OK, 156 output bytes wrong: hole confirmed
   * - ``flip_hole_o_write_addr``, ``flip_hole_o_write_en``
     - ``o_wr_addr`` bit 0 or ``o_wr_en`` during an O write
     - a class 3 event and a bit-exact job each, no hole
   * - ``flip_hole_ca_write_row``
     - ``ca_wr_row`` bit 0 during a CA write
     - two class 7 (uncorrectable) and two class 3 events from cycle
       1,506 on, then no completion until the testbench watchdog: hole
       confirmed
   * - ``flip_hole_fill_release_count``, ``flip_hole_drain_release_count``,
       ``flip_hole_drain_release_due``
     - ``rel_count`` or ``rel_due`` bit 0 in the cycle after it changed
     - a class 4 event (control parity) and a bit-exact job, no hole
   * - ``flip_hole_fill_release_passed``
     - ``rel_passed`` of the fill queue
     - the flop never changed after the fourth slice, so no flip was made
   * - ``flip_hole_drain_wait_seen``, ``flip_hole_record_drain_wait``
     - ``drn_wait_seen`` or ``rec_drn_wait`` bit 0, 200 cycles after the
       fourth slice
     - no event and a bit-exact job: a set flag only lowers ``seq_rld_ok``
       until it clears, no hole at this cycle
   * - ``flip_hole_drain_full_queue``
     - ``drn_head`` of the main copy while a drain waits in a full release
       queue
     - the queue was never full behind a waiting drain (write channels
       ready 5% of the time), so no flip was made

The first run waited in the release-queue cases for a fill or drain
offered and not taken, which never happened, and stopped five cases at a
bound checker within the 32-cycle or no quiet window. The cases now flip
the release-queue flops when they change and the drain-wait flags after a
fixed delay, and the R skid and write cases keep assertions off for the
rest of the job (``+flip_quiet`` of 40,000 cycles), so that the job's
outcome shows. The table gives the second run for those cases.
``flip_hole_guard_window`` failed there only because it asked for the
guard's class 4 event. It now accepts any class of a caught fault, as the
others do, and has not been run again. Every failing case is in the
known-failure list.

Self-test flip cases
~~~~~~~~~~~~~~~~~~~~

``top_inject_selftest.json`` disturbs group flop 1 of the first level
(``cmp_group_s1``) of one pair's comparator during that pair's walk, with
``+flip_selftest`` and ``+flip_hold``. Every case expects the self-test to
end with ``SELFTEST_FAIL``, the pair's FAIL bit and every other comparator
in PASS, five class 8 events and none from that pair (each pair's event
must fall 140 to 159 cycles after its pulse when it passes), no class 4
event and no recovery. The read DMA's two planner comparators have cases of
their own. Assertions are off for the hold (``+flip_quiet``), because the
comparator's bound checker relates ``ls_mismatch`` to the compared vectors,
not to a forced group flop. The plain cases run the self-test on an idle
engine and then a clean job. The ``_job`` cases ring the doorbell of one
job of ``d = 32`` 0 to 30 cycles after ``SELFTEST.START`` (16 queries and
keys for the sequencer and read-DMA pairs, 64 for the others), which must
end bit-exact.

================================== ===================================================
cases                              disturbance
================================== ===================================================
``flip_selftest_PAIR``,            group 1 held at 0 in cycles ``S + 66`` to ``S + 68``.
``flip_selftest_PAIR_job``         Step 65 (bit 0 of group 1 alone) is made in cycle
                                   ``S + 66``, so its group flop reads 0 in ``S + 67``
                                   and the walk fails
``flip_selftest_PAIR_stuck0``      group 1 held at 0 from ``S + 2`` to ``S + 131``, a
                                   group flop stuck at 0 through the whole walk
``flip_selftest_PAIR_high``,       group 1 held at 1 from ``S + 67`` to ``S + 135``, so
``flip_selftest_PAIR_high_job``    the comparator's output stays high from ``S + 3``
                                   through its report window, which the fault manager
                                   must see (Architecture, Lockstep pairs)
================================== ===================================================

``PAIR`` is ``seq``, ``rdma_kv``, ``rdma_q``, ``wdma``, ``softmax`` or
``norm`` for the idle cases, and ``seq``, ``rdma`` (the K/V planner),
``wdma``, ``softmax`` or ``norm`` for the job cases (``_stuck0`` has idle
cases only). The sequencer and softmax pairs serve as controls.

On this tree ``make top-inject-hier INJECT_CASES='flip_selftest_*'`` built
in 233 s, and a case took 5 to 43 s. Every held-at-0 and ``_stuck0`` case
passes, and the log of a held-at-0 case shows the hold changing the flop in
``S + 67`` alone. Of the held-at-1 cases, those of the sequencer and softmax
pairs pass. The read-DMA (both comparators), write-DMA and normalizer cases
fail, idle and with a job, with ``SELFTEST = 0x3F00``, ``SELFTEST_PASS``
and the pair's class 8 event 150 cycles after its pulse, because the pair
passes no mismatch to the fault manager in ``S + 133`` to ``S + 139``. The
jobs end bit-exact. These cases are not part of ``make test``.

Fault-injection campaign
~~~~~~~~~~~~~~~~~~~~~~~~

The campaign (``make top-campaign``, alias ``make inject``) measures the
safety layer against random single-event upsets instead of chosen ones. Each run
is one short job with one flip, and its outcome is compared with the same
job run without a fault on the same build. Every draw comes from one seed,
so a campaign can be repeated run for run.

Flop flips are drawn uniformly over every stored bit that synthesizes to a
flop in the full build (``RZF_HAS_FP8 = 1``, ``RZF_HAS_BIAS = 1``,
``RZF_HAS_SAFETY = 1``). The list comes from the flip list generator
(``gen_flip_list.py --all``), which takes every variable that a module
writes with a non-blocking assignment, whole, through a bit or part select
or through an element select, together with its width. A flop declared
inside a generate block is named through that block
(``u_norm.g_pair.stage_nw``). An unpacked array is listed element by
element (``u_score.u_kregs.sa_kreg[1][5]``), so the operand registers, the
score and P buffers, the row-state file, the FIFOs and the small RAM models
under 4,097 bits are all in the population. The only arrays left out are
those of the RAM model (``rzf_sram_1p_model``) over 4,096 bits, which the
RAM wrapper places as macros: the 40 data and 40 check RAMs of the
scratchpad banks and the four data and two mask RAMs of the write DMA's
buffer, which is the macro count of ``make synth`` (44
``fakeram7_256x256`` and 42 ``fakeram7_256x32``). The scratchpad RAMs get
their own flips through the injection registers, below.

On this tree the list holds 1,014,206 bits in 38,073 flops and array
elements (291,709 bits in 24,617 plain flops and 722,497 in 13,456 array
elements), as written by ``make top-campaign-ci`` into
``$(BUILD)/campaign_ci/all_flops.txt``. The read DMA's two unpackers add
722 bits each to it: the one-hot ID in its output and spare registers
(``sel_hot``, ``sel_spare_hot`` and their valids), the 40 picks of every
tracker (``tk_pick``) and the three carried non-finite flags of every
tracker (``tk_carry_nonfinite``). ``make synth`` counted 904,990 flops on the tree before the
two-stage tile-sum adder and the read-DMA split, 4.3% fewer. The two counts
are not of the same tree, and synthesis also removes flops that the list
keeps: bits that hold a constant (the unused high bits of a counter or of a
narrow FIFO entry), flops whose output nothing reads, and copies that it
merges. The list counts what the RTL stores, which is what a single-event
upset can hit in simulation.

The campaign writes a flip list with the drawn flops only, and compiles its
own flattened flip build of the testbench, so a new seed or count means a
new build (46 minutes with two compile jobs on a loaded machine). A drawn
array element is forced alone (``force u_dut.u_spad.u_rs.rs_ml_mem[364]``
for one cycle), exactly as a plain flop. The bound checkers are left out of
that build, because a flip breaks the invariants they assert and they would
stop the simulation.
The flip is made a random number of cycles after the doorbell, drawn over
the fault-free job's span from doorbell to completion record.

Scratchpad flips go through the injection registers (``INJ_CTRL`` target 1,
``INJ_ADDR``, ``INJ_MASK``). A flip first picks one of the four regions (Q,
K/V, O and row state), then a word that the job writes, from the word
layouts of the Architecture chapter, and one stored bit of that word (288
bits for a bank word, 72 for a row-state word). The injection is armed
before the doorbell with a random delay after the first slice issue, and it
lands on the next write to that word. When that word is not written again
after the delay, the run ends with ``INJ_CTRL.ARM`` still set and no flip
was made. Such an attempt is replaced by the next one drawn for the same
region (a new word, bit and delay), up to eight attempts per flip. The
summary gives the attempts per region, because they show which regions a
random arm cycle can reach at all.

``CAMPAIGN_FLOPS`` and ``CAMPAIGN_SRAMS`` count injected flips. A draw that
cannot be injected is replaced by the next reserve draw of its kind, which
the campaign draws on the same seed from a stream of its own (2% of the
flop flips, at least two, and half the scratchpad flips, at least four).
A scratchpad flip is replaced when none of its eight attempts was made, and
a flop flip when the job ended before the flip's cycle or the build cannot
force the flop (a flop inside a hierarchical block). The reserve flops are
in the flip build with the drawn ones. The summary gives the number of
replaced draws with their reasons, and a draw that no reserve is left for
makes the campaign incomplete, which fails it.

===================== ======================================================
job                   used for
===================== ======================================================
``campaign_flop``     flop flips: ``d = 64``, G = 2, 128 queries per head,
                      120 keys, causal with offset 104. Each of the two
                      query blocks holds 128 rows, so all eight sub-blocks
                      of both arrays are busy, over eight key tiles of
                      which the last is ragged (8 keys) and masked for the
                      first queries
``campaign_sram``     scratchpad flips: ``d = 32``, 272 queries, 32 keys, so
                      that the third query block refills a Q buffer and
                      every block refills K/V slots while the job runs
===================== ======================================================

Both jobs run against a memory without backpressure, so that a run and its
fault-free run differ only by the fault. The fault-free run of the
scratchpad job writes the three injection registers as well, with
``INJ_CTRL.ARM`` clear, so that its doorbell comes at the same cycle as in
an injected run. Without those writes the doorbell comes three register
writes earlier, and the job's ``CYCLES`` come out 19 higher (1,856 instead
of 1,837), which made every corrected flip look 19 cycles faster. The script sets ``WATCHDOG_LIMIT``
to 8 (8,192 cycles), so that the engine's own job watchdog fires well
before the testbench gives up. The testbench polls ``RING_HEAD`` for four
times the fault-free span plus twice the watchdog limit, and its cycle
watchdog stops the run 20,000 cycles after that.

Every run is put in exactly one class:

.. list-table::
   :header-rows: 1
   :widths: 24 64 12

   * - class
     - rule
     - fails
   * - masked
     - no event, and every output and record byte as the model
     - no
   * - silent within bound
     - no event, and only ``O`` elements and log-sum-exp values differ, each
       within its bound (printed, not a miss)
     - no
   * - corrected
     - class 1 events only, outputs exact
     - no
   * - recovered
     - events of classes 2 to 6, outputs exact
     - no
   * - fatal or uncorrectable
     - status FATAL or UNCORRECTABLE, a class 7 or 15 event, the fatal
       indication, or a broken dual-rail pair
     - no
   * - other error status
     - the job ended with another error status (a descriptor error, for
       example)
     - no
   * - not injected
     - no attempt of a scratchpad flip was made, the job ended before a
       flop flip's cycle, or the build cannot force the flop; the draw is
       replaced
     - no
   * - silent corruption past the bound
     - no event, and an ``O`` element or a log-sum-exp beyond its bound, a
       record byte wrong, or a byte missing or written outside the outputs
     - yes
   * - corrupt after event
     - the same, with an event
     - yes
   * - hang
     - the ``RING_HEAD`` poll timed out, the cycle watchdog fired, or the
       simulation ran out of wall-clock time
     - yes
   * - unclassified
     - any other testbench error, a crash, a flop flip that was not made, or
       a log that cannot be parsed
     - yes

The record's ``CYCLES`` and ``RECOVERIES`` words and its ``RECOVERED`` and
``CORRECTED`` bits are left out of the comparison, because a recovered
fault changes them legitimately. A flip in a low accumulator bit can move an
output by less than the checksum tolerance. The bounds are those of the
end-to-end checks: ``2^-8 * sum_j p_j |V_jc|`` for an ``O`` element
``(i, c)``, and Numerics (Log-sum-exp bound) for a log-sum-exp, both
against the model's FP64 reference. The rest of the completion record has
no bound and must match exactly, so any change there is past the bound, as
is any byte of a job whose bounds cannot be measured (a NaN or overflow
job). Every run with a difference shows how far its worst output and its
worst log-sum-exp lie from their bounds. A difference after a
fault-collector event fails whatever its size, because a recovery writes
the same bytes as the fault-free job.

Lost cycles are the run's ``CYCLES`` minus the fault-free job's ``CYCLES``
on the same build, which can be negative. The fault-to-recovery distance in
key tiles is the time from the flip to the first fault-collector event plus
the lost cycles, divided by the fault-free cycles per key tile (``CYCLES``
over the job's key tiles, counted as heads times query blocks times tiles
per block). For example, a flip at cycle 1,000 with its event at 1,150 and
300 lost cycles in a job of 400 cycles per key tile is 450 / 400 = 1.13
key tiles. For a scratchpad flip the flip cycle is not visible at the
ports, so only the lost cycles count there. The target is that every
detected transient recovers within two key tiles and at most 1,200 lost
cycles. A recovery beyond either limit is listed as a miss with its flop,
but it does not fail the campaign, because the job restart of the
sequencer pair misses it by design (Architecture, Sequencer pair).

==================== ======= ===============================================
make variable        default meaning
==================== ======= ===============================================
``CAMPAIGN_FLOPS``   2000    flop flips
``CAMPAIGN_SRAMS``   500     scratchpad flips
``CAMPAIGN_SEED``    1       seed of every draw
``CAMPAIGN_JOBS``    2       simulations in parallel
``CAMPAIGN_STOP_AT`` none    UTC time (``HH:MM``) after which no run starts
==================== ======= ===============================================

Runs go in an order that interleaves the flop and scratchpad flips in
proportion. The summary and ``results_seedN.jsonl`` are written again
after every run, so a campaign that is stopped, or interrupted, still
leaves its counts. Started again on the same build folder, the campaign
takes up every run of ``results_seedN.jsonl`` whose draw and fault-free
``CYCLES`` are unchanged, and makes the others (``--fresh`` starts again).
A campaign with runs not made fails.

CI runs a small fixed draw (``make top-campaign-ci``, 8 flop flips and 4
scratchpad flips on seed 1, summary in ``$(BUILD)/campaign_ci``), always
from scratch. The draw is taken over the same population as the full
campaign, PE arrays included, and the jobs are the same. It uses a
hierarchical flip build, which verilates the blocks of ``tb_hier.vlt`` (the
PEs, the FP32 multiplier and the output row sum) once each, as the CI build
of the testbench does. A force cannot reach into a hierarchical block, so
the campaign writes the build's own configuration from the draw: a block
that holds a drawn flop is flattened, and its submodules that hold none
become blocks of their own when every instance of them lies inside a
block. On this tree's population the seed 1 draw holds one flop inside
those blocks, ``F0006`` in an FP32 multiplier of the output checksum PE, so
``rzf_fp32_mul`` is flattened and the score and output PEs, the checksum
score PE and the output row sum stay blocks. Its two reserve flops
(``FR0000``, a write-DMA address register, and ``FR0001``, a normalizer
buffer word) lie outside them. The classes, the failing rules and the
summary are those of the full campaign.

=========== ==================================================================
draw        flop and bit
=========== ==================================================================
``F0000``   ``u_norm.g_pair.u_shadow.u_buffer.g_buffer[1].g_bank[1].u_bank.u_model.model_mem[18]``
            bit 15
``F0001``   ``u_score.u_drain.sa_bank_odd[1]`` bit 7291
``F0002``   ``u_rdma.g_sum.u_sum.u_unpack.tk_dest[11]`` bit 8
``F0003``   ``u_norm.g_pair.u_shadow.u_buffer.g_buffer[1].g_bank[0].u_bank.u_model.model_mem[22]``
            bit 34
``F0004``   ``u_norm.g_pair.u_main.u_buffer.g_buffer[0].g_bank[0].u_bank.u_model.model_mem[14]``
            bit 56
``F0005``   ``u_wdma.g_pair.u_gate_fifo.u_fifo.fifo_mem[7]`` bit 363
``F0006``   ``u_out.g_safety.u_cksum.u_pe.g_chain[0].g_group[3].g_lane[1].u_product.mul_prod_high_s1``
            bit 34
``F0007``   ``u_softmax.u_main.g_lane[6].u_exp2.exp2_tab_s2`` bit 25
=========== ==================================================================

The full campaign's flattened build also lists these eight flops
(``--build-also``), so ``make top-campaign-ci-flat`` can run the same draw
on that build when the hierarchical one is not at hand. It is a check of
the draw, not a stand-in for the CI test.

The summary (``summary.txt`` in ``$(BUILD)/campaign``) gives the counts per
class and per unit (the top-level instance that owns the flop, or the
scratchpad region), the worst lost cycles and the worst distance in key
tiles with the runs over either target, and every failing run with its flop
or scratchpad word, its flip cycle or delay, and the first wrong output
element next to the model's value. ``results_seedN.json`` holds every run.
A failing run keeps its script, log, memory dump and trace in
``runs_seedN``, and its ``command`` file replays it alone.

The earlier CI draw (24 flop flips outside the PE blocks and 8 scratchpad
flips, on the 32-query job) built in 7 to 11 minutes and ran its 32 flips in
62 simulations in 2 to 7 minutes. The present draw has fewer flips because
each run of the 128-query job is several times longer. On this tree
(``make top-campaign-ci`` with ``RZF_BUILD_JOBS=2``) its build took 323 s,
and its 12 flips then ran in 14 runs in 125 s with none failing:

================= ======= ===================================================
draws             runs    class
================= ======= ===================================================
``F0000`` to      7       masked (three normalizer buffer words, the score
``F0006``                 drain's odd bank, a read tracker's destination in
                          the checksum branch, a write-DMA FIFO entry and
                          a product register of the output checksum PE)
``F0007``         1       recovered, 252 lost cycles, 1.07 key tiles (an
                          exp2 table register of the main softmax copy)
``S0000``,        3       corrected (two O words and a row-state word), no
``S0003``,                lost cycles
``SR0001``
``SR0000``        1       corrected (a K/V word), no lost cycles
``S0001``,        2       not injected and replaced by ``SR0000`` and
``S0002``                 ``SR0001``: neither the Q word nor the K/V word
                          was written again after any of the eight arm
                          delays drawn for it
================= ======= ===================================================

No run was a silent corruption, a corruption after an event, a hang or
unclassified, and the recovery lies within 1,200 lost cycles and two key
tiles. The draw holds no silent difference, so the new class of silent
differences within every bound has not yet been seen in a simulation.

The last figures of the full campaign are of the earlier population, with
plain flops only (269,724 bits), and of the 32-query flop job. That
campaign of seed 1 made 529 of its 2,500 runs (423 flop flips, 106
scratchpad flips) in 58 minutes before it stopped, so it failed as
incomplete. Of those runs, 429 were masked, none masked within bound, 64
corrected, 16 recovered and 18 scratchpad flips not made, with no fatal
run, hang or unclassified run. The worst recovery lost 1,921 cycles (6.08
key tiles), from a sequencer pair mismatch and its job restart. A read-DMA
flip recovered in 818 lost cycles but 3.66 key tiles. Both are listed as
misses. Its silent corruptions, and that of the earlier CI draw, are listed
below.

The campaign over the present population and job was started on this
tree with ``make top-campaign CAMPAIGN_JOBS=2 CAMPAIGN_STOP_AT=11:40``. Its
2,000 flop flips fall on 1,504 distinct flops and elements, and with the
six further flops of the CI draw its flattened build lists 1,510. Verilator
wrote that build's C++ in six minutes, but the two optimized compile units
(88 and 97 MB of C++) were still compiling after 45 minutes on a machine
loaded about four times over with no memory to spare, so the build was
stopped to let the chosen flip cases build and run instead. The campaign
therefore made none of its 2,500 runs on this tree, and there are no
classes, recovered fraction, lost cycles or misses to give for it. The
requirement of at least 99.5% of past-the-bound flips detected and
recovered is unmeasured.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - flip
     - outcome (silent corruption past the bound)
   * - ``u_spad.u_banks.g_ecc[0].u_bank.bank_rdata_s2`` bit 140, cycle
       1,342, job ``campaign_flop.0`` (CI draw, F0010)
     - 61 bytes differ; O head 0 row 2 element 0 reads ``be02`` instead of
       ``be04``, 1.45 of the accuracy bound
   * - ``u_rdma.u_r_skid.u_skid.skid_out_data`` bit 479, cycle 1,634, job
       ``campaign_flop.0`` (F0125)
     - 31 bytes differ; O head 0 row 0 element 29 reads ``bd85`` instead
       of ``bd99``, 11.5 of the accuracy bound
   * - ``u_score.g_row[6].g_key[0].u_pe.u_acc.out_sum`` bit 13, cycle
       1,218, job ``campaign_flop.0`` (F0095)
     - LSE head 0 row 22 reads ``40a67bbf`` instead of ``40a67bc3``; every
       ``O`` element is exact. Four ulps near 5.2 are about a tenth of the
       smallest log-sum-exp bound of such a job (Numerics, Log-sum-exp
       bound), so by the present rules this run is a silent difference
       within every bound. It was not run again.

Planned cases
~~~~~~~~~~~~~

These cases from the design review are not written yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - injection and expected outcome
   * - Q fill row flip
     - flip the row index of a read-DMA tracker during a Q fill; the
       tracker parity drops the fill and it is fetched again
   * - DMA mismatch with a fill half requested
     - mismatch the read-DMA pair during a K/V fill; the fill is abandoned
       with a new epoch, issued again, and the job finishes without the
       watchdog
   * - long sequence, late accumulator flip
     - 16,384 keys at ``d = 128``; flip an output accumulator bit late in
       the job so that one output moves by ``2^-7`` of the row's mean
       ``|V|``; the output check fails and the slice re-runs

FP8 converter
-------------

The unit test ``fp8_conv`` drives every one of the 256 E4M3 codes into
every lane of ``rzf_fp8`` at 64 lanes (one beat) and at 3 lanes, each lane
seeing the codes in a different order, and compares each BF16 result with
the model's conversion table. It fails with a missing source until
``rtl/fp8/rzf_fp8.v`` exists.

What the testbench does not check
---------------------------------

* ``INDEX`` is compared with the ring index modulo ``2^(n+1)``, the value
  that ``RING_HEAD`` and ``RING_TAIL`` use.
* ``CYCLES`` is checked against the port events around the two instants
  it is defined by, not to the cycle.
* The scrubber and the job watchdog are not exercised, and the deadline
  and read-DMA tile-sum paths are only reached through the planned cases.

Coverage
--------

``make test COVERAGE=1`` compiles every unit test and the default build of
the top-level testbench (``full``) with Verilator's line coverage
(``--coverage-line``), which also places a point on each arm of every
``if`` and ``case``. Each run writes its own data file (the unit test's
folder under ``$(BUILD)/unit``, the case's folder under
``$(BUILD)/toptb/cases``). The coverage build of the testbench lives in
``$(BUILD)/toptb/full-cov`` and takes the place of the plain default build,
so CI runs each top-level case once. The ``lean`` cases, the bit-flip
builds and the campaign draw are not instrumented. In CI the figures come
from the CI set alone (Continuous integration, The CI set), and
``make test-full COVERAGE=1`` gives them for every case.

``make coverage`` (``scripts/coverage.py``) then reads those files and
reports on ``rtl/`` only:

* line coverage: a line counts as hit when any point that spans it was hit,
  merged over every instance, parameter set and run
* branch coverage: the points of the ``if``, ``else`` and ``case`` arms
* the test plan's cover points (``dv/coverage/cover_points.txt``), read
  from the cases that ran on the coverage build and passed: each ``d``
  (32 to 128), ``G`` (1, 2, 4, 8), causal mask on and off, a ragged query
  and key tail, each input format (BF16, E4M3 for Q, K and V), BF16 and
  FP32 output, with and without the log-sum-exp, bias, both layouts, each
  fault class, the rollback paths, the escalation steps, the refetch kinds
  and each comparator

The target is 90% of lines and 90% of branches. The target fails below
either figure, when a cover point is not hit and not listed in the cover
point file with its reason, and when either the unit tests or the top-level
cases left no data. Lines left out of the figures are listed, each with its
reason, in ``dv/coverage/exclusions.txt``, and the report
(``$(BUILD)/coverage/report.txt``) repeats them with the figures per file,
every line and branch not hit and every cover point not hit.
``scripts/coverage.py --plan`` lists the cover points that no default-build
case of the suite aims at, without a run.

The deadline class (5) has no case in the suite and is listed as such in
the cover point file. No exclusion is listed yet.

Mutant table
------------

The mutant table (``dv/mutants/mutants.tsv``) lists deliberate test bugs.
Each row is a one-line fault in the RTL together with the unit test that
must catch it. ``scripts/mutants.py`` copies the tree to
``$(BUILD)/mutants/mutant<id>``, replaces the row's line in the copy and
runs the row's unit test there, so no mutant ever reaches the product RTL
and no build option switches one in. A row is killed when its test fails,
on a check, an assertion or the testbench's cycle watchdog. A build error,
a wall-clock time-out or a line that no longer holds its old text is no
kill, and the run counts it as a failure. So is an error of the copy
itself (a full disk, for example). A copy is removed once its result has
been read, because 64 copies with their builds need about 11 GB.

=========== ================================================================
column      content
=========== ================================================================
``id``      row number, never used again once a row has left
``unit``    the block that the row was drawn for
``file``    the RTL file, from the repository root
``line``    the line number in that file
``kind``    ``control`` when the line names a valid, ready, state, count,
            pointer or similar signal, otherwise ``data``
``old``     the line's code without its comment, as it must read today
``new``     the same line with the fault
``test``    the unit test that must kill the row
``ci``      ``yes``, ``no``, ``equivalent`` or ``waived`` (below)
``note``    the reason for every row that is not ``yes``, and where a row
            was moved to another test, the test it survived
=========== ================================================================

Rows are drawn, not picked. ``mutants.py draw UNIT TEST GLOB...`` shuffles
the candidate lines of the named files with ``shuf`` from a random source
fixed by the unit name and takes one control and one data line, or as many
as ``--control`` and ``--data`` ask for. ``GLOB:FIRST-LAST`` limits a file
to a range of lines, which is how a draw is kept to one block of logic.
The fault on a line comes from a fixed list of operator swaps (for example
``==`` to ``!=``, ``&`` to ``|``, ``+`` to ``-``, ``1'b0`` to ``1'b1``, or
a dropped ``~`` or ``!``), chosen by a hash of the line. A drawn row enters
the table with ``ci`` set to ``no`` before it is run.

The ``ci`` column follows these rules:

* ``yes``: the row was run and killed, and ``make mutants`` runs it in CI.
* ``equivalent``: the row survived and a proof shows that it cannot change
  what the engine does. The note names the proof (rows 11, 18, 29 and 57 in
  ``make formal``, described in the Formal proofs chapter, and row 41 in the
  unit test ``rdma_pair_equiv``).
* ``waived``: the row survived, no proof was made, and the note gives the
  reason read from the RTL. Row 46 is the only waiver. Its line only forms
  a lint sink that drives nothing.
* ``no``: the row has not been run, or it survived. A survivor's note says
  so and whether a new test case could kill it.

A row whose mutant does not build leaves the table, because a build error
says nothing about the tests, and its id is not used again. The gaps in the
ids (10, 14, 27, 34, 35 and 45) are rows that have left.

RTL edits move lines. ``make mutants-check`` (``mutants.py check``) fails
when a row's line no longer holds its ``old`` text and prints where the
text is now, and where git history carries the row's line.
``mutants.py check --renumber`` writes that line into the table. A
renumbered row must be run again, because its surroundings may have
changed.

``make mutants`` runs the rows marked ``yes``, ``MUTANT_JOBS`` at a time.
``make mutants MUTANT_IDS="47 48"`` runs the listed rows whatever their
mark. The target fails when any row it runs is not killed.

Rows 47, 48 and 51 to 64
~~~~~~~~~~~~~~~~~~~~~~~~

Rows 51 to 64 were drawn for the sequencer pair's reload from its record,
the fault manager's reload sequence, the release queue, the job queue's
controller comparison and the address-qualified check bits. They were run
with ``make mutants MUTANT_IDS=...``, at most two rows at a time, on a
machine with a load average of 20 to 34. Rows 47 and 48, drawn earlier,
had never finished a run, because their ``spad_traffic`` build had run
into the 1,800 s build limit. The unmodified ``spad_traffic`` then built
and passed in 370 s (``make build/unit/spad_traffic/result``), and both
rows ran to their end. Their line numbers are in the mutant table.

.. list-table::
   :header-rows: 1
   :widths: 6 50 18 26

   * - row
     - line and fault
     - test
     - result
   * - 47
     - ``rzf_ecc_bank``, reset value of ``bank_double_s2`` all ones
     - ``spad_traffic``
     - killed (``rzf_ecc_bank_chk``)
   * - 48
     - ``rzf_spad_banks``, injection bank compared with ``!=``
     - ``spad_traffic``
     - killed
   * - 51
     - ``rzf_seq_pair``, ``fill_unsafe`` set instead of cleared
     - ``seq_reload``
     - killed
   * - 52
     - ``rzf_reload_rec``, ``rec_bad`` never set
     - ``seq_reload``
     - killed by the new ``rec_double`` job only
   * - 53
     - ``rzf_seq_pair``, reset value of ``fill_seen`` all ones
     - ``seq_reload``
     - survived
   * - 54
     - ``rzf_fault``, end of the rollback settle time on ``!=``
     - ``fault_mgr``
     - killed (``rzf_fault_chk``)
   * - 55
     - ``rzf_fault``, reload refused while ``seq_rld_ok`` is high
     - ``fault_mgr``
     - killed by the new reload test
   * - 56
     - ``rzf_ls_release``, write index compared with ``!=``
     - ``seq_pair``
     - killed
   * - 57
     - ``rzf_ls_release``, reset value of the entries all ones
     - ``seq_pair``
     - survived, proved equivalent
   * - 58
     - ``rzf_ls_release``, ``in_ready`` inverted
     - ``seq_pair``
     - killed (``rzf_ls_release_chk``)
   * - 59
     - ``rzf_ls_release``, a failed verdict adds the pop to the passed count
     - ``ls_release``
     - survived ``seq_pair``, killed by the new ``ls_release``
   * - 60
     - ``rzf_jobq``, self-test window busy when idle
     - ``jobq_ring``
     - killed
   * - 61
     - ``rzf_jobq``, self-test window counting down
     - ``jobq_ring``
     - killed
   * - 62
     - ``rzf_ecc_bank``, read fold XNORed
     - ``prim_ecc_bank``
     - killed
   * - 63
     - ``rzf_ecc_bank``, write fold XNORed
     - ``prim_ecc_bank``
     - killed
   * - 64
     - ``rzf_ecc256_addr``, fold mask ORed
     - ``prim_ecc256``
     - killed

Row 52 survived the ``seq_reload`` of the time, which never corrupted the
record. The ``rec_double`` job flips two bits of the record and expects a
restart, which kills it. Row 55 was run only against the ``fault_mgr`` that
already had its reload test, because that test was written while the row
waited for its run. Before it, the bench held ``seq_rld_ok`` low and so
never reached the line. Row 59 changes the queue only on a failed verdict in a cycle in which a
command is taken, and it survived ``seq_pair``. The row was moved to the new
unit test ``ls_release``, whose run has 180 such cycles.

Row 53 still survives. Its reset ones shift out within four cycles of reset
and matter only with a mismatch in those cycles, and the ``fill_unsafe``
they could set is cleared by the next ``job_start`` or the restart's
``eng_clear`` before a reload reads it. No test case is known that could
kill it, and this was read from the RTL, not proved.

Rows 29 and 57 are equivalent by proofs (Formal proofs, Replay mutant 29
and Release queue mutant 57). Row 29 was a waiver until then.

Rows 11, 12, 13, 25, 26, 29 and 30 no longer held their lines after
earlier edits and were renumbered with ``mutants.py check --renumber``.
Rows 12, 13, 25, 26 and 30 were run again and killed. The proofs of rows 11
and 29 make the mutant in the proof's netlist, so they do not read the line
number.

Rows 65 to 79
~~~~~~~~~~~~~

Rows 65 to 67 were drawn for the release queue's first parity check and
moved with its lines when the queue took parity over its count and verdict
flops and a held offer; 65 and 66 now run against ``ls_release_flips``,
against which row 66 is killed where it had survived ``seq_reload``. Rows
70 to 79 were drawn for this round's logic and run with
``make mutants MUTANT_IDS=...`` on a loaded machine. A drawn row on the
release queue's ``push_count`` did not build and left the table, and its
number went to row 72.

.. list-table::
   :header-rows: 1
   :widths: 6 50 18 26

   * - row
     - line and fault
     - test
     - result
   * - 70
     - ``rzf_ls_release``, reset branch of the entries and their parity inverted
     - ``ls_release_flips``
     - killed
   * - 71
     - ``rzf_ls_release``, reset value of ``rel_due`` all ones
     - ``ls_release_flips``
     - killed
   * - 72
     - ``rzf_seq``, ``seq_stop`` as ``job_abort && seq_aborted``
     - ``top_esc_sum_seq_sum_fatal``
     - killed (``rzf_seq_chk``), not in CI
   * - 73
     - ``rzf_seq``, ``seq_aborted`` never set
     - ``top_esc_sum_seq_sum_fatal``
     - killed, not in CI
   * - 74
     - ``rzf_rdma``, reset branch of ``err_stop`` inverted
     - ``rdma_fill``
     - survived, then killed once the read-error job waited 40 cycles
       before its abort
   * - 75
     - ``rzf_rdma``, recovery parity errors ANDed
     - ``rdma_fill``
     - killed
   * - 76
     - ``rzf_score_check``, infinity test of ``ss`` inverted
     - ``score_array``
     - killed
   * - 77
     - ``rzf_out_check``, infinity test of ``So`` inverted
     - ``out_array``
     - killed
   * - 78
     - ``rzf_rdma_add``, ``flushed`` on a zero sum
     - ``rdma_fill``
     - killed
   * - 79
     - ``rzf_rdma_acc``, K flush flag set for the other tile sets
     - ``rdma_fill``
     - killed

Rows 72 and 73 need a top-level testbench build of their own, so they are
left out of the CI run for time. Row 74 survived because the read-error job
of ``rdma_fill`` raised ``job_abort`` three cycles after ``rd_err`` and did
not count the reads of those cycles. The job now waits 40 cycles before the
abort and fails on any read issued after the first three.

With these rows ``make mutants`` runs 64 rows in CI.

Continuous integration
----------------------

``.ci/run`` installs what is missing (the Debian tools, ccache among them,
and the Python packages) and then runs six steps on a clean clone. Every
step runs even when an earlier one has failed, and the run fails when any
of them fails. The run must finish within 45 minutes on 8 cores and within
100 minutes on 2 cores (``taskset -c 0,1``), with ``CI=true``, an empty
``HOME`` and nothing else running. The same steps, tests, cases and mutant
rows run on both machines. Only the job counts follow the core count.

=========== ============================ ==================================================
step        command                      fails on
=========== ============================ ==================================================
lint        ``make lint``                a Verilator ``-Wall`` or slang warning on a unit
                                         or on either build of the top that CI tests
elaboration ``make elab``                a latch, combinational loop, undriven or multiply
                                         driven net, or an initial value
tests       ``make test COVERAGE=1``     a failed test that ``dv/known_failures.txt`` does
                                         not list
coverage    ``make coverage``            less than 90% of the lines or of the branches of
                                         ``rtl/``, a cover point of the test plan that is
                                         neither hit nor listed, missing data
formal      ``make formal``              a proof that does not end in PASS within 300 s
                                         and is not listed
mutants     ``make mutants``             a row marked ``yes`` that its test does not kill
=========== ============================ ==================================================

The CI set
~~~~~~~~~~

``make test`` runs the CI set: the unit tests but the two named below, the
model's tests, the campaign's CI draw (``top_campaign_ci``) and the
top-level cases marked ``"ci": true`` in their case files.
``make test-full`` runs every unit test and every case of the directed,
safety and short throughput files on both builds, so a test that is not in
the CI set still runs there. Neither
the full-size throughput runs nor the bit-flip cases are part of either
target.

``make ci-select`` (``scripts/ci_select.py``) writes the marks from the
data that ``make test-full COVERAGE=1`` leaves, and the ``selection`` entry
of each case file says so. It chooses in three passes. Each pass adds, one
at a time, the case that brings the most new items per second of
simulation and model time, as the case's summary line gives them.

#. The four short throughput cases are always in the set.
#. At least one case is kept for every key that a case's entry exercises:
   each value of ``d`` and ``G``, the mask, the tails, each input and
   output format, the log-sum-exp, the bias and the layout, each flow
   (register reset and access, stream, stop on error, bus error, reset,
   self-test, fatal reset, injection), each error and reset path, each
   injection kind (an injection register's target and unit, a testbench
   force with the unit and copy of the flipped signal, a misdirected write,
   a job-queue flip), each fault class, job status and recovery landing,
   each special input value, and every cover point of the test plan. The
   keys of the ``lean`` build are kept apart, so that its flows run on it.
   A case that did not pass counts for no cover point.
#. Cases are added for the lines and branches of ``rtl/`` that the unit
   tests of CI do not reach, until no case adds one.

On the data it was chosen from, the CI set therefore reaches every line,
branch and cover point that the whole suite reaches. After a change to the
RTL or to the cases, ``make test-full COVERAGE=1`` followed by
``make ci-select`` chooses the set again, and ``git diff dv/tests/cases``
shows what moved. ``ci-select`` fails, and writes nothing, when a case has
no result or a passed case left no coverage data. It also lists the unit
tests that hit no line or branch that the rest of the CI set misses.
``make coverage`` reads every data file in the build folder, so the figures
of the CI set alone need a build folder in which ``make test-full`` has not
run.

The set on this tree was chosen from a complete run of every case and
unit test with coverage on the tree before this round's changes
(``make -j4 COVERAGE=1 test`` while it still ran everything: 496 tests
passed, 15,226 CPU seconds on four cores). The 13 cases added since had no
result there. They got a cost from the size of their jobs
(``ci-select --partial``) and counted for no line or branch. The set holds
82 of 256 cases: the four cases of the short throughput file (the d = 64
and d = 128 targets and their bias runs), 77 for the keys and 1 for lines
and branches. With the unit tests of CI it reaches 99.8% of the 7,016 lines
and 99.6% of the 2,150 branches that those data hold, the same as every
case together, against 98.9% and 98.5% for the unit tests alone. Of the
198 keys it reaches 196. The other two are the testbench's ``overlap_at``
and ``arm_copy`` faults, which only cases listed as known failures use
(Safety cases, Third state copy).

A case listed in ``dv/known_failures.txt`` is not chosen, because it proves
nothing in CI, and the short throughput cases at d = 80, 96 and 112, which
carry no target, run in ``make test-full``. ``top_perf_ci_d64`` is a listed
failure and stays in the set with the other throughput cases.

Three unit tests run in ``make test-full`` only: ``seq_pair_single`` and
``softmax_pair_bias``, which hit no line or branch that the rest of the CI
set misses and which no mutant row uses, and ``lockstep_planted``, which
builds the comparator test against five deliberate test bugs (about 350
CPU seconds) and leaves no coverage data. Every other unit test stays in
CI: it kills a mutant row, adds lines or branches of its own, is short,
checks what coverage does not count (``regs_header`` compares the software
header with the RTL), or is the one unit test of its block left in CI
(``softmax_pair``).

Cases outside the CI set, which run in ``make test-full`` only:

* top_directed.json (28 of 115 in the CI set): ``d32``, ``d48``, ``d64``,
  ``d128``, ``causal_off0``, ``causal_off_pos``, ``causal_off_m16``,
  ``causal_off_m128``, ``masked_rows``, ``key_padding``, ``query_ragged``,
  ``single_query_key``, ``group_g1``, ``group_g2``, ``group_g4``,
  ``group_g8``, ``nan_inputs``, ``underflow_v``, ``tiles_odd``,
  ``tiles_even``, ``tiles_odd_g2``, ``review_gauss_d64``,
  ``review_gauss_d128``, ``nan_then_clean``, ``nan_then_m16``,
  ``nan_then_m128``, ``out_fp32``, ``no_lse``, ``layout_strided``,
  ``layout_strided_gap``, ``layout_head_gap``, ``fp8_inputs``,
  ``fp8_k_only``, ``bias_shared``, ``bias_heads``, ``ring_multi``,
  ``desc_d_40``, ``desc_d_16``, ``desc_d_144``, ``desc_g_3``, ``desc_g_0``,
  ``desc_kv_heads_0``, ``desc_len_q_0``, ``desc_len_k_0``,
  ``desc_flags_reserved_high``, ``desc_flags_reserved_low``,
  ``desc_kv_heads_reserved``, ``desc_word31``,
  ``desc_address_high_reserved``, ``desc_q_base_align``,
  ``desc_v_base_align``, ``desc_o_base_align``, ``desc_q_row_stride_align``,
  ``desc_k_head_stride_align``, ``desc_v_row_stride_align``,
  ``desc_o_head_stride_align``, ``desc_lse_base_align``,
  ``desc_lse_head_stride_align``, ``desc_bias_base_align``,
  ``desc_bias_head_stride_align``, ``desc_completion_align``,
  ``desc_q_row_stride_short``, ``desc_k_row_stride_short``,
  ``desc_v_row_stride_short``, ``lq900_lk1000``, ``random_0``, ``random_1``,
  ``random_2``, ``random_3``, ``random_4``, ``random_5``, ``random_6``,
  ``random_7``, ``random_8``, ``random_9``, ``random_10``, ``random_11``,
  ``bias_e4m3_all``, ``bias_e4m3_kv_shared``, ``bias_heads_causal_blocks``,
  ``bias_shared_causal_blocks``, ``bias_heads_masked_rows``,
  ``bias_heads_g4``, ``bias_heads_g8_causal``, ``bias_tails_17``,
  ``bias_single_query_key``, ``bias_d128_tiles``
* top_directed_abort_drains.json (3 of 38 in the CI set):
  ``abort_drains_lean_d128_w1``, ``abort_drains_lean_d128_w3``,
  ``abort_drains_causal_w1``, ``abort_drains_causal_w2``,
  ``abort_drains_causal_w3``, ``abort_drains_slow_b100_w2``,
  ``abort_drains_slow_b100_w3``, ``abort_drains_bf16_b100_w1``,
  ``abort_drains_bf16_b100_w2``, ``abort_drains_bf16_b100_w3``,
  ``abort_drains_read_error``, ``abort_drains_read_error_lean``,
  ``abort_drains_engine_reset``, ``abort_drains_engine_reset_lean``,
  ``abort_drains_desc_ecc``, ``abort_drains_read_error_g8_lean``,
  ``abort_drains_engine_reset_g8``, ``abort_drains_engine_reset_g8_lean``,
  ``abort_drains_desc_ecc_g8``, ``abort_drains_random_full_0`` to
  ``abort_drains_random_full_7``, ``abort_drains_random_lean_0`` to
  ``abort_drains_random_lean_7``
* top_safety.json (27 of 52 in the CI set): ``causal_ragged_g2``,
  ``causal_ragged_neg``, ``inj_last_tile_norm``, ``inj_drain_score_check``,
  ``ls_seq_cmp_mid_tile``, ``ls_seq_cmp_commit``, ``ls_seq_cmp_drain``,
  ``ls_seq_cmp_fill``, ``ls_seq_shadow_mid_tile``, ``ls_seq_shadow_commit``,
  ``ls_seq_shadow_drain``, ``ls_rdma_cmp_mid_tile``, ``ls_rdma_cmp_drain``,
  ``ls_rdma_cmp_fill``, ``ls_rdma_shadow_commit``, ``ls_rdma_shadow_drain``,
  ``ls_wdma_cmp_mid_tile``, ``ls_wdma_cmp_commit``,
  ``ls_wdma_shadow_commit``, ``ls_wdma_shadow_drain``,
  ``ls_wdma_burst_half_once``, ``jq_desc_single``, ``fatal_engine_reset``,
  ``inj_score_check_bias``, ``inj_softmax_cmp_bias``
* top_safety_abort_flush.json (3 of 21 in the CI set):
  ``abort_flush_unc_o_w0``, ``abort_flush_o_d32_w0_late``,
  ``abort_flush_o_d32_g2_s1``, ``abort_flush_o_d64_g1_w15``,
  ``abort_flush_o_d64_g4_bf16``, ``abort_flush_o_d128_w31``,
  ``abort_flush_o_d128_g2_e4``, ``abort_flush_o_d128_g8_s7``,
  ``abort_flush_o_d32_kv2_bank2``, ``abort_flush_o_d128_g4_s7``,
  ``abort_flush_rd_out``, ``abort_flush_wr_out``, ``abort_flush_rd_score``,
  ``abort_flush_wr_score``, ``abort_flush_reset_out``,
  ``abort_flush_reset_score``, ``abort_flush_desc_out``,
  ``abort_flush_desc_score``
* top_safety_copy3.json (1 of 10 in the CI set):
  ``c3_softmax_prev_one_sub``, ``c3_softmax_prev_two_subs``,
  ``c3_score_tile_last``, ``c3_o_working_double``, ``c3_rs_working_double``,
  ``c3_out_check_prev``, ``c3_seq_prev``, ``c3_drain_bank0``,
  ``c3_drain_bank2``
* top_safety_escalation.json (1 of 5 in the CI set):
  ``esc_sum_twice_score_fatal``, ``esc_sum_seq_sum_fatal``,
  ``esc_three_kinds_three_tiles``, ``esc_three_kinds_softmax``
* top_safety_numerics.json (0 of 3 in the CI set): ``score_sum_straddle``,
  ``score_sum_straddle_neg_bias``, ``score_ksum_flush``
* top_safety_pairs.json (12 of 52 in the CI set):
  ``ls_seq_main_flip_commit``, ``ls_seq_main_flip_drain``,
  ``ls_seq_main_flip_fill``, ``ls_seq_shadow_flip_mid_tile``,
  ``ls_seq_shadow_flip_drain``, ``ls_seq_shadow_flip_fill``,
  ``ls_rdma_main_flip_mid_tile``, ``ls_rdma_main_flip_drain``,
  ``ls_rdma_main_flip_fill``, ``ls_rdma_shadow_flip_commit``,
  ``ls_rdma_shadow_flip_drain``, ``ls_rdma_shadow_flip_fill``,
  ``ls_wdma_main_flip_commit``, ``ls_wdma_main_flip_drain``,
  ``ls_wdma_main_flip_fill``, ``ls_wdma_shadow_flip_mid_tile``,
  ``ls_wdma_shadow_flip_drain``, ``ls_wdma_shadow_flip_fill``,
  ``ls_softmax_main_flip_commit``, ``ls_softmax_main_flip_drain``,
  ``ls_softmax_main_flip_fill``, ``ls_softmax_shadow_flip_commit``,
  ``ls_softmax_shadow_flip_drain``, ``ls_softmax_shadow_flip_fill``,
  ``ls_norm_main_flip_mid_tile``, ``ls_norm_main_flip_drain``,
  ``ls_norm_main_flip_fill``, ``ls_norm_shadow_flip_mid_tile``,
  ``ls_norm_shadow_flip_commit``, ``ls_norm_shadow_flip_drain``,
  ``ls_softmax_three_fatal_reset``, ``ls_softmax_three_tiles``,
  ``ls_seq_late_long_cost``, ``ls_seq_sweep_early``,
  ``ls_seq_sweep_mid_tile``, ``ls_seq_sweep_commit``,
  ``ls_seq_sweep_after_drain``, ``ls_seq_sweep_fill``,
  ``ls_seq_sweep_last_tile``, ``ls_seq_sweep_norm``
* top_safety_seqcmp.json (3 of 4 in the CI set): ``seq_release_reuse``
* top_safety_seqpair.json (1 of 3 in the CI set): ``ls_seq_reload_long``,
  ``ls_seq_three_tiles``
* top_safety_shadow_softmax.json (2 of 12 in the CI set):
  ``softmax_shadow_zero_q_at_40``, ``softmax_shadow_masked_rows_at_0``,
  ``softmax_shadow_masked_rows_at_40``, ``softmax_shadow_zero_q_d64_at_0``,
  ``softmax_shadow_zero_q_d64_at_40``, ``softmax_shadow_in_rollback``,
  ``softmax_shadow_between_jobs``, ``softmax_shadow_across_flush``,
  ``softmax_shadow_held_to_next_job``, ``softmax_shadow_two_far_apart``
* top_perf_ci_dsweep.json (0 of 3 in the CI set): ``perf_ci_d80``,
  ``perf_ci_d96``, ``perf_ci_d112``

Lint and elaboration
~~~~~~~~~~~~~~~~~~~~

``make lint`` lints every unit alone, with the parameter sets listed in the
Makefile, and the two builds of the top that CI tests: the default and
``rzf_top@RZF_HAS_FP8=0,RZF_HAS_BIAS=0,RZF_HAS_SAFETY=0``. ``make lint-all``
adds the other six combinations of the three build options, which no build
ships and each of which takes as long to lint as a shipped build. It is not
part of CI.

``make elab`` reads the primitives, the two shipped builds, which between
them elaborate every unit, and the score and output PE alone. Each array is
flattened once per build, with its 256 PEs as black-box cells, and each PE
once on its own. The top-level testbench is built once per configuration
(``full`` with coverage, ``lean``, and the campaign draw's flip build), and
the cases and the coverage figures share the ``full`` build. Yosys's
``check`` pass takes most of the elaboration of a build: 353 of the 507
CPU seconds of the default build.

Unit builds and mutants
~~~~~~~~~~~~~~~~~~~~~~~

A unit build compiles every generated C++ file on its own
(``--output-groups 0``) and the fast-path files at ``-O1``
(``OPT_FAST``), as the top-level builds do; a test whose fragment gives its
own optimization keeps it. Against Verilator's default ``-Os`` the
``spad_traffic`` build fell from 308 to 216 CPU seconds and its simulation
from 32 to 19.

``make mutants`` runs each row marked ``yes`` in a copy of the tree
against the test of its ``test`` column (Mutant table). ``.ci/run`` runs it
as ``make COVERAGE=1 mutants``, with the options of the test step, so every
unchanged object of a row's test is already in the shared ccache, and a
copy compiles only the generated files that hold the changed line. A
``spad_traffic`` row took 64 CPU seconds this way against 269 with no
cache, with 54 of its 55 compiles taken from the cache.

Each row runs against the shortest unit test that was shown to kill it.
These rows were moved to a shorter test, each run with
``make COVERAGE=1 mutants MUTANT_IDS=...`` and killed there: 3, 4 and 40
(``rdma_fill_min``), 5, 6 and 48 (``spad_traffic_nosafety``), 13
(``commit_order_plain``), 26 (``fault_mgr_pairs``), 28 (``softmax_pair``),
47 (``prim_ecc_bank``), 56 and 58 (``ls_release_flips``). The same runs
left rows 25, 54 and 55 alive on ``fault_mgr_pairs`` and rows 74, 75, 78
and 79 alive on ``rdma_fill_min``, so those keep ``fault_mgr`` and
``rdma_fill``.

Run order
~~~~~~~~~

The testbench builds are the longest path, so the tests start first and
``make test`` starts the three builds ahead of every unit test and case.
Lint, elaboration and the proofs run one after another in the background.

========================================= ========================== ==========================
step                                      8 cores                    2 cores
========================================= ========================== ==========================
``make test COVERAGE=1``                  first, 6 jobs, 4 compile   first, 2 jobs, 2 compile
                                          jobs per testbench build   jobs per testbench build
``make lint``, ``elab``, ``formal``       from the start, in turn,   from the start, in turn,
                                          on 2 jobs                  on 1 job
``make coverage``                         after the tests            after the tests
``make mutants``                          after the coverage, 4 at   after the coverage, 2 at
                                          a time                     a time
========================================= ========================== ==========================

On two cores the background chain takes a third job, so both cores stay
busy while a testbench build is in its single-threaded Verilator phase or
the last tests of a step run alone. The cost of the third job is memory:
the elaboration of a whole build (about 4.9 GB) can run beside two compile
jobs of a testbench build.

Figures
~~~~~~~

``.ci/run`` on a clean clone of this tree with ``CI=true`` and an empty
``HOME``. The 2-core run (``taskset -c 0,1``) had nothing beside it. The
6-core run (``taskset -c 2-7``) ran beside another 2-core run, which took
6,329 s. No run on all eight cores was made on this tree.

======================= ================================ ================================
piece                   6 cores, beside a 2-core run     2 cores, alone
======================= ================================ ================================
testbench builds ready  ``lean`` 200 s, ``full`` 456 s,  ``lean`` 355 s, ``full`` 751 s,
                        campaign draw 499 s              campaign draw 710 s
``make lint`` ended     510 s                            1,018 s
``make elab`` ended     1,056 s (546 s of its own)       2,264 s (1,246 s of its own)
``make formal`` ended   1,195 s (139 s of its own)       2,575 s (311 s of its own)
``make test``           2,261 s, 385 passed              4,476 s, 385 passed
``make coverage``       11 s                             9 s
``make mutants``        709 s, 64 of 64 rows             1,367 s, 64 of 64 rows
whole run               2,981 s                          5,852 s
======================= ================================ ================================

The 2-core run is inside its budget of 100 minutes. The 8-core budget of
45 minutes is not shown by these runs. On ``c82709d``, on an earlier
machine whose cores were faster (lint on two cores ended after 724 s
there), the 8-core run took 1,003 s.

``make test-full`` on this tree (``make -j2``, beside the campaign, the
gate-level runs and a CI run) took about 79 minutes: 725 passed, 0 failed,
with seven listed failures.

Synthesis and timing
--------------------

``make synth`` takes the default build of ``rzf_top`` through Yosys and
OpenSTA at 2,083 ps (480 MHz) with the ASAP7 RVT slow-corner libraries,
before placement. It needs ``FLOW_HOME`` and is not part of CI. The
scratchpad's RAMs are fakeram7 macros, kept as black boxes, and the
row-state register file stays in flops. The build folder is
``$(BUILD)/synth`` unless ``SYN_TOP_DIR`` names another.

=========== =============== ===================================================
step        tool            work
=========== =============== ===================================================
elab        Yosys           ``read_slang`` with the hierarchy kept, so every
                            instance becomes a module of its own
dedup       ``dedup.py``    merges identical modules, so that each parameter
                            set is mapped once
synth       Yosys, abc      coarse synthesis of the whole design, then abc
                            maps every unique module on its own
                            (``netlist.v``)
split       ``split.py``    one netlist per module with a ``clk`` port
sta         OpenSTA         times each of those netlists alone, two at a time
report      ``report.py``   ``synth_report.txt``
=========== =============== ===================================================

OpenSTA on the whole hierarchical netlist needs more than 12 GB, so we time
every clocked module on its own. A combinational submodule (the tile-sum
adder, the BF16 multipliers, the leading-zero counters and the ECC codecs)
stays inside its parent and is timed in full there. A clocked submodule is
cut off: its inputs become outputs of the parent and its outputs become
inputs. Every port of a module, and every port that stands for a cut-off
submodule, gets a budget of 30% of the period (624.9 ps). An input arrives
that long after the clock edge, and an output must be ready that long
before the next one. A path from an input to a flop, or from a flop to an
output, therefore has 70% of the period, and a path straight through a
module 40%.

Paths that cross a module boundary are covered only by these budgets.
Nothing checks that the two halves of such a path fit into one period
together, and a path that meets its budgets on both sides may still miss
after placement.

The reset port and the synchronized reset are false paths, and recovery and
removal checks are off, because the reset has no buffer tree before
placement. ``SYN_TOP`` synthesizes a unit instead of ``rzf_top``, and
``syn/top/run.sh <folder> split`` times a ``netlist.v`` that an earlier run
left in the folder, without synthesizing again.

The report gives the wall time and peak memory of every step, the cells,
area, flops, latches and macros per unit of the top, the WNS and worst
slack (the lowest over all modules), the TNS, the modules that miss and the
twenty worst paths with their module, start point and end point. A cut-off
port is named as the submodule pin it stands for (``g_chain[0].u_queue/
out_data[129]``). The TNS counts every instance, so each module's TNS is
multiplied by its number of instances, and the TNS of the unique modules is
given beside it. A start or end point at a flop is given as the cell name
and, in parentheses, the register bit on its output net. The target fails
on a missing step output, a module without a timing block, a missing
section or a line that the report cannot parse.

Figures
~~~~~~~

The table gives the figures of the one whole-design netlist there is, which
was synthesized from the tree before the two-stage tile-sum adder and the
read-DMA split, and timed per module with
``syn/top/run.sh <folder> split`` on a copy of its outputs.

================================== ============================================
item                               figure
================================== ============================================
cells, area                        10,187,345 cells, 1,435,657 um^2
flops, latches                     904,990, none
macros                             44 fakeram7_256x256, 42 fakeram7_256x32
synthesis step                     63 minutes, 6.9 GB peak
split and timing steps             2 minutes at 3.8 GB, then 26 minutes for
                                   113 modules, at most 1.3 GB each
WNS, TNS                           -3,533.8 ps, -65,439,866 ps over all
                                   instances (-34,090,810 ps unique)
================================== ============================================

Six modules missed:

==================== ========== ===================================================
module               worst ps   path
==================== ========== ===================================================
``rzf_score_array``  -3,533.8   one flop drives ``in_first`` of all 256 PEs,
                                with no buffer tree before placement
``rzf_rdma_acc``     -1,458.6   the V chain: queue head, accumulator select and
                                a one-stage FP32 add in one cycle
``rzf_rdma_unpack``  -280.1     ``in_id`` through the tracker select to
                                ``unit_nonfinite``, straight through the module
``rzf_spad_banks``   -140.6     ``init_busy`` to a bank's ``wflip``
``rzf_spad``         -75.1      a bank's ``single`` flag to the row-state read
                                data, between two submodules
``rzf_rdma``         -41.0      the unpacker's unit through the E4M3 converter
                                and the non-finite OR to the fill table
==================== ========== ===================================================

All but ``rzf_rdma_acc`` are paths that cross module boundaries and miss
only their share of the period. abc maps every module for the whole period,
so it has no reason to shorten a path from an input to an output below
that.

The tile-sum accumulators were then run as a unit
(``SYN_TOP=rzf_rdma_acc syn/top/run.sh <folder>``). With the two-stage
adder, ``rzf_rdma_acc`` itself has 324.7 ps of slack, and the adder, now a
clocked module of its own, missed by 56.6 ps: its first stage took about
1,580 ps behind an input that arrives at 624.9 ps. Alone between flops, the
old one-stage adder took 2,423 ps, and the first and second stages of the
two-stage adder 1,635 ps and 1,236 ps. Computing the exponent difference
beside the magnitude compare brought the first stage to 1,379 ps between
flops, and in the unit run the adder to 105.9 ps of slack and
``rzf_rdma_acc`` to 329.0 ps (502,836 cells, 61,985 um^2, 52,007 flops per
copy).

The whole read DMA after the split (``SYN_TOP=rzf_rdma``) has 1,180,016
cells, 149,861 um^2 and 135,472 flops, against 1,053,272 cells, 135,187
um^2 and 118,458 flops in the last whole-design netlist. Its only miss is
``rzf_rdma_unpack`` at -309.9 ps, from ``in_id`` through the tracker select
and the unit alignment to ``unit_nonfinite`` (``unit_data`` at -260.4 ps).
The unpacker cuts units out of the beat in the cycle in which the skid
presents it, so the path runs straight through the module and has 40% of
the period. The response side itself, with the E4M3 flag taken from the
codes, now meets its budgets.

The score array's slot flags were then copied per PE row and the output
array's chain start flags per band of four rows, and the unpacker was
changed to select precomputed picks and status bits by the beat's ID (see
the unit pages). The units were run alone again:

======================= ============ ========================================
unit (``SYN_TOP``)      worst ps     path
======================= ============ ========================================
``rzf_score_array``     86.0         in ``rzf_score_pe`` (dot4 inputs), no
                                     module misses; ``rzf_score_array``
                                     itself 501.4, ``sa_fc_valid`` to the 32
                                     checksum PEs
``rzf_out_array``       3.5          in ``rzf_out_pe`` (as before), no
                                     module misses; ``rzf_out_array``
                                     itself 677.3 (was 140.7), a V driver
                                     to its 16 PEs
``rzf_rdma_unpack``     -219.3       ``in_id`` through the select of the
                                     carry and picks to ``unit_data``, TNS
                                     -111,701.3 ps
``rzf_rdma``            -134.6       the same path in ``rzf_rdma_unpack``,
                                     its only miss (TNS -68,255.7 ps per
                                     copy)
======================= ============ ========================================

The score array run has 2,805,445 cells, 356,289 um^2 and 234,610 flops,
and its synthesis step took 21 minutes at 2.1 GB. The output array run
has 3,827,113 cells, 463,677 um^2 and 225,876 flops. The read DMA run has
1,175,642 cells, 150,617 um^2 and 136,464 flops, and ``rzf_rdma`` itself,
whose unit path through the E4M3 converter and the non-finite OR missed by
41.0 ps, now has 602.9 ps of slack. The unpacker's run and the read DMA run
map the same RTL, and abc buffers it differently in each. In the unpacker's own run, abc
buffers the decoded ID, which selects about 500 tracker bits, as a chain of
13 buffers of about 43 ps each, which is most of the remaining miss. For a
module without submodules the report step stops, because the elaboration
statistics have no hierarchy section, so the unpacker's figures are those
of ``timing.txt``.

The scratchpad banks were changed to match an injection against each
bank's own request, so that the hit needs no wide select by the injection
bank, and their address tags became continuous functions outside the
always blocks (called from the always blocks, they left Yosys with
conflicting drivers on the function's variables and the synthesis step
failed). Alone (``SYN_TOP=rzf_spad_banks``), the banks then have 12.7 ps of
slack, from ``init_busy`` to ``inj_bank_hit``, and no module misses. The
scrub-result path of ``rzf_spad`` has not been run again.

The fault manager alone (``SYN_TOP=rzf_fault syn/top/run.sh <folder>``) had
60.3 ps of slack before tile-sum refetches counted towards escalation, and
missed by 60.7 ps (TNS -222.4 ps) once they did. The path ran from
``cmt_valid`` through the increment of the tile index, its 32-bit
comparison with the escalation's tile, the fatal and rollback decision and
the event counts into the event queue's arrival inputs. The unit now makes
both comparisons, with the tile index and with the index plus one, from
flops, and the slot release only selects between the two results (Fault
manager page, Escalation). The same run then has 113.1 ps of slack, on the
path from ``cmt_valid`` to the refetch arrival, and no module misses, at
2,322 cells and 321.4 um^2 (2,239 cells and 311.6 um^2 before) with 361
flops in both.

Layout
------

``make pnr`` places and routes single units with the stock
OpenROAD-flow-scripts flow (OpenROAD 26Q2) on the ASAP7 platform, one unit
after another. The units are those of ``syn/pnr/units.txt`` and
``PNR_UNITS`` picks some of them. The flow reads the RTL itself with
``read_slang``, so it does not use the netlists of the previous section.
Every unit gets its own folder under ``$(BUILD)/pnr`` and two router
threads (``PNR_CORES``). The target needs ``FLOW_HOME`` and is not part of
CI.

=========================== ==================================================
setting                     value
=========================== ==================================================
clock                       2,083 ps (480 MHz), setup at the slow corner (WC),
                            hold at the slow and the fast corner (BC)
ports                       input and output delay of 30% of the period
                            (624.9 ps) for setup, the reset included; for
                            hold, an input delay of 5% of the period
                            (104.2 ps) and an output delay of -104.2 ps
core utilization            40% (30% for a unit with RAM macros)
placement density           0.45
routing layers              M2 to M7, the clock from M4 (platform defaults)
hold margin                 10 ps
=========================== ==================================================

The hold budget is the same on both sides of a unit boundary. Every unit
must hold its outputs for at least 104.2 ps after the clock edge, which the
negative minimum output delay checks as a hold requirement at each output
port, and every unit may count on that much at its inputs. Clock skew
between two units is not covered by the budget, because units are laid out
alone.

Each unit is laid out as the default build instantiates it. The third
column of ``syn/pnr/units.txt`` gives the parameter overrides where that
instance differs from the module's defaults: the fault manager is built
with all five lockstep pairs (``LS_BUILT = 5'b11111``), and the scratchpad
has two entries, a K, V or O bank and a Q bank with read parity
(``READ_PARITY = 1``).

The FP8 converter (``rzf_fp8``) has no clock port. The SDC then creates
the clock as a virtual clock, so the same port delays time its paths from
input to output, which get the remaining 40% of the period.

The scratchpad bank (``rzf_ecc_bank``) is laid out with both of its
fakeram7 macros, ``fakeram7_256x256`` for the data and ``fakeram7_256x32``
for the check bits. Its RTL is read with ``RZF_ASAP7`` defined, so the RAM
wrapper instantiates the macros in place of its behavioural model.

After the flow, ``syn/pnr/corners.tcl`` loads the routed design with its
extracted parasitics and reports the core size and the worst setup and hold
slack at both corners. ``syn/pnr/report.py`` then prints a table of the
cells (fill and tap cells included, and those two counted apart), the core
size in um, the violations left by the detailed router, the four slacks and
the run time of the flow in minutes, summed over the logs of its steps. A
unit fails when a log or report is missing, when detailed routing did not
complete, when the router leaves a violation or when a slack is negative.

Routed units
~~~~~~~~~~~~

The table gives the last run of each unit that has been through the flow
with the constraints above (``make pnr PNR_UNITS=<unit>``, three router
threads, on a machine shared with simulation builds). The score PE, the
output PE, the exp2 lane, both scratchpad banks and the commit controller
ran on the RTL of ``ef1783e`` and the fault manager on that of
``1faa6f9``; ``git log`` of
each unit's files shows whether a later change touches them. Every unit
routed with no violation left by the detailed router and no negative slack
at either corner. Cells include fill and tap cells, and the run time is the
flow's, summed over its steps.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 9 12 12 12 12 5

   * - unit (entry)
     - cells
     - core (um)
     - DRC
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - min
   * - score PE (``score_pe``)
     - 18,310
     - 46.0 x 45.6
     - 0
     - +154.3
     - +33.4
     - +871.9
     - +15.4
     - 8
   * - output PE (``out_pe``)
     - 24,770
     - 53.3 x 53.2
     - 0
     - +128.1
     - +52.3
     - +842.9
     - +17.0
     - 12
   * - exp2 lane (``exp2``)
     - 25,594
     - 55.3 x 55.1
     - 0
     - +188.1
     - +40.8
     - +895.6
     - +18.0
     - 12
   * - K, V or O bank (``spad_bank``)
     - 41,370
     - 114.3 x 113.9
     - 0
     - +656.8
     - +30.1
     - +1,188.0
     - +39.4
     - 22
   * - Q bank (``spad_qbank``)
     - 42,724
     - 115.0 x 114.8
     - 0
     - +501.2
     - +6.0
     - +1,108.2
     - +15.7
     - 20
   * - commit controller (``commit``)
     - 71,715
     - 90.7 x 90.5
     - 0
     - +385.9
     - +61.2
     - +907.8
     - +37.6
     - 45
   * - fault manager (``fault``)
     - 8,704
     - 30.2 x 30.0
     - 0
     - +519.4
     - +16.3
     - +1,023.5
     - +15.2
     - 14

The worst hold slack at the fast corner is 13 to 18 ps on the logic units,
against 30 to 50 ps before the output ports carried their hold budget, so
the budget now sets the fast-corner hold of most units. The output PE
routes at the placement density of 0.45 only; at 0.55 it placed and routed
globally but failed in detailed routing.

Units and sizes
~~~~~~~~~~~~~~~

A unit goes through the flow whole when its synthesized netlist has fewer
than 40,000 cells. A larger unit is laid out at a reduced size where a
parameter allows it, and otherwise module by module. The cell counts below
are those of the gate-level synthesis (``make gate``), with the parameters
of the default build.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - unit
     - cells
     - layout (entries of ``syn/pnr/units.txt``)
   * - register file
     - 8,413
     - whole (``regs``)
   * - FP8 converter
     - combinational
     - whole, 32 lanes (``fp8``)
   * - write DMA
     - 133,082, six macros
     - by module: the address generator ``rzf_wdma_addr`` (about 29,300
       cells with its FIFOs, ``wdma_addr``), the packer ``rzf_wdma_pack``
       (16,942, ``wdma_pack``) and the buffer ``rzf_wdma_buf`` (18,337 with
       four ``fakeram7_256x256`` and two ``fakeram7_256x32``, ``wdma_buf``)
   * - normalizer
     - 738,101
     - by module: ``rzf_norm_log2`` (14,929, ``norm_log2``),
       ``rzf_norm_recip`` with its two ``rzf_norm_newton`` steps (about
       22,700, ``norm_recip``), ``rzf_fp32_mul`` (4,249, ``fp32_mul``) and
       ``rzf_fp32_add`` (2,020, ``fp32_add``)
   * - softmax
     - 465,154
     - by module: ``rzf_exp2`` (``exp2``), ``rzf_softmax_sum`` and
       ``rzf_softmax_mask`` (``softmax_sum``, ``softmax_mask``)

Some modules of these units are in no run. The lane count of
``rzf_softmax`` is ``RZF_TILE_KEYS`` (16) from ``rzf_params.vh``, a
localparam, so the softmax cannot be reduced without a new parameter. The
normalizer's output buffer (``rzf_norm_buffer``, 302,456 cells, of which
67,589 flops in 32 flop RAMs of 32 words by 64 bits), its scale stage
(``rzf_norm_scale``, 139,237 cells) and its state stage
(``rzf_norm_state``, 44,459 cells) have no parameter either. The write
DMA's address pair (``rzf_wdma_addr_pair``, 70,858 cells) and its top
(``rzf_wdma``, with a 20,718-cell write-data FIFO) are too large whole.

Apart from the exp2 lane, none of these entries has been through the flow
yet.

Gate-level simulation
---------------------

The synthesized netlist of the whole design (about ten million cells) is
too large to simulate on our machines, so ``make gate`` takes the netlists
one unit at a time. Each unit is synthesized alone with the flow of the
previous section, and its netlist then takes the place of its RTL in the
default build of the top level, with the rest of the design left at RTL.
The units are those of ``syn/gate/units.txt``: the five control units
(``rzf_commit``, ``rzf_fault``, ``rzf_seq``, ``rzf_jobq``, ``rzf_regs``),
one PE of each array (``rzf_score_pe``, ``rzf_out_pe``), the write DMA
(``rzf_wdma``), the normalizer (``rzf_norm``) and the softmax
(``rzf_softmax``). The target needs ``FLOW_HOME`` and is not part of CI.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - step
     - tool
     - work
   * - synth
     - ``syn/top/run.sh``
     - the unit as ``SYN_TOP``: ``read_slang``, ASAP7 RVT cells at the slow
       corner, fakeram7 macros as black boxes, ``netlist.v``
   * - xcheck
     - Icarus Verilog 13
     - the unit's netlist alone, reset from X (below)
   * - top
     - Verilator 5.052
     - top-level cases (``d32`` unless ``GATE_CASE`` names others, comma
       separated) with the netlist in place of the unit's RTL

``GATE_UNITS`` picks some of the units. Each unit writes
``result.txt`` in its folder under ``$(BUILD)/gate``, and the run ends with
a table of pass and fail per unit and step in ``summary.txt``. A unit whose
instance in the top sets a parameter away from its default is synthesized
with that value: ``syn/gate/units.txt`` gives it, and ``syn/top/run.sh``
passes ``SYN_PARAMS`` (``NAME=VALUE``, space separated) to ``read_slang``.
The fault manager is the only such unit (``LS_BUILT = 5'b11111``).

The netlist keeps the unit's hierarchy, so its submodules are renamed
(``rzf_gate_<unit>__<module>``) to keep them apart from the RTL modules of
the same name elsewhere in the design. Its top gets the unit's parameters
back, and an initial block stops the simulation with ``$fatal`` when an
instance passes values other than those it was synthesized for.

Cell models
~~~~~~~~~~~

Icarus reads the platform's cell models unchanged (``*RVT*.v`` and
``empty.v`` under ``platforms/asap7/verilog/stdcell``). Verilator 5.052
reads the combinational ones unchanged too, but not the flops. It
compiles the sequential UDP of the vendor's flop models without an error,
but it updates the UDP's output in the active region, like a blocking
assignment. A flop whose D comes from another flop therefore takes that
flop's new value on the same edge. A chain of three ``DFFASRHQNx1`` cells
with inverters between them shows it: Verilator shifted a bit through all
three flops in one cycle and differed from an RTL shift register in 31 of
40 cycles, and Icarus matched it in every cycle (``make gate-flops``). A
bench of a single flop does not show the race.

The gate build of the top level therefore reads ``syn/gate/flops.v`` in
place of the vendor's sequential file. It models each of the platform's
flops (``DFFASRHQNx1``, ``DFFHQNx1`` to ``x3``, ``DFFHQx4`` and the
negative-edge ``DFFLQN`` and ``DFFLQx4`` cells) as an ``always`` block
with a nonblocking assignment. The build stops when a netlist uses any
other sequential cell of the platform (a latch, clock gate or scan flop),
because it has no model of that cell. With these models the chain bench
matches the RTL in every cycle in Verilator. ``make gate-flops`` runs the
chain bench in the three builds and fails unless Icarus and the functional
models match in every cycle.

Verilator warns about every specify block while parsing, before a
configuration file applies, and about the netlists' bit-level false loops
(``UNOPTFLAT``) in spite of a file waiver, so the gate build turns these
two warnings off on its command line. ``syn/gate/cells.vlt`` waives the
other warnings of the cell models and the netlists. Both simulations run
without delays, so they check function and reset, not timing.

The platform's fakeram7 models are empty black boxes. Where a netlist
places a macro (the write DMA's buffer), both simulations add
``syn/gate/fakeram.v``, which models each macro like our behavioural RAM:
the read data changes only on a read, and the array starts at X. It has
been run in Icarus only (Verilator lints it clean), because no netlist with
macros has been run in the top level.

Top-level case
~~~~~~~~~~~~~~

The gate build is the default build (every option in) with the unit's RTL
file taken out of the file list and the netlist and cell models added. A
PE netlist keeps the PE's module name, so the hierarchical blocks of
``tb_hier.vlt`` still apply: it is verilated once and placed at every
position of its array. The case passes
on the same checks as in the RTL build: every byte written matches the
reference model and no bound checker fires. Four things differ from the
RTL build.

* The throughput probe is left out, as in the stub builds, because it
  reads the sequencer's internal signals. The case does not use it.
* A checker bound into the unit stays when it connects only the unit's
  ports, its parameters, the localparams of the files its RTL includes
  (the netlist's top includes the same files) and nets that the netlist
  still declares under their RTL names. A net that synthesis renamed is
  read on the port of the one submodule it connects to, where the RTL
  connects it to a port of the same name. A checker that reads anything
  else is left out, and the result lists it.
* A checker bound elsewhere that reads into the unit through one of its
  instance paths follows the same rules. The sequencer checker, bound
  into the top, reads ``rld_slot_full`` and ``rld_q_full`` of the main
  sequencer copy. Its netlist has no such nets, so the gate build reads
  them on the ports of the fill submodule (``u_fill``), which carry the
  same bits in the RTL.
* The testbench's injection hooks that read or write a unit's internal
  registers have nothing to reach in a netlist. These are the bit flips of
  the inject suite into the job queue's flops, the lockstep flips in both
  copies of the commit unit (``u_seq.u_main_commit`` and
  ``u_seq.g_pair.u_shadow_commit``) and of the sequencer, and the
  deposits into the fault manager's injection flops (``u_fault``) that
  start the ``ls_seq_sweep_*`` cases and ``ls_seq_cmp_bank_release``. ``syn/gate/units.txt`` lists these paths
  per unit, and the gate build compiles a copy of the testbench in which
  every such hook calls ``$fatal`` instead. A case that uses a hook of
  the unit under test therefore fails at once and is not run on that
  unit.

``make gate-top`` runs several cases on one gate build of one unit:
``GATE_UNIT`` names the unit without its ``rzf_`` prefix (``commit`` by
default) and ``GATE_TOP_CASES`` gives the cases, comma separated. The
default cases are ``d32`` (no fault), ``inj_score_check`` (a checksum
mismatch in the score array, one slice rolled back and run again) and
``ls_seq_cmp_commit`` (a lockstep mismatch of the sequencer pair while
slices commit, with recovery). Each is checked exactly as ``make test``
checks it, against the reference model, byte for byte. The commit unit is the default
because it is small, it sits in the path of every slice and every
rollback, and its netlist takes the place of both copies of the lockstep
pair, whose outputs are compared. Every checker bound into it
connects only its ports and stays in the gate build. The target also
repeats the synthesis and reset steps of the unit (33 s and 9 s for the
commit unit), but keeps a netlist newer than the RTL, and it reuses the gate build of the top level
when neither the netlist nor the sources have changed, so further cases
on the same unit cost only their run. Like ``make gate``, it is not part
of CI.
The gate build uses the same Verilator output split and ``-O1`` model
compile as the RTL testbench build, and ``RZF_BUILD_JOBS`` sets its
compile jobs.

Reset from X
~~~~~~~~~~~~

Icarus starts every flop of the netlist at X, because neither the netlist
nor the cell models set an initial value. The bench holds ``rst_n`` low
for four cycles with every other input at 0, releases it and clocks eight
more cycles with the inputs still at 0. Every output must then be 0 or 1.
An output that carries data may stay X only when ``syn/gate/units.txt``
lists it together with the valid or strobe output that qualifies it, and
that output must read 0. A PE's result has no such output, because the
array tracks which results are valid. As a check of the bench itself, a
run of the commit unit with ``rst_n`` never asserted leaves every output at
X.

Results
~~~~~~~

Every unit of the list was synthesized and passed the check of reset from
X (``make gate``, run as ``syn/gate/gate.py --no-top``). The commit unit,
the fault manager and the sequencer were run on an earlier tree, before
their latest changes. The other units were run again on the current tree
with the same result, and the write DMA, the normalizer and the softmax for
the first time. The flop counts are those of the synthesis report, every
instance counted.

.. list-table::
   :header-rows: 1
   :widths: 16 10 9 12 53

   * - unit
     - cells
     - flops
     - reset from X
     - outputs left X after reset, and why
   * - ``rzf_commit``
     - 21,593
     - 2,770
     - pass
     - none
   * - ``rzf_fault``
     - 2,324
     - 361
     - pass
     - none
   * - ``rzf_seq``
     - 21,933
     - 3,816
     - pass
     - none
   * - ``rzf_jobq``
     - 25,054
     - 3,393
     - pass
     - ``job_desc`` (all 1,024 bits), ``cpl_addr`` (34 of 40) and
       ``cpl_data`` (32 of 512): the descriptor store and the completion
       payload are data flops without reset. ``job_active`` and
       ``cpl_valid`` read 0.
   * - ``rzf_regs``
     - 8,413
     - 1,374
     - pass
     - ``reg_tail_value`` (13 bits): the doorbell value merges the AXI-Lite
       write data and strobes, which are held in flops without reset.
       ``reg_tail_wr`` reads 0.
   * - ``rzf_score_pe``
     - 6,473
     - 252
     - pass
     - ``out_acc`` (32 bits): the accumulator and operand flops have no
       reset (246 of the PE's flop cells)
   * - ``rzf_out_pe``
     - 8,808
     - 293
     - pass
     - ``out_acc`` (32 bits): as in the score PE (290 flop cells without
       reset)
   * - ``rzf_wdma``
     - 133,082
     - 28,016
     - pass
     - the AXI write address (40 bits), length (6 of 8), data, strobes and
       ``WLAST``: payload registers without reset and, for the data, the
       buffer's RAM. ``m_axi_awvalid`` and ``m_axi_wvalid`` read 0.
   * - ``rzf_norm``
     - 738,101
     - 103,311
     - pass
     - the row-state and O read requests' copy, row, bank and address (2
       of 2, 3 of 7, 2 of 2 and 3 of 8 bits) and every field of the write
       beat (``nw_kind`` to ``nw_data``): request registers and the output
       skid buffer without reset. ``n_rs_en``, ``n_rd_en`` and ``nw_valid``
       read 0.
   * - ``rzf_softmax``
     - 465,154
     - 32,211
     - pass
     - every field of the P row (``p_row``, ``p_data``, ``p_alpha``,
       ``p_cmd``, ``p_par``) and the row-state read and write requests'
       copy, row and m and l: pipeline flops without reset. ``p_valid``,
       ``rs_rd_en`` and ``rs_wr_en`` read 0.

No control output of any unit was left X. In this synthesis the fault
manager met its 2,083 ps period with 113 ps of slack before placement.

Each control unit's netlist has then been run in the top level, one unit
at a time (``make gate-top``, ``RZF_BUILD_JOBS=2``, the compiler cache
shared with the RTL builds). The commit and sequencer netlists take the
place of both copies of the sequencer pair, whose outputs are compared in
every cycle. Every case was checked against the reference model, byte for
byte, and no checker fired. The synthesis time is that of the unit alone,
and the build time is that of the gate build of the top level, with the
hierarchical blocks from the cache. Both depend on the load from other
builds on the machine.

.. list-table::
   :header-rows: 1
   :widths: 14 36 10 10 10 20

   * - unit
     - cases
     - result
     - synthesis
     - build
     - checkers
   * - ``rzf_commit``
     - ``d32``, ``inj_score_check``, ``ls_seq_cmp_commit``,
       ``inj_rollback_fault``
     - pass
     - 33 s
     - 820 s
     - all kept
   * - ``rzf_fault``
     - ``d32``, ``inj_score_check``, ``inj_rollback_fault``,
       ``ls_seq_cmp_commit``
     - pass
     - 20 s
     - 587 s
     - all kept
   * - ``rzf_seq``
     - ``d32``, ``inj_score_check``, ``inj_rollback_fault``,
       ``ls_seq_cmp_commit``
     - pass
     - 73 s
     - 1,054 s
     - all kept, two nets read on ``u_fill``
   * - ``rzf_jobq``
     - ``d32``, ``inj_score_check``, ``inj_rollback_fault``,
       ``ring_multi``, ``ring_wrap``, ``stop_on_error``
     - pass
     - 148 s
     - 909 s
     - all kept
   * - ``rzf_regs``
     - ``d32``, ``inj_score_check``, ``inj_rollback_fault``,
       ``slverr_read``, ``slverr_write``, ``engine_reset_mid``
     - pass
     - 71 s
     - 704 s
     - all kept

The cycle counts and errors were the same on every unit's netlist
(``d32`` 1,445 cycles and 0.581 of the error bound, ``inj_score_check``
2,194 cycles and 0.539, ``inj_rollback_fault`` 2,581 cycles and 0.618,
``ls_seq_cmp_commit`` 2,920 cycles and 0.390). The fault manager keeps its
own checker, because the netlist's top includes the localparam file that
gives its settle time. The job queue and the register file keep theirs,
because their netlists still declare the internal nets these checkers
read (``run_loaded`` and ``run_double`` of the job queue, ``irq_status``,
``irq_enable`` and ``fault_status`` of the register file). The commit
unit first ran on the flow before these changes and was run again after
them, with the same four results. The second build took 170 s, most of it
from the compiler cache of the first.

``ls_seq_cmp_commit`` had failed on the commit unit's netlist in an
earlier round, on the sequencer pair's fill release checker, in the same
cycle as in the RTL build of that tree. The checker has been fixed since,
and the case now passes on the netlist. Run alone in Icarus against its
RTL on 4,000 cycles of random inputs (the rare job start, clear, flush
and reload inputs asserted in one cycle of 128, no record flips), the
commit unit's netlist gave the same outputs as the RTL in every cycle.
That bench is not part of the repository.

The first gate build, with the vendor's flop models in Verilator, failed
``d32``, ``inj_score_check`` and ``ls_seq_cmp_commit`` alike on
``a_head_outputs`` of the commit checker, early in the first job. That is
the flop race described under Cell models, not a fault of the netlist.

PE arrays
~~~~~~~~~

A PE netlist in the top level is one hierarchical block, so it is
verilated and compiled once. Verilator's first pass over the whole design
still grows with every instance of the netlist, though, and that process
stays in memory until the build ends. We measured it with ``make
gate-pe-count``, which places the score PE's netlist (6,473 cells) a
given number of times in a small bench. The first pass took 103 MB for
one PE and 1,107 MB for 64, which is 15.9 MB per PE. The simulation of 64
PEs needed about 5 MB. A third run with 256 PEs was stopped when the
machine ran short of memory, with its first pass at 4.2 GB.

The first pass of the commit unit's gate build took 657 MB, and its
second pass, which verilates the top with the blocks in place, 1,878 MB.
With the score PE's netlist at all 256 positions of its array, the first
pass grows by about 256 x 15.9 MB = 4.1 GB, to about 4.7 GB, and it is
still held while the second pass and the compiler run. The build should
therefore peak at about 7 GB. The output PE's netlist has 8,808 cells,
so at the same cost per cell its 256 copies add about 5.5 GB more. Both
arrays at once would need about 12.7 GB, more than half of this machine's
23 GB, and they have not been tried.

We therefore tried the score array alone (``make gate-top
GATE_UNIT=score_pe GATE_TOP_CASES=d32,inj_score_check``), with the score
PE's netlist at all 256 positions and the rest of the design at RTL. The
first Verilator pass allocated 4,527 MB and the second 1,276 MB, and the
build as a whole peaked at 6.8 GB (the processes' resident memory summed
every 5 s). It took 370 s. Both cases passed, ``d32`` in 1,445 cycles at
0.581 of the error bound and ``inj_score_check`` (a checksum mismatch in
this array, one slice rolled back and run again) in 2,194 cycles at 0.539,
with every checker kept. These are the same figures as on the control
units' netlists.

The output array was then run the same way (``make gate-top
GATE_UNIT=out_pe GATE_TOP_CASES=d32,inj_out_check``), with the output PE's
netlist at all 256 positions. The first Verilator pass allocated 6,166 MB
and the second 1,287 MB, and the build peaked at 6.4 GB (summed as above).
The first pass grew by 5.5 GB over the commit unit's, as estimated.
It took 193 s, with most of the compiler's work found in the compiler
cache. Both cases passed with every checker kept, ``d32`` in 1,445 cycles
at 0.581 of the error bound, as above, and ``inj_out_check`` (a checksum
mismatch in the output array, one slice rolled back and run again) in
2,284 cycles at 0.564. An earlier build of the same netlist was stopped
by the kernel's out-of-memory killer at 6.1 GB, while other builds on the
machine held about 8 GB, so a build of one array needs about 7 GB free.

The two arrays have not been run together, and neither has
``syn/gate/gate.py --together``.
