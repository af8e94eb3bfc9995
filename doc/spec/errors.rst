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
   Error queue full            formatter        record lost, counted in the trailer                      ``ERR_DROPPED``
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

Interrupts
----------

``o_irq`` is a level output, the OR of ``IRQ_STATUS`` AND ``IRQ_ENABLE``.
The sources are summarized below, and section Registers gives their timing.

.. table:: Interrupt sources

   ===  ======================  ================================================
   Bit  Name                    Cause
   ===  ======================  ================================================
   0    ``ROW_DONE``            a row closed
   1    ``RUN_DONE``            the run ended
   2    ``COMMIT_REFUSED``      a commit broke a rule
   3    ``COMMIT_DONE``         a commit was loaded at a row start
   4    ``PORT_DOWN``           an event port went down
   5    ``ERR_OVERFLOW``        an error record was lost to a full queue
   6    ``DMA_ERROR``           the DMA received an error response
   7    ``OVERRUN``             a port FIFO overran
   ===  ======================  ================================================
