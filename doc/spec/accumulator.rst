Histogram Accumulator
=====================

Each of the eight banks holds the histograms of its own pixels (pixel ``p`` at
local index ``p div 8`` of bank ``p mod 8``). An event from the bank queue
passes bin mapping, which applies the calibration offset, checks the window and
forms a word address, and then the bank's read-modify-write pipeline, which
adds one to a 12-bit bin. A bank has two halves. A pass accumulates into one
half while the readout sequencer reads out and clears the other, one word per
cycle, on all eight banks in lockstep.

Bin mapping
-----------

Bin mapping takes a ``bevent_t`` and uses the configuration of the event's own
row parity (``ctx.parity``): the row set ``row_cfg[ctx.parity]``, the
calibration offset ``cal[ctx.parity][pixel]`` and the zoom table
``zoom[ctx.parity][lpix]``. The corrected time is the exact signed difference

``t = ctime - cal``

where ``ctime`` is the 17-bit signed time from time correction and ``cal`` is
the 12-bit signed offset in TDC steps. No rounding or clamping takes place.

In a coarse pass (``ctx.pass`` = 0) the window ends at
``L = B << (4 + coarse_width)`` steps, where ``B`` is ``coarse_bins``, taken
as 512 when it is larger. The event is binned when ``0 <= t < L``, with bin
and word as follows.

.. table:: Coarse bin address

   ==============  ==============================================
   Quantity        Value
   ==============  ==============================================
   bin             ``t >> (4 + coarse_width)``, 0 to ``B - 1``
   word address    ``lpix x 256 + ((bin >> 1) ^ s)``
   ``bin_odd``     ``bin & 1``
   ``window``      0
   ==============  ==============================================

In a fine pass (``ctx.pass`` = 1) window ``w`` of the pixel is in use when its
``valid`` bit is set and ``w < num_windows``. It covers
``start <= t < start + (F << fine_width)``, where ``F`` is ``fine_bins``,
taken as 64 when it is larger. The zoom controller keeps the windows of a pixel
apart. Should two windows still cover ``t``, the lowest ``w`` is taken. The
event is binned in the window that covers it.

.. table:: Fine bin address

   ==============  ==============================================
   Quantity        Value
   ==============  ==============================================
   bin             ``(t - start) >> fine_width``, 0 to ``F - 1``
   word address    ``lpix x 128 + w x 32 + ((bin >> 1) ^ s)``
   ``bin_odd``     ``bin & 1``
   ``window``      ``w``
   ==============  ==============================================

In both tables ``s`` is ``lpix mod 4``, and the exclusive OR acts on the two
low bits of the word index only, so a word stays inside its pixel or window.
The two low bits of the word address select the sub-bank (see Bank memory),
so the same bin of local pixels 0 to 3 lies in four different sub-banks. A
flat return, with every pixel of a bank on one bin, therefore spreads evenly
over the four sub-banks of the half: four pixels a sub-bank in the large build
and one in the small build.

An event that is not binned is out of window. This includes every negative
``t``. It never reaches the bank memory. It adds one to the out-of-window total
of its pixel and half, pulses ``o_oow`` for the statistics and pulses bin
mapping's own ``o_inflight_dec`` with ``o_inflight_half`` = ``ctx.half``. Both
pulses come in the cycle after the event leaves the last stage, which is the
cycle in which a binned event would appear on ``o_update``. Bin mapping and the
bank have separate decrement outputs, so a decrement of each can fall in one
cycle. The total is updated at the clock edge that ends the cycle of these
pulses. The totals are 16-bit, saturate at 65,535 and are read on
``o_oow_total[half][lpix]``. A pass start clears the totals of
``pass_start_info.ctx.half`` of every pixel at its clock edge.

Bin mapping is a pipeline of four stages that advance together. They advance
in every cycle in which the output register is empty or the bank takes the
update it holds, and they all hold in any other cycle, out-of-window events
included. An event is accepted (``o_ready`` high) only in an advancing cycle,
and it appears on ``o_update``, or is counted out of window, after four
advancing cycles. With the bank always ready that is four cycles after
acceptance. The ready depends only on the ready of the bank and on bin
mapping's own state, never on ``i_valid``.

Bank memory
-----------

A half of a bank is four single-port sub-banks. Word ``a`` of a half lies in
sub-bank ``a mod 4`` at row ``a div 4``. A 24-bit word holds two 12-bit bins:
bits 11:0 hold the even bin and bits 23:12 the odd bin. The sizes are listed
below.

.. table:: Bank memory per build

   =====================  ===========  ===========
   Quantity               Large        Small
   =====================  ===========  ===========
   Words in a half        4,096        1,024
   Sub-banks in a half    4            4
   Rows in a sub-bank     1,024        256
   Coarse words a pixel   256          256
   Fine words a pixel     128          128
   Fine words a window    32           32
   =====================  ===========  ===========

Every sub-bank sits behind the RAM wrapper ``mlh_sp_ram``. The wrapper keeps
an array of 4,096 bits or fewer in flops. A larger array is built from the
macro of the set below that gives the smallest total area, tiled in depth and
in width as needed. Read data are valid in the cycle after a read and are
undefined after a write or an idle cycle. Spare macro bits are written as zero
and are kept for ECC.

.. table:: Macros of the RAM wrapper

   ====================  =====  =====  ===========  ===============
   Macro                 Words  Bits   Area (um²)   Outline (um)
   ====================  =====  =====  ===========  ===============
   ``fakeram7_256x32``   256    32     343.985      8.36 x 42.00
   ``fakeram7_2048x39``  2,048  39     3,353.857    20.33 x 166.60
   ====================  =====  =====  ===========  ===============

The platform has no 1,024-word macro. A sub-bank of the large build is four
``fakeram7_256x32`` in depth, and a sub-bank of the small build is one. The
alternative, one ``fakeram7_2048x39`` a sub-bank with half of its words
unused, takes 2.4 times the area in the large build and 9.8 times in the
small build. The 8 spare bits of a word are enough for a single-error
correcting, double-error detecting code on 24 bits. The macro count and area
of the accumulator are listed below (areas from the macros' timing libraries).

.. table:: Accumulator macros

   =========================  =================  =================
   Quantity                   Large              Small
   =========================  =================  =================
   Macros a sub-bank          4                  1
   Macros a bank              32                 8
   Macros in the block        256                64
   Macro area in the block    88,060 um²         22,015 um²
   =========================  =================  =================

In the large build the two row bits above the macro's eight select the tile,
and a 4:1 multiplexer on the registered tile number of the last read follows
the macro outputs (clock-to-output 0.218 ns).

Update pipeline
---------------

The bank adds one to bin ``bin_odd`` of word ``addr`` of half ``ctx.half`` for
every update it accepts. A count that is already 4,095 is held at 4,095 and
the update is lost to saturation. Such an update is still counted as binned.
It sets the saturation flag of its pixel and half (``o_saturated[half][lpix]``)
and is counted on ``o_sat``. Counts never wrap.

An update accepted in cycle ``t`` passes the stages below.

.. table:: Update stages

   ======  =========  ==============================================================
   Cycle   Stage      Action
   ======  =========  ==============================================================
   t + 1   0          merged into the sum stage or the write buffer when either
                      holds its word, else its row is read from its sub-bank
   t + 2   1 (sum)    one added to the bin of its own update and one to the bin
                      of an update in stage 0 that merges, each bin held at
                      4,095 on its own
   t + 3   buffer     the sum waits in the write buffer until its sub-bank is free
   ======  =========  ==============================================================

A word is identified by its half and address, and a sub-bank by its half and
index, in every match, merge and free rule below. An update in stage 0 that
merges into a buffer entry adds one to its own bin of that entry, held at
4,095.

The write buffer holds eight words. A sub-bank is free in a cycle when stage 0
holds no update of it, whether or not that update reads. Every free sub-bank
takes the write of the lowest-numbered buffer entry of that sub-bank, so up to
four words leave the buffer in one cycle. An entry that takes a merge is
therefore never written in the same cycle. Because a word is held at most once
across stage 1 and the buffer, and stage 0 merges instead of reading such a
word, every accepted update is counted exactly once. Updates to one word are
counted in acceptance order (the order is free because each adds one).

The bank accepts an update when stage 0, stage 1 and the write buffer together
hold fewer than eight words, so the sum stage always finds a free entry. The
ready depends only on the bank's own state, never on ``i_valid``. Once the last
update of a half has been accepted, its words have all been written within 12
cycles.

While ``i_rst_n`` is low the bank takes no update. An update offered in a
reset cycle is discarded by the reset, together with every update in the
stages and the buffer. The memory keeps its contents, and the readout
sequencer clears both halves after reset (see Readout sequencer). An update of
a half may arrive only after a pass start of that half, and the pass control
starts a pass of a half only after ``o_half_clear`` of that half, so no update
meets the clear that follows reset or reads a word kept from before it. An
update of a half before its first pass start since reset is a protocol error,
caught by an assertion.

The update rates a bank sustains with ``i_valid`` held high are listed below.
Each is measured over the traffic named and is checked in tests ``acc_rate``
(large build) and ``acc_rate_small`` (small build).

.. table:: Update rates

   ====================================================  ====================
   Traffic into one bank                                 Updates a cycle
   ====================================================  ====================
   Uniform random words of a half (100,000 updates)      at least 0.99
   Flat return, every pixel of the bank on one bin       at least 0.99
   Repeated hits on one word                             1
   Two words alternating                                 1
   Distinct words of one sub-bank                        at least 0.5
   ====================================================  ====================

In a fine pass the bank also adds the event's time-over-threshold to
``o_tot_sum[half][lpix][window]``, in the half of the event. The sum is read
in the cycle after acceptance and written in the cycle after that, and a read
of a sum that is being written takes the new value. The sums are 22-bit and
saturate at 4,194,303. A pass start clears every sum of its own half and
leaves the other half alone, so the sums of a fine pass stay readable while
the next pass accumulates into the other half. Coarse updates leave the sums
alone. The peak detector reads the sums of the half of the readout item.
It reads them until the last item of the fine readout has left the lanes, so
a pass of that half must not start before then. The sequencer's start
conditions meet this in both modes, because the next pass of that half after
the fine pass of row r waits either for row r to close or for the zoom
decision of a later row, whose coarse readout follows the fine readout of
row r through the lanes.

The bank's outputs toward the pass control are listed below.

.. table:: Bank status outputs

   =====================  =====  ==================================================
   Signal                 Width  Meaning
   =====================  =====  ==================================================
   ``o_inflight_dec``     1      one cycle after each accepted update
   ``o_inflight_half``    1      half of that update
   ``o_binned``           1      one cycle after each accepted update
   ``o_sat``              2      updates lost to saturation, 0 to 2 a cycle, three
                                 cycles after acceptance for an update that read
                                 its word, two for one that merged
   ``o_busy[h]``          2      an update of half ``h`` is in the read stage, the
                                 sum stage, the ToT stage or the write buffer
   ``o_saturated[h][l]``  2 x n  saturation flag of half ``h`` and local pixel ``l``
   =====================  =====  ==================================================

``o_busy[h]`` is high in the cycle of the in-flight decrement and stays high
until the last write of the half has been issued, so the pass control never
sees an in-flight count of zero with a write still pending. The saturation
flags and ToT sums of a half are final once ``o_busy`` of that half is low.
The pass control raises ``i_pass_end`` of half ``h`` only once ``o_busy[h]`` of
every bank is low, so a readout never meets a waiting sum of its half. A
readout command on a half whose ``o_busy`` is high is a protocol error, caught
by an assertion.

A pass start clears the saturation flags of ``pass_start_info.ctx.half`` at
its clock edge. An update of the half being read out, or a pass start of a
half that holds pending updates, is a protocol error and is caught by an
assertion.

Readout commands
----------------

The readout sequencer drives every bank with the same command. The command
kinds are listed below.

.. table:: Readout commands

   ================  ================  ===================================================
   ``i_rd_valid``    ``i_rd_clear``    Action on half ``i_rd_half``
   ================  ================  ===================================================
   1                 1                 read word ``i_rd_addr``, send one item, zero the
                                       word in the next cycle
   1                 0                 read word ``i_rd_addr``, send one item
   0                 1                 zero the four words of row ``i_rd_addr >> 2``
   0                 0                 none
   ================  ================  ===================================================

The zero write of a read word is issued in the cycle after its read. The
sequencer never reads the same sub-bank in that cycle, so readout and its clear
run at one word a cycle. Readout commands use only the half being read out,
and the update pipeline only the half being accumulated, so the two never
compete for a sub-bank. An item leaves two cycles after its command through a
four-entry buffer (``o_item_valid``, ``i_item_ready``). The item is
``i_rd_meta`` with ``counts`` taken from the word, ``counts[0]`` the even bin.
The sequencer keeps its own four-entry buffer of pixel contexts, pushed with
every read and popped with every item taken, and issues a read only while that
buffer is not full. Fewer than four items are then issued and not yet taken at
every read, reads in flight included, so no item is lost under backpressure.

The commands below are protocol errors at the bank, caught by assertions:

- a row zero in the cycle after a read with clear;
- a read of the sub-bank whose zero write is due in that cycle;
- any command on a half whose ``o_busy`` is high.

Readout sequencer
-----------------

After reset the sequencer zeroes every row of half 0 and pulses
``o_half_clear[0]``, then does the same for half 1. This takes one cycle a row
of four words, ``PIX_PER_BANK x 64`` cycles a half.

On ``i_pass_end`` the pass end is queued. The sequencer serves queued pass
ends in order, and a pass end that arrives during the clear after reset waits
in the queue until the clear is done. It starts a readout once the previous
one has finished and its last item has been taken by the lanes. A readout
reads half ``ctx.half`` of all eight banks in the order below, one word a
cycle while its context buffer is not full. Each readout takes its half, pass
type and parity from its own pass end, so the interleaved order of readouts
(Z(r), Z(r+1), R(r), R(r+1)) needs nothing else here.

The queue holds two pass ends. The schedule lets at most one readout wait
while another runs, in both modes, because a pass starts only after the
readout of its half two passes before has left the lanes. A readout counts as
running from its start until its last item has been taken. A pass end that
arrives while one readout waits and another runs is a protocol error, caught
by an assertion, and the second entry is margin.

.. table:: Readout order

   ==========  ==========================================  ===========================
   Pass        Loop, outermost first                       Word address
   ==========  ==========================================  ===========================
   Coarse      ``lpix``, word 0 to ``ceil(B / 2) - 1``     ``lpix x 256 + (word ^ s)``
   Fine        ``lpix``, ``w < num_windows``, word 0 to    ``lpix x 128 + w x 32 +
               ``ceil(F / 2) - 1``                         (word ^ s)``
   ==========  ==========================================  ===========================

``B``, ``F`` and ``num_windows`` come from ``row_cfg[ctx.parity]`` when the
readout starts, with ``B`` and ``F`` limited as in bin mapping and
``num_windows`` limited to 4, and ``s`` is ``lpix mod 4`` as in bin mapping.
One idle cycle comes before the first read of each pixel, while its context is
formed. Consecutive words of a pixel or window lie in different sub-banks.
When two reads in a row would still fall in the same sub-bank, one idle cycle
is placed between them. This happens only from the last word of a fine window
to the first word of the next, when ``ceil(F / 2) mod 4`` is 1. A fine pass
with ``num_windows`` = 0 reads nothing.

The item metadata is listed below.

.. table:: Item metadata

   ==============  ===============================================================
   Field           Value
   ==============  ===============================================================
   ``bin_ok[k]``   ``2 x word + k`` is below ``B`` (coarse) or ``F`` (fine)
   ``lpix``        local pixel
   ``window``      ``w``, 0 in a coarse pass
   ``word``        word in the pixel (coarse) or window (fine)
   ``first``       word 0
   ``last``        last word of the pixel (coarse) or window (fine)
   ``pix_last``    last word of the pixel
   ``ctx``         context of the pass
   ==============  ===============================================================

Every read clears its word. ``o_half_clear[half]`` pulses for one cycle two
cycles after the last read command, when the last zero write has been issued.
``o_busy`` is high from a pass end until its half has been cleared and its
last item has been taken, and during the clear after reset.

Pixel context
-------------

Each item leaves with ``o_item_ctx[bank]``, which is constant over the items of
one pixel. For pixel ``p = lpix x 8 + bank`` of half ``h`` it holds the fields
below.

.. table:: Pixel context

   ==================  ==============================================================
   Field               Value
   ==================  ==============================================================
   ``denom``           ``i_valid_shots[h] - i_discards[h][p]``, modulo 2048
   ``coarse_denom``    fine pass: ``i_zoom[parity][bank][lpix].coarse_denom``,
                       coarse pass: ``denom``
   ``saturated``       ``i_saturated[bank][h][lpix]``
   ``overrun``         ``i_pix_overrun[h][p]``
   ``link_err``        ``i_pix_link[h][p]``
   ``discarded``       ``i_discards[h][p]`` is not zero
   ``reject``          ``i_reject[h][p]``, the router's coincidence-reject total
   ``oow``             ``i_oow_total[bank][h][lpix]``, the out-of-window total of
                       bin mapping
   ==================  ==============================================================

The inputs are sampled once for each pixel, before its first read. They are
stable by then because the pass has ended. Both totals of a half are cleared
only at a pass start of that half, which comes after its readout has cleared
it.

Statistics
----------

``mlh_bank_stats`` keeps three 32-bit saturating counters, cleared by
``i_stats_clear``. Every pulse of every bank is counted, however many banks
pulse in one cycle, and a count arriving in the cycle of a clear is lost.

.. table:: Accumulator statistics

   ======================  ==============================================
   Counter                 Increment a cycle
   ======================  ==============================================
   ``STAT_OUT_OF_WINDOW``  number of banks with ``o_oow``
   ``STAT_BINNED``         number of banks with ``o_binned``
   ``STAT_SATURATIONS``    sum of ``o_sat`` over the banks
   ======================  ==============================================
