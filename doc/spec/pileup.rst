Pile-up Correction
==================

Every bank feeds one lane. The first stage of a lane, ``mlh_pileup``, takes
the raw bins of the readout two at a time, applies the Coates correction and
hands corrected bins to the peak detector. It uses the configuration of the
item's own row parity, ``row_cfg[ctx.parity]``, and in a fine pass the zoom
table ``zoom[ctx.parity][lpix]``.

Handshake and order
-------------------

The unit takes one ``lane_item_t`` in every cycle in which ``i_valid`` and
``o_ready`` are both high. ``o_ready`` is high when the two-entry input buffer
is not full and ``i_rst_n`` is high. It never depends on ``i_valid``. Items
leave on ``o_valid``/``o_item`` in the order in which they arrived, at up to one
a cycle, and an item is held while ``i_ready`` is low. With ``i_ready`` high an
item appears on ``o_valid`` 32 cycles after the cycle in which it was taken.
Nothing is dropped.

A reset empties the pipeline and the input buffer, and the items in them are
lost. ``o_valid`` and ``o_ready`` are low while ``i_rst_n`` is low, and an item
can be taken in the first cycle after the reset ends. The first item after a
reset must be the first item of a pixel.

``o_ctx`` carries the pixel context of the output item. The unit latches
``i_ctx`` at the first item of a pixel, which is an item with ``first`` set in a
coarse pass or an item with ``first`` set and ``window`` 0 in a fine pass.

Quantities
----------

A block is the run of bins that the dead-span sum covers. It is one pixel in a
coarse pass and one window in a fine pass, and it starts at an item with
``first`` set. Bin ``i`` of the block is bin ``b`` of the item with word
``word``, where ``i = 2 x word + b``. All quantities below are exact integers.

.. table:: Per-item quantities

   ============  ==============================================================
   Name          Value
   ============  ==============================================================
   ``h_i``       ``counts[b]`` when ``bin_ok[b]`` is set, otherwise 0
   ``D``         ``denom`` of the latched pixel context
   ``G``         ``coarse_spads_log2`` or ``fine_spads_log2`` of the pass,
                 taken as 4 when larger
   ``S``         ``D << G``, the shots times the SPADs of the pixel
   ``L``         ``coarse_dead_span`` or ``fine_dead_span`` of the pass, taken
                 as 128 when larger
   ============  ==============================================================

Dead-span sum
-------------

The dead-span sum ``E_i`` counts the raw events of the block in the dead span
before bin ``i``::

   E_i = sum of h_j for max(0, i - L) <= j < i      L > 0
   E_i = sum of h_j for 0 <= j < i                  L = 0

Bins of the previous block never count. The odd bin of a word therefore
includes the even bin of the same word whenever ``L`` is at least 1, and the
even bin ``L`` places back when ``L`` is larger than 1. A dead span of 1 counts
only the bin before, which for an odd bin is the even bin of its own word.

The sum is at most 511 x 4,095 and is passed on unscaled as ``dead[b]`` of the
output item, for the candidate seeds of the peak detector.

Fine-pass seed
--------------

In a fine pass the events before the window are represented by the seed of the
zoom table, which is the coarse dead-span sum at the candidate's coarse bin
counted over the coarse pass. The lane scales it by the ratio of the fine to
the coarse denominator. With ``z = zoom[ctx.parity][lpix]``, ``s =
z.windows[window].seed`` and ``C = max(z.coarse_denom, 1)``, and with
``(q, l)`` the reciprocal of ``C`` (section below)::

   rho   = (D x q) >> (21 - l)                       ratio, UQ11.16
   sigma = min((s x rho + 32,768) >> 16, 2^24 - 1)   scaled seed

In a coarse pass ``sigma`` is 0. The seed is added to every bin of the window
and does not change along it.

A single seed per window has two known limitations. First, coarse events that
lie less than one dead span before the window should leave the sum one by one
as the window advances, but the seed keeps them in it for the whole window.
With ``D`` = 1,000, one SPAD, a dead time of 8 ns, 64 fine bins of 125 ps and
600 events 7.5 ns before the window, the live count from 0.5 ns into the window
is 400 where it should be 1,000, so those bins are corrected 2.5 times too
high. Second, the seed is the dead-span sum before the candidate's coarse bin,
while the window that is centred on that bin starts earlier, so coarse bins
that the window covers are counted both in the seed and in the fine bins.
Carrying the coarse counts of every bin of the dead span with each window would
remove both, at the cost of about 12 bits per coarse bin, window and pixel in
the zoom table.

Live count and correction
-------------------------

The live count of bin ``i`` and the corrected bin ``c_i`` are::

   live_i = S - E_i - sigma          when this is at least 1
   live_i = 1                        otherwise, and live_clamp is set

   (q, l) = reciprocal of live_i
   c_i    = min((h_i x S x q) >> (29 - l), 2^28 - 1)

``c_i`` is unsigned Q20.8 (``CBIN_W``). The product ``h_i x S x q`` is exact,
and the shift truncates. A bin with ``bin_ok`` clear gives ``c_i`` = 0 and
does not set ``live_clamp``. With no events in the dead span and no seed,
``live_i = S`` and ``c_i = h_i x 256`` exactly, whatever ``D`` and ``G``.

A pixel with ``D`` = 0 is not corrected. Every bin gives ``c_i`` = 0,
``no_denom`` is set on every item of the pixel and ``live_clamp`` is clear.
The peak detector gives such a pixel no candidates and no echoes.

The output item carries, per bin, ``cbins[b] = c_i``, ``raw[b] = h_i`` and
``dead[b] = E_i``. ``live_clamp`` of the item is set when either bin of the item
was clamped. All other fields are copied from the input item.

Reciprocal
----------

``mlh_recip`` gives the reciprocal of a 16-bit unsigned ``x`` as a mantissa
``q`` and a shift ``l``, one result a cycle, 11 cycles after the input::

   l  = number of leading zeros of x in 16 bits
   xn = x << l                       (2^15 <= xn < 2^16)
   q  = ceil(2^37 / xn)              (2^21 < q <= 2^22)

so that ``1 / x`` is ``q x 2^(l - 37)`` with a relative error below
``2^-21``, never below the true value. An input of 0 gives the result for 1.
The result is exact as given. The pipeline normalizes ``x``, takes a 10-bit
seed from a 64-entry table indexed by ``xn[14:9]``, runs two Newton-Raphson
steps and then corrects the estimate, which is at most two units low, by a
multiply-back of ``q x xn`` against ``2^37``. Both steps are one module,
``mlh_recip_step``, with the formats given below.

.. table:: Reciprocal step formats

   ======  ============  ===========  ==============  =========================
   Step    Estimate in   Error term   Estimate out    Cycles
   ======  ============  ===========  ==============  =========================
   First   UQ0.10 seed   UQ1.17       UQ0.18          3
   Second  UQ0.18        UQ1.33       UQ1.22, ``q``   4, last product split
   ======  ============  ===========  ==============  =========================

The seed table is generated by
``rtl/lane/gen_recip_seed.py``.
