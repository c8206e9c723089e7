Read DMA
========

The read DMA (``rzf_rdma``) fetches descriptors for the job queue and Q
blocks and K/V tiles for the sequencer, and writes the tiles into the
scratchpad in the word layouts of the Unit interfaces section. It is an AXI4
read master on IDs 0 to 15 with one burst per ID, and every burst follows
the AXI master rules of the Interface chapter.

A fill enters a table of eight entries and the queue of its stream, K/V or
Q. A planner per stream turns the fill into bursts, a request queue per
stream holds them, an address arbiter issues them, an unpacker cuts the
returning beats into scratchpad units, an ``rzf_fp8`` converter turns E4M3
units into BF16, and a finisher closes each fill with the words it did not
fetch, the tile sums and ``fill_done``. With the safety layer a second
unpacker and converter feed the tile-sum accumulators, which exist twice.
This checksum branch registers the R beats at the port in a skid of its
own, so no flop is shared between the data written and the sums formed
from it (R split below). Each planner runs as a lockstep pair whose bursts
reach the request queue only once they have been compared.
The pairs, the request queues and the recovery from a pair mismatch are
described on the DMA pairs page.

The RTL is split along the same lines. ``rzf_rdma`` holds the fill table
and queues, the tile-sum branch and the wiring of five parts:

===================== ==================================================
module                contents
===================== ==================================================
``rzf_rdma_issue``    job configuration, both planner streams, the
                      descriptor queue, the read IDs and the address
                      arbiter with the AR port
``rzf_rdma_rdata``    both R skids and their split check, unpacker and
                      E4M3 conversion of the written units
``rzf_rdma_write``    finisher and scratchpad write register
``rzf_rdma_rec``      recovery from a pair mismatch, a parity error or a
                      split difference, and its escalation
``rzf_rdma_fills``    fill table
===================== ==================================================

======================= ======= ==================================================
parameter               default meaning
======================= ======= ==================================================
``RZF_HAS_FP8``         1       E4M3 conversion in both branches; 0 removes both
                                converters and E4M3 elements pass unconverted
``RZF_HAS_SAFETY``      1       tile sums and ``rd_sum_refetch``; 0 writes the
                                checksum words as zeros
======================= ======= ==================================================

Streams
-------

The address arbiter issues at most one burst per cycle, in this order:

1. refetch (reserved; the fault manager will use this place; the tile-sum
   refetch below goes through the K/V planner instead),
2. the K/V fill the sequencer waits for, that is the fill of the burst at
   the head of the K/V request queue when no older K/V fill is still open,
3. descriptor fetches (``dsc_req``), one 128-byte burst of two beats each,
   and only one at a time,
4. further K/V fills,
5. Q fills.

Descriptors are read one at a time because ``dsc_rsp`` carries no tag, so
two descriptors on different IDs could otherwise come back in the wrong
order or with their beats mixed. The planners work through their queues in
order, so a fill is planned only once the one before it in its stream has
handed over its last burst. The arbiter takes bursts from the heads of the
two request queues, and a burst takes the lowest free ID when it is issued.
A fill's table entry counts its bursts in flight and is handed to the
finisher once the end marker of the fill has left its request queue, which
happens after the fill's last burst has been issued, and that count is
zero.

Planning
--------

A fill is first split into segments, each a run of rows of one head:

========== ====================================================================
fill       segments
========== ====================================================================
Q block    one per query head of the group, ``128/G`` rows from query
           ``b 128/G``, rows at or beyond ``L_q`` left out
K/V tile   K and V, 16 rows from key ``16 t``, keys at or beyond ``L_k`` left
           out; with BIAS, one 512-byte block for each sub-block whose first
           row is below ``L_q``
========== ====================================================================

Segment start addresses come from a three-stage multiplier (the low 40 bits
of a 32 x 32 product from four 16 x 16 products), two products for a Q fill
and six for a K/V tile, then two additions per segment. The multiplier takes
one product per cycle, and the first segment starts as soon as its two
products are in, five cycles after the fill was taken. A later segment
whose products are still in the multiplier (V, or the first bias block,
when K has no rows) waits at its start. Walking therefore starts six
cycles earlier than it would once all six products are in, which makes up
for the four cycles that the planner pair adds to every request.

Row addresses step by the row stride, and element sizes come from the E4M3
flags (one byte) or BF16 (two bytes). An E4M3 row is ``d`` bytes, and its
units are 32 bytes (16 bytes for the tail of ``d = 48``, ``80``, ``112``),
so ragged tails, the 4 KiB rule and the merging of contiguous rows work on
bytes as they do for BF16. Bias blocks are always BF16.

A walker then steps through a segment one row per cycle. A burst grows while
rows are contiguous (row stride equal to the row size) and ends at the end
of the segment, after every row when rows are not contiguous, and at every
4 KiB boundary. A head-major ``d = 128`` tile with a 4 KiB aligned base is
therefore one 64-beat burst for K and one for V. When a 4 KiB boundary falls
on a unit boundary of the row, the next burst starts its own unit count.
When it falls inside a unit, the next burst is issued on the same ID after
the previous burst's last beat, so that the unpacker still holds the first
part of the unit; such an ID is reserved between the two bursts.

An ID is therefore busy while a burst is in flight on it or while a
stream's open chain holds it, and the two are kept in separate state. When a
continuation is discarded (a stop, a stale fill or a recovery), the chain
closes and the ID is free as soon as no burst is in flight on it. This holds
when the discard comes in the cycle of the first burst's last beat too.

Unpacking
---------

The scratchpad takes 64-byte units: chunks ``c`` and ``c+1`` of a Q row, a
K or V word pair, or one beat of a bias block. A unit starts at a 16-byte
boundary and may span two beats. An E4M3 unit holds the same 32 elements in
32 bytes, which the unpacker delivers in the low half of the unit. Each ID
has a tracker that holds the position of its next unit relative to the next
beat (in 16-byte granules, negative when the unit began in the previous
beat), the unit and row counters and the destination address, and a 48-byte
carry with the top of the ID's previous beat. A unit is cut out of the carry and the beat when its
last byte arrives. The unpacker emits one unit per cycle and keeps a beat for
as many cycles as units end in it, so aligned BF16 rows stream at one beat
per cycle and a short row tail (``d = 48``, ``80``, ``112``) occasionally
holds the read channel for a cycle.

The beat's ID arrives with the beat, so the extraction path would run from
the skid straight through the unpacker. To keep it short, the tracker of
the beat is read by an AND-OR of one-hot ID bits, so no decoder sits
between the ID flops and the 500 tracker bits they select, and those bits
come from flops inside the unpacker. Each unpacker keeps the one-hot ID
(decoded at the port) in an output and a spare register of its own. Like
the checksum branch's skid (R split below), they take every beat that the
port transfers and release it when the data branch's skid releases the
beat or is empty, so they hold the ID of the beat that the R skids present,
and an upset of one of their valid flops is undone once the read channel
goes quiet. The R skid holds the ID too, in binary and one-hot. While a beat
is presented, the unpacker compares its copy with the R skid's one-hot ID,
and a difference is reported like a failed destination parity (the
unpacker's ``par_err``). Tracker updates still use the binary ID. Every
tracker also holds the window slot of each granule of its next unit in one-hot form (40
bits), recomputed whenever the unit's position or counter changes. The ID
then selects ready picks, and no position adder or decoder sits between
``in_id`` and the unit. Likewise, each granule of a beat gets a non-finite
flag (an all-ones BF16 exponent among its eight elements) as the beat
arrives, the flags of the three carried granules are kept beside the
carry, and a unit's flag is the OR of the flags its picks select. The
unit's data and its flag leave in the same cycle as before. In the same
way, whether the next unit and the one after it end in the beat, the
destination parity check and the drop of the unit's fill are worked out for
every tracker from its flops, and the ID selects one bit of each for
``unit_valid`` and ``in_ready``.

=============== =============================================================
stage           work
=============== =============================================================
R skid          two-entry buffer; ``m_axi_rready`` is its registered ready,
                held low until the first cycle after reset; with the safety
                layer a second skid for the checksum branch
unpacker        tracker read and destination parity check, unit
                extraction, E4M3 conversion, non-finite check, drop of units
                of stale, stopped or abandoned fills
write register  one unit to the scratchpad (``dw``), finisher units first,
                epoch check in the cycle of the write
=============== =============================================================

The conversion is chosen per unit from the tensor's flag (Q, K or V). The
non-finite check ORs the BF16 exponents of every Q unit into the flag of
its row and of every K and V unit into the tile's flag, so an E4M3 NaN
flags its row or tile. For an E4M3 unit the flag is taken from the codes
themselves, because only the NaN codes (S.1111.111) convert to an all-ones
exponent, which keeps the converter off the path to the fill table. Bias
values are not flagged.

A unit is taken only when the write register and the tile sums can both
take it. Both unpackers see the same beats, the same ``unit_ready`` and the
same drops, so they move in step and each keeps its own trackers and
carries.

The unit runs of ``syn/top/run.sh <folder>`` with ``SYN_TOP`` set give
the worst setup slack at 2,083 ps on the ASAP7 slow corner, with each
module timed alone and 30% of the period charged to every input and output.
Before the copy, the select ran from the unpacker's ``in_id_hot`` input, and
about 525 ps of the failing path was a chain of eleven buffers carrying one
ID bit to its loads:

============================ ============= ============ ======================
run (``SYN_TOP``)            before ps     after ps     worst path after
============================ ============= ============ ======================
``rzf_rdma_unpack``          -177.2        155.0        ``fill_drop`` to
                                                        ``in_ready``
``rzf_rdma``                 -185.1        44.1         the same, in the
                                                        unpacker
============================ ============= ============ ======================

In the read DMA run the select itself now has 320.8 ps of slack, and the
read DMA grew by 531 cells, 77.9 um^2 and 68 flops (1,171,464 cells,
150,618.3 um^2, 137,801 flops). For the unpacker alone the report step
stops, because a module without submodules has no hierarchy section in the
elaboration statistics, so its figures are those of ``timing.txt``.

R split
-------

With the safety layer each branch has its own R skid, and both load the
beat from the port. The data branch's skid drives ``m_axi_rready`` as
before. The checksum branch's skid takes every beat that the port
transfers (``m_axi_rvalid`` and ``m_axi_rready``) and releases it when the
data branch's unpacker releases its copy, so both skids hold the same beats
in the same cycles and the port's handshake is unchanged. A beat reaches
the checksum unpacker only while the data skid also shows one, and a beat
that the checksum skid holds while the data skid is empty is discarded, so
that the two realign after an upset of a valid flop.

Every cycle the two skid outputs are compared: valid, ID (binary and
one-hot), response, last and the 512 data bits. A difference is registered
and reported once per run of differing cycles, and it starts the same
recovery as a tracker parity error (DMA pairs page), with an
``rd_par_err`` pulse. Every fill in progress is therefore fetched again,
Q blocks included, before its ``fill_done``, whichever branch was upset.
For example, a flip of data bit 479 in the data branch's skid while it
holds a K beat gives one ``rd_par_err``, the tile is planned again, and
the scratchpad ends with the right words. Without the split, that flip
reached the written K word and the tile sum alike, and no check saw it.

The comparison covers the skid registers, and each unpacker compares its
own copy of the one-hot ID with its skid (Unpacking above). From the skids
on, each
branch has its own trackers, carries, converter and units, and a
difference there is caught by the tile sums as before (K and V only).
Three cases are not recovered cleanly:

* A changed ID or last bit on the data branch's copy of a burst's last
  beat ends the wrong burst in the read IDs. The difference is reported,
  but the recovery then waits for a burst that has ended, and the job ends
  by the watchdog.
* A difference on a descriptor beat starts a recovery of the fills, but
  the descriptor, which has already gone to the job queue, is not read
  again.
* A unit that the data branch takes from the wrong tracker in the cycle of
  the difference can be written before its fill is abandoned. Its fill is
  then fetched again, so the word is overwritten before ``fill_done``.

Tile sums
---------

The sums of the Numerics chapter (Tile checksums) are formed from the
converted BF16 units of the checksum branch, in the order in which the
units are taken, which is the order of their writes to the slot. Every sum
starts from ``+0``.

* A K unit holds 32 elements of one key. Each is added with ``(+)`` to
  ``ksum`` of its column, and its magnitude to ``kabs``, so every column
  receives its keys in the order of their units.
* A V unit holds chunks ``c`` and ``c+1`` of one key. Each chunk is reduced
  with ``sum16`` (the tree of the Numerics chapter, magnitudes likewise),
  and the two chunk sums are added to ``vsum`` and ``vabs`` of the key,
  chunk ``c`` first.
* Keys at or beyond ``L_k`` are not added. A tail unit's missing chunk adds
  a ``sum16`` of zeros, and bias units are not summed. None of these
  changes a sum, because a sum that starts from ``+0`` is never ``-0``.

For example, with ``d = 64`` and the K units of keys 3, 0 and 1 arriving in
that order, ``ksum[5] = ((+0 (+) K[3][5]) (+) K[0][5]) (+) K[1][5]``. The
model sums in key order with ``sum16``, so the bits may differ from it by
rounding and by the sign of a zero sum, never by more than the tolerances
allow.

Each K/V fill takes one of three accumulator sets when its planning starts
and returns it at its ``fill_done``. A new K/V fill waits in its queue while
all three are taken. Each set holds ``ksum`` and ``kabs`` for 128 columns and
``vsum`` and ``vabs`` for 16 keys, 288 FP32 values. The accumulators exist
twice (copies A and B), and both copies take every unit in the same cycle.

A set is cleared when its fill is planned and cleared again while the
first K or V unit of the pass waits at the accumulators, since nothing of
the pass is in flight yet. The set then holds nothing across the read
latency. Without the second clear, an upset of a set during the 200 or so
cycles before the first beat returned was found only by the finisher's
comparison at the end of the pass, and the whole tile was fetched again
that late. For example, a flip of ``kabs`` in copy B just after the tile is
planned is now wiped before the tile's first unit is added. A flip after
the first unit is still found by the comparison at the end of the pass.

Every adder is ``rzf_rdma_add``, the rules of ``rzf_fp32_add`` in two
stages. The first orders, aligns and adds the significands, and the second
normalizes and rounds, so a sum is ready one cycle after its operands.

=========== ==================================================================
stage       work
=========== ==================================================================
input       unit, kind, set, key and unit position from the slot address
stages 0-1  64 adders: K adds into ``ksum`` and ``kabs``, which are written
            at the end of stage 1; V forms the first tree level of both
            chunks, sums and magnitudes
stages 2-7  the other three tree levels of V, 28 adders, two stages each
chain       per key modulo 4 a 16-entry queue of chunk-sum pairs and two
            adders into ``vsum`` and ``vabs``
=========== ==================================================================

An accumulator is read in the first adder stage and written at the end of
the second, so a column or key can take a new value every other cycle. A K
unit for the same set and columns as the unit just before it is therefore
held at the input for one cycle. This only happens when a K burst brings a
key every cycle (``d = 32``, one unit per key), so such a burst takes two
cycles per K unit. We accept that rather than an add in one stage, which
missed 2,083 ps by 361 ps on its own after synthesis. Wider heads bring a
key's units for the same columns ``d/32`` cycles apart and are not held.

A chain adds chunk ``c`` of its head entry, writes it a cycle later, adds
chunk ``c+1`` and writes it, so it takes an entry every four cycles. The
chains split V by key modulo 4 because a key's chunk sums must be added one
after the other. A V burst brings a key every ``d/32`` cycles, so
consecutive keys go to different chains and the four keep up with a unit
per cycle. A unit is admitted only while every queue has room for every V
unit still in the stages (at most eight).

Each set also keeps two flush flags, one for K and one for V. An adder
reports a result that is a zero although its exact sum is not, and such a
result sets the K flag when it comes from a K unit's add and the V flag when
it comes from a tree level of a V unit or from a chain's write into
``vsum`` or ``vabs``. The flags are cleared with the set. The flush test
adds one AND gate behind the adder's exponent compare, and the OR over the
64 first-level adders (three levels of four-input gates) runs beside the
``ksum`` write rather than in it. Neither path has been synthesized.

Once the fill's units have all passed the accumulators, the finisher writes
the 18 sum pairs and the flag pair from copy A and compares each with copy
B. If any pair differs, the finisher does not answer the fill. It pulses
``rd_sum_refetch``, the fill goes back to the K/V planner ahead of new
fills with its set cleared and its non-finite flag reset, and the whole tile
(K, V, bias, zero rows and sums) is fetched and written again under the
same epoch. The first pass without a difference ends in ``fill_done``. A
difference that does not go away refetches the tile again and again, and
the fault manager sees every ``rd_sum_refetch`` pulse. The third refetch
of one fill, and every later one, also pulses ``rd_sum_fatal``. A fill
counts its refetches from the cycle the DMA takes it, which is the count
without a passing comparison in between, because a fill passes only once.

Area and rate
~~~~~~~~~~~~~

We keep up with a unit per cycle rather than buffer bursts. A ``d = 128``
tile arrives as 128 units in about 128 cycles, and to sum at the
average rate of a tile every 256 cycles with half the adders we would
have to hold up to half a burst, 32 units of 512 bits (16 Kbit) per copy,
which costs more than the 32 adders it saves. Full rate also keeps the sums
off the fill latency. The sharing that the rate allows is between K and V:
a unit is either, so the 64 adders that add a K unit into its columns form
the first tree level of a V unit. Per copy this gives 100 two-stage FP32
adders (64, then 16, 8 and 4 in the tree, and 8 in the chains), three sets
of 288 FP32 values (27,648 bits) and four queues of 16 entries of 134 bits.
The checksum branch adds a second unpacker (16 trackers with their 48-byte
carries) and a second converter.

Three sets rather than two are kept because a set is held from planning to
``fill_done``, about 400 cycles at the memory latency of the testbench. With
two sets the K/V stream was bound by that latency at 215 to 230 cycles per
``d = 128`` tile, close to the 256 cycles a tile is used for; with three it
runs at the rate of the write register.

Finishing a fill
----------------

Once every burst of a fill has come back, the finisher writes zeros into the
rows the fill did not fetch, over the chunks that hold ``d`` elements
(rounded up to a unit). For a K/V tile it waits until the tile sums are
complete, writes the sum words 384 to 419 (zeros without the safety layer)
and the flag word 420. Then ``fill_done`` carries the kind, buffer, epoch
and the non-finite flags (one per Q row, or bit 0 for a tile), after the fill's last write has been taken by the
scratchpad. A stale or stopped fill writes nothing but still waits for its
units already in the accumulators, so that its set is empty when it is
handed on.

The flag word holds three bits, named in the include file, and its other
bits are zero.

=== =========================== ==============================================
bit name                        set when
=== =========================== ==============================================
0   ``RZF_SLOT_FLAG_NONFINITE`` K or V of the tile holds a NaN or an infinity
1   ``RZF_SLOT_FLAG_KFLUSH``    an add of ``ksum`` or ``kabs`` flushed
2   ``RZF_SLOT_FLAG_VFLUSH``    an add of ``vsum`` or ``vabs`` flushed,
                                ``sum16`` steps included
=== =========================== ==============================================

Without the safety layer only bit 0 can be set.

Epochs
------

A stale epoch never writes a live buffer. The write register keeps the epoch
of its fill, and ``dw_valid`` is high only while that epoch equals the
buffer's epoch in ``buf_epoch_q`` or ``buf_epoch_kv``, compared in the cycle
of the handshake. A write that waits for ``dw_ready`` while its epoch moves
on is withdrawn: ``dw_valid`` falls in the same cycle and the register is
free for the next unit. This is the only case in which ``dw_valid`` falls
without a handshake. A fill whose epoch has moved on is planned no further,
its bursts still queued are discarded, its remaining beats are accepted and
dropped, the finisher writes nothing for it, and its ``fill_done`` carries
the old epoch.

Write tag
---------

The write register holds the buffer and the address of a write twice.
``dw_buf`` and ``dw_addr`` place the write in the scratchpad, and
``dw_tag_buf`` and ``dw_tag_addr``, loaded from the same multiplexer into
flops of their own, give the intended place from which the scratchpad forms
the tag in the check bits of Q and bias words (Scratchpad page,
Address-qualified check bits). An upset of one flop in either set then
leaves a word whose tag does not match its place, and the word reads back
as uncorrectable. The second set carries the synthesis attribute ``keep``,
so that it is not merged with the first. A fault ahead of the register, in
the unpacker's address adders for example, reaches both sets alike and is
not caught this way.

Errors and stops
----------------

A data beat with ``SLVERR`` or ``DECERR`` is not written. The error is
taken at the port rather than at the unpacker, because a beat can wait
behind the scratchpad's write port for hundreds of cycles (the 256-cycle
initialization sweep after ``rst_n`` or ``eng_clear``, for example). The
response side keeps the address of each ID's burst and whether it is a
descriptor read, and the first error beat of a data burst pulses ``rd_err``
with the burst's address in the cycle after the port presents it
(``m_axi_rvalid`` high, taken or not). From that cycle the DMA stops
issuing for the job until the next ``job_start``, so no ``AR`` of the job
has its valid rise later than one cycle after the error response.
``job_abort`` and a low ``job_active`` stop it in the same way. While
stopped, the planners abandon their fills, the bursts still in the request
queues are discarded, outstanding bursts drain, and every fill still gets
its ``fill_done``, so ``rd_idle`` is reached. ``rd_idle`` is low in the cycle
in which a fill is taken, because the fill reaches the request queues only
in the next cycle and ``eng_clear`` does not empty them. A descriptor beat with an error
response raises ``dsc_rsp_err`` on that beat and does not stop data reads,
since the descriptor belongs to the queue rather than to the running job.

Ports and naming
----------------

The ports are those of the Unit interfaces section. Valid-only interfaces are
named after the interface itself (``fill_done``, ``dsc_rsp``), and the job
configuration is taken from ``job_desc`` in the cycle of ``job_start``, with
fills accepted from two cycles later. Eight ports are added:

======================= ===== ====== =============================================
port                    width dir    meaning
======================= ===== ====== =============================================
``rd_sum_refetch``      1     out    pulse: the two accumulator copies of a tile
                                     differed and the tile is being fetched again
``rd_sum_refetch_slot`` 4     out    with ``rd_sum_refetch``, one-hot: the tile's
                                     K/V slot, for the fault manager's escalation
``rd_sum_fatal``        1     out    pulse with the third ``rd_sum_refetch`` of
                                     one fill and every later one
``rd_par_err``          1     out    pulse: a read tracker failed its destination
                                     parity, the two R skids differed or an
                                     unpacker's ID copy differed from its skid,
                                     and a recovery starts
``rd_rec_fatal``        1     out    pulse with the third recovery that finds
                                     the same fill open, after which the DMA
                                     stops until ``eng_clear`` (DMA pairs page)
``ls_mismatch``         1     out    pulse: a planner pair mismatched and a
                                     recovery starts; during their walk the
                                     comparators' output
                                     (bit ``RZF_LS_RDMA``)
``ls_selftest``         1     in     one-cycle pulse, force a mismatch in both
                                     planner comparators
``ls_inject_cmp``       1     in     one-cycle pulse, flip bit 0 of both
                                     comparators' main-side input
``ls_inject_shadow``    1     in     one-cycle pulse, flip ``halt`` of both
                                     shadow planners until the flip takes
                                     effect (DMA pairs page)
======================= ===== ====== =============================================

Without the safety layer ``rd_sum_fatal``, ``rd_par_err``,
``rd_rec_fatal`` and ``ls_mismatch`` are 0, the three test inputs are
unused, and there is one R skid.

Note that ``dw_valid`` depends combinationally on ``buf_epoch_q`` and
``buf_epoch_kv`` (Epochs above), which makes the withdrawn write the one
exception to the handshake rule of the Unit interfaces section that a
``valid`` waits for ``ready``.

Corner cases
------------

* Bias blocks of sub-blocks whose rows are all at or beyond ``L_q`` are
  neither read nor written, because no slice uses them.
* A K/V tile entirely at or beyond ``L_k`` reads no K or V row, and its K
  and V words are written as zeros.
* Heads may overlap and a head stride may be zero; each segment is fetched
  on its own.
* Bursts always start on a 64-byte boundary and read whole beats around the
  rows.

Verification and measured figures
---------------------------------

``rdma_fill`` runs the DMA against an AXI slave model with a 200-cycle
latency plus up to 60 cycles of jitter, random AR and R stalls and beats of
different IDs interleaved at random. Every scratchpad write is compared with
an image built in the testbench from the memory contents and the layouts,
and every buffer is compared again at its ``fill_done``. The jobs cover
``d`` of 32, 48, 64, 96, 112 and 128, G of 1, 2, 4 and 8, head-major and
strided layouts, bases off 64-byte alignment with rows across 4 KiB
boundaries, ragged key and query tails, bias, poisoned Inf and NaN values,
descriptor fetches, epoch changes with reads outstanding, and SLVERR and
DECERR, and a reset with reads in flight followed by a descriptor request
in the first cycle after it. In every job the testbench times the stop from
the first error response at the port: ``rd_err`` must come in the next
cycle, and no fill read may have its valid rise more than four cycles
after it.

The testbench redoes the tile sums itself. It records the slot's word pairs
in the order of their writes and, when the first sum word is written, forms
every sum with the rules above from its own image of the tile, with FP32
additions computed in double precision and rounded to FP32 (exact for a
single addition). It sets the flush flags where the double-precision sum of
an add is not zero and its FP32 result is. Every sum and flag word is
compared bit for bit. Further
cases:

* E4M3 Q, K and V at ``d = 128``, E4M3 Q and K at ``d = 48`` with rows
  across 4 KiB boundaries and bias, and E4M3 V alone at ``d = 112`` with
  strided rows, compared with the model's conversion table;
* one bit of copy A flipped between two clock edges during a tile, which
  must give exactly one ``rd_sum_refetch`` and correct final words;
* a write held at the port by ``dw_ready`` while both epochs move on, which
  must lose ``dw_valid`` in the same cycle.

* a tile whose copy-A sum stays wrong on every pass, which must give
  ``rd_sum_fatal`` with the third ``rd_sum_refetch`` and not before;
* the planner-pair faults and the self-test of the DMA pairs page;
* 512 Q rows of 256 bytes with a row stride of 512 bytes, one four-beat
  burst per row, without stalls or jitter, which must reach 16 reads in
  flight;
* a Q block (``d = 48``, ``G = 2``) read while the scratchpad refuses every
  write for 256 cycles, with ``SLVERR`` on the last beat of the first burst,
  which then waits in the R skid, or on the last beat of the second, which
  waits at the port. ``rd_err`` must name the failing burst before the
  writes resume;
* chained bursts (``d = 48`` rows across 4 KiB boundaries inside a unit) in
  the K/V or the Q stream, where ``job_abort`` rises, or every epoch moves
  on, in the cycle of ``burst_done`` of a chain's first burst while its
  continuation waits at the head of the request queue. The continuation is
  then dropped in that cycle, and every fill must still end and ``rd_idle``
  rise within 20,000 cycles.

Every write taken at the port also has ``dw_tag_buf`` and ``dw_tag_addr``
compared with ``dw_buf`` and ``dw_addr``. ``ls_mismatch`` must pulse once
for each placed planner-pair fault and never otherwise outside the
comparators' walk windows.

Three jobs change one K or V beat of ID 1 that is not the last of its
burst, for one cycle, after the split: its ID becomes 0 in the checksum
branch's skid output, its ID becomes 0 in the data branch's, or its data
bit 479 flips in the data branch's. Each must give one ``rd_par_err``, no
``ls_mismatch``, at least one fill planned again, and every fill complete
and correct at its ``fill_done``. Writes in these jobs are compared at
``fill_done`` only, because a unit taken from the wrong tracker may be
written before its fill is abandoned. A job with the K/V planner pair's
shadow input held inverted must give ``rd_rec_fatal`` with the third
``ls_mismatch`` and not before. So must a job whose Q fill is disturbed at its 40th
burst on every attempt while K/V tiles complete in between (DMA pairs page,
Verification). In the first, the DMA must then go idle with the input still
held and give no further report.

At the top level (``make top-inject-hier``), ``flip_tile_ksum_read_wait``
and ``flip_tile_kabs_read_wait`` flip an exponent bit of ``ksum`` in copy A
or ``kabs`` in copy B while a planned tile waits for its first beat, and
must end with no event and every output exact. ``flip_tile_kabs_unit``
flips ``kabs`` in copy B while the tile's units arrive and must give one
refetch.

The proof ``rdma_ids`` (``make formal``) takes ``rzf_rdma_issue`` with both
planner streams and the descriptor queue left free and shows by induction
that an ID is busy exactly while a burst is in flight on it or an open chain
holds it, that no burst is issued on an ID with a burst in flight, and that
a new burst never takes an ID that a chain holds. Every order of discards,
last beats, issues, recoveries and ``eng_clear`` within a cycle is covered.

``rdma_fill_min`` runs the BF16 cases with ``RZF_HAS_FP8 = 0`` and
``RZF_HAS_SAFETY = 0``, with zero sum words, no refetch, no escalation and
no pair report.

A head-major ``d = 128`` K/V stream of 64 tiles with no stalls runs with
beats of different IDs interleaved at random and again with bursts returned
one after the other:

=================================== ================= ====================
build and order                     cycles per tile   bytes read per cycle
=================================== ================= ====================
BF16, interleaved, seeds 1 to 7     156.9 to 163.2    50.2 to 52.2
E4M3, interleaved, seeds 1 to 7     156.3 to 168.0    24.4 to 26.2
BF16 or E4M3, in order, seed 1      151.0             54.2 or 27.1
no safety layer, BF16, seed 1       151.1             54.2
=================================== ================= ====================

The interleaved ranges were measured with the earlier single-stage tile-sum
adders. With the two-stage adders, seed 1 gives 163.5 cycles per tile for
BF16 and 162.4 for E4M3. Seeds 2 to 7 have not been run again.

A tile is used every 256 cycles at ``d = 128``. The write register limits
the stream, because a tile's 128 data units share it with 19 finisher
writes. In order, an E4M3 tile takes exactly as long as a BF16 tile, since
both are 128 units, and the stream takes 9,667 cycles with the planner
pairs and the two-stage tile-sum adders. It took 9,655 with single-stage
adders and 9,657 with single planners and the longer setup. The 12 extra
cycles are the later sums of the last tiles. Interleaved, the order of the
units differs between the two runs and so does the time. On seeds 3, 6 and 7 the E4M3 run was 5.9%,
4.7% and 6.9% slower than the BF16 run, and the testbench reports that as
a failure.

Over seeds 1 to 14 the interleaved E4M3 run averaged 161.5 cycles per tile
with the pairs and 158.0 with the single planners and longer setup of the
earlier design, and the interleaved BF16 run 158.9 and 158.7. The pairs
failed the comparison on 8 of the 14 seeds, the single planners on 6 (5, 6,
9, 12, 13 and 14). We have not found why the interleaved E4M3 stream is
about 2% slower with the pairs while the in-order streams are not.

The outstanding-read case reaches 16 reads in flight on seeds 1 to 7 and
moves 0.30 beats per cycle, which is the rate that 16 bursts of four beats
at the 200-cycle latency allow.
