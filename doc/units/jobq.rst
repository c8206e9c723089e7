Job queue
=========

The job queue (``rzf_jobq``) walks the descriptor ring, runs one job at a
time and writes each job's completion record. It holds two descriptors: the
prefetched one, which is fetched and checked while the previous job runs, and
the running one, which it presents to every unit as ``job_desc``. When a
job's record is handed to the write DMA, the prefetched descriptor moves into
the running slot in the same cycle and ``job_start`` follows in the next, so
jobs run back to back without waiting for a descriptor fetch.

===================== ============================================================
module                contents
===================== ============================================================
``rzf_jobq``          descriptor store and check, the two controller copies and
                      their comparison, descriptor parity
``rzf_jobq_ctrl``     ring pointers, halting, job states, errors and counts
``rzf_jobq_fetch``    descriptor fetch and the prefetch flags
``rzf_jobq_record``   completion record, the record awaiting its response and
                      the completion events
``rzf_jobq_store``    prefetched and running descriptors with SECDED check bits
                      and word parity
``rzf_jobq_check``    descriptor validation, two register stages
===================== ============================================================

Ring
----

The queue keeps four 13-bit ring indices, all modulo ``2^(n+1)``: the head
(next descriptor to complete), the tail (doorbell), the take index (next
descriptor to become a job) and the fetch index (next descriptor to fetch).
The head trails the take index by the jobs whose records are still out, and
the fetch index leads it by at most one prefetched descriptor.

A doorbell is checked against the head before any advance in the same cycle.
The new tail is refused, and ``DOORBELL_ERROR`` raised, when
``(tail - head) mod 2^(n+1) > 2^n``. A head advance and a tail write in one
cycle therefore both take effect when the tail fits the old head, and a tail
that fits only after the advance is refused. For example, with ``n = 2``,
head 0, tail 4 and the record of job 0 answered in the cycle software writes
tail 5, the head moves to 1 and tail 5 is refused. The written tail is masked
to ``n + 1`` bits. A ``RING_SIZE`` write, which the register file accepts
only while the queue is idle and disabled, sets all four indices to 0.

Descriptor fetch
----------------

A fetch starts when the queue is open (``ENABLE`` set, not halted, no halt
pending, no engine reset, no fatal fault), no descriptor is prefetched or in
flight, ``job_abort`` is low and the fetch index differs from the tail. The
address ``RING_BASE + (index mod 2^n) * 128`` is computed into the
``dsc_req_addr`` register, and the two response beats are encoded into
SECDED codewords as they arrive. ``dsc_rsp_err`` on either beat marks the
descriptor as failed.

When the queue closes, the prefetched descriptor is dropped, a fetch in
flight is marked so that its response is thrown away, and the fetch index
goes back to the take index, so the same descriptor is fetched again when
the queue opens. This is what happens when ``ENABLE`` is cleared in the
middle of a job. The running job completes, and the next descriptor waits.

Descriptor check
----------------

The check runs on the prefetched descriptor in two register stages. The
first evaluates each rule on its own and the second ORs them. A descriptor
whose last beat arrives in cycle ``t`` can be taken from cycle ``t + 3`` on.

======= ================================================================
stage   work
======= ================================================================
1       one flag per rule: ``d``, ``G``, zero sizes, reserved bits and words,
        options against the build, 16-, 4- and 64-byte alignment, row
        strides against one row
2       any flag set
======= ================================================================

The rules are those of the Interface chapter's descriptor errors. Bits
``[31:8]`` of the high word of every 40-bit address count as reserved. A row
stride is compared with ``d`` times the element size of its tensor (1 or 2
bytes for Q, K and V, 2 or 4 for O).

Jobs
----

=================== =========================================================
state               meaning
=================== =========================================================
``RUN_IDLE``        no job
``RUN_ACTIVE``      ``job_active``, waiting for ``seq_done`` or an error
``RUN_WAIT_WR``     waiting for ``wr_idle`` and the previous record's answer
``RUN_DRAIN``       ``job_abort``, waiting for ``seq_idle`` (or the fault
                    manager's ``flt_abort_done``), ``rd_idle``, ``wr_idle``
                    and the previous record's answer
``RUN_CLEAR``       ``eng_clear`` pulse, ``job_abort`` still high
``RUN_RECORD``      ``cpl_valid`` until the write DMA takes the record
``RUN_RESTART``     ``job_abort``, waiting for ``rd_idle``, ``wr_idle``, the
                    descriptor fetch and the previous record's answer
``RUN_SWEEP``       ``job_abort``, waiting for the scratchpad sweep after the
                    restart's ``eng_clear``
=================== =========================================================

When a descriptor that passes the check is taken, ``job_active`` rises and
``job_start`` pulses in the next cycle. After ``seq_done`` the
queue waits for ``wr_idle`` and for the answer to the previous record, then
offers the record. ``job_active`` falls when the record is taken, unless the
next job starts in the same cycle.

A descriptor that fails the check never starts the datapath. It waits for
the previous record like any job, and its record carries ``DESC_ERROR``. As
in the reference model, the record goes to ``COMPLETION`` rounded down to 64
bytes when that field itself is misaligned. A descriptor whose fetch failed
has no usable completion address, so it gets no record. Once the previous
record is answered it completes with ``READ_ERROR`` and the descriptor's
address as the error address, the head advances and the interrupt and
``LAST_STATUS`` report it.

Errors
------

While a job is active, the first of these sets its status, and later ones
are ignored. Errors arriving in the same cycle go by this order.

============================================================= ================= ===============
input                                                         status            ``ERR_ADDR``
============================================================= ================= ===============
``flt_fatal``                                                 ``FATAL``         0
``spad_uncorrectable``, or a double-bit error in ``job_desc`` ``UNCORRECTABLE`` 0
``rd_err``                                                    ``READ_ERROR``    ``rd_err_addr``
``wr_err``                                                    ``WRITE_ERROR``   ``wr_err_addr``
``cmt_timeout``                                               ``TIMEOUT``       0
============================================================= ================= ===============

An error raises ``job_abort`` and the queue waits until the sequencer, the
read DMA and the write DMA are idle and the previous record is answered. It
then pulses ``eng_clear`` once, so that no unit carries state from the
aborted job into the next (for example a beat the normalizer could not hand
over while ``job_abort`` held the write DMA closed), drops ``job_abort`` and
offers the record. ``rd_err`` must not pulse for a descriptor fetch, whose
error comes with ``dsc_rsp_err``.

The fault manager must stop recovering in the cycle in which the abort is
decided, not one cycle later, or it would count a rollback that the abort
then gives up. ``job_abort_due`` is therefore ``job_abort`` ORed with the
conditions that raise it in the next cycle: an error while the job collects
(``RUN_ACTIVE``, or ``RUN_WAIT_WR`` once started) and the ``ENGINE_RESET``
pulse. It is combinational from the error inputs and is taken from the first
copy. The restart's own abort is left out, because the fault manager asks
for it.

Every way into ``RUN_DRAIN`` sets the status in the same cycle, so a job that
is in ``RUN_DRAIN`` with status OK can only have got there through an upset
of the controller. Its status is then set to ``FATAL``, so that the record
of an aborted job never says OK.

Records and completion
----------------------

The record is built from flops that stop changing when it is offered:
status and flags, the decoded ``TAG``, the ring index, the masked count, the
error address, ``CYCLES`` and ``RECOVERIES`` (``flt_rollback`` pulses,
saturating). ``CYCLES`` is defined in the Interface chapter (Completion
record). The counter is cleared at the take and counts every cycle in which
a job is loaded and not yet in ``RUN_RECORD``, so it stops at the edge that
raises ``cpl_valid``. ``NAN``, ``OVERFLOW`` and the masked count collect
``nrm_nan``, ``nrm_overflow`` and ``nrm_masked`` while the job is active or
draining. ``CORRECTED`` is set by ``flt_corrected`` or by a corrected error
in the running descriptor. Descriptor and record words are
``RZF_DESC_WORD_W`` (32) bits wide.

With the safety layer the fault manager owns two of the error inputs. A
deadline miss is recovered by a rollback, and a double-bit error is
refetched unless it is in ``O`` or the row state. In that build the top
level must therefore tie ``cmt_timeout`` low here and drive
``spad_uncorrectable`` from the fault manager's ``flt_uncorrectable`` (and
the commit record's double error). ``flt_fatal`` closes the queue like a
halt and ends the running job through the same drain as any error, which
waits until the read DMA has no read ID outstanding and the write DMA has
every response, and then writes the record with ``FATAL``. After a fatal
fault nothing commits any more, so the sequencer never becomes idle. The
fault manager flushes the arrays instead, and the top level gives this unit
``seq_idle | flt_abort_done`` as its ``seq_idle``, so the drain waits for
the two DMAs and for that flush. No ``eng_clear`` follows, which leaves
the engine as it stopped until ``rst_n`` or an engine reset.

At most one record is out. When the write DMA answers it with ``cpl_done``,
the head advances and ``jq_done`` carries the record's word 0 to the register
file one cycle later. A failed record write (``cpl_err``) is reported there
as ``WRITE_ERROR`` with the record's address, and it halts the queue under
``STOP_ON_ERROR``. The record in memory, if written at all, still holds the
job's own status.

Halting
-------

With ``STOP_ON_ERROR`` set, a record with a status other than OK leaves a
halt pending. No further descriptor is taken or fetched, and the prefetched
one is dropped. When the record is answered the head advances, ``HALTED``
rises and ``jq_halt`` pulses. ``reg_resume`` clears ``HALTED``.

Restart
-------

The fault manager pulses ``flt_restart`` when the sequencer pair's copies
disagree and the pair's record cannot back a reload (see the fault
manager's page). A reload involves the job queue not at all. A job that has started and has not
yet offered its record, that is in ``RUN_ACTIVE`` or in ``RUN_WAIT_WR``
after its ``seq_done``, is then run again:

1. ``job_abort`` rises and the queue stops fetching. The sequencer keeps its
   uncommitted slices, because the fault manager's hold lets nothing commit.
2. Once ``rd_idle``, ``wr_idle``, the descriptor fetch and the previous
   record's answer allow it, the queue pulses ``eng_clear``.
3. It waits until ``spad_init_busy`` has fallen after the clear.
4. It pulses ``job_start`` for the same running descriptor and, in the same
   cycle, ``jq_restarted``. ``job_active`` stays high throughout.

A prefetched descriptor stays where it is and is taken after the restarted
job. No record is written for the first run. ``NAN``, ``OVERFLOW`` and the
masked count start over at the restart, because the drains are written
again. ``CYCLES``, ``CORRECTED`` and ``RECOVERIES`` cover the whole job, and
the restart itself is counted in ``RECOVERIES`` through the fault manager's
``flt_rollback`` pulse. Errors reported while the queue waits are not
collected, since they belong to the abandoned run, except ``flt_fatal``,
which ends the job through the error drain with ``FATAL``.

Any other ``flt_restart`` (no job, a job already draining after an error or
offering its record, a job that never started, an engine reset in progress,
or an error in the same cycle) is answered with ``jq_restarted`` in the next
cycle and changes nothing else, because the fault manager keeps its hold
until the answer. A restart in progress is answered when it ends, also when
an engine reset or a fatal fault ends it.

The Unit interfaces section allows ``eng_clear`` only while every unit is
idle. After a restart request the sequencer stays busy until the clear, so
the queue then waits for the AXI side only and clears the sequencer as it
stands. After a fatal fault it waits for ``seq_idle`` as well, which the
fault manager's ``flt_abort_done`` raises once its flush has settled
(Fault manager, Fatal).

Engine reset
------------

``reg_eng_reset`` sets ``RESETTING``. A record that is already offered is
let through and answered, because ``cpl_valid`` is never withdrawn. Otherwise
``job_abort`` rises at once. When the sequencer, both DMAs and the descriptor
fetch are idle and no record is out, the queue pulses ``eng_clear`` (with
``job_abort`` still high), sets the ring indices to 0, drops both
descriptors, clears ``HALTED`` and the pending halt, and pulses
``jq_cleared``. The running job gets no record. A doorbell written during the
reset is overwritten by the clear.

After a fatal fault the sequencer is not idle, so the engine reset waits for
the two DMAs, the descriptor fetch, the record and the fault manager's
flush (``flt_abort_done`` on ``seq_idle``), as the fatal drain did. Its
``eng_clear`` also ends the fault manager's fatal state, and the queue takes
descriptors again once ``flt_fatal`` has fallen.

Descriptor protection
---------------------

Both stored descriptors are sixteen SECDED(72,64) codewords. The running
copy is decoded on its way to ``job_desc``. A single-bit error is corrected
at the output and written back in the next cycle, with the check bit fixed
when the error was in a check bit, and raises ``jq_ecc_corrected`` for one
cycle in the cycle after. A double-bit error ends the running job with
``UNCORRECTABLE`` and raises ``jq_ecc_uncorrectable`` for one cycle in the
cycle after it first shows, since the error stays until the next
descriptor is loaded. ``jq_ecc_word`` holds the lowest codeword with the
error. The top level connects all three to the fault manager, which counts,
logs and reports them (Architecture, Fault manager).

Each of the 32 descriptor words also carries a parity bit (Architecture,
Operand and configuration parity). It is formed from the response beat, like
the check bits, and moves into the running copy with the descriptor. While a
descriptor is loaded, the parity of every corrected word of ``job_desc`` is
compared with its stored bit in one register stage and the results are ORed
in a second, so ``jq_par_err`` is high two cycles after a word goes wrong and
for as long as it stays wrong. The check sits behind the decoder rather than
on the stored bits, so that a single-bit upset, which the decoder corrects,
is not also reported as a parity error. What it catches is a wrong word on
``job_desc`` with the stored bits intact or miscorrected: a fault in the
decoder or the correction, an upset of three or more bits in one codeword,
or an upset of the stored parity bit itself. The job queue does not act on
``jq_par_err``. The top level ORs it into the fault manager's configuration
parity input, which makes it fatal.

Control-state comparison
------------------------

With ``RZF_HAS_SAFETY = 1`` the job queue holds two copies of its controller
(``rzf_jobq_ctrl`` with its fetch and record modules), driven by the same
inputs (Architecture, Operand and configuration parity). Every output leaves
from the first copy. Each copy presents every one of its flops on
``ctl_state`` (469 bits), and an ``rzf_ls_cmp`` comparator XORs the two
vectors in one register stage and ORs the groups in a second. A difference
sets the ``jq_ctl_err`` flop one cycle later, three cycles after the upset,
and it stays set until ``rst_n``.

The comparator takes part in the comparator self-test. A ``jq_selftest``
pulse starts its walk, and for ``RZF_LS_ST_CYCLES + 2`` (142) cycles from
the pulse its output goes to ``jq_st_mismatch`` for the fault manager
instead of setting ``jq_ctl_err``. A real difference in that window is
caught when the window ends, as long as the two copies still differ.

=============================== ====================================================
covered flops                   examples
=============================== ====================================================
ring                            head, tail, take and fetch indices, halted, halt
                                pending, resetting, the doorbell, halt and clear
                                events
fetch                           busy, drop, error, request valid and address, the
                                prefetch flags and check delay
running job                     state, started, no record, index, status, error
                                address, NaN, overflow, CORRECTED, masked count,
                                cycles, recoveries, ``job_active``, ``job_start``,
                                ``eng_clear``, ``cpl_valid``, stopped, restart answer
record                          the record awaiting its response and the
                                completion event to the register file
=============================== ====================================================

The descriptor store and the check are not duplicated, because the SECDED
code and the word parity protect them. The two copies run in the same cycle,
without the lag of the lockstep pairs, because the fault model is an upset of
one flop. We keep the flag until ``rst_n`` rather than clearing it with an
engine reset, because the engine reset is run by the state that failed and
the two copies need not agree again afterwards. The top level ORs
``jq_ctl_err`` into the fault manager's configuration parity input like
``jq_par_err``, so it is fatal with class 15 from unit 9 and sets
``FAULT_STATUS.CONFIG_PARITY``, and an engine reset makes the unit fatal
again at once.

The fatal fault normally ends the running job with ``FATAL``. An upset in
the first copy acts on the outputs during the three cycles before the flag
rises, and in those cycles it can still send one record with a wrong field.
An upset of the first copy's job state can also leave the job without a way
to its record (for example ``RUN_RECORD`` without ``cpl_valid``), so the job
never completes and only the fatal indication reports it. Without the safety
layer there is one copy and ``jq_ctl_err`` is 0.

Ports beyond the contract
-------------------------

The register-side ports are listed in the Register file page, and the others
are these.

======================== ===== ===== ==============================================
port                     dir   width meaning
======================== ===== ===== ==============================================
``job_abort_due``        out   1     ``job_abort``, and the cycle before it rises for
                                     an error or an engine reset, to the fault manager
``flt_fatal``            in    1     level, high while the engine is fatal, which
                                     ends the job and closes the queue
``flt_rollback``         in    1     pulse per recovery, counted in ``RECOVERIES``
``flt_corrected``        in    1     pulse for a corrected error during the job
``flt_restart``          in    1     pulse, restart the running job
``jq_restarted``         out   1     pulse, the restart request is answered (with
                                     the new ``job_start`` when the job restarts)
``spad_init_busy``       in    1     the scratchpad's sweep after ``eng_clear``
``jq_ecc_corrected``     out   1     a single-bit error in the running descriptor
``jq_ecc_uncorrectable`` out   1     a double-bit error in the running descriptor
``jq_ecc_word``          out   4     codeword of the last reported error
``jq_selftest``          in    1     pulse, start the controller comparator's walk
``jq_st_mismatch``       out   1     the comparator's output during its walk
``jq_par_err``           out   1     level, a word of ``job_desc`` fails its parity
``jq_ctl_err``           out   1     level, the two controller copies have differed
                                     since ``rst_n``
======================== ===== ===== ==============================================

Corner cases
------------

* ``seq_done`` must come after the last ``wr_drain_done`` of the job.
  ``wr_idle`` is also high before the normalizer has handed its first beat
  to the write DMA, so the queue relies on this order to not offer the record
  early.
* Back to back jobs keep ``job_active`` high across the boundary, and
  ``job_start`` marks the new job.
* A tail written backwards, below descriptors already fetched, does not
  recall them.

Verification
------------

``jobq_ring`` and ``jobq_ring_min`` (FP8 and bias omitted) run the queue
with behavioural stand-ins for the read DMA (descriptor memory with latency
and error injection), the sequencer (done after a set number of cycles, with
scripted error and normalizer pulses) and the write DMA (record answers with
latency, or by hand). They cover plain jobs, ring wrap, a full ring and a
refused doorbell, a doorbell in the same cycle as a head advance, prefetch
(every back-to-back job checked to start in the cycle after the previous
record), every error input, a fetch error, a record error, stop-on-error with
halt and resume, ``ENABLE`` cleared in mid-job, an engine reset in mid-job,
single- and double-bit flips in the running descriptor, and a fatal fault.
The sequencer stand-in stays busy from a restart request or a fatal fault to
the next ``eng_clear``, except that after a fatal fault it reports idle 18
cycles after ``flt_fatal`` rises, as the fault manager's ``flt_abort_done``
does through the top level. A fault-manager stand-in clears ``flt_fatal`` on
``eng_clear``, and a scratchpad stand-in sweeps for 25 cycles after every
clear. No ``eng_clear`` may come while ``flt_fatal`` is high before those
18 cycles have passed.

Later cases cover an engine reset after a fatal fault (the clear comes once
the flush has settled, and two new jobs then complete), an engine reset
written in the cycle in which ``flt_fatal`` is seen (the clear waits for
the 18 cycles, and a new job then completes) and restarts: once in
mid-job with masked, NaN and IRQ flags set before the restart, twice in one
job, once in the cycles after ``seq_done``, with the next job prefetched and
the DMAs kept busy for 30 and 40 cycles after the request. Each restarted job
must start again only after the sweep, with its own descriptor, and write
one record whose flags and masked count are those of one run and whose
``RECOVERIES`` counts the restarts. ``CYCLES`` is not checked for these
jobs. A restart request while idle must be answered without a
clear or a start. For the parity, a corrected single-bit flip must not raise
``jq_par_err``, and a forced stored parity bit and a forced decoder output
bit must each raise it after two cycles and for as long as they last.
``jq_par_err`` must stay low in every other case.
For the descriptor check, ``gen_desc_cases.py`` writes several hundred
descriptors, each rule alone and next to its passing neighbour plus random
ones, with the status the reference model gives for each build.
``rzf_jobq_chk`` is bound to every instance. It also requires every
``flt_restart`` to be answered once by ``jq_restarted``, a ``job_start``
during a restart to come with the answer, ``job_abort_due`` with every
``job_abort`` and in the cycle before one that rises during a job (except
after ``flt_restart``), and ``eng_clear`` to come only
when the DMAs are idle and the sequencer is idle or stopped by a restart
request or a fatal fault since the last clear. Its descriptor stability
assertion is switched off while the decoder output is forced.

The last part of ``jobq_ring`` flips one random bit of each of the 49 flop
groups of the controller, once in the first copy and once in the second,
each during a job. ``jq_ctl_err`` must be low two cycles after the flip,
high three cycles after it and still high 20 cycles later, and low after the
``rst_n`` that follows. During a flip of the first copy the traffic checks
and ``rzf_jobq_chk`` are off until that reset, since the flip is meant to
disturb the outputs. ``jq_ctl_err`` must stay low in every other case, and ``rzf_jobq_chk``
requires it to stay high once set until ``rst_n``. Three
top-level cases (``top_jq_ctl_run_masked``, ``top_jq_ctl_shadow_state`` and
``top_jq_ctl_shadow_head``) flip the masked count of the first copy, the job
state of the second and the ring head of the second through a testbench
hook, and require a fatal fault with class 15 from unit 9,
``FAULT_STATUS.CONFIG_PARITY`` and a job record with ``FATAL``. Three planted
errors, applied to copies of the RTL, made ``jobq_ring`` fail: a restart
that does not wait for the DMAs (caught by the checker), flags not cleared
at the restart (masked count doubled) and a restart that does not wait for
the sweep.
