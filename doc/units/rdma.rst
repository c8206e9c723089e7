Read DMA
========

The read DMA (``rzf_rdma``) fetches descriptors for the job queue and Q
blocks and K/V tiles for the sequencer, and writes the tiles into the
scratchpad in the word layouts of the Unit interfaces section. It is an AXI4
read master on IDs 0 to 15 with one burst per ID, and every burst follows
the AXI master rules of the Interface chapter.

A fill enters a table of eight entries and the queue of its stream, K/V or
Q. A planner per stream turns the fill into bursts, an address arbiter
issues them, an unpacker cuts the returning beats into scratchpad units, and
a finisher closes each fill with the words it did not fetch and
``fill_done``.

Streams
-------

The address arbiter issues at most one burst per cycle, in this order:

1. refetch (reserved; the fault manager will use this place),
2. the K/V fill the sequencer waits for, that is the K/V planner's fill when
   no older K/V fill is still open,
3. descriptor fetches (``dsc_req``), one 128-byte burst of two beats each,
   and only one at a time,
4. further K/V fills,
5. Q fills.

Descriptors are read one at a time because ``dsc_rsp`` carries no tag, so
two descriptors on different IDs could otherwise come back in the wrong
order or with their beats mixed. The planners work through their queues in
order, so a fill is planned only
once the one before it in its stream has issued its last burst. A burst takes
the lowest free ID. A fill's table entry counts its bursts in flight and is
handed to the finisher once it is planned and that count is zero.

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
and six for a K/V tile, then two additions per segment. Row addresses step
by the row stride, and element sizes come from the E4M3 flags (one byte) or
BF16 (two bytes), so only the conversion is missing for FP8 inputs.

A walker then steps through a segment one row per cycle. A burst grows while
rows are contiguous (row stride equal to the row size) and ends at the end
of the segment, after every row when rows are not contiguous, and at every
4 KiB boundary. A head-major ``d = 128`` tile with a 4 KiB aligned base is
therefore one 64-beat burst for K and one for V. When a 4 KiB boundary falls
on a unit boundary of the row, the next burst starts its own unit count.
When it falls inside a unit, the next burst is issued on the same ID after
the previous burst's last beat, so that the unpacker still holds the first
part of the unit; such an ID is reserved between the two bursts.

Unpacking
---------

The scratchpad takes 64-byte units: chunks ``c`` and ``c+1`` of a Q row, a
K or V word pair, or one beat of a bias block. A unit starts at a 16-byte
boundary and may span two beats. Each ID has a tracker that holds the
position of its next unit relative to the next beat (in 16-byte granules,
negative when the unit began in the previous beat), the unit and row
counters and the destination address, and a 48-byte carry with the top of
the ID's previous beat. A unit is cut out of the carry and the beat when its
last byte arrives. The unpacker emits one unit per cycle and keeps a beat for
as many cycles as units end in it, so aligned BF16 rows stream at one beat
per cycle and a short row tail (``d = 48``, ``80``, ``112``) occasionally
holds the read channel for a cycle.

=============== =============================================================
stage           work
=============== =============================================================
R skid          two-entry buffer; ``m_axi_rready`` is its registered ready,
                held low until the first cycle after reset
unpacker        tracker read, unit extraction, non-finite check, epoch check
write register  one unit to the scratchpad (``dw``), finisher units first
=============== =============================================================

The non-finite check ORs the BF16 exponents of every Q unit into the flag
of its row and of every K and V unit into the tile's flag. Bias values are
not flagged.

Finishing a fill
----------------

Once every burst of a fill has come back, the finisher writes zeros into the
rows the fill did not fetch, over the chunks that hold ``d`` elements
(rounded up to a unit), and for a K/V tile the checksum words 384 to 419 and
the flag word 420 with the non-finite flag in bit 0. The checksum words are
written as zeros: the tile checksum computation is not built yet. Then
``fill_done`` carries the kind, buffer, epoch and the non-finite flags (one
per Q row, or bit 0 for a tile), after the fill's last write has been taken
by the scratchpad.

Epochs
------

A unit is written only if its fill's epoch equals the buffer's epoch in
``buf_epoch_q`` or ``buf_epoch_kv`` in the cycle the unit is formed. A fill
whose epoch has moved on is planned no further, its remaining beats are
accepted and dropped, the finisher writes nothing for it, and its
``fill_done`` carries the old epoch. Note that the unit already waiting in
the write register when the epoch moves on is still written, one cycle after
the check. The buffer's new fill writes the same words later, in order, so
this write never survives.

Errors and stops
----------------

A data beat with ``SLVERR`` or ``DECERR`` is not written. The first such
beat of a burst pulses ``rd_err`` with the burst's address, and the DMA stops
issuing for the job until the next ``job_start``. ``job_abort`` and a low
``job_active`` stop it in the same way. While stopped, the planners abandon
their fills, outstanding bursts drain, and every fill still gets its
``fill_done``, so ``rd_idle`` is reached. A descriptor beat with an error
response raises ``dsc_rsp_err`` on that beat and does not stop data reads,
since the descriptor belongs to the queue rather than to the running job.

Ports and naming
----------------

The ports are those of the Unit interfaces section. Valid-only interfaces are
named after the interface itself (``fill_done``, ``dsc_rsp``), and the job
configuration is taken from ``job_desc`` in the cycle of ``job_start``, with
fills accepted from two cycles later. The unit adds no ports.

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
in the first cycle after it. A head-major ``d = 128`` K/V stream of 64 tiles
with no stalls sustains about 54 bytes per cycle (84% of the 64-byte port,
53.4 to 54.3 over seeds 1 to 9), against the 32 bytes per cycle a
``d = 128`` tile needs. The write register limits it,
because a tile's 128 data units share it with 19 finisher writes.
