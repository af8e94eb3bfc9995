Overview
========

Montrose-LHP turns the photon timestamps of one illuminated row of a SPAD
receiver into point records. Each row is measured in two passes. A coarse pass
of 16 to 1,024 shots fills a histogram of 128 to 512 bins per pixel over the
whole window. The coarse peaks choose up to four fine windows per pixel, and a
fine pass fills 16 to 64 narrow bins in each. The fine histograms are corrected
for pile-up, filtered, interpolated and converted to range, intensity, pulse
width and confidence, and every pixel gets one record on the output stream.

The block has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. The event ports, the pipeline, APB4, AXI4-Stream and AXI4 all run
on this clock. The target frequency is 450 MHz (2.222 ns). One TDC step is
62.5 ps, and the 15-bit timestamp spans a window of 32,768 steps (2.048 us).

Two builds are set by the parameters of ``mlh_top``, as given in the table
below.

.. table:: Build parameters

   ==================  =======  =======
   Parameter           Large    Small
   ==================  =======  =======
   ``NUM_PIXELS``      128      32
   ``NUM_PORTS``       8        2
   ``NUM_ECHOES``      4        2
   ``COINC_HOLD_MAX``  480      480
   Banks               8        8
   Pixels a bank       16       4
   Pixels a port       16       16
   ==================  =======  =======

``COINC_HOLD_MAX`` is the largest coincidence hold that ``GLB_COINC``
accepts, in cycles, and sets the depth of each coincidence marker to half of
it. It must lie from 472 to 511. The lower end is the reset value of the
hold, which must lie in the range that the register keeps, and the upper end
is set by the marker's reject count of one cycle, which is 8 bits wide and
therefore serves a line of at most 255 copies. A build outside this range is
refused at elaboration.

Pixel ``p`` is held in bank ``p mod 8`` at local index ``p div 8``, and it is
served by event port ``p div 16``.

Row schedule
------------

A row runs four phases. The coarse pass C(r) accumulates into half 0 of every
bank. The zoom phase Z(r) reads half 0 out, corrects and filters it, and writes
the zoom table. The fine pass F(r) accumulates into half 1. The fine readout
R(r) reads half 1 out, ranges every window and sends the row's packet. The
coarse pass of the next row may run during R(r). The laser idles during Z(r).
