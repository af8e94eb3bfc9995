Pile-up Correction
==================

Every bank feeds one lane. The first stage of a lane, ``mlh_pileup``, takes
the raw bins of the readout two at a time, applies the Coates correction and
hands corrected bins to the peak detector. It uses the configuration of the
item's own row parity, ``row_cfg[ctx.parity]``, and in a fine pass the zoom
table ``zoom[ctx.parity][lpix]``. The fields of ``row_cfg`` are registered in
the unit before use, so an item that leaves the input buffer in the cycle in
which its row set changes still sees the previous set, and all items of a
coarse pixel or a fine window use the dead span that the first of them saw.
A row set changes only at the start of its row, long before the items of that
row reach the lane.

Handshake and order
-------------------

The unit takes one ``lane_item_t`` in every cycle in which ``i_valid`` and
``o_ready`` are both high. ``o_ready`` is high when the two-entry input buffer
is not full and ``i_rst_n`` is high. It never depends on ``i_valid``. Items
leave on ``o_valid``/``o_item`` in the order in which they arrived, at up to one
a cycle, and an item is held while ``i_ready`` is low. An item leaves the input
buffer when the pipeline can move and, for the first item of a used fine window,
once the reads of the coarse record for that window are done (section Fine-pass
seed), which holds it at the head of the buffer for six cycles. With ``i_ready``
high an item of an unfiltered row appears on ``o_valid`` 32 cycles after the
cycle in which it left the buffer, which is 33 cycles after it was taken when
the buffer was empty. An item of a filtered row (section Filtered rows) takes
four cycles more, 36 and 37. Nothing is dropped.

To keep the order, an item of an unfiltered row does not leave the buffer
while an item of a filtered row is in one of the first four stages after it,
so the first item after a filtered readout can wait up to four cycles. A run
with no filtered row never waits and keeps the latency above.

The fields that are constant over a pixel (``lpix``, ``ctx``, the pixel
context and ``D << G``) are kept once a pixel, in one of eight records, while
its items are in the pipeline. The first items of two pixels must therefore be
at least eight items apart, which every readout meets (a pixel holds at least
64 coarse words or one window of 8 fine words).

A reset empties the pipeline and the input buffer, and the items in them are
lost. ``o_valid`` and ``o_ready`` are low while ``i_rst_n`` is low, and an item
can be taken in the first cycle after the reset ends. The first item after a
reset must be the first item of a pixel. A reset does not clear the coarse
record, so a fine readout after a reset uses the record of the last coarse
readout of its parity before it.

``o_ctx`` carries the pixel context of the output item. The unit latches
``i_ctx`` at the first item of a pixel, which is an item with ``first`` set in a
coarse pass or an item with ``first`` set and ``window`` 0 in a fine pass.

Quantities
----------

A block is the run of bins that the dead-span sum covers. It is one pixel in a
coarse pass and one window in a fine pass, and it starts at an item with
``first`` set. Bin ``i`` of the block is bin ``b`` of the item with word
``word``, where ``i = 2 x word + b``. All quantities below are exact integers.
Seeds, rejects and live counts carry eight fraction bits, and a name marked
``'`` (``e'_i``) is such a value, an integer in units of 1/256 count.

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

The sum is at most 511 x 4,095.

Coarse record
-------------

In a coarse pass the lane writes every raw bin of the pixel into its coarse
record, so that the fine pass can find the coarse counts before each of its
windows. Word ``m`` of local pixel ``lpix`` holds ``P_(2m)`` and ``g_(2m)`` of
the coarse pass, where ``P_k`` is the sum of ``g_j`` for ``j < k`` in the
pixel (21 bits) and ``g_k`` is the raw count ``h_k`` of coarse bin ``k`` (12
bits, 0 where ``bin_ok`` is clear). The word is written as the item of word
``m`` leaves the input buffer. The record holds one copy for each row parity,
and a coarse readout writes, and a fine readout reads, the copy of its item's
parity (``ctx.parity``). In an interleaved run the coarse readout of row r+1
runs between the coarse and the fine readout of row r, so the copy of row r
must outlive it. Without interleaving each copy holds the last coarse readout
of its parity, which is the coarse pass of the same row when the fine
readout runs.

In the copy of parity ``q`` that word is at record address ``{q, lpix,
m}``. A copy is 256 words of 33 bits for each local
pixel, so the record is 8,192 words a lane in the large build (270,336 bits)
and 2,048 words in the small one. It is behind the RAM wrapper, which picks
the macros listed below. A coarse pass writes one word a cycle and a fine
pass reads at most one word a cycle, and the readouts run one at a time, so
one port serves both. The copy of row r is next written by the coarse
readout of row r+2, which comes after the fine readout of row r in both
modes.

.. table:: Coarse record macros

   =====  ======================  ==========  ===========  =====================
   Build  Macro                   A lane      The block    Macro area, block
   =====  ======================  ==========  ===========  =====================
   Large  ``fakeram7_2048x39``    4           32           108,384 um2
   Small  ``fakeram7_2048x39``    1           8            27,096 um2
   =====  ======================  ==========  ===========  =====================

One copy alone took 16 ``fakeram7_2048x39`` in the large build (54,192 um2)
and, at 1,024 words a lane, 64 ``fakeram7_256x32`` in the small one (22,472
um2), which the wrapper preferred there. A ``fakeram7_2048x39`` is 20.33 x
166.6 um and a ``fakeram7_256x32`` is 8.36 x 42.0 um.

A record per window would be smaller. A window needs the counts of at most 33
coarse bins that leave its dead span (64 fine bins of 500 ps over 1 ns coarse
bins) and one sum, about 26,800 bits a bank for 64 windows, or 53,600 bits for
both parities in one macro. It cannot be filled until the zoom controller has
placed the windows, after the pixel's readout has ended, so the pixel's coarse
bins must be buffered in any case. That buffer is written by the next pixel
while it is read, which needs two macros, so the window store would take three
macros a lane (24 in the large build, 81,288 um2) against the four above. It
is not built, because it moves the seed reads from the fine readout into the
zoom placement and needs a new proof of the dead-span seeds. The known issues
list the difference.

Fine-pass seed
--------------

In a fine pass the events of the coarse pass that lie before the window stand
for the events that keep the SPADs dead at the start of the window. The seed of
bin ``i`` counts the coarse events in the part of the dead span of bin ``i``
that lies before the window. A coarse bin leaves the dead span pro rata, one
fine-bin share at a time, as the span moves along the window. All quantities are
integers in TDC steps, from ``row_cfg[ctx.parity]``, and ``z =
zoom[ctx.parity][lpix]``.

.. table:: Seed quantities

   ========  ==================================================================
   Name      Value
   ========  ==================================================================
   ``s``     ``z.windows[window].start``, the first step of the window
   ``cs``    ``4 + coarse_width``, so a coarse bin is ``2^cs`` steps
   ``t_i``   ``s + (i << fine_width)``, the first step of fine bin ``i``
   ``X``     ``fine_dead_span << fine_width``, the dead span in steps
   ``u_i``   ``min(max(t_i - X, 0), s)``, or 0 when ``fine_dead_span`` is 0
   ========  ==================================================================

The coarse count before step ``t`` is taken linearly inside a coarse bin, with
``k = t >> cs`` and ``r = t - (k << cs)``::

   Q'(t) = (P_k << 8) + ((g_k x r) << (8 - cs))     r > 0
   Q'(t) = P_k << 8                                 r = 0

and the raw seed of bin ``i`` is::

   e'_i = Q'(s) - Q'(u_i)                z.windows[window].valid set
   e'_i = 0                              otherwise

``e'_i`` counts the coarse bins from ``u_i`` up to the window start. A coarse
bin that lies wholly in ``[u_i, s)`` counts whole, and the bins under ``u_i``
and ``s`` count by the share of their steps that lies in that interval. Since
``cs`` is at most 7, the share is exact in 1/256 count. As ``i`` grows,
``u_i`` moves by one fine bin, and once ``t_i - X`` reaches ``s`` the seed is
zero. With ``fine_dead_span`` = 0 the whole coarse range before the window
counts for every bin. Note that ``Q'(s) >= Q'(u_i)``, so ``e'_i`` is never
negative, and that ``e'_i < 2^29``.

The lane scales the seed by the ratio of the fine to the coarse denominator.
With ``C = max(z.coarse_denom, 1)`` and ``(q, l)`` the reciprocal of ``C``
(section below)::

   rho      = (D x q) >> (21 - l)                           ratio, UQ11.16
   sigma'_i = min((e'_i x rho + 32,768) >> 16, 2^24 - 1)    scaled seed, UQ16.8

In a coarse pass ``sigma'_i`` is 0, except in a filtered row (section Filtered
rows).

As an example, take ``D`` = 1,000 in both passes, one SPAD, coarse bins of
1 ns, fine bins of 125 ps, a dead span of 64 fine bins (8 ns), a window start
``s`` = 3,200 and 600 coarse events in coarse bin 192 (steps 3,072 to 3,087,
7.5 to 8 ns before the window) and none in bins 193 to 199. Then ``u_0`` =
3,072, the start of bin 192, so ``e'_0`` = 153,600 (600 events). Fine bin
``i`` has ``u_i = 3,072 + 2i`` and ``e'_i = 153,600 - (600 x 2i) << 4``, which
is 134,400 (525 events) at ``i`` = 1 and 0 from ``i`` = 8 on, where the live
count is back at ``D``.

With one SPAD and 16 shots the fraction matters. Take ``D = C`` = 16, so
``rho`` is one, coarse bins of 1 ns holding 4, 6, 1, 0 and 3 events in bins 96
to 100, fine bins of 62.5 ps, a fine dead span of 48 bins and a window start
``s`` = 1,608, half way into bin 100. Then ``u_0`` = 1,560 lies half way into
bin 97, ``Q'(s)`` = 2,816 + 384 = 3,200 and ``Q'(u_0)`` = 1,024 + 768 =
1,792, so ``sigma'_0`` = 1,408 (5.5 events). With ``h_0`` = 2 and no fine event
before it, ``live'_0`` = 4,096 - 1,408 = 2,688 (10.5) and ``c_0`` = 780
(3.047). Rounded to whole events, the live count would be 10 or 11 and
``c_0`` about 5% off.

The first item of a window whose ``valid`` bit is set reads five words of the
coarse record before it leaves the input buffer: two for ``Q'(s)`` and three for
``Q'(u_0)`` and the bins that follow. Later items of the window read at most one
more word each, without a wait, because ``u_i`` moves by at most one coarse bin
an item (a fine bin is at most 8 steps and a coarse bin at least 16), so the
record word under it moves by at most one every two items. The wait at the first
item of a window stalls all eight lanes together and adds about four cycles a
window to the fine readout, beyond the three padding cycles that the peak
detector takes at the end of the previous window. With four used windows a
pixel in the large build this is about 256 cycles (0.6 us) a row. The coarse
readout never waits, so the zoom latency is unchanged.

Live count and correction
-------------------------

The live count of bin ``i``, in 1/256 count, and the corrected bin ``c_i``
are::

   live'_i = (S << 8) - (E_i << 8) - sigma'_i     when this is at least 256
   live'_i = 256                                  otherwise, and live_clamp is set

   (q, l)  = reciprocal of live'_i, 23-bit input
   c_i     = min((h_i x S x q) >> (28 - l), 2^28 - 1)

``live'_i`` is below ``2^23``, because ``S`` is at most 16,384. Its reciprocal
is that of the 16-bit mantissa (section Reciprocal), with ``l`` the number of
leading zeros of ``live'_i`` in 23 bits, at most 14, and the top 16 bits of
``live'_i << l`` as ``xn``. Then ``1 / live_i = q x 2^(l + 1) / 2^37``.

``c_i`` is unsigned Q20.8 (``CBIN_W``). The product ``h_i x S x q`` is exact,
and the shift truncates. A bin with ``bin_ok`` clear gives ``c_i`` = 0 and
does not set ``live_clamp``. With no events in the dead span and no seed,
``live'_i = S << 8``, which has at most 15 significant bits and is exact in
``xn``, so ``c_i = h_i x 256`` exactly, whatever ``D`` and ``G``. A filtered
row multiplies ``c_i`` further, as section Filtered rows sets out.

A pixel with ``D`` = 0 is not corrected. Every bin gives ``c_i`` = 0,
``no_denom`` is set on every item of the pixel and ``live_clamp`` is clear.
The peak detector gives such a pixel no candidates and no echoes.

Filtered rows
-------------

A row is filtered when ``row_cfg[ctx.parity].coinc_en`` is set. The
coincidence filter drops the detections that found no partner, but they made
their SPADs dead all the same. The lane therefore adds the pixel's
coincidence rejects to the dead-span sum, spread uniformly over the coarse
range, and divides out the live fraction of the neighbors that the filter
also needed. A filtered row never has a dead span of 0, because commit rule
13 refuses it. The quantities below add to those of the sections above.

.. table:: Quantities of a filtered row

   ============  ==============================================================
   Name          Value
   ============  ==============================================================
   ``B``         ``coarse_bins`` of the row, taken as 128 when smaller and 512
                 when larger
   ``R``         coarse reject total of the pixel, ``ctx.reject`` in a coarse
                 pass and ``z.coarse_reject`` in a fine pass, 0 in an
                 unfiltered row
   ``m_i``       steps of the dead span of bin ``i`` that lie in the coarse
                 range, ``min(i, L) << cs`` in a coarse pass,
                 ``min(X, t_i)`` in a fine window with
                 ``z.windows[window].valid`` set and 0 in one with it clear
   ``M``         power of the neighbor fraction, 1 when ``coinc_min`` is
                 below 2 or the pixel is 0 or ``NUM_PIXELS - 1``, otherwise 2
   ============  ==============================================================

The pixel is ``8 x lpix + bank``. In a fine pass ``R`` is the coarse total of
the same row, and the rejects it gives are scaled to the fine denominator by
``rho`` like the coarse seeds. The neighbors' live fraction is taken equal to
the pixel's own, ``live_i / S``.

The reject density per coarse bin ``d`` uses the reciprocal of ``B``, so no
divider is needed. The lane forms the reciprocal of ``B`` of each row parity
from its registered row settings, one parity a cycle, and holds it. A change
of ``coarse_bins`` therefore reaches the lane after 14 cycles, which is long
before the first item of the row. The reciprocal is not cleared by a reset,
but while ``i_rst_n`` is low only that of parity 0 is formed. The first item
of a filtered row must leave the buffer at least 14 cycles after the row set
was last changed and at least 14 cycles after the first reset following
power-up has ended. The rejects in the dead span of bin ``i``, ``a'_i``, are
rounded to the nearest 1/256 count::

   (q_B, l_B) = reciprocal of B
   d          = (R x q_B) >> (21 - l_B)                         UQ9.16, < 2^25
   a'_i       = (d x m_i + 2^(7 + cs)) >> (8 + cs)              < 2^25

``a'_i`` enters the live count through ``sigma'_i`` as shown below. In a
coarse pass it counts as it stands, and in a fine pass it joins the coarse seed
before the scaling by ``rho``, since both are coarse counts::

   sigma'_i = min(a'_i, 2^24 - 1)                                    coarse pass
   sigma'_i = min(((e'_i + a'_i) x rho + 32,768) >> 16, 2^24 - 1)    fine pass

In a coarse pass ``m_i`` is a multiple of ``2^cs``, so ``a'_i = (d x min(i,
L) + 2^7) >> 8``. In an unfiltered row ``R`` is 0, so ``a'_i`` is 0 and both
forms give the ``sigma'_i`` of section Fine-pass seed.

The live count ``live'_i`` and its reciprocal ``(q, l)`` are formed as in
section Live count and correction, and ``c_i^0`` is the corrected bin given
there. A filtered row multiplies it ``M`` times more by the ratio ``r_i =
S / live_i``, in UQ8.16, and saturates after every product::

   r_i     = min((S x q) >> (20 - l), 2^24 - 1)
   c_i^1   = min((c_i^0 x r_i) >> 16, 2^28 - 1)
   c_i^2   = min((c_i^1 x r_i) >> 16, 2^28 - 1)
   c_i     = c_i^M

All shifts truncate. Note that ``r_i`` is at least ``2^16``, because
``live_i`` never exceeds ``S`` and ``q`` is never below the true reciprocal,
so every product is at least its input and a saturated value stays saturated.
The result is therefore the same as saturating once at the end. A bin with
``bin_ok`` clear, or a pixel with ``D`` = 0, gives ``c_i`` = 0 as before, and
``live_clamp`` is set as before. A clamped live count (``live'_i`` = 256) gives
``r_i = min(S << 16, 2^24 - 1)``.

As an example, take a coarse pass with ``D`` = 1,000, one SPAD, ``B`` = 300
bins of 2 ns (``cs`` = 5), ``L`` = 16 and ``R`` = 3,000. Then ``q_B`` =
3,579,140, ``l_B`` = 7 and ``d`` = 655,360, which is 10 rejects a bin. Bin 20
has ``m_20 = 16 << 5``, so ``a'_20`` = 40,960 (160 rejects). With ``h_20`` =
50 and ``E_20`` = 200 the live count ``live'_20`` is 163,840 (640),
``(q, l)`` = (3,355,444, 5), ``c_20^0`` = 20,000 (78.125) and ``r_20`` =
102,400 (1.5625), which give ``c_20`` = 31,250 for ``M`` = 1 and 48,828 for
``M`` = 2. Bin 5 of the same pixel with ``h_5`` = 50 and ``E_5`` = 200 has
``m_5 = 5 << 5``, ``a'_5`` = 12,800 (50), a live count of 192,000 (750),
``c_5^0`` = 17,066, ``r_5`` = 87,381 and ``c_5`` = 22,754 for ``M`` = 1.

In a fine pass with ``D = C`` = 1,000, the same ``d``, ``cs`` = 5, fine bins of
two steps and a fine dead span of 64 bins (``X`` = 128), every bin of a window
that starts at step 3,200 has ``m_i`` = 128 and ``a'_i`` = 10,240 (40), which
is added to ``e'_i``.

Detection probability
---------------------

Every bin also gets its detection probability per SPAD and shot, for the
ghost stage (section Ghost Rejection). With ``(q, l)`` the reciprocal of
``live'_i`` of section Live count and correction::

   prob_i = min((h_i x q) >> (20 - l), 65,535)      UQ0.16

``live'_i`` is the live count after the clamp at one count, and in a filtered
row it includes the reject term ``a'_i``, but ``prob_i`` never includes the neighbor
fraction. The bin is at the cap when ``h_i`` is 4,095, when its live count was
clamped or when ``prob_i`` is 65,535. A bin with ``bin_ok`` clear, or any bin
of a pixel with ``D`` = 0, has ``prob_i`` = 0 and is not at the cap. The
output item carries ``prob[b]`` and ``cap[b]`` of both bins.

The product ``h_i x q`` is formed beside ``h_i x S x q`` from the same
reciprocal output and in the same three stages, so the probability leaves
with ``c_i`` and the latency of section Handshake and order holds. In a
filtered row it is held for the four stages of the neighbor fraction.

As an example, take a coarse pass with ``D`` = 1,000, one SPAD and a dead
span of one bin. Bin 10 with ``h_10`` = 300 after 100 events in bin 9 has a
live count ``live'_10`` of 230,400 (900), ``(q, l)`` = (2,386,093, 5) and
``prob_10`` = 21,845 (0.333). A bin of 2,000 events against a live count of 1,000 saturates at
65,535 and is at the cap, as is the bin after a full bin of 4,095, whose
live count is clamped. With 16 SPADs (``S`` = 16,384) a full bin with no
event before it gives ``prob`` = 16,380 and is at the cap because ``h`` is
4,095.

Zero denominator event
----------------------

When the first item of a pixel with ``D`` = 0 leaves the input buffer, the
lane raises one error event, once per pixel and pass. The eight lanes share the
error event slot of source ``ERR_SRC_LANE`` at the top level through a
round-robin merge, which passes one event a cycle. The record fields are
listed below.

.. table:: Zero denominator error record

   ============  ==============================================================
   Field         Value
   ============  ==============================================================
   source        ``ERR_SRC_LANE`` (5)
   code          1
   parity        ``ctx.parity`` of the item
   pixel         ``8 x lpix + bank``, with the pixel field valid
   unit          the bank of the lane
   info          0 for the coarse pass, 1 for the fine pass
   ============  ==============================================================

The first items of two pixels of one lane are at least eight items apart, so
the merge always passes every event before the lane can raise another.

The output item carries, per bin, ``cbins[b] = c_i``, ``raw[b] = h_i``,
``prob[b] = prob_i`` and ``cap[b]``. ``live_clamp`` of the item is set when
either bin of the item was clamped. All other fields are copied from the
input item.

Modules
-------

``mlh_pileup`` holds the input buffer, the stall control, the registered row
settings, the pixel records, the carried item fields, the output and the zero
denominator event, and the reciprocal of ``B`` for each row parity. Its three
submodules are listed below, and their ports are connected by name.

.. table:: Modules of the lane

   =====================  ========================================================
   Module                 Contents
   =====================  ========================================================
   ``mlh_pileup_dead``    dead-span sums and the bin history (section Dead-span
                          sum)
   ``mlh_pileup_seed``    coarse record, its reads for a fine window and the seed
                          pipeline (sections Coarse record and Fine-pass seed)
   ``mlh_pileup_live``    seed ratio, reject terms, live count, correction,
                          neighbor fraction and detection probability, with the
                          reciprocals of the lane (sections Live count and
                          correction, Filtered rows, Detection probability)
   =====================  ========================================================

Reciprocal
----------

``mlh_recip`` gives the reciprocal of a 16-bit unsigned ``x`` as a mantissa
``q`` and a shift ``l``, one result a cycle, 11 cycles after the input::

   l  = number of leading zeros of x in 16 bits
   xn = x << l                       (2^15 <= xn < 2^16)
   q  = ceil(2^37 / xn)              (2^21 < q <= 2^22)

so that ``1 / x`` is ``q x 2^(l - 37)`` with a relative error below
``2^-21``, never below the true value. An input of 0 gives the result for 1.
The result is exact as given.

The live counts take the same unit with a 23-bit input (parameter ``X_W``).
``l`` is then the number of leading zeros in 23 bits, ``xn`` is bits 22 to 7
of ``x << l``, truncated, and ``q`` is formed from ``xn`` as above, so that
``1 / x`` is ``q x 2^(l - 44)``, never below the true value and less than
``2^-14`` above it. An input with at most 16 significant bits is exact in
``xn``. The shift output is five bits wide. The pipeline normalizes ``x``, takes a 10-bit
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
