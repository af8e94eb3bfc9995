Errors and Reset
================

An error never stops the block or shifts the framing of the output stream.
Each case is counted in a statistics counter and, where it belongs to a row,
reported as an error record in that row's packet. Rare conditions can also
raise an interrupt.

Error cases
-----------

The error cases and their handling are listed below. The section of the
detecting unit defines each case exactly.

.. table:: Error cases

   ==========================  ===============  =======================================================  =================================
   Case                        Detected in      Action                                                   Recorded in
   ==========================  ===============  =======================================================  =================================
   Parity error                receiver         event dropped, pixel flagged where known                 ``P_SINGLE``, ``P_MULTI``
   Segment out of order        receiver         partial event dropped                                    ``P_SLIP``
   Port unable to lock         receiver         port down, open pixel-shots closed, events dropped       ``P_DOWN``, ``P_DOWN_SHOTS``
   Missing or late reference   sequencer        invalid shot, events dropped, left out of denominators   ``INVALID_SHOTS``
   Strobe with no shot         sequencer        strobe dropped                                           ``STRAY_STROBES``
   Event after retire          sequencer        event dropped                                            ``LATE_EVENTS``
   Orphan event                router           event discarded, pixel-shot discard counted              ``ORPHANS``, ``DISCARDS``
   Queue over threshold        router           whole pixel-shot discarded                               ``DISCARDS``
   Port FIFO full              router           overrun, event lost, pixel flagged                       ``P_OVERRUN``
   Time outside the window     bin mapping      event added to the out-of-window total                   ``OUT_OF_WINDOW``
   Bin saturation              accumulator      count held at 4,095, pixel flagged                       ``SATURATIONS``
   Zero denominator            pile-up          pixel flagged, no echoes, error record
   Error event lost            any source       event lost, counted in the trailer                       ``ERR_DROPPED``
   AXI error response          DMA              dump stopped for the row, interrupt                      ``DMA_ERRORS``
   Bad configuration           registers        commit refused, interrupt                                ``STATUS``, ``COMMIT_RULES``
   APB access error            registers        PSLVERR, transfer has no effect
   ==========================  ===============  =======================================================  =================================

Error records
-------------

Each unit that raises error events presents them with a source, a code and
the row parity of the pass or shot concerned. The source values come from
``err_src_e`` in the shared package and are listed below. The register
block raises no error events, because its errors are answered on the APB
port or in ``STATUS``.

.. table:: Error record sources

   =====  ===================  ==============================
   Value  Name                 Unit
   =====  ===================  ==============================
   1      ``ERR_SRC_RX``       event receiver
   2      ``ERR_SRC_SEQ``      shot sequencer
   3      ``ERR_SRC_ROUTER``   event router
   4      ``ERR_SRC_ACCUM``    histogram accumulator
   5      ``ERR_SRC_LANE``     pile-up and peak lanes
   6      ``ERR_SRC_RANGE``    range estimator
   7      ``ERR_SRC_OUT``      output formatter
   8      ``ERR_SRC_DMA``      histogram DMA
   =====  ===================  ==============================

The codes of each source are collected below from the sections of their
units, which also define the pixel, index and information fields. The
accumulator, range estimator and formatter sections give no codes, so those
sources are not listed.

.. table:: Error record codes

   ===================  ====  =================================================
   Source               Code  Condition
   ===================  ====  =================================================
   ``ERR_SRC_RX``       1     port went down
   ``ERR_SRC_RX``       2     port relocked
   ``ERR_SRC_SEQ``      1     invalid shot
   ``ERR_SRC_SEQ``      2     stray reference strobe
   ``ERR_SRC_ROUTER``   1     first overrun of a port in a pass
   ``ERR_SRC_LANE``     1     zero denominator of a pixel in a pass
   ``ERR_SRC_DMA``      2     SLVERR write response
   ``ERR_SRC_DMA``      3     DECERR write response
   ===================  ====  =================================================

Lost error events
-----------------

Every error event is either written to the error queue of its row parity or
counted as lost in the lost count of that parity. No other outcome exists.
A lost event adds one to the lost field of the trailer of the next packet of
its parity (bits 91:76, saturating at 65,535), one to ``ERR_DROPPED``
(saturating at 2^32 - 1) and raises ``ERR_OVERFLOW``. Section Output Stream
gives the cycle in which a loss counts and the packet it counts for.

Error events wait in the places listed below before they reach the queues.
Each place, what happens when it is full and where a loss shows are given
there.

.. table:: Places where error events wait

   ======================  ==========================  =====================================================  =====================
   Place                   Capacity                    When full                                              Loss shown in
   ======================  ==========================  =====================================================  =====================
   Receiver, per port      one place a parity          a change whose parity's place still waits is lost      trailer, ``ERR_DROPPED``
   Sequencer, invalid      one place a tag             an invalid shot whose tag still waits is lost          trailer, ``ERR_DROPPED``
   Sequencer, strays       15 a row parity             a stray strobe beyond 15 is lost                       trailer, ``ERR_DROPPED``
   Router, overruns        one place a port and half   cannot fill, see below                                 (none possible)
   Lanes                   one place a lane            cannot fill, see section Pile-up Correction            (none possible)
   DMA                     none, presented next cycle  cannot fill, one event a cycle at most                 (none possible)
   Error queue             16 a row parity             the event is lost                                      trailer, ``ERR_DROPPED``
   Formatter drain         the queue snapshot          events after the snapshot wait for the next packet     (nothing is dropped)
                                                       of the parity
   ======================  ==========================  =====================================================  =====================

The sequencer sends one event a cycle. Invalid shots and stray strobes take
turns whenever both wait, so neither kind waits behind a stream of the other.
A stray strobe can only arrive in a cycle in which no shot waits for its
reference, while a shot that turns invalid waits for its reference or has
just taken it, so the two kinds rarely meet. The unit test ``seq_errors``
drives settings outside the commit rules, with up to eight shots waiting and
early events on eight ports at once. It saw no loss, and no more than three
events of one parity between their arrival and their error event, counting
the two cycles of pipeline. The sequencer reports a loss to the formatter in
the cycle after it happens, which is the cycle in which the lost event would
have been presented.

The router raises at most one event for each port and half in a pass (the
first overrun) and sends one a cycle, lowest port first, so an event waits
no more than ``2 x NUM_PORTS`` cycles. The next event of the same port and
half needs the next pass of that half, so its place is always free.

A DMA error response that returns after the trailer of its row is reported in
the next packet of the same parity, and the information word of its record
gives the row number of the burst.

Reset
-----

``i_rst_n`` resets the whole block, as there is one clock domain. While it
is low no port accepts a transfer. ``o_pready``, ``o_tvalid``,
``o_awvalid``, ``o_wvalid``, ``o_bready`` and ``o_fire`` are low, and event
and strobe inputs are ignored. After reset every statistics counter and
interrupt status bit is zero, the registers hold their reset values, both
active configuration sets hold the default row set, and the block idles
until ``RUN_START`` is written. A reset in mid-run abandons the run, and
the row in progress sends no further stream beats.

``i_rst_n`` is also the reset of the AXI4 write and AXI4-Stream interfaces,
so the memory side and the stream sink must be reset with the block. Bursts,
responses and the packet in progress are abandoned.

Interrupts
----------

``o_irq`` is a level output, the OR of ``IRQ_STATUS`` AND ``IRQ_ENABLE``.
The sources are summarized below, and section Registers gives their timing.
The register block raises bits 2 to 4 itself, and the other bits follow
event pulses of the units.

.. table:: Interrupt sources

   ===  ======================  ================================================
   Bit  Name                    Cause
   ===  ======================  ================================================
   0    ``ROW_DONE``            a row closed
   1    ``RUN_DONE``            the run ended
   2    ``COMMIT_REFUSED``      a commit broke a rule
   3    ``COMMIT_DONE``         a commit was loaded at a row start
   4    ``PORT_DOWN``           an event port went down
   5    ``ERR_OVERFLOW``        an error event was lost
   6    ``DMA_ERROR``           the DMA received an error response
   7    ``OVERRUN``             a port FIFO overran
   ===  ======================  ================================================
