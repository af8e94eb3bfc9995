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

In both tables ``s`` is bit 1 of ``lpix``, so the two words of each pair
swap places in pixels whose ``lpix`` has that bit set. Pixels of one bank
whose local index differs in bit 1 are served by neighbouring ports, and
with the swap a return at the same time on every pixel falls in both
sub-banks instead of one.

An event that is not binned is out of window. This includes every negative
``t``. It never reaches the bank memory. It adds one to the out-of-window total
of its pixel and half, pulses ``o_oow`` for the statistics and raises one
in-flight decrement with ``ctx.half``. The totals are 16-bit, saturate at
65,535 and are read on ``o_oow_total[half][lpix]``. A pass start clears the
totals of ``pass_start_info.ctx.half`` of every pixel at its clock edge.

Bin mapping accepts one event per cycle while the bank accepts updates. An
event leaves it four cycles after it was accepted, either as an update on
``o_update`` or as an out-of-window count. Its ready depends only on the ready
of the bank and on its own state, never on ``i_valid``.

Bank memory
-----------

A half of a bank is two single-port sub-banks. Word ``a`` of a half lies in
sub-bank ``a & 1`` at row ``a >> 1``. A 24-bit word holds two 12-bit bins:
bits 11:0 hold the even bin and bits 23:12 the odd bin. The sizes are listed
below.

.. table:: Bank memory per build

   =====================  ===========  ===========
   Quantity               Large        Small
   =====================  ===========  ===========
   Words in a half        4,096        1,024
   Rows in a sub-bank     2,048        512
   Coarse words a pixel   256          256
   Fine words a pixel     128          128
   Fine words a window    32           32
   =====================  ===========  ===========

Update pipeline
---------------

The bank adds one to bin ``bin_odd`` of word ``addr`` of half ``ctx.half`` for
every update it accepts. A count that is already 4,095 is held at 4,095 and
the update is lost to saturation. Such an update is still counted as binned.
It sets the saturation flag of its pixel and half (``o_saturated[half][lpix]``)
and is counted on ``o_sat``. Counts never wrap.

An update is read from its sub-bank in the cycle after it is accepted and its
sum waits in a write buffer of six words until its sub-bank has a free cycle.
An update to a word that is still in the pipeline or in the write buffer is
merged into the pending value and does not read the memory. Every accepted
update is therefore counted exactly once, and updates to one word are
counted in acceptance order (the order is free because each adds one).

The bank accepts an update when the write buffer, the read stage and the sum
stage together hold fewer than six words. Its ready depends only on its own
state. The rates below follow from one memory access a sub-bank and cycle.

.. table:: Update rates

   ========================================  ===========================
   Traffic                                   Updates a cycle
   ========================================  ===========================
   Words alternating between sub-banks       1
   Repeated hits on one word                 1
   Distinct words of one sub-bank            at least 0.5
   ========================================  ===========================

In a fine pass the bank also adds the event's time-over-threshold to
``o_tot_sum[lpix][window]`` in the cycle after acceptance. The sums are 22-bit
and saturate at 4,194,303. A pass start with ``ctx.pass`` = 1 clears every
sum. Coarse updates leave the sums alone.

The bank's outputs toward the pass control are listed below.

.. table:: Bank status outputs

   =====================  =====  ==================================================
   Signal                 Width  Meaning
   =====================  =====  ==================================================
   ``o_inflight_dec``     1      one cycle after each accepted update
   ``o_inflight_half``    1      half of that update
   ``o_binned``           1      one cycle after each accepted update
   ``o_sat``              2      updates lost to saturation, 0 to 2 a cycle, two or
                                 three cycles after their acceptance
   ``o_busy[h]``          2      an update of half ``h`` is in the read stage, the
                                 sum stage or the write buffer
   ``o_saturated[h][l]``  2 x n  saturation flag of half ``h`` and local pixel ``l``
   =====================  =====  ==================================================

``o_busy[h]`` is high in the cycle of the in-flight decrement and stays high
until the last write of the half has been issued, so the pass control never
sees an in-flight count of zero with a write still pending. The saturation
flags and ToT sums of a half are final once ``o_busy`` of that half is low.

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
   0                 1                 zero both words of row ``i_rd_addr >> 1``
   0                 0                 none
   ================  ================  ===================================================

The zero write of a read word is issued in the cycle after its read. The
sequencer never reads the same sub-bank in that cycle. An item leaves two
cycles after its command through a four-entry buffer (``o_item_valid``,
``i_item_ready``). The item is ``i_rd_meta`` with ``counts`` taken from the
word, ``counts[0]`` the even bin. The sequencer issues a read only while the
buffer has room, so no item is lost under backpressure.

Readout sequencer
-----------------

After reset the sequencer zeroes every row of half 0 and pulses
``o_half_clear[0]``, then does the same for half 1. This takes one cycle a row,
``PIX_PER_BANK x 128`` cycles a half.

On ``i_pass_end`` the pass end is queued (two entries). The sequencer serves
queued pass ends in order. It starts a readout once the previous one has
finished and its last item has been taken by the lanes. A readout reads half
``ctx.half`` of all eight banks in the order below, one word a cycle while the
item buffer has room.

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
``num_windows`` limited to 4. One idle cycle comes before the first read of
each pixel, while its context is formed. When two reads in a row would fall in
the same sub-bank, one idle cycle is placed between them. A fine pass with
``num_windows`` = 0 reads nothing.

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
   ==================  ==============================================================

The inputs are sampled once for each pixel, before its first read. They are
stable by then because the pass has ended.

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
