Ports
=====

All ports are synchronous to the rising edge of ``i_clk``. Inputs are sampled
at the edge and outputs change after it. While ``i_rst_n`` is low, no port
accepts a transfer: ``o_pready``, ``o_tvalid``, ``o_awvalid``, ``o_wvalid``,
``o_bready`` and ``o_fire`` are low, and event and strobe inputs are ignored.
The ports of ``mlh_top`` are listed below. ``P`` stands for ``NUM_PORTS``.

.. table:: Top-level ports

   ==================  ===  =========  ======  ==============================================
   Port                Dir  Width      Reset   Description
   ==================  ===  =========  ======  ==============================================
   ``i_clk``           in   1                  Clock
   ``i_rst_n``         in   1                  Synchronous reset, active low
   ``i_ev_valid``      in   P                  Event half valid, one bit a port
   ``i_ev_seg``        in   P                  Segment flag, 0 for bits 31:16, 1 for bits 15:0
   ``i_ev_data``       in   P x 16             Event half
   ``i_ev_parity``     in   P                  Even parity over the half and this bit
   ``i_ref_valid``     in   1                  Shot strobe from the reference photodiode
   ``i_ref_time``      in   15                 Emission delay from the dithered trigger, steps
   ``o_fire``          out  1          0       Laser fire request, one cycle
   ``o_fire_dither``   out  8          0       Trigger delay of this shot, steps, valid with ``o_fire``
   ``o_fire_row``      out  16         0       Row number of this shot, valid with ``o_fire``
   ``i_psel``          in   1                  APB4 select
   ``i_penable``       in   1                  APB4 enable
   ``i_pwrite``        in   1                  APB4 write
   ``i_paddr``         in   12                 APB4 byte address
   ``i_pwdata``        in   32                 APB4 write data
   ``i_pstrb``         in   4                  APB4 write strobes
   ``i_pprot``         in   3                  APB4 protection, ignored
   ``o_prdata``        out  32         0       APB4 read data
   ``o_pready``        out  1          0       APB4 ready
   ``o_pslverr``       out  1          0       APB4 error
   ``o_tvalid``        out  1          0       Stream valid
   ``i_tready``        in   1                  Stream ready
   ``o_tdata``         out  128        0       Stream data
   ``o_tlast``         out  1          0       Last beat of a row packet
   ``o_awid``          out  4          0       Write address ID
   ``o_awaddr``        out  32         0       Write address
   ``o_awlen``         out  8          0       Burst length minus one
   ``o_awsize``        out  3          0       Beat size, always 4 (16 bytes)
   ``o_awburst``       out  2          0       Burst type, always INCR
   ``o_awcache``       out  4          0       Cache attributes, always 0011
   ``o_awprot``        out  3          0       Protection, always 000
   ``o_awvalid``       out  1          0       Write address valid
   ``i_awready``       in   1                  Write address ready
   ``o_wdata``         out  128        0       Write data
   ``o_wstrb``         out  16         0       Write strobes
   ``o_wlast``         out  1          0       Last beat of a burst
   ``o_wvalid``        out  1          0       Write data valid
   ``i_wready``        in   1                  Write data ready
   ``i_bid``           in   4                  Write response ID
   ``i_bresp``         in   2                  Write response
   ``i_bvalid``        in   1                  Write response valid
   ``o_bready``        out  1          0       Write response ready
   ``o_irq``           out  1          0       Interrupt, level, active high
   ==================  ===  =========  ======  ==============================================
