Register file
=============

The register file (``rzf_regs``) is the AXI4-Lite slave behind the register
map of the Interface chapter. It stores the configuration, the interrupt
state, the fault and safety registers and the performance counters. The
queue state (head, tail, busy, halted, resetting) belongs to the job queue,
which the register file reads through and to which it forwards the doorbell
and the control pulses.

==================== =================================================
module               contents
==================== =================================================
``rzf_regs``         configuration registers and their parity, write
                     decode, read mux
``rzf_regs_axil``    AXI4-Lite request capture and responses
``rzf_regs_status``  interrupt status, ``STATUS.FATAL``, queue results
                     and the fault log
``rzf_regs_perf``    the eight performance counters and their decode
``rzf_perf_counter`` one 64-bit counter with its latched high word
==================== =================================================

Request handling
----------------

Each channel has a flop that holds its request, and every ready and valid
output is a flop. A write executes in the cycle after both its address and
its data are held, which may be the cycle after they arrive together or
later if one of them comes first. A read executes in the cycle after its
address is held. The response goes out in the cycle after execution, and the
channel takes its next request in the cycle after the response is accepted.

===== ========================================= ==========================================
cycle write                                     read
===== ========================================= ==========================================
0     ``AW`` and ``W`` accepted (in any order)  ``AR`` accepted
1     register updated at the end of the cycle  value sampled, ``_LO`` latch taken
2     ``bvalid``                                ``rvalid``
===== ========================================= ==========================================

A read and a write accepted in the same cycle both execute in cycle 1. The
read samples the registers before the write changes them, so it returns the
old value, as the Interface chapter asks. The control pulses of a write
(``reg_eng_reset``, ``reg_resume``, ``reg_tail_wr``, ``reg_ring_size_wr``)
are driven in its execution cycle, so the job queue's reaction is visible to
any read that executes from the next cycle on. For example, a read of
``STATUS`` executed right after the write to ``CTRL.ENGINE_RESET`` already
returns ``RESETTING = 1``.

The port is reset by the synchronized reset. While it is low every ready and
valid output is 0, and a request presented in the first cycle after the
external reset rises waits until the synchronizer releases, then is served
normally.

Registers
---------

Offsets, fields and reset values are those of the Interface chapter and of
``rzf_regs.vh``. The points below are the ones the map leaves to the
implementation.

* Writes honour byte strobes. A write with no strobe for the bytes of a
  field leaves it alone, and a write to ``RING_SIZE`` without byte 0 is not
  a size write and does not clear head and tail.
* A write to ``CTRL`` while an engine reset runs is ignored with ``OKAY``, so
  a second ``ENGINE_RESET`` has no effect and ``ENABLE`` cannot change in the
  middle of the reset.
* ``RING_TAIL`` is not stored here. Its strobe-merged value goes to the job
  queue as a doorbell, which checks it and keeps the tail.
* ``JOBS_DONE``, ``LAST_STATUS`` and ``LAST_ERR_ADDR`` follow the job
  queue's completion events. ``LAST_ERR_ADDR`` changes only for a completion
  with a bus-error status. All three are cleared when an engine reset
  finishes, since the Interface chapter does not list them among the kept
  items.
* ``IRQ_STATUS`` and ``FAULT_STATUS`` are W1C. A bit that hardware sets in
  the same cycle as a write clears it stays set. ``irq`` is the registered OR
  of ``IRQ_STATUS & IRQ_ENABLE``.
* ``SELFTEST.START`` is set by the write and stays 1 until
  ``flt_selftest_done``. ``SELFTEST.PASS`` and ``SELFTEST.FAIL`` read the
  fault manager's ``flt_selftest_pass`` and ``flt_selftest_fail`` directly. ``INJ_CTRL.ARM`` is cleared by ``flt_inj_done``
  unless a write to ``INJ_CTRL`` comes in the same cycle. Bits of
  ``INJ_CTRL`` and ``INJ_ADDR`` outside their fields read 0.
* ``STATUS.FATAL`` is set by ``flt_fatal_event`` and cleared only by reset.

Configuration parity
--------------------

With the safety layer every stored configuration register has one even
parity bit, written in the same cycle as the register from the value it
takes. Every cycle the stored bits are compared with the parity of the
registers, and a mismatch is registered into ``reg_par_err``, one cycle
later. The output stays high for as long as the register holds the wrong
value, so a write of a fresh value clears it again. The fault manager makes
it fatal with the cause CONFIG_PARITY.

=================== ===================================== =================
register            bits covered                          reset parity
=================== ===================================== =================
``CTRL``            ``ENABLE``, ``STOP_ON_ERROR``         0
``IRQ_ENABLE``      [5:0]                                 0
``RING_BASE_LO``    [31:7]                                0
``RING_BASE_HI``    [7:0]                                 0
``RING_SIZE``       [3:0], after the clamp                1
``WATCHDOG_LIMIT``  [31:0]                                1
``DEADLINE_MARGIN`` [31:0]                                1
``SCRUB_INTERVAL``  [31:0]                                1
``SELFTEST``        ``START``                             0
=================== ===================================== =================

``SELFTEST.START`` is also cleared by ``flt_selftest_done``, and its parity
bit is cleared with it. ``INJ_CTRL``, ``INJ_MASK`` and ``INJ_ADDR`` have no
parity, because their values are meant to disturb the datapath, and
``RING_TAIL`` is kept (and protected) by the job queue. The W1C, RO and
counter registers are status, not configuration. Without the safety layer
there are no parity bits and ``reg_par_err`` is 0.

The top level ORs ``reg_par_err`` with the job queue's parity error of its
descriptor copy and its control-state error into the fault manager's
``reg_par_err`` input.

Performance counters
--------------------

Each counter is split into two 32-bit halves. The carry out of the low half
is registered and added to the high half one cycle later, so no stage holds
more than a 32-bit add. A read of a ``_LO`` word latches the high half plus
any pending carry, which is the high word that belongs with the low word just
read, and the ``_HI`` word returns that latch. Counters count only while
``CTRL.ENABLE`` is 1. ``PERF_MACS`` adds one for each of ``perf_score`` and
``perf_out`` in a cycle, and ``PERF_BUSY`` counts ``jq_busy``. Writing 1 to
``PERF_CTRL[0]`` clears all eight counters in the write's execution cycle,
and a read executing in that cycle returns the value before the clear.

Build options
-------------

``BUILD_CFG`` is a constant from the three top-level parameters, the K/V slot
count and the largest head dimension. Its safety bit is 1 only with
``RZF_HAS_SAFETY = 1``. The field positions of ``BUILD_CFG``,
``FAULT_CAUSE``, ``FAULT_ECC_ADDR``, ``SELFTEST``, ``INJ_CTRL`` and
``INJ_ADDR`` are the shared localparams (``RZF_BUILD_*``, ``RZF_CAUSE_*``,
``RZF_ECC_ADDR_*``, ``RZF_SELFTEST_START``, ``RZF_INJ_*``), and the masks of
the ``INJ_CTRL`` and ``INJ_ADDR`` bits that read back are built from them. With ``RZF_HAS_SAFETY = 0`` the fault
and safety registers read 0, their writes are ignored with ``OKAY``, and
their outputs to the fault manager are 0. ``FAULT_STATUS.UNCORRECTABLE`` and
``FAULT_STATUS.DEADLINE`` still follow ``flt_status_set`` and W1C in that
build. Fault events, fatal events and the fault counters are ignored without
the safety layer.

Ports beyond the contract
-------------------------

The Unit interfaces section does not cover the register file, so every port
other than the AXI4-Lite port and ``irq`` is listed here.

======================== ===== ===== ==================================================
port                     dir   width meaning
======================== ===== ===== ==================================================
``reg_enable``           out   1     ``CTRL.ENABLE``
``reg_stop_on_error``    out   1     ``CTRL.STOP_ON_ERROR``
``reg_eng_reset``        out   1     pulse when a write sets ``CTRL.ENGINE_RESET``
``reg_resume``           out   1     pulse when a write sets ``CTRL.RESUME``
``reg_ring_base``        out   40    ring base address
``reg_ring_log2``        out   4     ``RING_SIZE``, clamped to 1 .. 12
``reg_ring_size_wr``     out   1     pulse for an accepted ``RING_SIZE`` write
``reg_tail_wr``          out   1     pulse for a ``RING_TAIL`` write (doorbell)
``reg_tail_value``       out   13    strobe-merged tail written
``jq_head``, ``jq_tail`` in    13    ring indices for ``RING_HEAD`` and ``RING_TAIL``
``jq_busy``              in    1     ``STATUS.BUSY``, also gates ring configuration writes
``jq_halted``            in    1     ``STATUS.HALTED``
``jq_resetting``         in    1     ``STATUS.RESETTING`` and ``CTRL.ENGINE_RESET``
``jq_queue_empty``       in    1     ``STATUS.QUEUE_EMPTY``
``jq_doorbell_err``      in    1     pulse that sets ``DOORBELL_ERROR``
``jq_done``              in    1     pulse when a job completes
``jq_done_word0``        in    32    its record word 0, for ``LAST_STATUS``
``jq_done_irq``          in    1     its descriptor had ``IRQ_ON_DONE``
``jq_done_bus_err``      in    1     its status is a bus error
``jq_done_err_addr``     in    40    its failing address
``jq_halt``              in    1     pulse when the queue halts
``jq_cleared``           in    1     pulse when an engine reset finishes
``flt_status_set``       in    12    per-bit set pulses for ``FAULT_STATUS``
``flt_event_valid``      in    1     pulse for a fault-collector event, with ``flt_event_class``
``flt_fatal_event``      in    1     pulse for a fatal fault, with ``flt_fatal_class`` and ``flt_fatal_unit``
``flt_corrected_inc``    in    1     pulse that counts a corrected ECC error
``flt_recovered_inc``    in    1     pulse that counts a recovery
``flt_refetched_inc``    in    1     pulse that counts a refetch
``flt_ecc_log``          in    1     pulse that logs ``flt_ecc_region`` (8) and ``flt_ecc_word`` (16)
``flt_selftest_done``    in    1     pulse when the self-test finishes
``flt_selftest_pass``,   in    6, 6  ``SELFTEST.PASS`` and ``SELFTEST.FAIL``
``flt_selftest_fail``
``flt_inj_done``         in    1     pulse when the injection is made
``reg_watchdog_limit``   out   32    ``WATCHDOG_LIMIT``
``reg_deadline_margin``  out   32    ``DEADLINE_MARGIN``
``reg_scrub_interval``   out   32    ``SCRUB_INTERVAL``
``reg_selftest_run``     out   1     ``SELFTEST.START``, high while the self-test runs
``reg_inj_ctrl``         out   32    ``INJ_CTRL``
``reg_inj_mask``         out   32    ``INJ_MASK``
``reg_inj_addr``         out   32    ``INJ_ADDR``
``reg_par_err``          out   1     level: a configuration register disagrees with its parity bit
``perf_score``           in    1     score array computes, 1,024 multiply-accumulates
``perf_out``             in    1     output array writes an O word, 1,024 multiply-accumulates
``perf_stall_kv``        in    1     issue cycle lost waiting for a K/V tile
``perf_stall_q``         in    1     issue cycle lost waiting for a Q block
``perf_stall_bank``      in    1     issue cycle lost to bank or row-state interlocks
``perf_stall_wr``        in    1     the normalizer waits on the write DMA
======================== ===== ===== ==================================================

Verification
------------

``regs_map`` runs the register file over AXI4-Lite with a stand-in for the
job queue and the fault manager, in the default build and (as
``regs_map_min``) with every option omitted. The expected values come from a
table of the Interface chapter's register map written in the testbench. It
covers every register's reset value and access type, byte strobes, unmapped
reads and writes, W1C and W1S bits, a set meeting a clear, a read and a write
accepted in the same cycle, the ``_LO``/``_HI`` latch across a carry into the
high word, an access in the first cycle after reset and a reset in the middle
of a write. It counts every cycle with ``reg_par_err`` high during all of
these accesses and expects none. It then flips one stored bit of each of the
nine covered registers with a force in the testbench (two different bits of
``RING_BASE_LO``), expects ``reg_par_err`` within four cycles and still five
cycles after that, and expects it low again after a register write of a new
value (for ``SELFTEST``, after ``flt_selftest_done``). A changed ``INJ_MASK``
must raise nothing. In ``regs_map_min`` the same flips must leave
``reg_par_err`` at 0. ``regs_header`` compares the C header with the shared
localparams, the field positions and widths of the fault, self-test and
injection registers included. ``rzf_axil_chk`` and ``rzf_regs_chk`` are bound to every
instance.
