DMA pairs
=========

The read DMA runs each of its two burst planners (``rzf_rdma_plan``, one for
K/V tiles and one for Q blocks) as a lockstep pair, ``rzf_rdma_plan_pair``.
The main copy works with the read DMA as a single planner did, and its
requests reach the ``AR`` channel only through the compared stream: the
main copy's outputs, delayed by ``RZF_LS_DELAY`` (2) cycles for the
comparator, wait ``RZF_LS_CMP_LAT`` (2) more cycles in a request queue
(``rzf_rdma_req``) and enter it only while neither comparator reports a
mismatch. A request therefore leaves at least four cycles after the main
copy made it, and a request whose comparison failed is never issued.

A mismatch is recovered inside the read DMA. Every fill that a planner has
taken and the finisher has not is abandoned, the beats of its bursts that
are already in flight are dropped as they return, and the fill is planned
again from its first request. The fault manager only counts the report. A
parity error in a read tracker's destination fields, and a difference
between the read DMA's two R skids (Read DMA page, R split), are recovered
in the same way. The third recovery that finds the same fill still open is
fatal.

With ``RZF_HAS_SAFETY = 0`` the pair holds the main copy alone, the
request queue has no comparator wait, and ``ls_mismatch`` is 0.

Read-DMA planner pair
---------------------

``rzf_rdma_stream`` holds one planner pair and its request queue, and the
read DMA has one for each stream. ``rzf_rdma_plan_pair`` has the inputs of
``rzf_rdma_plan`` except ``br_id``. Of the main copy's outputs, ``in_ready``
and ``busy`` leave directly, ``br_valid`` and ``planned`` leave directly as
well but only for the request queue's count of places, and all outputs
leave again as the compared stream, ``RZF_LS_DELAY`` cycles late.

==================== ===== ===== ================================================
port                 dir   width meaning
==================== ===== ===== ================================================
``ls_flush``         in    1     level, hold both copies idle (the shadow sees it
                                 two cycles later)
``br_valid``         out   1     the main copy offers a burst
``br_ready``         in    1     the request queue has room
``planned``          out   1     the main copy ends a fill
``cmp_take``         out   1     a burst taken from the main copy two cycles ago
``cmp_*``            out         the main copy's ``setup_done``, ``setup_rows``,
                                 ``planned``, ``chain_drop``, ``cur_fill`` and
                                 burst fields, two cycles late
``ls_mismatch``      out   1     the comparator's output
``ls_selftest``      in    1     one-cycle pulse, force a mismatch
``ls_inject_cmp``    in    1     one-cycle pulse, flip bit 0 of the
                                 comparator's main-side input (bit 0 of the
                                 burst's Q row)
``ls_inject_shadow`` in    1     one-cycle pulse, flip the shadow's ``halt``
                                 until the flip has taken effect (below)
``ls_inject_end``    in    1     level, the read DMA acts on a mismatch or
                                 ``eng_clear`` comes: end a held flip
==================== ===== ===== ================================================

The delayed main outputs that feed the comparator are the same flops that
feed the request queue, so a burst is passed on exactly as it was compared.
The chain IDs that the planner keeps for a burst continued across a 4 KiB
boundary are not used. The address arbiter keeps the ID of the last burst
of each stream that left a chain open instead, because the planner no
longer learns a burst's ID when it hands the burst over. The planner's ``br_id`` input is
tied to zero in both copies.

Shadow inputs
   ``halt`` first, then the main copy's ``eng_clear`` ORed with
   ``ls_flush``, the job configuration (``cfg_d`` to ``cfg_v_byte``),
   ``in_valid``, the fill command, ``fill_stale`` and ``br_ready``, 585 bits.

Shadow injection
   The planner reads ``halt`` only where a segment starts and while a burst
   waits to issue, so a one-cycle flip would change nothing while the
   planner sets up, walks rows or is idle. ``ls_inject_shadow`` therefore
   inverts the shadow's ``halt`` from the pulse on and holds it inverted
   until ``ls_inject_end``. The read DMA raises that input with
   ``eng_clear`` and in every cycle in which a cause of a recovery is seen
   (a mismatch of either pair outside the self-test walk, a tracker parity
   error or a split difference), whether it starts a recovery or joins one.
   The walk's mismatches and the flush of the walk's recovery (Recovery)
   leave the flip held, so a flip during the walk takes effect once the
   planners run again after it. Every fill passes a segment start, and
   every fill that issues a burst passes a burst waiting to issue, where the
   inverted ``halt`` cancels the shadow's fill and the outputs differ (the
   shadow drops ``br_valid``, or ends the fill while the main copy goes on).
   A flip that arrives while the planner is idle therefore takes effect
   with the next fill. A flip that first meets the start of a fill's last
   segment, when that segment has no rows, changes nothing there, because
   the main copy ends the fill at that point as the cancelled shadow does.
   It stays held for the next fill. The read DMA sends the pulse to both
   pairs. The first mismatch ends the flip in both pairs and flushes both
   planners, so one injection gives one report. A pulse in a cycle with
   ``ls_inject_end`` high is lost.

Reset
   As in the softmax pair: the shadow leaves reset ``RZF_LS_DELAY`` edges
   late through ``rzf_reset_sync``, and ``cmp_enable`` rises through a delay
   line of the same depth.

Compared outputs
   ``in_ready``, ``busy``, ``cur_fill``, ``setup_done``, ``setup_rows``,
   ``planned``, ``chain_drop``, ``br_valid`` and the 111 bits of burst
   fields (address, length, chain flags, kind, unit position and counts,
   destination word and row, pitches, rows and Q row), 128 bits in two
   comparator groups. ``setup_rows`` is ANDed with ``setup_done`` and the
   burst fields with ``br_valid``, because their flops carry no reset.

Request queue
-------------

``rzf_rdma_req`` takes the compared stream of one planner pair. An entry is
either a burst or the end of a fill. The end marker carries the planner's
``chain_drop`` and is queued behind the fill's last burst, so the fill
table marks a fill as planned only once every burst of it has been issued,
and a fill is never handed to the finisher with a burst still waiting.
``setup_done`` and ``setup_rows`` go to the fill table as they leave the
comparator wait.

=========== =================================================================
cycle       step
=========== =================================================================
``t``       the main planner's burst is taken (``br_valid`` and ``br_ready``)
``t + 2``   on the compared stream, and at the comparator
``t + 4``   leaves the comparator wait; ``ls_mismatch`` is low, so cycle
            ``t`` compared equal, and the burst enters the queue, or is
            offered to the arbiter at once if the queue is empty
``t + 5``   earliest ``m_axi_arvalid``
=========== =================================================================

The queue has eight places. ``br_ready`` is high while at most six are
taken, counting every entry from the planner's handshake on (in the delay
line, in the comparator wait and in the queue), so the end marker that can
follow a burst always finds a place. The planner makes at most one burst
every three cycles, so the queue keeps the arbiter supplied.

The arbiter works on the queue heads as it did on the planners' outputs. It
also discards a queued burst instead of issuing it when its fill is stale
or the DMA is stopped, as the planner would have cancelled it, and a burst
that would continue a chain that is no longer open. Discarding the
continuation of an open chain frees the chain's ID as ``chain_drop`` does.

Recovery
--------

The two comparators are ORed. A mismatch seen in cycle ``M``, or a tracker
parity error or R split difference reported in cycle ``M``, starts a
recovery:

1. In cycle ``M`` both planner pairs are flushed (``ls_flush``), their
   request queues and comparator waits are emptied, the arbiter issues no
   fill burst, and every fill in the table that a planner has taken and the
   finisher has not is marked as abandoned. An abandoned fill loses its
   planned flag, and its units are dropped by both unpackers as for a stale
   fill. Every ID held for a continuation is freed, and the bursts in
   flight are marked so that they free their ID when they end.
   ``ls_mismatch`` (for a mismatch) or ``rd_par_err`` (for a parity error
   or a split difference) of the read DMA pulses in cycle ``M``.
2. The flush is held until no fill burst is in flight, the tile-sum
   accumulators are empty, the finisher is idle, and both comparators have
   been low for ``RZF_LS_DELAY + RZF_LS_CMP_LAT + 2`` (6) cycles, which
   covers the flush reaching the shadows and both sides comparing idle.
   Descriptor reads go on meanwhile.
3. The flush ends, and the abandoned fills are planned again, the oldest of
   each stream first. A K/V fill goes back through the tile-sum refetch path
   (its accumulator set is cleared and its non-finite flag reset when the
   planner takes it) and a Q fill to the Q planner ahead of new fills, from
   the command that the fill table keeps for every entry. Once none is left
   and the last has been taken by its planner, the recovery ends.

An ``ls_selftest`` pulse that the planner comparators accept (none in the
140 cycles after the last one) starts a recovery of its own in the cycle of
the pulse (``S``), with the steps above but without a report. Both
comparators walk from ``S + 1`` to ``S + 139``, and there the read DMA acts on
neither of them: ``ls_mismatch`` carries the level of their OR for the
self-test, which starts or joins nothing, and the flush of step 2 is held
through ``S + 140`` at least. The planners are thus flushed through the whole walk,
so no burst planned during it is issued, and the fills open in ``S``,
bursts taken from the planners in ``S - 1`` and ``S`` included, are planned
again after it. A healthy walk shows ``ls_mismatch`` high from ``S + 3``
and low in ``S + 133`` to ``S + 139``, and a walk that fails also high in
``S + 133`` to ``S + 136``, while a job runs as well as while idle.
A tracker parity error or split difference in the walk is a cause as usual.
For example, a K/V tile half requested when the self-test reaches the read
DMA is abandoned in ``S``, its issued bursts return and are dropped, and
the tile is planned again from its K rows once the walk and those bursts
are over.

No fill is handed to the finisher from cycle ``M`` until the recovery ends.
``fill_done`` therefore comes only for a fill whose every burst was
compared and whose every unit came from the last pass. A mismatch during
step 3 starts again at step 1 and abandons the fills that have been taken
again. A cause that arrives during step 2 joins the recovery in progress
and is neither reported nor counted.

Recoveries are counted per fill, in its entry of the fill table. A
recovery counts for every fill that it finds open: taken by its planner and
not yet with the finisher, or abandoned earlier and still waiting to be
planned again. The count starts at 0 when the fill is taken and ends with
the fill's own ``fill_done``, so the completion of any other fill, of
either stream, leaves it alone. A recovery that finds a fill open for the
third time pulses ``rd_rec_fatal`` together with its ``ls_mismatch`` or
``rd_par_err``, and the fault manager ends the job as fatal with class 10
from unit 2 in ``FAULT_CAUSE``. A stuck planner fault that makes every
attempt of a fill mismatch therefore ends after three attempts instead of
replanning until the watchdog fires, even while the other stream completes
fills in between. A recovery that finds no fill open (a mismatch while both
planners are idle) counts for nothing, and the self-test walk's recovery
counts for no fill, so it never brings a fill nearer to ``rd_rec_fatal``. ``eng_clear`` empties
the table and with it every count.

The recovery that pulses ``rd_rec_fatal`` runs as any other, but from the
next cycle the DMA is stopped. The stop halts both planners and the arbiter
as ``job_abort`` does, and the DMA no longer acts on a comparator, a tracker
parity error or a split difference: none starts a recovery or pulses
``ls_mismatch`` or ``rd_par_err``, and a mismatch no longer drops the
entries in the comparator wait. The abandoned and waiting fills are then
planned again under the halt, which ends each of them at once with no
burst, and the finisher drops them. Once the bursts in flight have
returned, ``rd_idle`` rises and the job queue writes the FATAL record. We
stop listening to the comparators rather than flushing the pairs, because
a stuck shadow would mismatch on every replan of the drain and the job
would never end. Nothing is issued meanwhile, because the halt keeps every
queued burst from AR.

The stop lasts until ``RZF_LS_DELAY + RZF_LS_CMP_LAT`` (4) cycles after
``eng_clear``, when the clear has reached the shadows and their comparison,
since a shadow can be out of step when the clear comes. Until then a
self-test starts no recovery and finds both planner comparators silent.

For example, take a K/V tile half requested and a Q block waiting in its
stream when a comparator flip arrives. The pair flushes both planners, the
K/V tile is abandoned (the Q block has not been taken, so it stays in its
queue), the bursts of the tile already issued return and are dropped, and
about 200 cycles later, once the last one has ended, the tile is planned
again from its K rows. The Q block is planned as soon as the flush ends.

Tracker parity
--------------

Each read tracker keeps one parity bit over its destination fields: the
fill number (which selects the buffer in the fill table), the unit kind
(which selects the region), the unit word address and the row word
address. The bit is formed from the request at the queue head, that is
from the compared request, when the burst is issued, and formed again from
the new fields whenever a unit advances them. Every unit that the tracker
presents is checked first.

A unit whose tracker fails the check is not written, and neither is any
later unit of the same burst, because the tracker is marked as bad until
its ID is issued again. The failing unit is taken only together with
``unit_ready``, as a written unit would be, so the unpacker of the checksum
branch, which checks its own trackers, stays in step. The first failure of
a fill that is not already dropped pulses ``rd_par_err`` and starts the
same recovery as a planner mismatch, without ``ls_mismatch``. The failing
fill still has bursts in flight, so it is never with the finisher and is
always among the abandoned fills.

Each unpacker also compares its own copy of the beat's one-hot ID, with
which it reads the tracker, against the R skid's copy while a beat is
presented, and a difference is reported and recovered in the same way (the
read DMA's page, Unpacking).

The check covers the tracker's storage from the compared request to the
unit. The unit's address is then formed by the unpacker's adders and held
in the scratchpad write register without parity, and the buffer number is
read from the fill table, so a fault there is not detected by the read DMA.

Without the safety layer the trackers form no parity and ``rd_par_err`` is
0.

Write-DMA address generator pair
--------------------------------

The write DMA runs its address generator (``rzf_wdma_addr``) as a lockstep
pair, ``rzf_wdma_addr_pair``. The main copy takes the normalizer's beats on
``nw`` as a single generator did, and the shadow runs ``RZF_LS_DELAY``
cycles behind on delayed copies of every input, the 512 bits of beat data
included. The main copy's outputs, delayed by the same two cycles, are the
comparator's main side and the compared stream. The write DMA holds each
beat of that stream ``RZF_LS_CMP_LAT`` cycles more and puts it into an
eight-entry compared queue only while the comparator is low, and the packer
reads from that queue. A beat therefore reaches the packer at least five
cycles after the main copy produced it, the bursts built from it go to
``AW`` and ``W`` only after that, and a beat whose comparison failed never
reaches the bus. The main copy's ``out_ready`` counts every beat from its
handshake to the packer, as ``br_ready`` does in the read DMA, and the write
port keeps one beat per cycle with eight bursts outstanding.

=================== ===== ===== ================================================
port                dir   width meaning
=================== ===== ===== ================================================
``ls_flush``        in    1     level, hold both copies flushed (the shadow
                                sees it two cycles later)
``out_valid``       out   1     the main copy offers a beat
``out_ready``       in    1     the compared queue has room
``busy``            out   1     the main copy holds a beat
``cmp_take``        out   1     a beat taken from the main copy two cycles ago
``cmp_*``           out         the beat's address, run length, ``eod``, drop
                                mark and data, two cycles late
``ls_mismatch``     out   1     the comparator's output
=================== ===== ===== ================================================

The shadow's inputs are ``nw_valid`` first, then ``job_desc``, the flush,
the other ``nw`` fields, ``nw_drop`` and ``out_ready``, 1599 bits.
``ls_inject_shadow`` flips the shadow's ``nw_valid``. The generator reads
``nw_valid`` only while it is ready, so the flip is held from the pulse to
the first cycle in which the shadow is ready, where it adds a beat to the
shadow or takes one away, or until a flush reaches the shadow. The shadow
is ready whenever it is idle and in most cycles of a drain, so the flip
takes effect within a few cycles. The compared outputs
are ``nw_ready``, ``busy``, ``out_valid`` and the beat fields ANDed with
``out_valid``, 564 bits in nine comparator groups. Reset is as in the
planner pair.

A mismatch is recovered by the write DMA together with the normalizer pair.
The write DMA flushes both copies, discards the beats that are still
between the main copy and the compared queue, pulses ``ls_mismatch`` and
``wr_redrain`` once, and takes and discards every beat offered on ``nw``
until the normalizer pair's ``nw_drop``. The normalizer pair recovers on
``wr_redrain`` as after a mismatch of its own. It waits until ``wr_held``
shows that the write DMA holds no beat that it has neither compared nor
discarded, pulses ``nw_drop`` and presents again every drain still in its
log. The beats already in the compared queue go on, the open part of the
oldest drain is discarded by the drop mark, and closed bursts of that drain
are written once, because the write DMA skips the restarted drain's bus
beats that they hold. The normalizer pair's side is unchanged: it presents
the drain again from its first row behind ``nw_drop``. The write DMA's page
gives the steps and the cycles.

The normalizer pair used to retire a drain from its log when the write DMA
took the drain's last beat. That beat now waits at least four cycles for the
comparison, and a mismatch in that time discards it, so the drain would be
lost. The write DMA therefore reports ``wr_drain_taken`` when a drain's last
beat enters the compared queue, and the normalizer pair retires the drain
only then. Its status pulse still goes out with the first hand-over of the
drain's last beat, and a drain presented again does not pulse it a second
time.

A write-DMA mismatch does not drop the bursts of the current drain that
were closed from compared beats before it. They are issued as they stand,
and only beats that were not compared are dropped, so no burst leaves
without its comparison and none is written twice.

With ``RZF_HAS_SAFETY = 0`` the pair holds the main copy alone, the packer
takes its outputs with no delay, and ``ls_mismatch``, ``wr_redrain`` and
``wr_held`` are 0.

Escalation
----------

===================== ====== ================================================
signal                dir    meaning
===================== ====== ================================================
``rd_sum_fatal``      out    read DMA, pulse with the third
                             ``rd_sum_refetch`` of one fill and with every
                             later one
``rd_rec_fatal``      out    read DMA, pulse with the third recovery
                             (planner mismatch, tracker parity or R split)
                             that finds the same fill open, after which the
                             DMA stops until ``eng_clear``
``nrm_redrain_fatal`` out    normalizer pair, pulse with the ``nw_drop`` of
                             the third re-drain of one drain
``wr_redrain_fatal``  out    write DMA, pulse with the ``wr_redrain`` of the
                             third address-generator mismatch of one drain
                             and of every later one
===================== ====== ================================================

A fill counts its tile-sum refetches from the cycle the read DMA takes it.
Because a fill passes its comparison only once, at its ``fill_done``, this
is the count without a passing comparison in between. A lockstep recovery is
not counted. Each pair counts the recoveries that its own comparator starts. The
normalizer pair counts those that re-present the oldest drain in its log,
caused by its own comparator or by its drain check, and clears the count
when that drain is retired on ``wr_drain_taken``. A recovery that only
``wr_redrain`` started re-presents the drain as well but is the write DMA's
to count. The write DMA counts its own recoveries that start while it holds
a beat of a drain or while a drain is open, from its first compared beat
until its last one passes, also when the compared beats wait for a slow
``W`` channel. It clears the count on ``wr_drain_taken`` and on a flush.
The read DMA's walk recovery counts for no fill (Recovery), and neither
the write DMA nor the normalizer pair counts a recovery caused only by its
own comparator's self-test walk, which a job taken during the self-test
can meet. A stuck
address-generator fault therefore raises ``wr_redrain_fatal`` with the
third mismatch, in the cycle of its ``ls_mismatch``, so the cause in
``FAULT_CAUSE`` is class 10 from unit 3 and the third mismatch is not
counted as a recovery. All are
pulses, and the fault manager is expected to hold the fatal state. No unit
stops on its own: the tile is fetched again and the drain presented again
until the job ends.

Verification
------------

``rdma_fill`` runs the pair in every job of the read DMA's testbench and
requires that ``ls_mismatch`` pulses exactly once per placed fault and never
otherwise outside a walk window, and no ``rd_rec_fatal``. In every walk
window it must equal the comparators' output and show a report within eight
cycles of the pulse and, for a healthy walk, none in cycles 133 to 139. Eleven jobs of two Q blocks and six K/V tiles (K rows apart, so a
K segment is 16 bursts) each take one fault: a comparator flip when 8 and
when 40 K/V bursts have been issued, a shadow flip at the same points in a
cycle in which the shadow holds a burst to issue, a comparator flip and a
shadow flip when 4 Q bursts have been issued, a comparator flip while the
K/V planner is in setup, a self-test in traffic, a shadow flip when 8 K/V
bursts have been issued in a cycle in which the K/V shadow walks rows (and
does not read ``halt``), a shadow flip while both planners are idle before
the job's first fill, and a comparator flip on a burst that ends at a 4 KiB
boundary inside a unit of ``d = 48`` rows. Four more jobs take the
self-test when 20 or 8 K/V bursts have been issued: with a shadow flip 20
cycles after the pulse (one report, after the window), with two comparator
flips on the fill planned again after the walk (two reports and no
``rd_rec_fatal``), with the K/V comparator's failure flag held set, and
with that flag and a comparator flip in the two cycles before the report,
so that the report follows a mismatch without a low cycle. The two failing
walks must show the report in cycles 133 to 139. In every job each scratchpad
write must match the testbench's image of its address, every fill must end
with one ``fill_done`` and a complete image, and the DMA must return to
idle. All but the setup case must plan at least one fill again. A self-test
while idle must pass by the same rule and leave the DMA idle. A tenth job has bit 0 of one tracker's unit address flipped for
the cycle in which it presents a K or V unit, which must give one
``rd_par_err``, no ``ls_mismatch``, at least one fill planned again and
every fill intact.

A stuck tile-sum fault (copy A's ``ksum`` of one column held at 2.0) must
give ``rd_sum_fatal`` together with the third ``rd_sum_refetch`` and not
before. A stuck shadow input of the K/V planner pair (``ls_inject_shadow``
held high) must give ``rd_rec_fatal`` together with the third
``ls_mismatch`` and not before. With the input still held and no
``job_abort``, the DMA must then reach ``rd_idle`` with every fill answered,
and no further report or fatal pulse and no burst picked may come before the
engine reset. A fault placed at the 40th burst of every
attempt of a Q fill (a comparator flip, as a stuck bit of a burst field
would give) while the K/V stream completes tiles between the attempts must
give ``rd_rec_fatal`` with the third ``ls_mismatch`` as well, and the case
fails unless a K/V ``fill_done`` came between the first and second and
between the second and third reports. Both cases run in
``rdma_fill_rec_fatal``. The top-level case
``rdma_pair_stuck_fatal`` holds the same input from cycle 200 of the job
and requires the FATAL status with class 10 from unit 2 in
``FAULT_CAUSE``. The same testbench, built without the safety layer
(``rdma_fill_min``), must show no report and no escalation.

The bound checker of the read DMA requires, for each stream, that the
bursts issued never outnumber the bursts that the main copy handed over
four or more cycles before (up to the same cycle without the safety
layer), that no fill burst is issued while a comparator reports a mismatch
or a recovery flushes, and that ``ls_mismatch`` is a one-cycle pulse
outside the walk window and the comparators' level inside it.
``rzf_rdma_req_chk`` bounds the request queue, requires that nothing
enters it in a cycle with a mismatch and that no entry is taken from an
empty queue or during a flush, and that an end marker always finds a place.
The comparators carry ``rzf_lockstep_chk`` like every pair. Two planted
errors, applied to copies of the RTL, made ``rdma_fill`` fail: requests
issued without the comparator wait (caught by the checker in cycle 42) and
a recovery that abandons no fill (the first planner fault never completes
and the testbench's watchdog ends the run).

Row 41 of the mutant table ties the main planner's ``br_id`` to all ones
instead of zero. No test can kill it, because the planner uses ``br_id``
only for its chain IDs (``br_chain_id`` and ``chain_drop_id``), which the
pair leaves unconnected. ``rdma_pair_equiv`` proves the mutant equivalent
with Yosys instead: it applies the row to a copy of the pair, flattens and
cleans both, and proves every matched signal equal (the outputs and the
surviving registers of both copies, except the mutated wire itself), for
``Q_STREAM`` 0 and 1. The row therefore stays out of the mutant run.

``wdma_write`` runs the write-DMA pair in every job of the write DMA's
testbench, which answers ``wr_redrain`` as the normalizer pair does. Two
comparator flips and two shadow flips, each while a 64-beat burst is half
sent on ``W``, two shadow flips in the second half of such a burst in a
cycle in which the shadow is not ready, and four flips on drains of two
64-beat bursts, must each give one ``ls_mismatch`` and one ``wr_redrain``,
every row at its own address, every byte written once and one
``wr_drain_done`` per drain. Three flips on one drain must give exactly one
``wr_redrain_fatal``, with the third, and no other job may report. The
self-test walk followed, after its window, by two flips on one drain must
give two reports and no ``wr_redrain_fatal``, and a walk whose comparator
has its failure flag held set, with a comparator flip in the two cycles
before its report, must show the report in cycles 133 to 139. A job
with the shadow's ``nw_valid`` held inverted (``ls_inject_shadow`` high)
from the middle of a burst until the first ``wr_redrain_fatal`` must give
that pulse with the third ``wr_redrain`` of the hold, a ``wr_redrain`` for
every ``ls_mismatch``, and, once the input is released, every byte of its
drains written once. ``rzf_wdma_chk`` requires that no beat enters the
compared queue in a cycle with a mismatch or during a recovery, that the
compared beats never outnumber those that the main copy handed over four or
more cycles before, and that the packer, and so the buffer and ``AW``, takes
nothing that did not pass the compared queue. ``wdma_write_single`` runs
the build without the safety layer. The write DMA's page gives the details.

``norm_pair`` adds two jobs with a ``wr_redrain`` pulse in mid-drain, which
must give no report, at least one drop and every drain delivered once and
bit-exact, and two jobs with a comparator flip on the first beat of each of
three attempts of a drain, which must give three reports, one
``nrm_redrain_fatal`` and the drain delivered on the fourth attempt. Two
more jobs take the self-test walk in mid-drain and then, after its
window, two such flips, which must give two reports and no
``nrm_redrain_fatal``.
