Replay unit
===========

The replay unit (``rzf_replay``) sits on the ``slc``, ``ktile`` and
``vtile`` channels between the sequencer and the arrays. Outside a rollback
it passes the three channels through combinationally, without a register
stage, and remembers the last two tile commands each array has taken from
the sequencer. In a rollback it holds the sequencer back and re-issues the
uncommitted slices, which it reads from the commit controller's queue, with
the tile commands they need.

The commit controller watches ``slc`` on the array side, so it sees every
slice the score array takes, whether it came from the sequencer or from a
replay.

Hold and flush
--------------

While ``flt_hold`` is high the unit takes nothing from the sequencer and
offers nothing new to the arrays. A command the sequencer offers simply
waits, with its valid up, until the hold is released.

The arrays must still see a clean handshake, so a command that is already on
offer to an array when the hold rises stays on offer until the flush. It can
still be taken in that cycle, and then it counts as issued and is re-issued
like any other uncommitted slice. In the ``flt_flush`` cycle the array side
offers nothing, whatever the state. This is the one exception to the
handshake rule: a valid that was waiting may fall in a cycle with
``flt_flush`` high, and the arrays drop the command with everything else they
hold. On the sequencer side nothing is lost, because the sequencer's valid
never fell.

Replay
------

``flt_replay`` starts the replay. The unit reads the commit controller's
replay port, which shows the entry at the issue pointer, that is the oldest
uncommitted slice after a flush. For each entry it:

1. compares the entry's tile (slot and operand set) with the tile of the
   previous re-issued slice, and if it differs, or the slice is the first,
   sends the tile command on ``ktile`` and ``vtile`` and waits until both
   arrays have taken it;
2. offers the stored command with its ``slc_entry``, ``slc_tile_end`` and
   ``slc_block_end`` on ``slc`` until the score array takes it. The commit
   controller moves its issue pointer on, and the port shows the next entry.

When the port shows no entry, the unit sends again the remembered tile
commands that come after the last re-issued tile, in their original order,
for each array on its own:

=============================================== ==========================
last re-issued tile                             sent again
=============================================== ==========================
the newer remembered one                        none
the older remembered one                        the newer one
another one, or no slice was re-issued          the older, then the newer
=============================================== ==========================

A tile is named by its slot and operand set. Three tiles in a row always
differ in slot, so this is unambiguous. After the last of these commands has
been taken, ``rp_done`` pulses and the unit returns to passing through. It
passes nothing until ``flt_hold`` falls.

Example: the sequencer has issued slices of tile 5 and the first slice of
tile 6, and both arrays have taken the tile commands of 6 and 7 (remembered
as older and newer). Sixteen slices of tiles 5 and 6 are uncommitted. The
replay sends tile command 5, the slices of tile 5, tile command 6, the slices
of tile 6 and, because 6 is the older remembered tile, tile command 7. The
sequencer then continues with slices of tile 6 and the tile command of 8.
If the output array had not yet taken the tile command of 7, its remembered
pair would be 5 and 6, and it would get no command after the slices.

A slice is re-issued every two cycles within a tile and every three to four
cycles at a tile change, with ready arrays, well within the slice period.

A flush during the replay ends it at once: nothing is offered in the flush
cycle, and the next ``flt_replay`` starts again from the commit controller's
head, because the flush moved the issue pointer back. Slices that commit
during the replay (``err_pending`` is low from ``flt_replay`` on) are simply
behind the head.

The remembered tile commands are cleared by ``job_start``, ``eng_clear`` and
``flt_reload`` and are not changed by a replay. After a reload the
sequencer sends the tile commands of its issue position again, so nothing
remembered from before it is sent again by a later replay.

Builds
------

With ``RZF_HAS_SAFETY = 0`` the unit is wires from the sequencer to the
arrays and ``rp_done`` is 0. We prefer that the top level instantiates it in
both builds, so the wiring does not depend on the build.

Ports
-----

======================== ===== ===== ================================================
port                     dir   width meaning
======================== ===== ===== ================================================
``job_start``            in    1     clears the remembered tile commands
``eng_clear``            in    1     synchronous clear
``flt_reload``           in    1     clears the remembered tile commands
``flt_hold``             in    1     hold the sequencer's channels
``flt_flush``            in    1     pulse: drop what is on offer, end a replay
``flt_replay``           in    1     pulse: start the replay
``rp_done``              out   1     pulse: every re-issued slice and tile command
                                     has been taken
``seq_slc_valid``        in    1     the sequencer's ``slc`` handshake
``seq_slc_ready``        out   1
``seq_slc_cmd``          in    81    command
``seq_slc_entry``        in    2     block ring entry
``seq_slc_tile_end``     in    1     last slice of its tile
``seq_slc_block_end``    in    1     last slice of its block
``seq_ktile_valid``      in    1     the sequencer's ``ktile`` handshake
``seq_ktile_ready``      out   1
``seq_ktile_slot``       in    2     slot
``seq_ktile_opset``      in    1     operand set
``seq_vtile_*``                      the sequencer's ``vtile``, as ``seq_ktile_*``
``slc_valid``            out   1     ``slc`` to the score array and the commit
                                     controller, fields as ``seq_slc_*``
``slc_ready``            in    1
``ktile_valid``          out   1     ``ktile`` to the score array, fields as
                                     ``seq_ktile_*``
``ktile_ready``          in    1
``vtile_valid``          out   1     ``vtile`` to the output array, fields as
                                     ``seq_vtile_*``
``vtile_ready``          in    1
``cmt_replay_valid``     in    1     replay port of the commit controller
``cmt_replay_cmd``       in    81
``cmt_replay_entry``     in    2
``cmt_replay_tile_end``  in    1
``cmt_replay_block_end`` in    1
======================== ===== ===== ================================================

Connections at the top level:

====================================== ==========================================
replay unit                            connects to
====================================== ==========================================
``seq_slc_*``, ``seq_ktile_*``,        the sequencer's ``slc_*``, ``ktile_*``,
``seq_vtile_*``                        ``vtile_*``
``slc_*``                              score array ``slc``; commit controller
                                       ``slc_valid``, ``slc_ready``, ``slc_cmd``,
                                       ``slc_entry``, ``slc_tile_end``,
                                       ``slc_block_end``
``ktile_*``, ``vtile_*``               score array, output array
``flt_hold``, ``flt_flush``,           fault manager; ``flt_flush`` also to the
``flt_replay``, ``rp_done``            arrays and the commit controller
``cmt_replay_*``                       commit controller outputs of the same name
====================================== ==========================================

Checker
-------

``rzf_replay_chk`` checks the array-side handshakes with the flush exception,
that the array side is quiet in the flush cycle, that the sequencer side
takes nothing in a flush or a replay and during the hold only a command that
was already on offer, that every re-issued slice is uncommitted, comes in tag
order from the head and equals the command first issued with that tag, that
both tile commands of its tile were taken before it, that consecutive tile
commands of an array alternate the operand set, and that at ``rp_done`` every
uncommitted slice has gone out again and nothing is on offer.

Verification
------------

The ``replay`` unit test runs ``rzf_replay`` with ``rzf_commit`` and both
checkers against a sequencer script (tile commands in the sequencer's order,
each command held until taken), arrays with random ready, output and score
reports 3 to 30 cycles after a slice enters the arrays (dropped by a flush)
and a fault-manager model (hold, flush a cycle later, 16 cycles, replay,
release on ``rp_done``). For every rollback the testbench builds the expected
slice, ``ktile`` and ``vtile`` streams from its own record of uncommitted
slices and of the tile commands the arrays took from the sequencer, and
compares them with what the arrays took during the replay. Cases: no
uncommitted slice (both remembered commands again) with a sequencer slice on
offer to a blocked score array across the whole rollback; one slice of the
older remembered tile (the newer again); one slice of the newer tile with the
next tile commands held by both arrays across the rollback (none again); the
score array ahead of the output array by one tile command (different
commands per array); sixteen slices across two tiles; the same sixteen again
with a second error after five re-issued slices; a re-issued tile older
than both remembered ones (both again); and a sequencer slice that the score
array takes in the first hold cycle, which is then re-issued. At the end the
streams the arrays took outside the replays equal the sequencer's, and every
slice committed once and in order.
