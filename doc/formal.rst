Formal proofs
=============

A few rules of the design are proven with SymbiYosys rather than simulated:
the scratchpad ECC code, two invariants of the commit controller, the epoch
rule of the read DMA's scratchpad writes and the rescaling of O and its
checksum by one alpha. Yosys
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
The output array and the read DMA are too large for the solvers whole, so
the modules that do not drive the proven logic are black boxes
(``read_slang --blackboxed-module`` and ``cutpoint -blackbox``), with their
outputs free in every cycle.

======================= ============================= ================= ===== =========== ==========
proof                   top                           engine            depth run time    result
======================= ============================= ================= ===== =========== ==========
``secded``              ``rzf_formal_secded``         ``abc pdr``       1     36 to 84 s  proved
``ecc256``              ``rzf_formal_ecc256``         ``abc pdr``       1     53 to 133 s proved
``commit``              ``rzf_commit``                ``smtbmc yices``, 10    6 to 67 s   proved
                                                      k-induction
``rdma_wr``             ``rzf_rdma``                  ``smtbmc yices``, 6     6 to 8 s    proved
                                                      k-induction
``out_alpha``           ``rzf_out_array``             ``abc pdr``       \-    70 to 123 s proved
``out_alpha_value``     ``rzf_out_array``             ``smtbmc          3     19 to 37 s  proved
                                                      bitwuzla``,
                                                      k-induction
``seq_kvfill``          ``rzf_formal_seq_kvfill``     ``smtbmc yices``, 4     20 to 34 s  proved
                                                      k-induction
``seq_kvfill_window``   ``rzf_seq``                   ``smtbmc yices``, 4     9 to 12 s   proved
                                                      k-induction
``tile_key``            ``rzf_tile_loader``           ``smtbmc yices``, 4     1 to 3 s    proved
                                                      k-induction
``replay_kt``           ``rzf_formal_replay_kt``      ``smtbmc yices``, 4     3 s         proved
                                                      k-induction
``seq_ktile_clear``     ``rzf_seq_issue``             ``smtbmc yices``, 2     4 s         proved
                                                      k-induction
``ls_release_entry``    ``rzf_formal_ls_release``     ``smtbmc yices``, 8     2 s         proved
                                                      k-induction
======================= ============================= ================= ===== =========== ==========

The run times are wall-clock times on one core of a machine shared with
other builds. Each range holds the last ``make -j2 formal``, in which every
proof passed at a load average of about 17 on eight cores, and earlier runs
of ``make build/formal/NAME.ok`` (``commit`` and ``tile_key`` up to a load
average of about 42), so they show the spread and not a bound. ``replay_kt``,
``seq_ktile_clear`` and ``ls_release_entry`` were run once each with
``make build/formal/NAME.ok`` at a load average of 23 to 34.
A depth of 1 is complete for the two miters, because they hold no state.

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

A write on the read DMA's ``dw`` port (``dw_valid`` and ``dw_ready``) must
belong to a fill entry that is valid and whose epoch is still its buffer's
epoch, so a stale fill never writes a live buffer:

``f_no_stale_write``: ``!(dw_valid && dw_ready && (!tbl_valid[dw_fill] || fill_stale[dw_fill]))``

We prove it by induction on ``rzf_rdma`` itself, with the property module
``rzf_formal_rdma_wr`` bound into it. The request issue (``rzf_rdma_issue``),
the response side and unpacker (``rzf_rdma_rdata``), the tile sums
(``rzf_rdma_sum``) and the two plan FIFOs are black boxes, so their outputs
are free in every cycle. The write register and finisher
(``rzf_rdma_write``), the fill table (``rzf_rdma_fills``), the recovery unit
(``rzf_rdma_rec``) and the glue between them are the RTL as written, so the
proof follows any change to that glue. The buffer epochs, the descriptor and
``dw_ready`` are free inputs, so the proof also holds when an epoch moves on
while a write waits. Two rules are assumed of the black boxes:

* a unit from the unpacker belongs to a valid entry of its kind that is not
  being finished (``unit_valid`` only for ``tbl_valid`` and not
  ``tbl_finishing``, with ``unit_kind`` Q exactly for a Q entry)
* a K/V replan (``kv_replan``, formed from the recovery unit's request)
  never hands back the fill that the finisher holds or takes in that cycle

That a new fill takes a free entry is no longer assumed. The glue gives it
(``fill_ready`` includes ``free_any``), and ``f_take_free`` asserts it. The
invariants below make the rule inductive, and the induction closes at depth
6:

===================== ==============================================================
assertion             holds in every cycle after reset
===================== ==============================================================
``f_fin_entry``       while the finisher is busy, its fill, kind, buffer and epoch
                      are those of a valid, finishing table entry
``f_done_idle``,      ``fill_done`` and the finisher's refetch come only with the
``f_done_entry``      finisher idle, for a valid, finishing entry
``f_dw_entry``        a pending write names a valid entry with the same kind,
                      buffer and epoch, in the Q or K/V region
``f_dw_not_done``     a pending write never belongs to a fill that is being
                      answered
===================== ==============================================================

With ``f_dw_entry``, the comparison that withdraws a waiting write
(``dw_valid = dw_pending & dw_live``) reads the same buffer epoch as
``fill_stale``, so a write is performed exactly when its fill is current.

The bind names ``u_write.u_fin.fin_state``, ``fin_fill``, ``fin_kv``,
``fin_buf`` and ``fin_epoch``, and ``u_fills.tbl_finishing``, ``tbl_kv``,
``tbl_buf`` and ``tbl_epoch``, which must keep their meaning. The read data
path ahead of the unpacker is not part of the proof.

The two rules, the free entry of a new fill (``a_take_free``), the
invariants ``f_fin_entry`` and ``f_dw_entry`` and the rule itself are also
concurrent assertions in ``rzf_rdma_wr_chk``, bound into ``rzf_rdma``, so
every simulation of the read DMA checks the assumptions that the proof makes
of the black boxes. The unit test ``rdma_fill`` compiles it.

O and checksum alpha
--------------------

The output array forms ``alpha (*) O_old`` in the O base multipliers and
``alpha (*) C`` and ``alpha (*) A`` in the checksum column, and the row
check's tolerance is formed from ``Ax``. Both sides read their alpha from
the P buffer's alpha store. The multipliers read every row of
``oa_mul_pbuf`` while ``oa_mul_valid`` is high, once for each granted word
of the slice. The checksum column reads row ``oa_ck_p_row`` of
``oa_ck_p_buf`` at ``oa_ck_load`` and registers it as the one ``in_alpha``
of the checksum PE, whose C and A chains share that port. We show with two
proofs that the value the checksum column takes for a row is the value that
every O word of the same slice took for that row.

``out_alpha`` keeps a flag per buffer and row in ``rzf_formal_out_alpha``,
set when the multipliers read the buffer and cleared when the row is
written. A write in the cycle of a read clears it, because that read took
the old value. The proof asserts the flag at every checksum load:

``f_ck_row_seen``: ``!(oa_ck_load && !o_alpha_seen[oa_ck_p_buf][oa_ck_p_row])``

``out_alpha_value`` then compares the values. The solver picks one buffer
row (``watch_buf``, ``watch_row``, held for the whole trace) and the
property module records the alpha that the multipliers take for it.
``f_mul_alpha_kept`` asserts that every later read of the multipliers
returns the recorded value while the flag is set, and ``f_ck_alpha_same``
that the checksum load of that row returns it too. ``f_watch_stored`` (the
recorded value equals the row of ``u_pbuf.oa_pb_alpha`` while the flag is
set) makes the three inductive at step 1. This proof assumes
``f_ck_row_seen``, which ``out_alpha`` proves on the same model, so the two
together give the value property.

Both proofs run on ``rzf_out_array`` itself. The PE grid (``rzf_out_pe``),
the base multipliers (``rzf_out_base``), the V registers (``rzf_out_vregs``),
the checksum PE (``rzf_out_checksum_pe``), the row check
(``rzf_out_check``) and the parity checks (``rzf_out_parity``) are black
boxes. They take control signals but drive nothing back into the control,
the P buffer or the checksum pass, so leaving their outputs free only adds
behaviour. The control (with its tile loader), the P buffer, the checksum
pass and the array's wiring between them are the RTL as written, and every
input of the array is free, the descriptor included. The proof therefore
holds for any head dimension, even one that changes within a slice. The
proofs say nothing about the inside of the checksum PE.

One rule is assumed of the softmax: P rows are transferred in the order 0
to 15 and start again at row 0 after ``eng_clear`` or ``flt_flush``
(Architecture, Scores, probabilities and completions). The bound checker
``rzf_out_array_chk`` asserts the same rule in simulation as ``a_p_row``,
the helper invariant below as ``a_buffers_held``, and the value properties
as ``a_same_alpha`` and ``a_o_alpha_steady``.

The index proof needs one helper invariant of the control,
``f_buffers_held``. Only the buffer at the fill pointer can be partly
filled, the P row count is non-zero exactly while it is, and a slice's last
pair that is on its way to the release (pair events 1 to 8) belongs to a
buffer in its tail state. With it ``abc pdr`` closes the proof in about a
minute of processor time. Without it, the same engine needed 121 s of
processor time (308 s on the clock) with the tile loader also a black box,
and had not finished after 140 s with the loader in place when it was
stopped. ``smtbmc`` k-induction with the helper, and the loader a black
box, closes at depth 24 but took 314 s on the clock, so ``abc pdr`` is used.

Before the rule was assumed, the proof failed. SymbiYosys stops with an
assertion error when it converts an ``abc pdr`` counterexample of this model,
so the trace was read from a bounded ``smtbmc`` run to depth 26 on the
earlier proof top, a copy of the array's control. The failure at step 22 is a two-word slice in buffer 0 (the free
descriptor gave ``d = 8``). Its first word is granted at step 10 and its
last at step 11, and the buffer is free again at step 20, after the eight
pair events of its last pair. The P input then writes row 6 of buffer 0 as the first row after
the release, while the checksum pass, which loads row ``r`` at ``f + 5 +
r``, has reached row 6 only at step 21. The softmax never sends row 6
first. With rows in order, a refill cannot reach row ``r`` before
``f + 10 + r`` even for the shortest slice, so the cause was the free
``p_row`` input of that top and not the design. No RTL was changed.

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

Replay mutant 29
----------------

Row 29 of the mutant table makes ``eng_clear`` set ``pass_kt_live`` in
``rzf_replay`` instead of clearing it. The flag lets a K tile command that
was already on offer when a hold started stay on offer, so the mutant could
only matter in the cycle after ``eng_clear``, and only while ``flt_hold`` is
high. Two proofs show that it is equivalent to the RTL as written in the
engine.

``replay_kt`` is the equivalence check. ``rzf_formal_replay_kt`` drives two
copies of ``rzf_replay`` with the same free inputs. After ``proc`` and
``flatten`` the script finds the multiplexer in front of the mutant copy's
``pass_kt_live`` flop, checks that there is exactly one, and ties its
``eng_clear`` input to 1, so the mutant is made in the proof's netlist and
never in the RTL. Every register of the two copies must be equal in every
cycle after reset, except ``pass_kt_live`` in the cycle after ``eng_clear``.
Every output must be equal as well, except ``seq_ktile_ready`` while
``seq_ktile_valid`` is low. The proof assumes that ``seq_ktile_valid`` is
low in the cycle after ``eng_clear``.

``seq_ktile_clear`` discharges the assumption. ``rzf_formal_seq_ktile`` is
bound into ``rzf_seq_issue`` and asserts that ``ktile_valid`` is low in the
cycle after ``eng_clear``. In the engine that flop reaches the replay unit
unchanged, through ``rzf_seq`` and the sequencer pair's main copy, and both
units take the same ``eng_clear``. That wiring, and the fact that the
sequencer copies use ``ktile_ready`` only together with their own
``ktile_valid``, were read from the RTL and are not part of the proofs.

Without the assumption ``replay_kt`` fails ``f_ktile_valid`` in its base
case at step 3, which shows that the proof sees the mutant. With the
``eng_clear`` branch of ``rzf_seq_issue`` setting ``ktile_valid`` in a copy
of the RTL, ``seq_ktile_clear`` fails ``f_ktile_cleared``.

Release queue mutant 57
-----------------------

Row 57 of the mutant table resets every entry of ``rzf_ls_release`` to all
ones instead of zeros. ``ls_release_entry`` drives two copies of the queue
(``WIDTH`` 8 and ``LATENCY`` 4, the sequencer pair's latency) with the same
free inputs, and the script gives the five entry flops of ``u_mutant``
their reset value of all ones after elaboration. ``in_ready``,
``out_valid`` and ``rel_empty`` must be equal in every cycle after reset,
and ``out_data`` while ``out_valid`` is high. Helper assertions hold the
count, the passed count and the verdict shift register equal, tie the count
to the passed commands and those awaiting a verdict, and hold every entry
below the count equal, which makes the proof inductive at depth 8. Further
helpers hold the control parity, the two ``rel_held`` copies and the
parity of every entry below the count consistent, and the held copy equal
to the head while ``rel_held`` is set. With these the proof of the queue
with its control parity and held copy passed in 3 s.

An entry is written by its push before the count covers it, so the reset
value is offered only while ``out_valid`` is low. With ``out_data`` compared
in every cycle the proof fails at step 2. The data bits are handled alike,
so the width of the pair's queues (84 and 60 bits) is not proved separately.
Whether every consumer of the pair's fills and drains ignores the data
while its valid is low was not checked.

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

================================ ================= ==================================================
bug                              proof             result
================================ ================= ==================================================
decoder matches only 7 of the    secded            fails ``f_double_detected``: flips of data bits 49
8 syndrome bits                                    and 54 give syndrome ``8'h60``, reported as single
check word not interleaved       ecc256            fails ``f_corrected`` and ``f_reported``: a burst
(bit ``8c + j``, encoder and                       of four cells from check bit 13 puts three flips
decoder)                                           in codeword 1, which is miscorrected
``err_pending`` dropped from     commit            fails ``f_no_commit_with_error`` at step 6
the commit condition
head advances by two per         commit            fails ``f_head_after_commit`` at step 6
commit
waiting write no longer          rdma_wr           fails ``f_no_stale_write`` in the base case at
withdrawn (``dw_valid`` is                         step 4 (run on ``rzf_rdma`` with the black boxes)
``dw_pending``)
a clear or restart sets          tile_key          fails ``f_loading_keyed`` and ``f_read_keyed``
``tl_loading`` instead of
clearing it
checksum pass starts eight       out_alpha         ``abc pdr`` reports ``f_ck_row_seen`` reachable
cycles after the first grant                       (miter output 1, frame 74). There is no trace,
(``START_LAG`` 8 in                                because the witness conversion stops, and a
``rzf_out_cksum``)                                 bounded run to depth 44 is too short to reach it
checksum column reads the alpha  out_alpha_value   fails ``f_ck_alpha_same`` at step 24 of a bounded
of the neighbouring row                            run, and the induction fails on it too
(``oa_ck_row ^ 1``)
``eng_clear`` sets                seq_ktile_clear   fails ``f_ktile_cleared``
``ktile_valid`` in
``rzf_seq_issue``
================================ ================= ==================================================

Running
-------

``make formal`` runs every ``.sby`` file in ``syn/formal``, as many at a time
as make has jobs, each in ``$(BUILD)/formal/NAME`` with its log in
``$(BUILD)/formal/NAME.log``. A proof passes only when its job ends in
``PASS`` within ``FORMAL_TIMEOUT`` seconds of wall-clock time (300 by
default, and each ``.sby`` file sets the same limit). A failure, an error,
an undecided result or a time-out fails the target, and CI runs it. One
proof runs from the repository root:

.. code-block:: sh

   sby -f -d build/formal/commit syn/formal/commit.sby

The paths in the ``.sby`` files are relative to the repository root. A
counterexample is written to ``engine_0/trace.vcd`` in the job folder.
