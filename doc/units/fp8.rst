FP8 input converter
===================

``rzf_fp8`` turns E4M3 elements into BF16, ``LANES`` elements at a time,
without a clock. The conversion is exact: every finite E4M3 value, the
subnormals included, is a normal BF16 number or a zero of the same sign, and
both NaN codes (``S.1111.111``) give the canonical BF16 NaN ``0x7FC0``. The
format and the rule are those of the Numerics chapter (Formats).

================ ======= ============ ===========================================
port             dir     width        meaning
================ ======= ============ ===========================================
``e4m3``         in      8 LANES      element ``n`` at bits ``8n+7 .. 8n``
``bf16``         out     16 LANES     element ``n`` at bits ``16n+15 .. 16n``
================ ======= ============ ===========================================

``LANES`` (default 32) is the only parameter.

Conversion
----------

A normal E4M3 value (exponent field ``e`` from 1 to 15, except the NaN code)
keeps its sign and its three fraction bits at the top of the BF16 fraction,
and its exponent becomes ``e + 120`` (bias 7 to bias 127). A subnormal
``0.fff * 2^-6`` is normalized by the position of its leading one:

================ ===================== ==========================================
E4M3 fraction    value                 BF16 (sign 0)
================ ===================== ==========================================
``1xy``          ``1.xy * 2^-7``       ``0x3C00``, ``xy`` in fraction bits 6, 5
``01x``          ``1.x * 2^-8``        ``0x3B80``, ``x`` in fraction bit 6
``001``          ``2^-9``              ``0x3B00``
``000``          zero                  ``0x0000``
================ ===================== ==========================================

For example ``0x38`` (1.0) gives ``0x3F80``, ``0x7E`` (448, the largest
finite value) gives ``0x43E0``, ``0x01`` gives ``0x3B00`` and ``0xFF`` gives
``0x7FC0``.

Use in the read DMA
-------------------

The read DMA converts per tensor (Q, K or V, from the descriptor's E4M3
flags) after the checked raw beat, with one copy in the data branch in front
of the write register and one in the checksum branch in front of the tile
sums. An E4M3 unit carries its 32 elements in the low 32 bytes, and the
converter makes the 64-byte BF16 unit the scratchpad takes. Bias blocks are
never converted. With ``RZF_HAS_FP8 = 0`` the read DMA has neither copy.

An E4M3 fill has the same number of units as the same fill in BF16, one per
cycle through the same write register and accumulators, and reads half the
bytes, so the read channel holds each beat for two units. With the same
order of arrival it therefore takes the same time. The measured figures are
in the Read DMA page.

Verification
------------

The unit test ``fp8_conv`` covers the 256 codes. ``rdma_fill`` compares the
Q buffer and slot contents of E4M3 fills with the reference model's
conversion table.
