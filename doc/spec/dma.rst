Histogram DMA
=============

The histogram DMA copies raw bins to memory over a 128-bit AXI4 write master
for calibration. It taps the eight lanes at their input, where all eight
lanes move in lockstep with two 12-bit bins each. A readout item is dumped
when the active set of its row enables the dump of its pass, that is when
``row_cfg[ctx.parity].dump_coarse`` is set for a coarse item (``ctx.pass`` =
0) or ``row_cfg[ctx.parity].dump_fine`` for a fine item. Items of a pass that
does not dump are taken and dropped, and the DMA then never slows readout.

Memory layout
-------------

Every readout cycle of a dumped pass gives 16 bins, which are written as two
beats of eight 16-bit bins. Beat 0 holds banks 0 to 3 and beat 1 banks 4 to 7.
Each bin is zero-extended from 12 bits, and a bin whose ``bin_ok`` is low is
written as zero. The 16-bit lane ``k`` of beat ``b`` (data bits
``16k+15:16k``) holds bin ``2 x word + (k mod 2)`` of bank ``4b + (k div 2)``.

The beat address follows the pixel, window and word of the item, so the memory
image has a fixed place for every bin whatever the bin counts. The base ``B``
is ``glb_cfg.dma_base`` with bits 7:0 taken as zero.

.. table:: Beat address

   ==============  ===================================================================
   Pass            Address of beat ``b`` of a readout cycle
   ==============  ===================================================================
   Coarse          ``B + parity x 0x40000 + (lpix x 256 + word) x 32 + b x 16``
   Fine            ``B + parity x 0x40000 + 0x20000 + (lpix x 128 + w x 32 + word) x 32 + b x 16``
   ==============  ===================================================================

Bin ``i`` of pixel ``p`` in window ``w`` therefore lies at the byte offset
below from the start of its region, where ``bank`` is ``p mod 8`` and ``lpix``
is ``p div 8``. The coarse region starts at ``B + parity x 0x40000`` and the
fine region 0x20000 above it. Coarse bins use ``w`` = 0 and a pixel stride of
8,192 bytes, and fine bins a pixel stride of 4,096 bytes.

``lpix x stride + w x 1024 + (i div 2) x 32 + (bank div 4) x 16 + ((bank mod 4) x 2 + (i mod 2)) x 2``

The base is read with every item, so it must only be changed while no dump
runs. A dump covers at most 512 KB from ``B``. Only the words that readout visits
are written. The dump of a row overwrites the previous dump of the same
parity and pass.

Bursts
------

Bursts are INCR with ``o_awsize`` = 4 (16 bytes), ``o_awcache`` = 0011 and
``o_awprot`` = 000. A burst is a run of consecutive beats inside one aligned
256-byte block and one pixel (coarse) or one window (fine). It ends after the
beat at the top of its block or after beat 1 of the last word of a pixel or
window, so a burst has an even length of 2 to 16 beats and never crosses a
4 KB boundary. The ID carries the row the burst belongs to, as shown below.
An item belongs to the latest row of its parity started by ``i_row_start``,
whose number comes with it on ``i_row_number``. In an interleaved run row r+1
starts before the fine pass of row r is read out, and the parity keeps the
two rows apart. The two low bits of the row
number form the slot of the burst.

.. table:: Write ID

   =======  ====================================
   Bit      Value
   =======  ====================================
   3        0
   2        Row number, bit 1
   1        Pass, 1 for fine
   0        Row number, bit 0 (row parity)
   =======  ====================================

A burst is not presented while bursts of another row with the same slot are
outstanding, so every response names exactly one row. This wait can only
occur when a response is four rows late.

Beats wait in a buffer of 32 beats. The address of a burst is presented only
once all its beats are in the buffer. Write data follow the order of the
addresses, and the data of a burst may be presented from the cycle its address
is presented, without waiting for ``i_awready``. At most eight bursts are
outstanding, counted from the cycle the address is presented until the
response is accepted. ``o_bready`` is high at all times out of reset.
Responses of different IDs may return in any order.

Readout pace
------------

``o_ready`` stalls all eight lanes. It is low in the cycle after a dumped item
is taken, while its first beat enters the buffer, so readout runs at half
speed at best while it dumps and the write port carries one beat a cycle. It
is also low while the buffer has fewer than three free beats and during error
recovery. ``o_ready`` is a register, low in the first cycle after reset, and it
never depends on ``i_item_valid``.

The cost of a dump at 450 MHz is given below. A coarse dump of 512 bins is
8,192 beats, which needs at least 18.2 us. A row with a coarse dump therefore
misses the zoom latency target of 12 us, and no fix is possible within the
width of the write port. A fine dump
of four windows of 64 bins is 4,096 beats, at least 9.1 us, which with the
2.4 us drain keeps the row latency target of 15 us as long as the memory takes
one beat a cycle.

.. table:: Dump duration

   ==========================  ===========  ======  ===========  ===========
   Dump                        Read cycles  Beats   Time         Target
   ==========================  ===========  ======  ===========  ===========
   Coarse, 512 bins            4,096        8,192   18.2 us      12 us, missed
   Fine, four windows of 64    2,048        4,096   9.1 us       15 us, kept
   ==========================  ===========  ======  ===========  ===========

The unit testbench measured the rates below with a memory that is always
ready and answers at once (test ``dma_rate``). With 70% ready on each channel
and response delays of up to 40 cycles (test ``dma_dump``) the rate falls to
about 0.7 beats a cycle.

.. table:: Measured dump rate

   ==========================  ======  ======  =================  ===========
   Dump                        Beats   Cycles  Beats a cycle      Time
   ==========================  ======  ======  =================  ===========
   Fine, four windows of 64    4,096   4,115   0.995              9.14 us
   Coarse, 512 bins            8,192   8,211   0.998              18.25 us
   ==========================  ======  ======  =================  ===========

Error responses
---------------

A response of SLVERR or DECERR stops the dump of the row that its ID names,
and of no other row. The DMA then recovers as follows:

1. After the cycle of the response it presents no new address, for any row.
   An address already presented stays until it is accepted.
2. It completes the data of every burst whose address was presented. Every
   beat of a burst of the stopped row that is first presented after the
   cycle of the response goes out with ``o_wstrb`` all low. Bursts of other
   rows complete normally.
3. It accepts every outstanding response.
4. It then releases readout. ``o_ready`` is low from the cycle after the error
   response until the last outstanding response is accepted.

Buffered bursts of the stopped row whose address was never presented are
discarded, and later items of that row are taken and dropped at full speed.
The stop covers the rest of the row, including its fine pass when the error
came in the coarse pass. Items of the next row of the same parity are dumped
as usual, even when the response of the stopped row returns after that row
has started its dump. Such a late response still recovers as above, so
readout pauses until every outstanding response is in.

The first error response of a row raises one error event and one cycle of
``o_irq_error``. Every error response adds one to the DMA error statistic.
The event is laid out as shown below. It goes to the error queue of the row's
parity, so a response that returns after the trailer of its row is reported
in the next packet of that parity, where the information word names the row.

.. table:: DMA error event

   ============  ==========================================
   Field         Value
   ============  ==========================================
   ``source``    8 (DMA)
   ``code``      ``i_bresp``, 2 for SLVERR and 3 for DECERR
   ``parity``    ``i_bid[0]``, the parity of the burst's row
   ``pixel_ok``  0
   ``pixel``     0
   ``unit``      ``i_bid``
   ``info``      row number of the burst, bits 15:0
   ============  ==========================================

After reset ``o_awvalid`` and ``o_wvalid`` are low, the buffer is empty, no
row is stopped and both rows of the latest row starts are taken as row 0. ``o_bready`` is low while ``i_rst_n`` is low.

Unit interface
--------------

The DMA (``mlh_hist_dma``) has the ports below besides the AXI4 write master,
the clock and the reset.

.. table:: DMA ports

   ==================  ===  ==========================================================
   Port                Dir  Description
   ==================  ===  ==========================================================
   ``i_row_cfg``       in   Active sets, ``dump_coarse`` and ``dump_fine`` are used
   ``i_glb_cfg``       in   ``dma_base`` is used
   ``i_row_start``     in   Row start pulse from the sequencer
   ``i_row_number``    in   Number of the row that starts
   ``i_item_valid``    in   One bit a lane, high only when the lanes take an item
   ``i_item``          in   Readout item of each lane
   ``o_ready``         out  Readout may advance, part of the lanes' ready
   ``o_err_valid``     out  One cycle with ``o_err`` at the first error of a row
   ``o_err``           out  DMA error event
   ``o_irq_error``     out  One cycle at the first error of a row
   ``o_stat_errors``   out  Error responses, saturating
   ``i_stats_clear``   in   Clears the statistic
   ==================  ===  ==========================================================
