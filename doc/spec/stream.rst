Output Stream
=============

Packet
------

Every row is sent as one AXI4-Stream packet of 128-bit beats. The packet holds a
header beat, one pixel record for each pixel in pixel order, the row's error
records and a trailer beat with ``o_tlast`` high. A pixel record is ``R``
beats, where ``R`` is 2, or 3 when ``totals_beat`` or ``ghost_en`` is set in
the row's active set. Framing is fixed by position: beat 0 is the header, beats 1 to
``R x NUM_PIXELS`` are the pixel records, and every further beat before the
trailer is an error record. ``R`` is shown in bit 40 of the header, so a
receiver can frame the packet from its own header. A pixel whose data were
discarded, saturated or never arrived still gets its ``R`` beats. This holds for
a row in which every pixel overflowed, because a record is made from the range
estimator's items whether or not they hold an echo. The stream follows the
AXI4-Stream handshake, so ``o_tdata`` and ``o_tlast`` hold while ``o_tvalid``
is high and ``i_tready`` is low. A beat is accepted at a rising edge at which
``o_tvalid`` and ``i_tready`` are both high.

Header
------

The header beat is laid out as shown below. Reserved bits are zero.

.. table:: Header beat

   ==========  =====  ============================================
   Bits        Width  Field
   ==========  =====  ============================================
   127:124     4      Beat type, 0xA
   123:108     16     Row number, counted from 0 at run start
   107         1      Row parity
   106:96      11     Valid shots of the coarse pass
   95:85       11     Valid shots of the fine pass
   84:75       10     Coarse bin count
   74:73       2      Coarse bin width code
   72:66       7      Fine bin count
   65:64       2      Fine bin width code
   63:56       8      ``NUM_PIXELS`` minus one
   55:53       3      ``NUM_ECHOES``
   52          1      Interpolation, 1 for parabola
   51          1      ``coinc_en``, the row is filtered
   50:49       2      ``coinc_min``
   48:41       8      ``coinc_window``
   40          1      Pixel records have three beats, ``totals_beat`` or ``ghost_en``
   39          1      ``ghost_en``, the row rejects ghosts
   38:35       4      ``ghost_span``
   34:32       3      ``ghost_tol``
   31:24       8      ``ghost_ratio``
   23:12       12     ``ghost_thresh``
   11:0        12     Reserved
   ==========  =====  ============================================

Bits 50:41 are zero when ``coinc_en`` is clear and bits 38:12 are zero when
``ghost_en`` is clear, so the header of a row without filter, ghost
rejection or totals beat equals that of a block without these features.

Pixel record
------------

A pixel record is two beats, or three when the row's ``totals_beat`` or
``ghost_en`` is set, and the header then shows it. The first two beats each
hold two echo slots of 52 bits. Slots are filled in window order, and a slot
without an echo is zero. The small build sends slots 2 and 3 as zero.

.. table:: Pixel record, first beat

   ==========  =====  ============================================
   Bits        Width  Field
   ==========  =====  ============================================
   127:121     7      Pixel
   120:118     3      Echoes in this record
   117:110     8      Row number, bits 7:0
   109:104     6      Reserved
   103:52      52     Echo slot 1
   51:0        52     Echo slot 0
   ==========  =====  ============================================

.. table:: Pixel record, second beat

   ==========  =====  ============================================
   Bits        Width  Field
   ==========  =====  ============================================
   127:112     16     Ambient, UQ12.4 counts a coarse bin
   111:104     8      Pixel flags
   103:52      52     Echo slot 3
   51:0        52     Echo slot 2
   ==========  =====  ============================================

The third beat, the totals beat, is laid out as shown below. The totals are
those of section Coincidence Filter, of the row's coarse and fine pass, and
every three-beat record carries them, also in a row that has ``ghost_en`` set
and ``totals_beat`` clear. The ghost count and the retroreflector bits are
those of section Ghost Rejection. In a row with ``ghost_en`` clear the
formatter sends them as zero, whatever the items carry, so the totals beat of
such a row equals that of a block without ghost rejection.

.. table:: Pixel record, totals beat

   ==========  =====  ============================================
   Bits        Width  Field
   ==========  =====  ============================================
   127:121     7      Pixel
   120:72      49     Reserved
   71:68       4      Retroreflector bit of echo slots 3 to 0, bit 68 + n for slot n
   67:64       4      Ghost count, 0 to 8
   63:48       16     Coarse reject total
   47:32       16     Fine reject total
   31:16       16     Coarse out-of-window total
   15:0        16     Fine out-of-window total
   ==========  =====  ============================================

Each echo slot is laid out as shown below.

.. table:: Echo slot

   ==========  =====  ============================================
   Bits        Width  Field
   ==========  =====  ============================================
   51:33       19     Range, millimeters, saturating
   32:17       16     Intensity, UQ10.6 signal counts a shot, saturating
   16:11       6      Pulse width, fine bins above half maximum, saturating at 63
   10:3        8      Confidence
   2           1      Edge, peak in the first or last bin of its window
   1           1      Clamped, negative time after walk correction
   0           1      Saturated, range or intensity
   ==========  =====  ============================================

The pixel flags are listed below.

.. table:: Pixel flags

   ===  ====================  ==========================================================================
   Bit  Name                  Set when
   ===  ====================  ==========================================================================
   7    ``no_denom``          the shot denominator of a pass is zero
   6    ``live_clamp``        a live count was clamped at one
   5    ``ambient_fallback``  too few coarse bins lay outside the candidates
   4    ``saturated``         a bin of the pixel saturated in either pass
   3    ``discarded``         a pixel-shot of the pixel was discarded in either pass
   2    ``overrun``           an event of the pixel was lost to a port overrun
   1    ``link_err``          an event of the pixel was lost to a link error, or its port was down
   0    ``truncated``         more echoes were found than the record holds
   ===  ====================  ==========================================================================

Error record and trailer
------------------------

The error record and trailer beats are laid out as shown below.

.. table:: Error record beat

   ==========  =====  ============================================
   Bits        Width  Field
   ==========  =====  ============================================
   127:124     4      Beat type, 0xE
   123:120     4      Source
   119:112     8      Code
   111:105     7      Pixel
   104         1      Pixel field valid
   103:96      8      Port or bank index
   95:64       32     Information word
   63:0        64     Reserved
   ==========  =====  ============================================

The section of the unit that raises an event defines its code, pixel, index
and information fields. A field that section does not give is zero, and so is
the pixel field valid bit of an event without a pixel.

.. table:: Trailer beat

   ==========  =====  ============================================
   Bits        Width  Field
   ==========  =====  ============================================
   127:124     4      Beat type, 0xF
   123:108     16     Row number
   107:92      16     Error records sent in this packet
   91:76       16     Error events of this parity lost since the previous packet
   75:0        76     Reserved
   ==========  =====  ============================================

Row sequence
------------

Packets leave in row order, one for every fine pass end. The formatter keeps
the valid shot count of the latest coarse pass end of each row parity. At a
fine pass end (``i_pass_end`` with ``ctx.pass`` = 1) it queues the row number
(``pass_end_info.row``), the parity, that coarse count and the fine count. At
most two rows are queued, which the row schedule guarantees because the coarse
pass of row r+2 waits for row r to close. In an interleaved run the coarse
pass ends of rows r and r+1 both come before the fine pass end of row r, and
the fine pass ends of the pair may come in consecutive cycles, which is why
the coarse count is kept per parity.

The header of a row is loaded once its fine pass end is queued and the
previous trailer has been accepted. It can be accepted in the cycle after the
previous trailer, so back-to-back rows leave no gap. The configuration fields
come from ``row_cfg[parity]`` of the row, read when the header is loaded, and
the beat count ``R`` is kept from that read for the whole packet. The
pixel records follow as soon as each pixel is complete. After the last pixel
record come the error records and then the trailer, with no idle cycle
between beats while ``i_tready`` is high.

``o_row_closed`` is high for one cycle, with ``o_row_closed_parity``, in the
cycle after the edge at which the trailer is accepted. The rows statistic
counts accepted trailers.

Pixel records
-------------

The range estimator delivers one ``range_out_t`` item for every window of
every pixel (found or not) of the row, with ``pix_last`` on the pixel's last
item. Items of one pixel come in window order. The eight pixels ``8k`` to
``8k+7`` may be interleaved with each other, and the formatter puts them back
in pixel order with a buffer of one group (one slot per bank). An item of
pixel ``p`` waits until the slot of bank ``p mod 8`` is free, that is until
pixel ``p - 8`` has been sent. The source must therefore deliver the last item
of pixel ``p`` before any item of pixel ``p + 8`` or later, and every item of
a row before any item of the next row. The range estimator keeps this order
at any backpressure by the order in which it takes measurements from the
lanes (section Range Estimator, Pixel order). Items of the next row may be
taken while the current row's error records and trailer are still being sent.

A record is built from the items of its pixel as follows.

.. table:: Record fields from the items

   ========================  ====================================================
   Field                     Value
   ========================  ====================================================
   Echo slot ``n``           ``echo`` of the ``n``-th item with ``found`` set, in
                             arrival (window) order, zero when there is none
   Echoes in this record     number of items with ``found`` set, at most
                             ``NUM_ECHOES``
   Row number                bits 7:0 of the row number of the header
   Ambient                   ``ambient`` of the item with ``pix_last``
   Pixel flags               OR of ``flags`` over the pixel's items, with
                             ``truncated`` also set when more than
                             ``NUM_ECHOES`` items had ``found`` set
   Totals beat fields        ``totals`` and ``ghosts`` of the item with
                             ``pix_last``
   Retroreflector bit ``n``  ``retro`` of the ``n``-th item with ``found`` set,
                             zero when there is none or ``n`` is
                             ``NUM_ECHOES`` or above
   ========================  ====================================================

Echoes past ``NUM_ECHOES`` are dropped, and the small build sends slots 2
and 3 as zero. The ``window`` and ``parity`` fields of the items are not
used.

Error queues
------------

Error events are kept in two queues, one for each row parity. Each queue holds
16 events. Every source presents at most one ``err_event_t`` a cycle on
``i_err_valid`` and ``i_err``, and all sources may do so in the same cycle. An
event is never refused: in the cycle it is presented it is either written to
the queue of its ``parity`` field or counted as lost. The events of one cycle
are taken in ascending source index. At the top level there are
``NUM_PORTS`` + 4 sources (``NUM_ERR_SRC``), in this order the event
receivers of ports 0 to ``NUM_PORTS`` - 1, the shot sequencer, the router,
the DMA and the lanes' merge of zero denominator events (section Pile-up
Correction). The order in which that merge passes
the events of several lanes raised in the same cycle is free. An entry stays in its queue until the
edge after which its beat is first presented on the stream. An event is lost
when the entries present at the start of its cycle, together with the events
of the same parity written ahead of it in that cycle, fill all 16 places. An
entry that leaves at the end of the same cycle does not make room for it.

A packet drains only the queue of its own parity. It sends exactly the entries
that are present at the edge at which its last pixel beat is accepted, which
are the events presented in any earlier cycle. An event presented in the
cycle of that edge or later stays for the next packet of the same parity. The
events sent are those of the queue head, in the order they were written. The
lost count of a parity counts the events lost since the previous snapshot of
that parity, and it is taken and restarted at the same edge. An event lost in
the cycle of that edge counts for the next packet.

A source can also lose an event before it reaches the queues (section Errors
and Reset). It then reports the loss on ``i_err_lost``, a count for each
parity, in the cycle in which the event would have been presented, and the
count is added to the lost count of that parity in that cycle as if the
events had found the queue full. At the top level ``i_err_lost`` is the sum of
the counts of the sequencer and of every event receiver.

The trailer carries the number of error records sent and the lost count,
which saturates at 65,535. Every lost event also adds one to the lost
statistic, and ``o_irq_err_overflow`` is high in the cycle after any cycle in
which an event was lost.

Backpressure
------------

The formatter never drops a record. It stalls the range estimator, and through
it the lanes, when ``i_tready`` is low. ``o_ready`` is the inverse of a
registered full flag of a two-entry input buffer, so it never depends on
``i_valid``. With ``i_tready`` high every cycle, one beat leaves each cycle as
long as records are complete. A row of 128 pixels with no error is 258 beats,
or 344 cycles (0.77 us at 450 MHz) with the stream stalled a quarter of the
cycles, and these beats leave while the fine readout is still running. With
three-beat records (``totals_beat`` or ``ghost_en``) the row is 386 beats, or
515 cycles (1.14 us) with the same stall. After
the last item only the records of the last group, the error records and the
trailer remain. With a quarter of the cycles stalled, the unit testbench saw
the trailer accepted at most 42 cycles (93 ns) after the last item.
With three-beat records, the tests ``of_totals``, ``of_il_totals`` and
``of_ghost`` of ``make test``, with a quarter of the cycles stalled and error
records in most packets, saw at most 55 cycles (122 ns). The rows of
``of_ghost`` take every mix of ``ghost_en`` and ``totals_beat`` in turn.

After reset ``o_tvalid`` is low, both queues and their lost counts are empty,
no row is queued and the next beat is a header.

Unit interface
--------------

The formatter (``mlh_out_fmt``) has the ports below besides the stream, the
clock and the reset.

.. table:: Formatter ports

   ========================  ===  ====================================================
   Port                      Dir  Description
   ========================  ===  ====================================================
   ``i_row_cfg``             in   Active sets of both parities
   ``i_pass_end``            in   Pass end pulse from the sequencer
   ``i_pass_end_info``       in   Row, valid shots and context of that pass
   ``i_valid``, ``i_echo``   in   Range estimator item
   ``o_ready``               out  Item taken when high with ``i_valid``
   ``i_err_valid``           in   One bit a source
   ``i_err``                 in   One ``err_event_t`` a source
   ``i_err_lost``            in   Events lost before the queues, a count a parity
   ``o_row_closed``          out  One cycle after a trailer is accepted
   ``o_row_closed_parity``   out  Parity of that row
   ``o_stat_rows``           out  Trailers accepted, saturating
   ``o_stat_err_dropped``    out  Error events lost, at the queues or before, saturating
   ``o_irq_err_overflow``    out  High after a cycle with a lost event
   ``i_stats_clear``         in   Clears both statistics
   ========================  ===  ====================================================
