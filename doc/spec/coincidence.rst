Coincidence Filter
==================

Under strong ambient light most detections are uncorrelated in time, while
the echo of a target that covers adjacent pixels arrives at nearly the same
time in each of them. A row can therefore be filtered: a detection is kept
only when a neighboring pixel of the same shot detected close to it in time.
The filter is a row setting, so a row filters both of its passes or neither.
A run in which no row is filtered behaves exactly as without the filter, with
no added latency, and filtering works in release and interleaved runs alike.

Rule
----

Two events are partners when all of the following hold:

* they belong to the same shot (same tag while the tag is live);
* their pixels are adjacent in the row, ``p`` and ``p + 1``, across port
  groups too;
* their calibrated times ``ctime - cal[p]`` differ by at most ``W`` TDC
  steps, where ``ctime`` is the corrected time of time correction and
  ``cal`` the calibration table of the row's active set;
* their lower halves were on their ports in cycles that differ by less than
  ``H``, the hold.

An event is coincident when at least ``coinc_min`` of its neighbor pixels hold
a partner. Pixels 0 and ``NUM_PIXELS - 1`` have one neighbor and need a partner
in it, whatever ``coinc_min`` is. The rule is symmetric, so of two partners
both count the other.

Every event that reaches the router with a usable tag (live and not retiring
in the router's shot view, section Event Router) in a filtered row can be a
partner, whether its pixel-shot is admitted, discarded or orphaned, so a
decision depends on the sensor data alone and never on queue levels. Events of
an invalid shot are refused by time correction and are nobody's partner. An
event whose tag is not usable at the router is an orphan and is nobody's
partner. The shot view lags the shot table by the latency of time correction,
so every event that time correction forwards finds its tag usable.

The fixed latency from a port's pins to the router is the same on every port,
so the arrival cycles at the router differ by exactly the difference of the
cycles at the pins.

Settings
--------

The row fields below are part of the row set (``ROW_COINC``) and are read from
the active set of the event's own row parity. The hold is a global setting
(``GLB_COINC``). The register block takes it at each run start and keeps it
for the whole run.

.. table:: Filter settings

   ================  ======  =========  ==============================================
   Field             Width   Scope      Meaning
   ================  ======  =========  ==============================================
   ``coinc_en``      1       row        the row is filtered
   ``coinc_min``     2       row        neighbors with a partner, 1 or 2
   ``coinc_window``  8       row        ``W``, TDC steps, 0 to 255
   ``totals_beat``   1       row        each pixel record has a third beat of totals
   ``coinc_hold``    10      global     ``H``, cycles, taken at run start
   ================  ======  =========  ==============================================

``totals_beat`` does not depend on ``coinc_en``. It makes the reject and
out-of-window totals of every pixel visible in any row (section Output
Stream).

Minimum hold
------------

The sensor orders a port's pixels freely, so two partners on adjacent ports
can be a whole port backlog apart: port 0 may send pixel 15 after all its
other events of the shot while port 1 sends pixel 16 first. The backlog of one
port and shot is the backlog term of the retire time, 2 x (184 + 48) = 464
cycles (section Shot Sequencer). Partners may also differ by up to ``W`` steps
in calibrated time, and so by up to ``W + D`` steps in raw time, where ``D``
is the largest difference of the calibration offsets of two adjacent pixels
of the row. The hold must therefore be at least::

   H_min = 464 + ceil(f_clk x 62.5 ps x (W + D))

which is 472 cycles at 450 MHz with ``W`` = 255 and equal offsets. A write
of ``GLB_COINC`` that would leave the hold below the fixed part, 464, or
above the build parameter ``COINC_HOLD_MAX`` (480 in both shipped builds,
section Overview) is refused (section Registers), so every run takes a hold
in that range. The time term depends on the clock and on the calibration
table and is not checked, so software must program the hold to ``H_min`` or
more. Where ``H_min`` exceeds ``COINC_HOLD_MAX`` (at 450 MHz, ``W + D``
above 568 steps), partners that a port backlog puts more than the hold
apart are not found, and their events become rejects.

Coincidence marker
------------------

Each port has a coincidence marker (``mlh_coinc``) in the router between
admission and the port FIFO. Admission is unchanged and still sees every tag
live. Events of an unfiltered row pass the marker in the cycle they leave
admission, with no added latency.

Every event of a filtered row with a usable tag enters the marker's compare
line in arrival order and is held there as a copy for ``H`` cycles, whatever
its time. On entry
it is compared with every copy held for its own port, with the held copies of
the boundary pixels of the adjacent ports, with the events entering the
adjacent ports in the same cycle and with every event still in the compare
pipeline of its own and the adjacent ports, so every pair of one shot that
the rule names is tested exactly once. A match marks both events, each on
the side of its partner (lower or upper neighbor).

The mark of an event is final when it is coincident, or at entry when its
calibrated time ``t`` lies outside the coarse range of its row, ``t < 0`` or
``t >= L`` with ``L = B << (4 + coarse_width)`` as in the coarse pass of bin
mapping (section Accumulator). Such an event is not filtered. It leaves like
a coincident one, and bin mapping counts it out of window, or bins it in a
fine window that reaches past ``L``. Its copy is still a partner of other
events.

An admitted event leaves for the port FIFO once its mark is final, while its
copy stays in the line until it has been held ``H`` cycles or its tag
retires. The marker pushes at most one event a cycle into the port FIFO. An
event of an unfiltered row is pushed in the cycle it arrives. A filtered
event waits for a cycle with no unfiltered push and for a push credit, which
paces the filtered pushes to the port rate (section Marker timing). An
admitted event whose partner was already held is pushed no later than the
fifth cycle after the cycle in which admission classified it, when no other
event waits and the credit is full. Of the
filtered events whose marks are final, the one that entered first leaves
first. A filtered event can therefore overtake an older one whose mark is not
yet final, and filtered events of a port do not keep their arrival order.

An admitted event whose mark is not final when its copy expires never
enters the port FIFO. It is a coincidence reject and is counted once in its
pixel's reject total of its half. Because an event outside the coarse range
is final at entry, every reject lies inside the coarse range. At a retire,
every copy of the retiring tag is closed to new matches, so a tag reused by
the next shot never finds the old shot's events, and every admitted copy of
that tag whose mark is not final is counted as a reject at once. An admitted
copy of that tag whose mark is final stays owed and leaves through the
output stage. Discarded and orphaned events only serve as partners. Their
copies expire or close without any count.

A copy expires exactly ``H`` cycles after its event entered. A copy held
across the retire of its tag is closed in the cycle after the shot view takes
the retire, two cycles after the sequencer's ``o_retire``. An event forwarded
in the last live cycle of its tag reaches the router in the cycle before the
view's retire, so it enters the line and is compared like any other.

Admitted events in the marker are in flight (section Shot Sequencer, Pass
end). Each reject decrements the in-flight count of its half. The marker
gives the count of rejects of each half in one cycle, so a retire that
rejects many events at once is counted in one cycle, and the pass end covers
the marker with no flush of the line.

A final event that still waits in the line when its copy expires, and finds
the output stage full, is lost as a port overrun (section Event Router, Port
FIFO and overrun). The output stage keeps room for the expiring copy, so this
needs a port FIFO that stays full for many cycles, which does not happen
inside the sensor contract and the load of section Event Router, Queue
sizing.

A reset clears the marker with the rest of the router. Copies, marks and
reject totals are lost.

Line size
---------

A port delivers at most one event every two cycles, so the line holds at most
``H / 2`` copies a port, 240 at ``COINC_HOLD_MAX``. Every copy is compared in
every cycle, so the line is built of flops and comparators and cannot sit in
a single-port macro. This is an exception to the rule that arrays over 4,096
bits use the RAM wrapper. The cells and area of one marker are given in
section Budgets.

A copy holds the event's tag, local pixel, calibrated time, context, corrected
time and time-over-threshold, its entry cycle, its two marks, whether it lies
outside the coarse range and whether it is still owed to the port FIFO. The
whole copy is in flops, also the fields that are only read when the event
leaves, because the output stage reads them in the cycle the copy is chosen.
A four-entry output stage holds events that have left the line and wait for
the port FIFO.

Marker interface
----------------

The marker is parameterized as shown below.

.. table:: Marker parameters

   ================  =======  =====================================================
   Parameter         Default  Meaning
   ================  =======  =====================================================
   ``PORT``          0        port index ``k``
   ``NUM_PORTS``     8        ports of the build
   ``PIX_PER_PORT``  16       pixels a port serves, ``16k`` to ``16k + 15``
   ``DEPTH``         240      copies in the line, ``COINC_HOLD_MAX / 2``
   ================  =======  =====================================================

The ports of ``mlh_coinc`` are listed below. Cycle ``c0`` is the cycle in
which an event is presented to admission (``i_valid`` of the router). The
admission inputs are combinational outputs of admission in that cycle.

.. table:: Marker ports

   ===================  ===  =================  =====  ============================================
   Port                 Dir  Width              Cycle  Description
   ===================  ===  =================  =====  ============================================
   ``i_coinc_en``       in   2                  any    ``coinc_en`` of each row parity
   ``i_coinc_min``      in   2 x 2              any    ``coinc_min`` of each row parity
   ``i_coinc_window``   in   2 x 8              any    ``coinc_window`` of each row parity
   ``i_coarse_bins``    in   2 x 10             any    ``coarse_bins`` of each row parity
   ``i_coarse_width``   in   2 x 2              any    ``coarse_width`` of each row parity
   ``i_cal``            in   2 x 16 x 12        any    calibration of the port's own pixels, by
                                                       parity and local pixel
   ``i_hold``           in   10                 any    ``H``, held for the run
   ``i_valid``          in   1                  c0     an event is presented to admission
   ``i_event``          in   cevent             c0     the event
   ``i_usable``         in   1                  c0     its tag is usable and its pixel is served
                                                       by the port
   ``i_deliver``        in   1                  c0     admission delivers it (steps 2 and 3)
   ``i_retire``         in   1                  r      retire pulse of the router's shot view
   ``i_retire_tag``     in   3                  r      retiring tag
   ``i_retire_half``    in   1                  r      half of the retiring shot
   ``i_pass_start``     in   1                  any    pass start pulse
   ``i_pass_half``      in   1                  any    half of the pass start
   ``o_push``           out  1                  any    push into the port FIFO
   ``o_push_event``     out  bevent             any    the pushed event
   ``i_fifo_full``      in   1                  any    port FIFO full
   ``o_probe_lower``    out  probe              c2     probe of pixel ``16k``, to port ``k - 1``
   ``o_probe_upper``    out  probe              c2     probe of pixel ``16k + 15``, to port
                                                       ``k + 1``
   ``i_probe_lower``    in   probe              c2     ``o_probe_upper`` of port ``k - 1``
   ``i_probe_upper``    in   probe              c2     ``o_probe_lower`` of port ``k + 1``
   ``o_hit_lower``      out  1                  c3     a copy here matched ``i_probe_lower``
   ``o_hit_upper``      out  1                  c3     a copy here matched ``i_probe_upper``
   ``i_hit_lower``      in   1                  c3     ``o_hit_upper`` of port ``k - 1``
   ``i_hit_upper``      in   1                  c3     ``o_hit_lower`` of port ``k + 1``
   ``o_reject``         out  2 x 16 x 16        reg    reject total per half and local pixel
   ``o_reject_dec``     out  2 x 8              reg    rejects added to each half's totals at
                                                       the previous clock edge
   ``o_overrun``        out  1                  reg    a final event was lost at expiry
   ``o_overrun_event``  out  bevent             reg    the lost event
   ===================  ===  =================  =====  ============================================

A probe (``coinc_probe_t``) holds a valid bit, the tag and the bounds
``ct - W`` and ``ct + W`` of the entering event, where ``ct`` is its
calibrated time. The probe outputs are registered. ``o_hit_lower`` and
``o_hit_upper`` are reductions of registered match bits. The ports of port 0
toward a lower neighbor and of the last port toward an upper neighbor are
tied off in the router, and ``o_push`` and ``o_push_event`` are
combinational, so an unfiltered event reaches the port FIFO in ``c0``.

The reject counts, the reject totals and ``o_reject_dec`` are kept in a
submodule of the marker (``mlh_coinc_reject``), which takes the rejects of a
retire, the local pixel of every copy and the reject of the expiring copy.

The filter enable of a parity never falls while the marker owes an event of
that parity to the port FIFO, holds a reject of it that has not reached
``o_reject_dec``, or has a loss of it that admission has not yet counted.
Such events are in flight, and an active set changes only at the start of a
row of its own parity, after every pass of the previous row of that parity
has ended. A testbench of the marker or the router must keep the same rule.
The marker and admission check it with assertions, and the router proof
uses them as invariants.

The calibrated time is ``ct = ctime - cal[parity][pixel]``, 18 bits signed.
It is the time ``t`` of bin mapping. The coarse range test takes ``B`` as 512
when ``coarse_bins`` is larger, as bin mapping does, and uses the settings of
the event's own row parity in cycle ``c1``.
Two events are partners when they are of the same tag, their pixels are
adjacent, and ``ct - W <= ct' <= ct + W`` with ``W`` of the row parity of the
event that is compared. Both are events of one shot, so both have the same
parity.

Marker timing
-------------

The cycles of a filtered event with a usable tag are listed below. A row-end
pixel has one neighbor.

.. table:: Marker pipeline

   ============  ============================================================
   Cycle         Action
   ============  ============================================================
   c0            admission classifies the event
   c1            calibrated time, bounds and the coarse range test are formed
   c2            the event is the probe, compared with every open copy of its
                 own line, with the boundary-pixel copies of the adjacent
                 lines and with the probes of the adjacent ports, and its copy
                 enters the line at the edge that ends ``c2``
   c3            both partners of every match take their mark at the edge
                 that ends ``c3``
   c4            an admitted event whose mark is final can be taken into the
                 output stage
   c5            earliest push
   c3 to c0+H+1  the copy is open to the probes of later events
   c0+H+2        the copy leaves the line at the edge that ends this cycle
   ============  ============================================================

Every pair of events is tested once, by the probe of the later event against
the copy of the earlier one. Two events that are presented to ports ``k`` and
``k + 1`` in the same cycle are tested probe against probe, and each marker
marks its own probe from the same test. An event is never its own partner,
because partners have adjacent pixels. The copy stays one cycle after its
last compare, so that a partner found in that compare still counts. The line
therefore holds the copies of ``H`` consecutive cycles, at most ``H / 2``.

The mark of an event is final when its time is outside the coarse range,
when ``coinc_min`` is 2 and every neighbor pixel that exists holds a mark, or
when ``coinc_min`` is 1 and one neighbor holds a mark. A pushed event leaves the marker, and its copy stays as a
partner until it expires.

In each cycle the marker pushes at most one event. An unfiltered delivered
event is pushed in its cycle ``c0`` and goes first. Otherwise the head of the
output stage is pushed, provided the port FIFO is not full and the push
credit is at least one at the start of the cycle. A filtered event never
finds the port FIFO full.

The push credit paces the filtered pushes. It holds 0 to 2 and is 2 after
reset. A pace bit, 0 after reset, toggles in every cycle. At the edge that
ends a cycle the credit loses one for a filtered push in that cycle and then
gains one if the pace bit was 1 in that cycle, up to 2. Unfiltered pushes
spend no credit. So in any ``n`` consecutive cycles the marker pushes at most
``floor(n / 2) + 2`` filtered events, and a burst of filtered events reaches
its bank no faster than a port delivers events.

The output stage holds four events. In every cycle it takes at most one copy,
and its event leaves the line. When the copy that expires in the cycle is
admitted, owed and final, with the marks of its last compare included, it is
taken if the stage held fewer than four at the start of the cycle. Otherwise
the stage takes the oldest admitted copy whose mark is final (the one nearest
the head of the line) if it held fewer than two at the start of the cycle.
The two entries kept free of ordinary takes absorb the expiring copies while
the credit drains the stage at the port rate. While the port FIFO has room,
copies expire at most once every two cycles and unfiltered events arrive at
most once every two cycles, so the stage holds at most three events and no
final event is lost at expiry. An event in the output stage is never lost.
The copy stays in the line as a partner until it expires.

A retire pulse in cycle ``r`` is taken as follows. Copies of the retiring tag
are compared for the last time in ``r + 1``, which is the compare of the
tag's last usable event, and are closed at the edge that ends ``r + 1``,
also the copy of that last event, which enters the line at the same edge. The
marks they hold at the edge that ends ``r + 2`` are final. In ``r + 3``
every admitted copy of the tag that is still owed and whose mark is not final
becomes a reject. The reject totals change at the edge that ends ``r + 5``, and
``o_reject_dec`` carries the count in ``r + 6``.

A copy that leaves the line in cycle ``c0 + H + 2`` is taken as follows, with
the marks of its last compare included. If it is admitted, still owed and its
mark is not final, it is a reject, its total changes at the edge that ends
``c0 + H + 3`` and ``o_reject_dec`` carries it in ``c0 + H + 4``. If it is
admitted, still owed and final, it is taken into the output stage in that
cycle unless the stage holds four events at the start of the cycle.
Otherwise it is lost, ``o_overrun`` is high in ``c0 + H + 3`` and admission
counts it as a port overrun. A copy counted at a retire is not counted again
when it leaves.

The totals of a half are cleared by ``i_pass_start``. A reject that lands in
the cycle of the clear of its half is counted after the clear. Totals and
``o_reject_dec`` count every reject, and a saturated total stays at 65,535.

The line holds ``DEPTH`` copies. If it is full when a copy enters, which can
happen only with ``H`` above ``2 x DEPTH`` or more than one event every two
cycles, the oldest copy leaves early as if its hold had ended.

Totals
------

The first invariant of the block reads, with the filter: every accepted event
lands in exactly one bin exactly once, or in a counted out-of-window or
coincidence-reject total.

.. table:: Per-pixel totals

   =====================  =======  =====================================================
   Total                  Width    Counts, per pixel and half
   =====================  =======  =====================================================
   reject total           16       admitted events of a filtered row inside the coarse
                                   range that were not coincident
   out-of-window total    16       events that reached bin mapping and fell outside the
                                   window of the pass (section Accumulator), also the
                                   admitted events of a filtered row outside the coarse
                                   range
   =====================  =======  =====================================================

An admitted event outside the coarse range is final at entry and reaches bin
mapping, so the reject total holds only rejects inside the coarse range, the
range over which the pile-up lane spreads it. An out-of-window total counts
the events that the marker released, or every admitted event in an
unfiltered row. Every admitted event is therefore binned, or counted once in
one of the two totals. Both totals saturate at 65,535,
are cleared at a pass start of their half and never touch SRAM.

The totals reach software in the totals beat of each pixel record when the
row's ``totals_beat`` or ``ghost_en`` is set (section Output Stream). The coarse totals are
taken at the coarse readout and kept with the coarse record of the row's
parity in the zoom table, the fine totals at the fine readout. The statistic
``COINC_REJECTS`` counts every event added to a reject total, of every port,
also when the total is saturated.

Down ports and link errors
--------------------------

A pixel next to a port group loses its partners on that side while that port
is down. In a filtered row, a valid shot that overlaps a down interval of
port ``k`` therefore also counts as a discarded pixel-shot of pixels
``16k - 1`` and ``16k + 16`` (those that exist), and sets their link flag in
the shot's half. The admission stage of the neighbor port marks the boundary
pixel's pixel-shot LOST for every usable tag of a filtered row while port
``k`` is down, as it does for its own pixels when its own port is down.
Its later events of that pixel-shot are orphans.

A link error that names pixel ``p`` also sets the link flag of pixels
``p - 1`` and ``p + 1`` (those that exist) in every half named by the link
error whose pass belongs to a filtered row. The row of a half is the row of
that half's latest pass start.

Pile-up correction
------------------

The Coates correction must count every detection that made a SPAD dead,
binned or rejected. The lane adds the rejected detections to the dead-span
sums as a uniform density over the coarse range and divides out the
neighbors' live fraction (section Pile-up Correction). A filtered row whose
``coarse_dead_span`` or ``fine_dead_span`` is 0 (the whole window) is refused
at commit, because the uniform rule holds only for a finite dead span.

Both rules are approximations, so the corrected ambient stays flat only in a
bounded range of ambient rate and SPAD dead time. The range below is taken
from a photon-physics model (``dv/model/coinc_physics.py --range``, 512 coarse
bins of 1 ns, 16 SPADs a pixel), as the largest deviation of a quarter of the
range from the flat ambient of a filter without dead time. Rates are photons
a SPAD per 512 ns of the range.

.. table:: Range of a flat corrected ambient, within 10%

   ======  =============  ==========================================================
   ``W``   ``coinc_min``  Flat within 10%
   ======  =============  ==========================================================
   16      1              0.25 to 4 photons, dead time up to 40 ns
   16      2              0.25 to 4 photons up to 40 ns, except 4 photons at 40 ns
   64      1              up to 2 photons at 40 ns
   64      2              up to 1 photon at 40 ns
   255     1              up to 1 photon at 40 ns
   255     2              up to 4 photons at 4 ns, and not 1 photon at 40 ns
   ======  =============  ==========================================================

The rows for ``W`` of 64 and 255 are sampled at rates of 0.25, 1, 2 and 4
photons and dead times of 4 and 40 ns only. Outside the range the corrected
ambient rises toward the end of the range, by 21% at ``W`` = 64, 4 photons
and 40 ns.

Interfaces
----------

The router gains the ports below. P stands for ``NUM_PORTS`` and N for
``NUM_PIXELS``.

.. table:: Router ports of the filter

   ============================  ===  ================  ================================================
   Port                          Dir  Width             Description
   ============================  ===  ================  ================================================
   ``i_cal``                     in   2 x N x 12        calibration table of each row parity
   ``i_coinc_hold``              in   10                hold of the run
   ``o_reject``                  out  2 x N x 16        reject total per half and pixel
   ``o_reject_dec``              out  2 x 12            rejects of each half in the previous cycle
   ``o_stat_coinc_rejects``      out  32                ``COINC_REJECTS`` statistic
   ============================  ===  ================  ================================================

``o_reject_dec`` is registered. The shot sequencer subtracts it from the
in-flight count of each half with the other decrements.
