Range Estimator
===============

The range estimator turns the echo measurement of every fine window into an
echo slot of the pixel record. One estimator serves the eight lanes and takes
one measurement a cycle. It places the peak inside its fine bin, corrects the
walk, converts the time to millimetres and computes intensity, pulse width and
confidence. All arithmetic is on integers, and every division is exact as
given below.

Input and output
----------------

The estimator has one ``i_valid``/``o_ready`` pair for each lane, carrying
``echo_meas_t``. The lane index is the bank of the pixel. A lane requests when
it holds a measurement that the pixel order below lets go and the output
buffer has a free place. A round-robin arbiter grants one requesting lane a
cycle, starting after the last lane granted, so a lane that keeps requesting
is granted before seven grants to other lanes have passed. ``o_ready`` is high
only for the granted lane, so ``o_ready`` depends on ``i_valid``. Measurements
of one lane leave in the order they came, and measurements of different lanes
leave in the order they were taken.

Every measurement gives exactly one ``range_out_t`` on ``o_valid``,
``o_echo`` and ``i_ready``, found or not. The results wait in an output
buffer of 32 places, and a measurement is taken only when its result has a
reserved place, so nothing is dropped under backpressure. Each group of
result fields is written into the reserved place as soon as it is computed,
and the place is presented when the last group is due. While all 32 places are
reserved, ``o_ready`` is low for every lane. With ``i_ready`` held high the
buffer never fills, so a measurement is taken in every cycle in which a lane
requests, and each result is presented on ``o_valid`` 26 cycles after the
cycle in which it was taken.
The output fields are listed below.

.. table:: Output item

   =================  =====================================================
   Field              Value
   =================  =====================================================
   ``pixel``          ``8 x lpix + bank``
   ``window``         ``window`` of the measurement
   ``parity``         ``parity`` of the measurement
   ``pix_last``       ``pix_last`` of the measurement
   ``found``          ``found`` of the measurement
   ``echo``           echo slot as computed below, all zero when not found
   ``ambient``        ``ambient`` of the measurement
   ``flags``          ``flags`` of the measurement
   ``totals``         ``totals`` of the measurement
   ``retro``          ``retro`` of the measurement
   ``ghosts``         ``ghosts`` of the measurement
   =================  =====================================================

The retroreflector bit and the ghost count (section Ghost Rejection) are
carried with their item, found or not, and take no part in the computation.

``o_stat_echoes`` counts the items with ``found`` set that are accepted on the
output. It is updated at the clock edge after the cycle of the handshake,
saturates at 2^32 - 1 and is cleared by ``i_stats_clear``. An item accepted
in the cycle of a clear is not counted.

While ``i_rst_n`` is low, ``o_ready`` is low, and ``o_valid`` is low from the
first clock edge of the reset. The reset returns the arbiter to lane 0, clears
the pixel counts of the lanes, empties the pipeline and the output FIFO and
clears ``o_stat_echoes``. A measurement
that was taken and not yet accepted on the output is lost.

Pixel order
-----------

The output formatter puts the pixels of a row back in order with one slot a
bank (section Output Stream, Pixel records), so the estimator takes the
measurements in an order that keeps the formatter's input contract at any
backpressure. Each lane delivers the pixels of its bank in ascending order,
every pixel of every row with the same number of windows, and ``pix_last`` on
the last window of each (section Peak Detector). The estimator counts, for
each lane, the pixels whose ``pix_last`` measurement it has taken. The counts
run on from row to row and are cleared by a reset, which empties the lanes
too.

A lane with a count of ``n`` holds a measurement of the pixel at position
``8 x n + lane`` of the run. That measurement may be taken when both hold:

- every lower lane has a count of ``n`` or more,
- every higher lane has a count of ``n - 1`` or more, or of ``n`` or more
  when the measurement has ``lpix`` 0 and so belongs to the first pixel of a
  row.

No item of pixel ``p + 8`` or later is then taken before the last item of
pixel ``p``, and no item of a row before the last item of the row before it.
The lane with the smallest count, the lowest such lane when several share it,
may always be taken, so the order never holds back every lane. No two counts
differ by more than two, and the estimator compares them modulo four.

The decision is registered. It is made from the counts at the start of the
previous cycle. A lane that held no measurement in that cycle is judged as if
its measurement started a row, and a lane whose ``pix_last`` measurement was
taken in that cycle may not be taken. With every lane holding measurements and
``i_ready`` high, one measurement is taken a cycle, except for one idle cycle
at the start of each row. With three windows a pixel this is 1,995
measurements in 2,000 cycles (``make test TESTS=rg_rate``).

Sub-bin offset
--------------

The offset ``off`` of the peak from the centre of fine bin ``peak_bin`` is an
integer in 1/256 of a fine bin, between -128 and 128. It comes from the
parabola through the three filtered values when ``row_cfg[parity].interp_parabola``
is set and the parabola has a maximum, and from the centroid otherwise. With
``Y0 = y_prev``, ``Y1 = y_peak`` and ``Y2 = y_next`` as signed integers:

.. table:: Offset operands

   ==========  =================================  =================================
   Case        Magnitude operands ``(n, d)``      Sign
   ==========  =================================  =================================
   Parabola    ``n = |Y2 - Y0| x 128``,           sign of ``Y2 - Y0``
               ``d = 2 x Y1 - Y0 - Y2``
   Centroid    ``n = |cen_num| x 256``,           sign of ``cen_num``
               ``d = cen_den``
   ==========  =================================  =================================

The parabola is used when ``interp_parabola`` is set and ``d > 0``. A
denominator of zero, as from a three-bin plateau, or below zero, where the
three points do not form a maximum, selects the centroid instead. The offset
is then::

   off = sign x min(floor(n / d), 128)       when d > 0
   off = 0                                   when d = 0 (centroid only)

Both cases equal the vertex ``(Y0 - Y2) / (2 (Y0 - 2 Y1 + Y2))`` or the
centroid ``cen_num / cen_den`` in bins, truncated toward zero to 1/256 of a bin
and clamped to half a bin.

Time and walk
-------------

The mean time over threshold is ``m = min(floor(tot_sum / tot_count), 63)``,
or 0 when ``tot_count`` is zero. It selects the walk entry ``W = walk[parity][m]``, a
signed 16-bit value in 1/16 step. The echo time ``t`` is a signed integer in
1/256 step::

   base = peak_bin x 256 + 128 + off
   t    = win_start x 256 + (base << fine_width) - W x 16

When ``t`` is below zero it is replaced by zero and the ``clamped`` bit of the
echo is set.

Range
-----

The range is the time multiplied by 9.3685 mm a step. The constant is held as
``K = 613974``, which is 9.3685 x 2^16 rounded to the nearest integer. The
range is rounded half up::

   range = floor((t x K + 2^23) / 2^24)

A range above 2^19 - 1 is replaced by 2^19 - 1 and the ``saturated`` bit is
set. Note that the largest time that legal inputs give (a 15-bit
``win_start``, ``peak_bin`` 63 at 500 ps and a walk of -2,048 steps) is about
331,000 mm, so this saturation is not reached in operation.

Intensity
---------

Intensity is the ambient-subtracted signal of the echo a shot, in UQ10.6 counts
(``cen_den`` is UQ24.8 and ``denom`` is the fine shot denominator)::

   intensity = min(floor(cen_den / (4 x denom)), 65535)       denom > 0
   intensity = 0                                              denom = 0

When the quotient is above 65,535 the ``saturated`` bit is set. As an example,
a 64-event burst every shot for 1,024 shots that pile-up correction raises to
311,000 counts gives ``cen_den`` = 79,616,000 and an intensity of 19,437
(303.7 counts a shot), well inside the field.

Pulse width and confidence
--------------------------

The pulse width is ``min(width, 63)``.

Confidence measures the signal against its own shot noise and the ambient of
the span. With ``u = floor((cen_den + noise) / 256)`` in counts and
``r = floor(sqrt(u))``::

   confidence = min(floor(cen_den / (16 x r)), 255)          r > 0
   confidence = 0                                             r = 0

This is ``16 x S / sqrt(S + N)`` for a signal of ``S`` counts over an ambient
of ``N`` counts, saturated at 255.

Echo slot
---------

When ``found`` is set, the echo slot holds the range, intensity, pulse width
and confidence above. ``at_edge`` is copied from the measurement, ``clamped``
is the time clamp and ``saturated`` is set by either the range or the
intensity saturation. When ``found`` is clear, the whole slot is zero.

Divider
-------

Every quotient above comes from ``mlh_div``, a pipelined restoring divider
that takes one division a cycle and resolves one quotient bit a stage. For a dividend ``x``, a divisor ``y`` and a
quotient width ``Q`` it gives::

   quotient  = floor(x / y)                  when y > 0 and x < y x 2^Q
   quotient  = 2^Q - 1, o_sat set            when y > 0 and x >= y x 2^Q
   quotient  = 2^Q - 1, o_sat and o_zero set when y = 0

The result leaves ``Q + 1`` cycles after the operands are presented. The
square root of the confidence comes from ``mlh_isqrt``, the integer square
root of section Peak Detector, with a root of 13 bits in its seven digit
stages. The confidence is then ready a cycle before the intensity and two
cycles before the range, whose curvature and slope are each added over two
stages, and all three wait in the output buffer until their place is
presented.
