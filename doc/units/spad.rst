Scratchpad
==========

The scratchpad (``rzf_spad``) holds every operand and partial result of the
engine in 40 ECC banks and a row-state register file. Each bank stores 256
data bits and 32 check bits per word as four interleaved SECDED(72,64)
codewords, so an upset of up to four adjacent cells is four correctable
single-bit errors. Every read is corrected on the way out. The ports, word
layouts and latencies are those of the Scratchpad ports section of the
Architecture chapter; this page describes how the unit meets them.

================ ======= ============= =========================================
region           buffers ECC banks     bank number
================ ======= ============= =========================================
Q buffers        2       4 each        ``4u + j`` (buffer ``u``, bank ``j``)
K/V slots        4       2 each        ``8 + 2s + j`` (slot ``s``)
O banks          3       8 each        ``16 + 8k + e`` (O bank ``k``, rows
                                       ``2e`` and ``2e+1``)
================ ======= ============= =========================================

A *buffer* (a Q buffer, a K/V slot or an O bank) performs one operation per
cycle: a read of all its banks, or a write to some of them. A DMA write to a
Q buffer touches the two banks that hold its chunks, at different addresses.

Pipeline
--------

A request is granted in the cycle it is made and its data is registered at
the port exactly ``RZF_SPAD_RD_LAT = 3`` cycles later.

===== ========================================================================
cycle bank ports
===== ========================================================================
0     arbitration, grant, bank request and address
1     RAM read, checked against the place in the read port's pipeline
2     corrected word and error flags registered in the bank
3     data steered to its port (Q rows rotated back into row order) and
      registered; error report registered
===== ========================================================================

With the safety layer, each Q bank forms the parity of every 64 bits of its
corrected word in cycle 1, from the decoder's output, and registers the four
bits beside the word. They are rotated with the word in cycle 3, so
``q_rd_par`` is registered with ``q_rd_data``, and bit ``k`` is the XOR of
data bits ``64k+63 .. 64k`` (row ``k div 4``). No register between the
decoder and the score array's PE rows holds a Q word without its parity, so
a flip of the bank's word register (``bank_rdata_s2``) or of ``q_rd_data``
fails the parity check in the score array. Without the safety layer
``q_rd_par`` is 0.

K, V and O words carry no parity after the decoder. A flip there changes
the operand of one array and not the tile sums or row sums its checksum is
built from (Numerics chapter), so the score check or the output check of
the slice fails and the slice is re-run.

The row-state file is built of flops. A read registers the raw codeword in
cycle 1 and the corrected word in cycle 2 (``RZF_RS_RD_LAT``). Its reports
join the bank reports, so they also appear in cycle 3. A read in the cycle
of a write to the same row returns the old word. The file has separate
arrays for the ``{l, m}`` and ``{A, C}`` words, so the softmax, the
normalizer and the output checksum never wait for it, and its grants simply
repeat the requests.

Arbitration
-----------

Each buffer serves its requesters in this order: a pending write-back, the
arrays, DMA writes, normalizer reads, the scrubber. Within the arrays an O
write always wins its bank (it has no grant), an O read yields to an O write
of the same bank, and K and V reads of the same slot take turns, the loser
of one collision winning the next. A write-back only takes a cycle that
follows a cycle in which no requester of that buffer was refused, which
bounds every wait below.

=============== ========================================================= =====
requester       cycles refused, at most, in one wait                      bound
=============== ========================================================= =====
Q read          one write-back                                            1
K read, V read  one write-back and one lost turn                          2
O read          none, apart from cycles with an O write to the same bank  0
drain read      none, apart from cycles in which the output array reads   0
                or writes the same bank
DMA write       one write-back, apart from cycles in which an array reads 1
                the same buffer
row-state reads none                                                      0
scrubber        unbounded: it only takes idle cycles                      --
=============== ========================================================= =====

In the intended use the arrays never read a buffer the DMA is filling and
the normalizer drains a bank no array touches, so the excluded cycles do not
occur. The bound checker (``rzf_spad_chk``) counts refusals for reasons the
scratchpad owns and asserts each bound; it also asserts that the scrubber
never takes a cycle another requester of the buffer wanted.

Write-back
----------

When a Q, K or V read returns a word with a corrected error, the corrected
word of the first such bank is captured in a write-back register, one for
the Q buffers and one for the K/V slots, and written back at top priority as
above. A second correction arriving while the register is full is reported
but not written back; the word is corrected again on its next read or by the
scrubber. Any other write to the same buffer and address between the read and
the write-back cancels it, because that write carries newer data. O words and
row state are not written back from reads, since they are rewritten every
tile.

Scrubber
--------

The scrubber walks address by address through the Q buffers, the K/V slots
and the O banks (buffer order as in the bank numbers). With
``SCRUB_INTERVAL`` at ``N`` it starts a read at most every ``N`` cycles, in a
cycle in which nobody else uses the buffer, and writes a corrected word back
in another idle cycle. The read's result (whether a bank corrected a word,
which bank, and its word) is registered once more after the banks, so the
scrubber sees it four cycles after its grant. It watches for writes to the
address throughout. A write from elsewhere to that address in the meantime
cancels the write-back. ``SCRUB_INTERVAL = 0`` stops it. One pass covers 2,304
addresses, so at the reset interval of 1,024 cycles it takes about 2.4
million cycles.

Initialization
--------------

After ``rst_n`` and after ``eng_clear`` the unit writes zeros to every bank
address, all banks at once, for 256 cycles (``spad_init_busy``). Every word
then holds a valid codeword, so neither the scrubber nor a read of a word
that was never filled reports an error. Requests are refused during the
sweep. An O write must not arrive during it, since it has no grant and would
be lost; the checker asserts this. The row-state file is not swept, because
every row is written before it is read.

Errors
------

Every cycle the unit reports on the words that came out of the banks and the
row-state file in the cycle before.

======================= ===== =================================================
signal                  width meaning
======================= ===== =================================================
``spad_err_single``     6     number of words read with a corrected error
``spad_err_double``     1     some word read had an uncorrectable error
``spad_err_region``     2     region of the first uncorrectable word, or of the
                              first corrected word when there is none
``spad_err_addr``       16    word address of that word
``spad_uncorrectable``  1     pulse with every ``spad_err_double``
======================= ===== =================================================

``spad_err_region`` and ``spad_err_addr`` hold their value until the next
report. Word addresses name one stored 288-bit word and use the same format
for the error report, the injection port and ``FAULT_ECC_ADDR``.

======= ===============================================================
region  word address
======= ===============================================================
Q (0)   [10] buffer, [9:8] bank, [7:0] bank address
K/V (1) [10:9] slot, [8:0] slot word ``w`` (bank ``w mod 2``, address
        ``w div 2``)
O (2)   [12:11] O bank, [10:8] ECC bank, [7:0] address
RS (3)  [9:8] copy, [7:1] row, [0] 0 for ``{l, m}``, 1 for ``{A, C}``
======= ===============================================================

For now every uncorrectable error, in any region, raises
``spad_uncorrectable`` and so ends the job. Refetching a Q or K/V word with
a double error belongs to the fault manager and is not built yet.

Address-qualified check bits
----------------------------

With the safety layer, Q words and bias words carry a tag of their place in
their check bits. The 11-bit tag is added to each of the four codewords of
the word as 11 more data bits that are not stored. Every tag column has even
weight, and each codeword has columns of its own (hex, codeword ``c`` in the
check bits ``4j + c`` as for the stored bits):

======= ==== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====
tag bit 0    1    2    3    4    5    6    7    8    9    10
======= ==== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====
cw 0    B7   ED   7B   47   81   82   84   88   90   A0   C0
cw 1    81   A0   88   C0   47   B7   84   82   7B   ED   90
cw 2    81   7B   47   82   C0   84   A0   90   ED   B7   88
cw 3    47   C0   ED   A0   82   84   B7   7B   88   90   81
======= ==== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====

Each row is the same set of eleven bytes in another order. The rows of a
codeword's tag columns are the parity checks of an [11, 4] code with minimum
distance 5, so a difference of one to four tag bits never gives a zero
syndrome in any codeword, and the orders are chosen so that no non-zero
difference gives a zero syndrome in two codewords at once.

The tag of a Q word is ``{buffer, bank address, bank}`` (bit 10 the buffer,
bits 9:2 the address within the bank, bits 1:0 the bank within the buffer),
so a one-bit change of a RAM address is a one-bit change of the tag. The tag
of a K/V slot word ``w`` from 256 to 383 (a bias row) is
``{0, 1, slot, w mod 128}``, and every other K/V word and every O word has
the tag 0, so nothing is folded. The constant 1 keeps the tag of the first
bias word of slot 0 from being 0.

The rule is that neither tag is taken from the nets that address the RAM. A
write folds the tag of the place its requester intended, in cycle 0. A read
is checked against the tag of the place its reader asked for, which travels
in the read port's own pipeline and reaches the bank in cycle 1 with the RAM
data, where it is folded in before the syndrome. A disturbance of the RAM
address on either side therefore leaves a word whose stored tag differs from
the tag it is read with.

================== ========================================================
access             tag, and the path it takes
================== ========================================================
DMA write, Q       ``dw_tag_buf`` and ``dw_tag_addr``: row ``r`` and chunk
                   ``c`` give bank ``(r + c) mod 4`` and address
                   ``8 (r div 4) + c``, the second word chunk ``c + 1``. The
                   read DMA's write register holds these on flops of their
                   own, beside ``dw_buf`` and ``dw_addr``, which place the
                   write.
DMA write, K/V     ``dw_tag_buf`` and the pair of ``dw_tag_addr``, with the
                   bank
Q read             the buffer and address of the Q read pipeline in cycle 1
                   (``q_buf_s1``, ``q_addr_s1`` in ``rzf_spad``), with the
                   bank
K read, V read     the slot and pair of the K or V read pipeline in cycle 1,
                   with the bank
write-back         the buffer, bank and address in the write-back register
scrub read         the scrubbed buffer and the bank, and the address that
                   the banks register with the scrub request
scrub write,       the buffer, the bank and the address of the request
sweep
================== ========================================================

The banks register, for every buffer, which port read it, and pick the tag
of that port's pipeline in cycle 1. The Q pipeline goes on to steer the rows
with its cycle-2 address, after the check. So that a disturbance there is
not missed either, it carries one parity bit over the cycle-1 buffer and
address into cycle 2. A Q read whose parity fails there is reported as
uncorrectable on every bank of its buffer and is not written back.

For example, a bias pair meant for pair 145 of slot 0 (words 290 and 291,
tags ``{0, 1, 0, 34}`` and ``{0, 1, 0, 35}``) whose ``dw_addr`` bit 0 is
upset lands on pair 144. A later read of pair 144 checks the words against
tags 32 and 33, the difference is tag bit 1 in both, the syndromes of
codewords 0 to 3 are ``ED``, ``A0``, ``7B`` and ``C0``, and both words are
uncorrectable. Likewise, if ``q_addr_s1`` of a read of
buffer 0 at address ``42`` (hex) flips to ``43``, each bank is checked
against address ``43`` while it holds the word of ``42``, tag bit 2
differs, and all four words are uncorrectable. The steering then also
rotates the rows by the wrong amount, but the read is already reported.

A word read at another place than the one it was written for decodes, in
each codeword, with a syndrome that is the XOR of that codeword's columns of
the tag bits that differ. That syndrome has even weight, and every stored
column has odd weight, so it is never taken for a single-bit error. It is
either zero or reported as uncorrectable. With the columns above, every
non-zero tag difference is reported as uncorrectable in at least three
codewords, and a difference of one to four bits in all four, so the word is
never corrected. This holds with one upset stored bit as well: the codeword
that holds the upset can then see an odd syndrome and correct the wrong bit,
but at least two other codewords still report the word as uncorrectable. The
``prim_ecc256`` test checks the folds against the table and decodes every
ordered pair of the 2,048 tags, and every tag difference with every single
stored flip.

The check has these limits:

* A misplaced DMA write leaves the old word at the intended place, a valid
  codeword with the right tag. It is found only when the word it overwrote
  is read. The job is rolled back only if that read comes before the slice
  that used the old word commits, which holds when both words belong to the
  same slice (two rows of one bias sub-block, for example).
* A write-back or scrub write takes its place and its tag from the same
  register, and the K and V read pipelines steer by slot in cycle 2 without
  parity. Non-bias K and V words are not qualified, nor is the region of a
  DMA write (``dw_region``) part of the tag copy.
* The tag copy in the read DMA is a second set of flops loaded from the same
  multiplexer as ``dw_buf`` and ``dw_addr``, so a fault before the write
  register is not seen here (see the DMA pairs page, Tracker parity).

Write guard
-----------

With the safety layer the scratchpad keeps a map of the regions that hold
committed state, one bit per O bank ``k`` and sub-block ``s``, and refuses
every O, ML or CA write into a marked region. Row-state copy ``k`` belongs
to O bank ``k``, so bit ``(k, s)`` covers O words ``32s`` to ``32s + 31`` of
bank ``k`` and rows ``16s`` to ``16s + 15`` of copy ``k``, both the
``{l, m}`` and the ``{A, C}`` word. The sub-block of a write is bits 7:5 of
``o_wr_addr`` or bits 6:4 of ``rs_wr_row`` and ``ca_wr_row``.

The map follows the commit controller's outputs, which the guard takes from
the same nets as the sequencer:

=============================== ================================================
event                           effect on the map
=============================== ================================================
``cmt_valid``, ``cmt_sub = s``, sets ``(k, s)``; clears ``(j, s)`` when the
``cmt_wrbank = k``              previous commit of ``s`` was in bank ``j != k``
                                and did not carry ``cmt_last``
``cmt_bank_release``,           clears ``(k, s)`` for every ``s``
``cmt_bank = k``
``eng_clear``                   clears every bit
=============================== ================================================

For this the guard remembers, per sub-block, the bank of its last commit and
whether that commit was the sub-block's last slice in its block. Within a
block the committed copy of a sub-block moves between the block's two banks
with every commit, and the old bank becomes the working copy of the next
slice. The last slice of a sub-block ends the chain, so the first commit of
that sub-block in a later block clears nothing, and the final copy, which
always lands in the block's drain bank ``D``, stays protected until the bank
is released.

We clear a drained region on the bank release and not when the normalizer
has read it. The release comes one cycle after ``wr_drain_done`` of the
block's last drain, and until then a drain can still be restarted from its
first row after a mismatch in the write DMA pair, which reads the region
again. The release is also the rule by which the sequencer hands the bank to
a later block (block ``n`` writes ``D`` once block ``n - 3`` has been
released and ``X`` once block ``n - 2`` has), so a fault-free job never
writes a region between the end of its drain and the release.

A fault-free job meets no refusal, because every legitimate write follows
the event that frees its region:

* Slice ``(t + 1, s)`` writes the copy that ``(t - 1, s)`` committed. The
  commit of ``(t, s)`` frees it, and ``(t + 1, s)`` passes the softmax gate
  in the cycle of that ``cmt_valid`` at the earliest, so its first row-state
  write comes at least 32 cycles later.
* The first slice of ``s`` in block ``n + 1`` writes ``D_(n+1) = X_n`` or
  ``X_(n+1) = D_(n-1)``. The last commit of ``s`` in block ``n``, for which
  that slice waits at the gate, has moved the committed copy out of ``X_n``,
  and ``D_(n-1)`` is written only after block ``n - 1`` has been released.
* The final copies of block ``n`` in ``D_n`` are read by the drains while
  block ``n + 1`` works in the other two banks.

The map is a register, and a write is compared with the map or'ed with the
region that a commit in the same cycle sets. So a region counts as protected
from the cycle of the commit that sets it through the cycle of the event
that clears it. For example, with ``cmt_valid`` for ``(t, s)`` in cycle
``c``, a write into the copy that ``(t - 1, s)`` held is refused in cycle
``c`` and performed from cycle ``c + 1``. A misdirected write into the copy
that ``(t, s)`` commits is refused in cycle ``c`` as well.

A refused O write is dropped after arbitration, so its bank stays idle for
that cycle and an O read of that bank is still refused, as for any O write.
A refused ML or CA write leaves the row alone. In the next cycle
``spad_wr_refused`` pulses with the bank (or copy) and sub-block of the
refused write, the O write first, then ML, then CA when several are refused
together. ``spad_wr_refused_bank`` and ``spad_wr_refused_sub`` hold that
place until the next report and read 0 after ``rst_n`` and ``eng_clear``.
The pulse goes to the fault manager as an error that starts a rollback
(class 4, LOCKSTEP, with unit 8 in ``FAULT_CAUSE`` should it turn fatal).
An injection armed for the word of a refused write waits for the next write
to that word.

Place parity
------------

Every O, ML and CA write also arrives with one parity bit over its place,
formed where the place was last compared, and the guard refuses a write
whose place fails the check in the same way as a write into a committed
region. The check sits at the bank port in cycle 0, on the same nets that
select the RAM and the row, so a place disturbed anywhere between the
compared source and the bank is caught before the write.

========= ================================ ================================= ======================
write     place covered                    formed at                         checked
========= ================================ ================================= ======================
ML        ``rs_wr_en``, ``rs_wr_copy``,    softmax pair, from the main       every cycle
          ``rs_wr_row`` (all 7 bits)       copy's outputs that the
                                           comparator takes
O         ``o_wr_bank``, sub-block         softmax pair, from the write bank while ``o_wr_en``
          ``o_wr_addr[7:5]``               and sub-block of ``p_cmd``; the
                                           output array carries it with the
                                           slice
CA        ``ca_wr_copy``, sub-block        as for O                          while ``ca_wr_en``
          ``ca_wr_row[6:4]``
========= ================================ ================================= ======================

The parity is even: ``o_wr_par`` is the XOR of the two bank bits and the
three sub-block bits, so the XOR of those five bits and ``o_wr_par`` must be
0 at the port. For example, an O write meant for bank 2, word ``32 * 3 + 7``
carries ``o_wr_par = 1 ^ 0 ^ 0 ^ 1 ^ 1 = 1``. If bit 5 of its address flips
on the way, the port shows sub-block 2, the check gives 1, the write is
refused, and the next cycle reports bank 2, sub-block 2 with
``spad_wr_refused_par`` high.

The ML parity includes the enable and is checked in every cycle, because the
softmax pair's ``rs_wr_en`` is itself a compared output. An ML enable that
rises on the way is refused, and one that falls is reported although there
is no write to refuse; both report the copy and sub-block at the port. The
enables of O and CA writes come from the output array, which has no second
copy, and so do the word of an O write (``o_wr_addr[4:0]``) and the row of a
CA write within its sub-block (``ca_wr_row[3:0]``). None of these is
covered. A lost or displaced word of the working copy changes the row sums
of the output check, but a disturbance that stays inside a working region
is not caught here. One parity bit also misses any even number of flipped
place bits.

``spad_wr_refused_par`` is high with a report when at least one write of
that cycle failed its place parity. The fault manager starts the same
rollback for both kinds of refusal and names unit 10 instead of 8 in
``FAULT_CAUSE`` when a parity refusal turns fatal.

The scratchpad has no flush input. A rollback never undoes a commit, so the
map is the same after ``flt_flush`` as before. Only ``eng_clear`` and
``rst_n`` clear it, and ``job_start`` does not: a job that completes leaves
the map empty, because every block's drain bank is released and every
in-block copy has been superseded by its sub-block's last slice, and a job
that ends on an error is followed by ``eng_clear``, or after a fatal fault
by ``rst_n`` or the ``eng_clear`` of an engine reset. Without the safety layer
the guard is not built, every write is performed and ``spad_wr_refused`` is
0.

Injection
---------

While ``spad_inj_arm`` is high, the next write to the named word (a DMA,
O, row-state, write-back or scrub write, not the initialization sweep) has
``spad_inj_mask`` XORed into 32-bit group ``spad_inj_group`` of its stored
bits, and ``spad_inj_done`` pulses in the cycle after. Groups 0 to 7 are data
bits and group 8 the check bits of a bank word. A row-state word has groups 0
and 1 for data and the low 8 bits of group 2 for its check bits. The flip is
made once per arming, however long the arm stays high.

Ports beyond the contract
-------------------------

======================== ===== ===== ================================================
port                     dir   width meaning
======================== ===== ===== ================================================
``eng_clear``            in    1     clears the pipelines, write-back, scrubber and
                                     write guard, and starts the sweep
``scrub_interval``       in    32    ``SCRUB_INTERVAL`` register
``spad_init_busy``       out   1     initialization sweep running
``rs_rd_gnt``,           out   1     row-state read grants, equal to the requests
``n_rs_gnt``,
``ca_rd_gnt``
``ca_rd_*``              in,   2, 7, ``{A, C}`` read (``A`` in bits 63:32), latency
                         out   64    ``RZF_RS_RD_LAT``; copy, row, data
``ca_wr_*``              in    1, 2, ``{A, C}`` write: enable, copy, row, data
                               7, 64
``q_rd_par``             out   16    Q read parity, bit ``k`` over data bits
                                     ``64k+63 .. 64k``; 0 without the safety
                                     layer
``spad_inj_*``           in,   1, 2, arm, region, word address, group, mask and done
                         out   16,   of the injection
                               5,
                               32, 1
``cmt_valid``,           in    1, 3, a slice committed, its sub-block, whether it
``cmt_sub``,                   1, 2  was the sub-block's last in the block, and its
``cmt_last``,                        write bank
``cmt_wrbank``
``cmt_bank_release``,    in    1, 2  every drain of a block answered, and its drain
``cmt_bank``                         bank
``spad_wr_refused``      out   1     pulse: a write was refused in the cycle before
``spad_wr_refused_bank`` out   2     its O bank or row-state copy
``spad_wr_refused_sub``  out   3     its sub-block
``spad_wr_refused_par``  out   1     with the pulse: a place parity check failed
``o_wr_par``,            in    1     place parity of the O, ML and CA writes (see
``rs_wr_par``,                       Place parity)
``ca_wr_par``
``dw_tag_buf``,          in    2, 11 intended buffer and address of the DMA write,
``dw_tag_addr``                      for its tag (see Address-qualified check bits)
======================== ===== ===== ================================================

The scratchpad stores the ``{A, C}`` word as it is given; only the output
array reads and writes it. The parameter ``RZF_HAS_SAFETY`` (default 1)
selects ``q_rd_par``, the address-qualified check bits, the write guard and
the place parity check; without it the parity inputs are ignored.

The unit is built of ``rzf_spad`` (sweep, injection, guard, the cycle-1
places of the Q, K and V reads and the connections), ``rzf_spad_arb``
(arbitration), ``rzf_spad_banks`` (the ECC banks and their tags), the
shared ECC bank ``rzf_ecc_bank`` (40 copies; it takes the write fold with
the request and the read fold in cycle 1, and the Q banks build its read
parity), ``rzf_spad_rdpath`` (read pipelines, steering place parity, output
steering, write-back capture and the scrubber's write hit and registered
results),
``rzf_spad_scrub``, ``rzf_spad_rs`` (row-state file), ``rzf_spad_guard``
and ``rzf_spad_err``.
The ``cmt_*`` inputs are the commit controller's outputs of the same names.

Verification
------------

``spad_traffic`` drives every port at about 90% of cycles with random
addresses against a scoreboard built from the word layouts, and compares
every read at its fixed latency. It runs 20,000 cycles of traffic, another
20,000 with the scrubber at interval 1, directed injections in every region
(one to four adjacent flips, which are correctable in a bank word, one flip
in a row-state word, and two flips of one codeword) with exact checks of the
reports and of the write-back, a planted error in a Q buffer, a K/V slot and
an O bank that the scrubber must report and correct, and 8,000 cycles of
traffic with correctable flips injected into waiting DMA writes. It prints
the longest wait seen at each port. Every Q read has its ``q_rd_par``
compared with the parity of the expected data. The random traffic writes and
reads bias words and runs the scrubber over them with the exact report
checks above, so a tag that disagreed between writer, reader and scrubber
would show as a false report or wrong data. At the end, fifteen reads are
sent to a wrong address by forcing the address input of one ECC bank in the
request cycle: Q reads with one row bit, the top row bit, one chunk bit, two
row bits, four row bits, a row and a chunk bit, three row bits, five row
bits and all eight address bits changed, and K reads of bias words with one
word bit, one sub-block bit, two, three and five word bits changed and one
that lands on a K word. The testbench models the syndrome from the
column table above and expects exactly one uncorrectable and no corrected
report for each (the model must also call each case detected).

Then the address paths are disturbed between the requester and the bank.
Three reads have their cycle-1 place flipped after the RAM took the right
address (``q_addr_s1`` bit 0 and bit 5 of a Q read, ``k_addr_s1`` bit 0 of
a bias read), and one Q read has ``q_addr_s2`` bit 1 flipped in cycle 2,
after the check. Each must give exactly one uncorrectable and no corrected
report. Four DMA writes have ``dw_addr`` flipped between the write register
and the port while ``dw_tag_addr`` keeps the intended place: a Q write with
row bit 0, a Q write with chunk bit 1, the bias pair 145 of slot 0 sent to
pair 144, and a bias pair with a sub-block bit. The scoreboard lets the pair
land at the flipped place as broken words and keeps the old words at the
intended place. Both places are read, every read that meets a landed word
must report it as uncorrectable and the intended place must return its old
words, and both places are then written clean again. Three copies of the
design with one planted bug each were run through ``spad_traffic``: the read
tag of Q and K reads formed from a register of the request instead of the
cycle-1 place, the DMA tag formed from ``dw_addr`` instead of
``dw_tag_addr``, and the steering place parity never failing. Each fails on
exactly the cases aimed at it, the three cycle-1 flips, the four misplaced
writes and the cycle-2 flip.

``spad_traffic_nosafety`` runs the same sequence with
``RZF_HAS_SAFETY = 0`` and expects ``q_rd_par`` at 0, the fifteen reads to
return the word at the forced address and the misplaced writes to land at
the flipped place, all without any report, since nothing is folded. The
``prim_ecc_bank`` test runs one ``rzf_ecc_bank`` with its read parity
against a scoreboard, with a random fold per address given with the write
and one cycle after the read, and checks every read's word, flags and
``rpar``.

The test ends with the write guard. The testbench plays the sequencer, the
commit controller, the normalizer and the write DMA over eleven blocks in
the three-bank rotation: ``n_s = 3`` in every sub-block (twice), the causal
patterns of ``G = 1`` (``n_s = s + 1``) and ``G = 2`` (1 to 4 for each
head), a single active sub-block with five tiles, a ragged block, two blocks
without slices and two random ones (``n_s`` from 0 to 4). A slice writes
four O words and its sixteen ML and CA rows into its working copy. It
commits in the first cycle of the next slice, or in a cycle of its own when
the next slice belongs to the same sub-block, which then writes in the
cycle right after the commit. A slice waits for the release of its write
bank as the sequencer does. The drains read each final copy from the drain
bank once the sub-block's last slice has committed, and the bank is released
30 to 60 cycles after the block's last drain read. Every read is compared
with the scoreboard and every cycle with the expected refusal report, and
this sequence must run without a refusal. It is then repeated four times
with one misdirected slice. In each, one O write, two ML writes and two CA
writes of that slice are sent elsewhere:

=============================================== ======================== ==========
misdirected slice                               writes land in           expected
=============================================== ======================== ==========
``(1, 5)`` of block 1, after ``(1, 1)`` has     sub-block 1, same bank   refused
committed into the same bank
``(1, 2)`` of block 1, the O write in the cycle sub-block 1, same bank   refused
of the commit of ``(1, 1)``
``(0, 1)`` of block 2                           O bank 1, the final copy refused
                                                of block 1 before its
                                                release
``(0, 5)`` of block 7 (``n_1 = 2``,             sub-block 1, its working performed
``n_5 = 3``)                                    copy
=============================================== ======================== ==========

A refused case expects five refused writes and three reports, and the words
read back unchanged; the performed case expects no report and the new data.
Last, a commit protects a region of the bank that ``cmt_bank`` names
without a release, an O and an ML write into it three cycles later are
refused, and after ``eng_clear`` and the sweep the same writes are
performed. Without
the safety layer every one of these writes is performed and nothing is
reported.

Last comes the place parity. The testbench forms each parity bit from the
place it means to write and flips bits between that and the port: an O
sub-block bit, an O bank bit, an ML row bit and sub-block bit, an ML enable
that rises and one that falls, a CA sub-block bit, and an O and an ML flip
in one cycle. Each must be refused and reported with
``spad_wr_refused_par`` (eight reports, one naming the O place for the
cycle with two), and every place touched is read back unchanged. An O word
bit and two sub-block bits flipped at once pass the check, and the test
expects those writes to land at the flipped place without a report. Every
cycle of the test, fault-free traffic included, compares
``spad_wr_refused``, ``spad_wr_refused_par`` and the held place with the
testbench's own model, which also checks the place for 0 after reset and
``eng_clear``. Without the safety layer every flipped write is performed at
the place seen at the port and nothing is reported.

``rzf_spad_chk`` rebuilds the map from the same inputs and recomputes the
place parity. It asserts that no O, ML or CA write into a protected region
or with a failing place is performed, that every other write is performed,
that each refused write, and nothing else, is reported in the next cycle
with its bank and sub-block, and that ``spad_wr_refused_par`` follows the
parity failures.

Four copies of ``rzf_spad_guard`` with one planted bug each were run
through ``spad_traffic``: without the clear when a commit moves the copy,
without the clear on the bank release, with O writes never refused, and
without the protection in the cycle of the commit. Each run fails on an
assertion of ``rzf_spad_chk``. The last two were also run without the
checker, and the testbench alone reports the missing refusal or the changed
word.

``rzf_spad_chk`` also asserts that ``q_rd_par`` is the parity of
``q_rd_data`` (0 without the safety layer) in every cycle after the first Q
read has returned.
