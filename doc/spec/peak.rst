Peak Detector
=============

The second stage of a lane, ``mlh_peak``, filters the corrected bins with the
row's pulse template, finds local maxima and measures them. In a coarse pass it
sends one ``coarse_result_t`` per pixel to the zoom controller. In a fine pass
it sends one ``echo_meas_t`` per window to the range estimator, for every
configured window of every pixel, whether the window is used or not. It reads
``row_cfg[ctx.parity]`` and ``zoom[ctx.parity][lpix]`` of each item.

Modules
-------

The peak detector is split into the modules below. ``mlh_peak`` registers the
row settings, decides the stall and connects the others by name.

.. table:: Peak detector modules

   ====================  ======================================================
   Module                Contents
   ====================  ======================================================
   ``mlh_peak``          row settings, stall, store word of the filter output
   ``mlh_peak_filter``   input buffer, block records and matched filter
   ``mlh_peak_collect``  local maxima, window maximum and candidate collector
   ``mlh_peak_ambient``  ambient sums, threshold requests and coarse results
   ``mlh_peak_thr``      ambient divide and square-root threshold
   ``mlh_peak_measure``  fine window store, echo measurement and its queue
   ====================  ======================================================

Handshake and order
-------------------

The unit takes one ``cbin_item_t`` in every cycle in which ``i_valid`` and
``o_ready`` are both high. ``o_ready`` is high when the two-entry input buffer
is not full and ``i_rst_n`` is high, and it never depends on ``i_valid``. The
filter needs three padding words after the last word of every block (a coarse
pixel or a fine window), so the unit takes at most ``W`` words in ``W + 3``
cycles for a block of ``W`` words. It also stops taking words in the following
cases:

- a fine window ends before the threshold of its pixel is known, which is about
  47 cycles after the first word of the pixel was taken, so only the first
  window of a pixel waits, by about 7 cycles when it has 64 bins and longer
  when it is shorter,
- a coarse pixel ends while the result of the previous pixel still waits for
  ``i_cand_ready``,
- a fine window ends while the four-entry measurement queue holds more than
  two measurements, counting those still being computed.

The context of a block (its pixel, window, pixel context and sums) is kept in
one of two records while its words are in the filter. A block must therefore
hold at least three words, which every configuration meets (a fine window has
at least 16 bins).

Both outputs follow the valid/ready handshake and come from small queues
(two coarse results, four measurements). The coarse results leave in pixel
order, and the measurements in pixel and window order. Nothing is dropped.

The unit registers the settings it uses from both active sets on their way
in. A change of a set reaches the filter, the collector and the echo
measurement two cycles later, and the template sums ``W1`` and ``W2`` three
cycles later. A set is loaded at the start of its row, and the first item of
that row arrives only after the coarse pass, so every pixel of a row uses the
set of its row.

A reset empties the unit, and the items and results in it are lost.
``o_ready``, ``o_cand_valid`` and ``o_meas_valid`` are low while ``i_rst_n`` is
low, and an item can be taken in the first cycle after the reset ends. The
first item after a reset must be the first item of a pixel.

Symbols
-------

The symbols below are used throughout. ``N`` is ``coarse_bins`` (taken as 512
when larger) in a coarse pass and ``fine_bins`` (taken as 64 when larger) in a
fine pass, ``c_i`` is ``cbins`` of bin ``i`` of the block (``i = 2 x word +
b``), ``h_i`` is ``raw``, and ``prob_i`` and ``cap_i`` are ``prob`` and
``cap`` of the bin. A block is a coarse pixel or a fine window, and it
starts at an item with ``first`` set.

.. table:: Template symbols

   =======  ==========================================================
   Name     Value
   =======  ==========================================================
   ``n``    ``num_taps``, taken as 1 when 0 and as 8 when larger
   ``w_k``  ``taps[k]`` for ``k < n``
   ``A``    ``(n - 1) >> 1``, the centre tap
   ``W1``   ``sum of w_k``
   ``W2``   ``sum of w_k x w_k``
   =======  ==========================================================

Matched filter
--------------

The bins are padded at both ends by replication, ``c_j = c_0`` for ``j < 0``
and ``c_j = c_(N-1)`` for ``j >= N``. The filter output of bin ``i`` is the
exact sum::

   y_i = sum over k < n of w_k x c_(i - A + k)

It is unsigned Q31.8 (``FILT_W`` bits). With a template that matches the pulse
and peaks at tap ``A``, an echo centred in bin ``i`` gives its largest
``y`` at ``i``. This includes the first and last bins, because the replicated
padding keeps the response of a flat ambient at ``a x W1`` up to both ends.

Local maxima and collector
--------------------------

Bin ``i`` (``0 <= i < N``) is a local maximum when both hold:

- ``i = 0`` or ``y_i > y_(i-1)``,
- ``i = N - 1`` or ``y_i >= y_(i+1)``.

A plateau thus gives its first bin. Local maxima are taken in bin order. The
collector holds up to eight candidates sorted by strength ``y``, strongest
first. It also remembers the last candidate it kept (bin ``b_l`` and strength
``y_l``), which is cleared at the start of every block. A local maximum at
``i`` is handled as follows.

1. When a last kept candidate exists and ``i - b_l < n``, the new maximum is
   within the template span. It replaces that candidate only if ``y_i > y_l``,
   and is dropped otherwise.
2. Otherwise it is inserted by strength. It goes after every candidate with a
   strength equal to or greater than ``y_i``. When the collector already holds
   eight, the last of the nine in this order is dropped, which is the new
   maximum itself when no candidate is weaker than it.

A maximum that is inserted or replaces becomes the last kept candidate. A
maximum that is dropped leaves it unchanged. No two candidates are then closer
than ``n`` bins, so their exclusion spans below are disjoint.

Each candidate carries the exclusion span of its bin ``i``, which is the set
of bins ``i - A + k`` (``k < n``) that lie in ``[0, N)``, with the sum ``B_i``
of their ``c`` and their count ``K_i``. It also carries ``prob_i`` and
``cap_i`` of its own bin, which the filter passes along with ``c_i`` and
``y_i`` and which take no part in the filter, the maxima or the collector's
order.

Coarse ambient and threshold
----------------------------

At the end of a coarse pixel the ambient per bin ``a`` is found from the total
``T`` of all ``c_i`` and from the union of the exclusion spans of the (up to
eight) candidates then held, with sum ``U`` and count ``K`` (sums of ``B`` and
``K_i``)::

   O = N - K
   fallback when O < max(ambient_min_bins, 1)
   a = DIV(T, N, 0)                 with fallback
   a = DIV(max(T - U, 0), O, 0)     without

``DIV(v, x, s) = min((v x q) >> (37 - l + s), 2^28 - 1)`` where ``(q, l)`` is
the reciprocal of ``x`` of the pile-up section. ``a`` is Q20.8 in corrected
counts per coarse bin. The threshold is::

   r   = floor(sqrt(a x W2 x 256))
   thr = a x W1 + ((k_thresh x r) >> 8)

where the square root is exact and truncated, and ``thr`` is in the units of
``y``. A candidate is kept when ``y >= thr``. Because the candidates are sorted,
the kept ones are a prefix of the list.

The coarse result of the pixel is given below.

.. table:: Coarse result fields

   ==========================  ===============================================
   Field                       Value
   ==========================  ===============================================
   ``lpix``, ``parity``        of the pixel
   ``cands[j].valid``          candidate ``j`` exists and is kept
   ``cands[j].bin``            its bin ``i``
   ``cands[j].strength``       ``y_i``
   ``cands[j].prob``           ``prob_i`` (section Pile-up Correction)
   ``cands[j].cap``            ``cap_i``
   ``ambient``                 ``a``
   ``denom``                   ``D`` of the pixel context
   ``reject``, ``oow``         ``reject`` and ``oow`` of the pixel context
   ``flags.no_denom``          ``D = 0``
   ``flags.live_clamp``        any item of the pixel had ``live_clamp``
   ``flags.ambient_fallback``  fallback was used
   other flags                 ``saturated``, ``discarded``, ``overrun`` and
                               ``link_err`` of the pixel context,
                               ``truncated`` clear
   ==========================  ===============================================

Entries that are not valid are all zero. A pixel with ``D = 0`` has no valid
candidate, ``ambient`` 0 and ``ambient_fallback`` clear.

Fine ambient and threshold
--------------------------

In a fine pass the ambient of the pixel is the coarse ambient scaled to fine
bins and fine shots. With ``z = zoom[parity][lpix]``, the fine denominator
``D`` and ``C = max(z.coarse_denom, 1)``::

   a_f = DIV(z.ambient x D, C, 4 + coarse_width - fine_width)

and ``a_f`` is 0 when ``D`` or ``z.coarse_denom`` is 0. The threshold ``thr_f``
is computed from ``a_f`` as in the coarse pass. Both are computed once per
pixel from its first word.

Echo measurement
----------------

Each window gives one ``echo_meas_t``. ``p`` is the lowest bin in ``[0, N)``
with the largest ``y``, ``R = a_f x W1`` is the response of the filter to the
ambient and ``d_i = max(c_i - a_f, 0)``.

.. table:: Echo measurement fields

   =================================  ===========================================
   Field                              Value
   =================================  ===========================================
   ``lpix``, ``window``, ``parity``   of the window
   ``pix_last``                       the window is the last of the pixel
   ``found``                          ``z.windows[window].valid``, ``D`` not 0,
                                      ``y_p >= thr_f`` and
                                      ``cen_den >= 256 x min_signal``
   ``peak_bin``                       ``p``
   ``y_prev``                         ``y_(p-1) - R``, signed, padded at bin -1
   ``y_peak``                         ``y_p - R``
   ``y_next``                         ``y_(p+1) - R``, signed, padded at bin N
   ``cen_num``                        ``sum (i - p) x d_i`` over ``j``
   ``cen_den``                        ``sum d_i`` over ``j``
   ``width``                          count of ``i`` in ``[0, N)`` with
                                      ``2 x c_i >= c_p + a_f``, or 0 when
                                      ``c_p <= a_f``
   ``at_edge``                        ``p = 0`` or ``p = N - 1``
   ``tot_sum``                        ``i_tot_sum[ctx.half][lpix][window]``,
                                      the sums of the item's half, which must
                                      hold still during the readout
   ``tot_count``                      ``sum h_i`` over the window
   ``win_start``                      ``z.windows[window].start``
   ``retro``                          ``z.windows[window].retro``
   ``ghosts``                         ``z.ghosts``
   ``fine_width``                     ``fine_width`` of the row set
   ``denom``                          ``D``
   ``noise``                          ``min(a_f x n, 2^28 - 1)``
   ``ambient``                        ``min(z.ambient >> 4, 65,535)``, UQ12.4
   ``totals.coarse_reject``,          ``z.coarse_reject`` and ``z.coarse_oow``
   ``totals.coarse_oow``
   ``totals.fine_reject``,            ``reject`` and ``oow`` of the fine pixel
   ``totals.fine_oow``                context
   ``flags``                          see below
   =================================  ===========================================

The centroid sums run over ``j``, the bins ``i`` in ``[0, N)`` with
``|i - p| <= n >> 1``. They are exact, Q.8, with ``cen_den`` below ``2^32``.

``min_signal`` is the minimum signal of an echo, in corrected counts. It is
compared with ``cen_den``, the ambient-subtracted signal of the centroid span,
which is also the signal that gives the intensity. A pixel with zero ambient
has a threshold of zero, so without this check a window with no counts would
meet it with ``y_p`` = 0. Such a window has ``cen_den`` = 0 and reports no
echo. A commit with ``min_signal`` = 0 is refused.

The flags of a measurement are those of ``z.coarse_flags`` combined by OR with
the fine pass: ``no_denom`` when ``D = 0``, ``live_clamp`` when any item of the
pixel up to the end of this window had it, and ``saturated``, ``discarded``,
``overrun`` and ``link_err`` of the fine pixel context. The flags of the
``pix_last`` measurement are therefore those of the whole pixel.

Integer square root
-------------------

``mlh_isqrt`` gives ``floor(sqrt(x))`` of an unsigned ``2 x ROOT_W``-bit input
exactly, one result a cycle. It resolves two root bits a stage by trying the
three nonzero digits in parallel, so each stage holds one subtract of at most
``ROOT_W + 4`` bits and a select. The result leaves ``(ROOT_W + 1) / 2``
cycles after the operand, or after a longer latency set by the user, which
adds register stages at the output. The threshold uses ``ROOT_W`` = 28 and
the latency of 14 cycles, and the range estimator uses the same module.
