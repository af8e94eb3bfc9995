Output Stream
=============

Packet
------

Every row is sent as one AXI4-Stream packet of 128-bit beats. The packet holds a
header beat, two beats for each pixel in pixel order, the row's error records
and a trailer beat with ``o_tlast`` high. Framing is fixed by position: beat 0
is the header, beats 1 to ``2 x NUM_PIXELS`` are the pixel records, and every
further beat before the trailer is an error record. A pixel whose data were
discarded, saturated or never arrived still gets its two beats. The stream
follows the AXI4-Stream handshake, so ``o_tdata`` and ``o_tlast`` hold while
``o_tvalid`` is high and ``i_tready`` is low.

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
   51:0        52     Reserved
   ==========  =====  ============================================

Pixel record
------------

A pixel record is two beats. Each beat holds two echo slots of 52 bits. Slots
are filled in window order, and a slot without an echo is zero. The small build
sends slots 2 and 3 as zero.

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

   ===  ==================  =====================================================
   Bit  Name                Set when
   ===  ==================  =====================================================
   7    ``no_denom``        the shot denominator of a pass is zero
   6    ``live_clamp``      a live count was clamped at one
   5    ``ambient_fallback`` too few coarse bins lay outside the candidates
   4    ``saturated``       a bin of the pixel saturated in either pass
   3    ``discarded``       a pixel-shot of the pixel was discarded in either pass
   2    ``overrun``         an event of the pixel was lost to a port overrun
   1    ``link_err``        an event of the pixel was lost to a link error, or its port was down
   0    ``truncated``       more echoes were found than the record holds
   ===  ==================  =====================================================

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

.. table:: Trailer beat

   ==========  =====  ============================================
   Bits        Width  Field
   ==========  =====  ============================================
   127:124     4      Beat type, 0xF
   123:108     16     Row number
   107:92      16     Error records sent in this packet
   91:76       16     Error records lost to a full queue
   75:0        76     Reserved
   ==========  =====  ============================================
