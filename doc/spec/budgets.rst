Budgets
=======

The figures in this section are computed from the clock and the row schedule.
They are not measurements. The measured figures, and the make target that
measures each, are given in the README.

Clock and rates
---------------

At 450 MHz one cycle is 2.222 ns, or 35.6 TDC steps. Each event port carries
at most one event per two cycles, so eight ports carry 1.8 G events/s. The load
cases of the requirements are listed below.

.. table:: Event load

   =============================================  ===================  ==========================
   Case                                           Load                 Capacity
   =============================================  ===================  ==========================
   400 kHz, 128 pixels, 8 events a pixel-shot     0.91 event a cycle   4 a cycle at the ports
   1 MHz, 128 pixels, 8 events a pixel-shot       2.28 events a cycle  4 a cycle at the ports
   400 kHz, per bank                              0.11 event a cycle   0.5 to 1 a cycle
   64-event burst on one pixel                    0.5 a cycle, 128 cy  0.5 a cycle, merged hits
   =============================================  ===================  ==========================

Retire time
-----------

The retire time must cover the latest event of a shot. Its minimum is given
in the sequencer section as the coarse range, the dither range, the reference
delay limit and the largest positive calibration offset, converted to cycles,
plus the link latency, two cycles of receiver pipeline and the port backlog.
The backlog term is the largest load of one port in one shot with the burst
included: 16 pixels at 8 events and a 64-event burst on one of them make 184
events, and a margin of 48 events for the Poisson spread brings it to 232
events, or 464 cycles at one event per two cycles. For 512 coarse bins of
2 ns, a dither range of 255 steps, a reference limit of 512 steps, a
calibration offset of at most 2,047 steps and a link latency of 32 cycles,
the minimum is 540 + 32 + 2 + 464 = 1,038 cycles (2.31 us). The register
block does not check this minimum, so software must program it.

Zoom latency
------------

The zoom decision for row r is ready when the coarse pass has drained, its
half has been read out through the lanes and the zoom controller has written
the last pixel. Readout takes one word a cycle over 16 pixels, and the peak
detector adds three padding cycles after every pixel, so 512 bins take
16 x 256 + 15 x 3 = 4,141 cycles. The padding of the last pixel is counted in
the pipeline term, which runs from the last readout command to
``o_zoom_done``: two cycles to the lane, 33 in pile-up correction, about 59 in
the peak detector (filter, padding, ambient and threshold) and 21 in the zoom
controller, about 115 cycles in all. A ghost row adds the ghost stage's cycles
from the row's last result to its last result handed to placement, at most
32 (26 measured by ``make test TESTS=gh_period``), so its pipeline term is
about 147 cycles (0.33 us). The budget for the cases of the requirements is
given below, with the retire-time terms of the example above. At 8 ns those
terms allow at most 234 bins, because the range and the margins must fit
32,768 steps.

.. table:: Zoom latency at 450 MHz

   ===========================  =========  ===========  ==========  =========
   Coarse pass                  Drain      Readout      Pipeline    Total
   ===========================  =========  ===========  ==========  =========
   512 bins of 1 ns             1.80 us    9.20 us      0.26 us     11.3 us
   512 bins of 2 ns             2.31 us    9.20 us      0.26 us     11.8 us
   234 bins of 8 ns             3.16 us    4.26 us      0.26 us     7.7 us
   512 bins of 1 ns, ghost row  1.80 us    9.20 us      0.33 us     11.3 us
   512 bins of 2 ns, ghost row  2.31 us    9.20 us      0.33 us     11.8 us
   128 bins of 1 ns, ghost row  1.41 us    2.35 us      0.33 us     4.1 us
   ===========================  =========  ===========  ==========  =========

Every case meets the 12 us target. The 512-bin case at 2 ns leaves 0.23 us,
and 0.16 us in a ghost row. The 128-bin case takes 16 x 64 + 15 x 3 = 1,059
readout cycles, and its drain is that of the example with a coarse range of
128 ns, 0.30 us in steps and 498 cycles.
Of its drain, 1.20 us is the window in steps and the other 498 cycles are
counted in cycles. With the readout and the pipeline that makes 4,754 cycles
in 10.8 us, so the target holds down to about 440 MHz. The fine-pass seed does
not enter this budget, because the coarse readout never waits for the coarse
record.

A row with a coarse dump misses the zoom target. A coarse dump of 512 bins is
8,192 beats, and readout slows to the pace of the DMA, so the readout alone
takes more than 18 us.

Row latency
-----------

All records of row r have left when the fine pass has drained, its half has
been read out through the lanes and the range estimator, and the formatter has
sent 2 x 128 + 2 beats plus the error records. The terms for four windows of
64 bins are listed below.

.. table:: Row latency at 450 MHz

   ============================================  ============  =========
   Term                                          Cycles        Time
   ============================================  ============  =========
   Drain, largest case of the zoom budget                      3.16 us
   Readout, 16 x 4 windows x 32 words            2,048         4.55 us
   Padding, three cycles after every window      192           0.43 us
   Seed wait, about four cycles a used window    256           0.57 us
   Threshold wait, about seven cycles a pixel    112           0.25 us
   Pipeline and the last records                 about 128     0.28 us
   Total                                                       about 9.2 us
   ============================================  ============  =========

The seed wait is the hold of the first item of every used window in the pile-up
stage while five words of the coarse record are read (section Pile-up
Correction, Fine-pass seed). It lasts six cycles, of which about two are
absorbed by the padding of the window before. The threshold wait is the stall
of the peak detector at the end of the first window of a pixel until the
threshold of the pixel is known (section Peak Detector, Handshake and order).
The pipeline term covers pile-up correction (33 cycles), the echo measurement
of the last window (about 15), the
range estimator, which takes the 32 measurements of the last eight pixels at
one a cycle and gives each 26 cycles later, and the last 16 beats of the
stream. The stream needs 258 beats, which take 344 cycles with 25% of the
cycles stalled and overlap the readout.

The total of about 9.2 us meets the 15 us target. Of the drain, 2.05 us is the
window in steps, and the other 3,233 cycles fit the remaining 12.95 us down to
about 250 MHz.

A fine dump of four 64-bin windows is 4,096 beats, and the readout slows to
the pace of the DMA, one beat of eight bins a cycle. The 2,048 words then take
4,096 cycles, which also cover the padding. With the seed wait, the threshold
wait and the pipeline that is 4,592 cycles (10.2 us), and with the largest
drain about 13.4 us, so a row with a fine dump keeps the row target.

Coincidence marker
------------------

Each port has one marker, whose line holds 240 copies (``COINC_HOLD_MAX / 2``).
A copy holds about 70 bits, all in flops, and every copy has two window
compares of 19 bits, one against its own port's probe and one against the
probe of the adjacent port that its pixel borders. The figures of one marker
of a middle port of the large build, synthesized alone at the slow corner
with the full line by ``make synth UNIT=mlh_coinc COINC_UNIT_DEPTH=240``, are
listed below, on the RTL before the coarse range test and the push credit.
The layout unit of the present RTL synthesizes to 132,769 cells with 20,480
flops (``make pnr UNIT=mlh_coinc COINC_UNIT_DEPTH=240``). They were taken on a machine under a load average of about 16
from other jobs, which changes only the run time (33 s of CPU, 20 s of wall
time).

.. table:: One coincidence marker, 240 copies

   ==============================  ===============
   Figure                          Value
   ==============================  ===============
   Cells                           131,543
   Flops                           20,168
   Area                            17,899 um2
   Slack estimate at 2,222 ps      +483 ps
   ==============================  ===============

The slack is synthesis's estimate of the layout for the whole unit. Its
per-path report puts the worst paths about 39 ps inside the share of the
period that synthesis aims at. They are the unfiltered pass-through from
admission to the port FIFO, which the input and output delays of the unit's
constraints bound, and the pick of the output stage.

The large build has eight markers, so the markers alone come to about eight
times these figures, some 1.05 million cells and 143,000 um2, over four
times the rest of the router (over 240,000 cells). This is the cost of
comparing every held copy in every cycle. The router's layout unit is built
with 16-copy lines for that reason, and the marker's own layout unit with a
32-copy line (``make pnr UNIT=mlh_coinc``). One marker with the full line
is also laid out alone (``make pnr UNIT=mlh_coinc COINC_UNIT_DEPTH=240``),
so that the probe's broadcast to every copy and the oldest-first pick over
the whole line are timed. It meets setup and hold at both corners, with
figures in the known issues.

A filtered burst leaves a marker no faster than a port delivers events,
because the push credit allows at most ``floor(n / 2) + 2`` filtered pushes
in ``n`` cycles, so a burst whose partner arrives late drains at the port
rate after the partner's compare.

A filtered row adds a few cycles to the drain of a pass. A final event is
pushed five cycles after admission instead of in the same cycle, and the
reject count of a retire reaches the in-flight count seven cycles after the
retire pulse, where an admission discard takes one.
