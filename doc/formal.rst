Formal proofs
=============

A few rules of the design are proven with SymbiYosys rather than simulated:
the scratchpad ECC code, two invariants of the commit controller and, within
a bound, the epoch rule of the read DMA's scratchpad writes. Yosys
reads the RTL and the property modules through ``read_slang``. It takes
immediate assertions but no implications or sequences, so every property is
written as one expression over registered history, and the property module
keeps its own flops of the previous cycle. The checkers in ``dv/checkers``
carry the simulation form of these rules as concurrent SVA for Verilator.

Each proof is one ``.sby`` file in ``syn/formal`` with its property module.
For the combinational primitives the property module is the top and builds a
miter around the encoder and the decoder. For a sequential unit the unit is
the top, every input is left free, and the property module is bound into it
with ``bind`` and ``.*``, so it sees internal state by name and needs no
change when the unit gains ports. Reset is assumed in the first cycle only.

===================== ========================= ================= ===== ========== ============
proof                 top                       engine            depth run time   result
===================== ========================= ================= ===== ========== ============
``secded``            ``rzf_formal_secded``     ``abc pdr``       1     36 to 50 s proved
``ecc256``            ``rzf_formal_ecc256``     ``abc pdr``       1     53 to 85 s proved
``commit``            ``rzf_commit``            ``smtbmc yices``, 10    6 to 10 s  proved
                                                k-induction
``rdma``              ``rzf_rdma``              ``abc bmc3``      30    about      no failure
                                                                        130 s      in 30 cycles
``seq_kvfill``        ``rzf_formal_seq_kvfill`` ``smtbmc yices``, 4     about 20 s proved
                                                k-induction
``seq_kvfill_window`` ``rzf_seq``               ``smtbmc yices``, 4     about 12 s proved
                                                k-induction
``tile_key``          ``rzf_tile_loader``       ``smtbmc yices``, 4     about 1 s  proved
                                                k-induction
===================== ========================= ================= ===== ========== ============

The run times are wall-clock times on one core of a loaded machine. A depth
of 1 is complete for the two miters, because they hold no state.

SECDED(72,64)
-------------

``rzf_formal_secded`` encodes a free 64-bit data word, flips none, one or two
bits of the 72-bit codeword and decodes the result. The solver picks the
data, the number of flips and both positions (``first_bit`` and
``second_bit``, 0 to 71, different for two flips).

=========================== ==============================================================
assertion                   holds for every data word
=========================== ==============================================================
``f_spec_columns``          the check bits equal those of the Hsiao columns as the
                            architecture specifies them (weight-3 bytes in ascending
                            order, then ``8'h1F`` rotated), rebuilt in the property
                            module and not taken from ``SECDED_ROW_MASKS``
``f_clean``                 no flip: data unchanged, syndrome zero, no flag
``f_single_corrected``      one flip anywhere in the codeword: data corrected,
                            ``single_err`` high, ``double_err`` low
``f_double_detected``       two flips: ``double_err`` high, ``single_err`` low, and the
                            data output equals the received data, so no bit is changed
=========================== ==============================================================

The proof says nothing about three or more flips, which may be miscorrected,
and it checks the ``syndrome`` output only for zero.

We use ``abc pdr`` here because ``smtbmc`` with yices did not finish within
ten minutes on the same miter. The XOR trees of the data-independent
cases are hard for an SMT solver and easy for ABC's structural sweeping.

Interleaved 256-bit word
------------------------

``rzf_formal_ecc256`` encodes a free 256-bit word with ``rzf_ecc256_enc``,
flips one burst of one to four adjacent cells and decodes with
``rzf_ecc256_dec``. The burst lies entirely in the data macro (bits 0 to 255)
or entirely in the check macro (bits 0 to 31), and the solver picks the
macro, the start and the length. With the burst disabled the case is the
clean word.

==================== ==================================================================
assertion            holds for every word and burst
==================== ==================================================================
``f_corrected``      the corrected word equals the written word
``f_reported``       ``single_err`` is high for exactly the codewords the burst touches,
                     and ``double_err`` is low
==================== ==================================================================

Bursts in both macros at once, bursts longer than four cells, the RAM macros
and the scrub and write-back of ``rzf_ecc_bank`` are not covered.

Commit controller
-----------------

``rzf_formal_commit`` is bound into ``rzf_commit``. Every input of the
controller is free, including ``err_pending``, the ``slc`` and ``oa_done``
reports, ``job_start``, ``eng_clear``, the record flips and, where the
controller has them, the check reports and the flush of the safety layer, so
the proof holds for any behaviour of the sequencer, the arrays and the fault
manager.

============================== ================================================================
assertion                      expression
============================== ================================================================
``f_no_commit_with_error``     ``!(cmt_valid && (err_pending_q || cmt_halted_q))`` while
                               ``rst_n``, ``history_valid`` and ``!eng_clear``, exactly as in
                               ``rzf_commit_chk``
``f_commit_in_order``          once a job has committed a slice, every further commit of the
                               job carries the tag after the previous one
                               (``cmt_tag == order_next``)
``f_head_after_commit``        in a commit cycle ``commit_head`` is ``cmt_tag + 1``
``f_head_between_commits``     between two commits of a job ``commit_head`` is the tag the
                               next commit must carry
============================== ================================================================

The last two are true invariants of the controller that make the order
property inductive. Without them a state in which ``commit_head`` has
drifted from the expected tag can persist for any number of cycles without
a commit, and k-induction does not close. With them the induction closes at
step 2. The depth of 10 is chosen so that the base case reaches real
commits: the first commit after reset can occur at step 6.

The order property starts afresh after ``job_start`` and ``eng_clear``, so
the first commit of a job is not tied to the tag of the job's first slice.
Because the inputs are free, the proof does not show that the committed
slice was issued and reported done, nor anything about releases, the
deadline or the commit record. Those are checked by ``rzf_commit_chk`` in
simulation.

Read DMA epoch
--------------

``rzf_formal_rdma`` is bound into ``rzf_rdma`` and checks that no stale
epoch writes a live buffer. A write on the ``dw`` port (``dw_valid`` and
``dw_ready``) must belong to a fill entry that is valid and whose epoch is
still its buffer's epoch:

``f_no_stale_write``: ``!(dw_write && (!tbl_valid[dw_fill] || fill_stale[dw_fill]))``

The write register sits in ``rzf_rdma_write``, behind the planners, the
unpacker and the finisher, and the fill table in ``rzf_rdma_fills``, so no
module below ``rzf_rdma`` sees both and the check runs on the whole read DMA, built without the safety layer and FP8
(``RZF_HAS_SAFETY=0``, ``RZF_HAS_FP8=0``). The property module constrains
the environment:

* one job, started once after reset, with ``job_active`` high from then on,
  no ``job_abort`` and no ``eng_clear``
* a read slave with one burst per ID, beats only for an open burst and
  ``RLAST`` on the last beat
* every buffer epoch either holds or moves on by one in each cycle

This is a bounded check. ``abc bmc3`` finds no failure in 30 cycles, and
the counterexample of the planted bug below shows that a write is reached
by frame 23. ``smtbmc`` reached only 14 cycles in five minutes on the same
model, so it is not used here. Job control beyond a single job is left out.
With free ``job_start``, ``job_abort`` and ``job_active`` the search returns
traces that restart the job under open fills, and the rules for job control
that would rule these out are not yet written into the property module.

Note that SymbiYosys reports a counterexample of ``abc bmc3`` on this model
as ``ERROR`` rather than ``FAIL``, because its witness conversion stops on
inputs it cannot map. The engine log in ``engine_0/logfile.txt`` still names
the failing frame, and ``make formal`` treats both results as a failure.

Sequencer mutant 11
-------------------

Row 11 of the mutant table sets the reset value of ``kvfill_loaded`` in
``rzf_seq_fill`` to 1. No unit test can kill it, and two proofs together show
that it is equivalent to the RTL as written.

``seq_kvfill`` is the equivalence check. ``rzf_formal_seq_kvfill`` drives two
copies of ``rzf_seq_fill`` with the same free inputs, and the script gives the
flop of ``kvfill_loaded`` in ``u_mutant`` a reset value of 1 after
elaboration, so the mutant is made in the proof's netlist and never in the
RTL. Every output of the two copies must be equal in every cycle after reset.
The proof assumes that ``kvfill_entry_valid`` is low from reset until the
first ``job_start`` or ``eng_clear``. The state of the two copies is asserted
equal as well (``kvfill_loaded`` only after that first ``job_start`` or
``eng_clear``), which makes the output equality inductive at depth 4.

``seq_kvfill_window`` discharges the assumption. ``rzf_formal_seq_window`` is
bound into ``rzf_seq`` and asserts that ``kvfill_ptr`` equals ``ring_wr_ptr``
over the same interval, so the cursor sees no block record. The planner stays
idle and pushes nothing until ``job_start``, and these helper assertions make
the property inductive.

Without the assumption ``seq_kvfill`` fails in its base case at step 3,
which shows that the proof does see the changed reset value.

Tile loader key
---------------

``rzf_formal_tile_loader`` is bound into ``rzf_tile_loader`` with the output
array's parameters and shows that the key counter ``tl_key`` is never read
between a clear or restart and the start of the next load. Its flop
``key_set`` is cleared by ``rst_n``, ``tl_clear`` and ``tl_restart`` and set
by ``tl_start``, which writes ``tl_key``.

======================= ==============================================
assertion               holds in every cycle after reset
======================= ==============================================
``f_loading_keyed``     ``tl_loading`` implies ``key_set``
``f_read_keyed``        ``rd_en`` implies ``key_set``
======================= ==============================================

The key is read only through ``rd_pair`` while ``rd_en`` is high, through
``tl_words_last`` on a granted read, and through ``tl_land_key``, which
follows a granted read by the read latency. The value that the clear and
restart branch writes into ``tl_key`` therefore never reaches a qualified
output, so any constant there gives the same behaviour. This is why row 18
of the mutant table (that constant changed to all ones) survives the
``out_array`` test, and the table marks the row as equivalent. The proof says
nothing about ``rd_pair`` and ``tl_land_key`` while their qualifiers are
low, where the two versions differ.

Planted bugs
------------

Each proof was run once on a copy of the RTL with one bug planted, to show
that it fails.

================================ ========== ==================================================
bug                              proof      result
================================ ========== ==================================================
decoder matches only 7 of the    secded     fails ``f_double_detected``: flips of data bits 49
8 syndrome bits                             and 54 give syndrome ``8'h60``, reported as single
check word not interleaved       ecc256     fails ``f_corrected`` and ``f_reported``: a burst
(bit ``8c + j``, encoder and                of four cells from check bit 13 puts three flips
decoder)                                    in codeword 1, which is miscorrected
``err_pending`` dropped from     commit     fails ``f_no_commit_with_error`` at step 6
the commit condition
head advances by two per         commit     fails ``f_head_after_commit`` at step 6
commit
waiting write no longer          rdma       fails ``f_no_stale_write`` at frame 23: a Q write
withdrawn (``dw_valid`` is                  with epoch 1 is taken after buffer 0 has moved on
``dw_pending``)                             to epoch 2
a clear or restart sets          tile_key   fails ``f_loading_keyed`` and ``f_read_keyed``
``tl_loading`` instead of
clearing it
================================ ========== ==================================================

The read DMA as it was before the withdrawal was added fails the same way at
frame 23.

Running
-------

``make formal`` runs every ``.sby`` file in ``syn/formal`` one after the
other, each in ``$(BUILD)/formal/NAME`` with its log in
``$(BUILD)/formal/NAME.log``. A proof passes only when its job ends in
``PASS``. A failure, an error, an undecided result or the 300-second limit
of each job fails the target. One proof runs from the repository root:

.. code-block:: sh

   sby -f -d build/formal/commit syn/formal/commit.sby

The paths in the ``.sby`` files are relative to the repository root. A
counterexample is written to ``engine_0/trace.vcd`` in the job folder.
