Registers
=========

The register block is an APB4 slave on a 12-bit byte address space of 32-bit
registers. Configuration of the row pipeline is written to a shadow set and
reaches the datapath only through a commit, which is checked and then applied
at a row start. The global settings, the control pulses and the interrupt
registers take effect when written. Statistics counters are read through the
same port.

APB4 slave
----------

Every transfer has exactly one wait state. In the first cycle of the access
phase ``o_pready`` is low, and in the second it is high together with
``o_pslverr`` and, for a read, ``o_prdata``. Outside the completing cycle
``o_pready``, ``o_pslverr`` and ``o_prdata`` are zero. The setup phase of the
next transfer may follow the completing cycle directly.

A read returns the state of the register in the first access cycle. A write
changes its register at the clock edge that completes the transfer, so a read
in the next transfer sees the new value, and the outputs to the datapath
(``o_glb_cfg``, the control pulses) change in the cycle after completion.
Bytes whose ``i_pstrb`` bit is low are left unchanged, and a control or
write-one-to-clear bit acts only if its byte strobe is set. ``i_pstrb`` is
ignored on reads and ``i_pprot`` is ignored.

A transfer completes with ``o_pslverr`` high, and has no effect, in the cases
below.

.. table:: Transfers refused with PSLVERR

   ==============================================  ==========  ====================================
   Case                                            Direction   Note
   ==============================================  ==========  ====================================
   Address not in the register map                 both        read data are zero
   Address with bit 1 or bit 0 set                 both        even if the word address is mapped
   Register or table of access type RO             write       statistics included
   Row register, walk or calibration entry         write       while a commit is checking or pending
   ``CTRL`` with ``COMMIT`` set                    write       while a commit is checking or pending
   ``GLB_COINC``                                   write       hold below 464 or above
                                                               ``COINC_HOLD_MAX``
   ==============================================  ==========  ====================================

While ``i_rst_n`` is low, ``o_pready`` is low and no transfer is accepted. The block samples
``i_paddr``, ``i_pwrite``, ``i_pwdata`` and ``i_pstrb`` in every cycle
regardless of reset, so a transfer whose setup phase lies in the last reset
cycle and whose access phase starts in the first cycle after reset completes
normally. A transfer still presented when reset ends is served as
if its access phase started in the first cycle after reset. A reset asserted
during a transfer ends it without a response, and a write whose completing
edge falls in reset has no effect.

Register map
------------

The registers are listed below. Access types are RO (read-only, writes
refused), RW (read and write), W1P (write one to raise a one-cycle pulse,
reads return zero) and W1C (write one to clear). Bits not named in a
register read as zero and ignore writes.

.. table:: Register map

   =======  =====================  ======  ===========  ==============================================
   Address  Name                   Access  Reset        Content
   =======  =====================  ======  ===========  ==============================================
   0x000    ``ID``                 RO      0x4D4C4801   Block identifier and version
   0x004    ``BUILD``              RO      build        Build sizes
   0x008    ``CTRL``               W1P     0x00000000   Run start and stop, commit, statistics clear
   0x00C    ``STATUS``             RO      0x00000000   Run, commit, port-down and row status
   0x010    ``COMMIT_RULES``       RO      0x00000000   Rules that refused the last commit
   0x014    ``COMMIT_ROW``         RO      0x00000000   Row that took the last commit
   0x018    ``IRQ_STATUS``         W1C     0x00000000   Interrupt status
   0x01C    ``IRQ_ENABLE``         RW      0x00000000   Interrupt enable
   0x020    ``GLB_LINK``           RW      0x00200800   Link settings
   0x024    ``GLB_ROWS``           RW      0x00000000   Rows to run
   0x028    ``GLB_DMA_BASE``       RW      0x00000000   Histogram dump base address
   0x02C    ``GLB_COINC``          RW      0x000001D8   Coincidence hold
   0x040    ``ROW_COARSE``         RW      0x00401100   Coarse pass
   0x044    ``ROW_FINE``           RW      see below    Fine pass
   0x048    ``ROW_TIMING``         RW      0x04000708   Shot period and retire time
   0x04C    ``ROW_REF``            RW      0x04000040   Reference timeout and limit
   0x050    ``ROW_SHOT``           RW      0x000030FF   Dither and queue threshold
   0x054    ``ROW_PILEUP``         RW      0x00000000   Pile-up correction
   0x058    ``ROW_AMBIENT``        RW      0x00010020   Ambient estimate, minimum signal
   0x05C    ``ROW_PEAK``           RW      0x04000003   Peak detection and interpolation
   0x060    ``ROW_TAPS_LO``        RW      0x00010201   Template taps 0 to 3
   0x064    ``ROW_TAPS_HI``        RW      0x00000000   Template taps 4 to 7
   0x068    ``ROW_DUMP``           RW      0x00000000   Histogram dump enables
   0x06C    ``ROW_COINC``          RW      0x00001010   Coincidence filter and totals beat
   0x070    ``ROW_GHOST``          RW      0x40040210   Ghost rejection
   0x400    ``WALK[0..63]``        RW      0x00000000   Walk table, one entry a word
   0x600    ``STATS[0..95]``       RO      0x00000000   Statistics counters, one a word
   0x800    ``CAL[0..N-1]``        RW      0x00000000   Calibration offsets, N is ``NUM_PIXELS``
   =======  =====================  ======  ===========  ==============================================

Entry ``i`` of a table is at its base plus ``4 x i``. All other addresses are
unmapped, including 0x030 to 0x03F, 0x074 to 0x3FF, 0x500 to 0x5FF, 0x780 to
0x7FF, the calibration words from ``0x800 + 4 x NUM_PIXELS`` up and
everything from 0xA00. The reset value of ``ROW_FINE`` is 0x00404120 in the
large build and 0x00402120 in the small one, because ``num_windows`` resets
to ``NUM_ECHOES``.

Control and status
------------------

``ID`` reads 0x4D4C4801. ``BUILD`` describes the build as shown below. It
reads 0x00604880 in the large build and 0x00602220 in the small one.

.. table:: BUILD fields

   =====  ==========  ========================
   Bits   Field       Value
   =====  ==========  ========================
   7:0    pixels      ``NUM_PIXELS``
   11:8   ports       ``NUM_PORTS``
   14:12  echoes      ``NUM_ECHOES``
   23:16  stats       96, the statistics slots
   =====  ==========  ========================

``CTRL`` raises one-cycle pulses in the cycle after the write completes. Any
combination of bits can be written at once, and every bit written as one
acts. The outcome of ``RUN_START`` and ``RUN_STOP`` together is given in
section Shot Sequencer, Run control.

.. table:: CTRL fields

   ===  ===============  ===============================================================
   Bit  Field            Action of a one
   ===  ===============  ===============================================================
   0    ``RUN_START``    pulse ``o_run_start``
   1    ``RUN_STOP``     pulse ``o_run_stop``
   2    ``COMMIT``       start the commit check of the shadow set
   3    ``STATS_CLEAR``  pulse ``o_stats_clear``, every statistics counter returns to zero
   4    ``INTERLEAVE``   with ``RUN_START`` in the same write, the run that starts is interleaved
                         (``o_run_interleave`` high with ``o_run_start``); alone, no action
   ===  ===============  ===============================================================

``STATUS`` is laid out as shown below.

.. table:: STATUS fields

   =====  ===================  ====================================================================
   Bits   Field                Meaning
   =====  ===================  ====================================================================
   0      ``RUN_BUSY``         ``i_run_busy``, a run is in progress
   1      ``COMMIT_CHECKING``  a commit request is being checked
   2      ``COMMIT_PENDING``   a checked commit waits for the next row start
   3      ``COMMIT_REFUSED``   the last commit request was refused, see ``COMMIT_RULES``
   4      ``RUN_INTERLEAVED``  ``i_run_interleaved``, the latest run started since reset is interleaved
   15:8   ``PORT_DOWN``        ``i_port_down``, one bit a port, upper bits zero in the small build
   31:16  ``ROW_NUMBER``       ``i_row_number`` at the latest row start
   =====  ===================  ====================================================================

``COMMIT_RULES`` holds one bit for every rule that the last refused commit
broke (section Commit checks). It and ``COMMIT_REFUSED`` are cleared when
the next commit request is accepted. ``COMMIT_ROW`` bits 15:0 hold
``i_row_number`` of the row start that loaded the last commit.

Global settings
---------------

The global settings drive ``o_glb_cfg`` directly and take effect in the
cycle after the write. Their meaning is given in the sections of the units
that use them.

.. table:: Global setting fields

   ================  =====  ===================  =====  ==============================
   Register          Bits   Field                Reset  Note
   ================  =====  ===================  =====  ==============================
   ``GLB_LINK``      0      ``prbs_mode``        0
   ``GLB_LINK``      15:8   ``link_err_limit``   8
   ``GLB_LINK``      23:16  ``link_recover``     32
   ``GLB_ROWS``      15:0   ``row_count``        0      0 runs until stopped
   ``GLB_DMA_BASE``  31:4   ``dma_base``         0      bits 31:4 of the byte address
   ``GLB_COINC``     9:0    ``coinc_hold``       472    cycles, taken at run start
   ================  =====  ===================  =====  ==============================

Bits 3:0 of ``dma_base`` are always zero. The DMA takes bits 7:0 of the
base as zero, so the base must be a multiple of 256 bytes.

``coinc_hold`` is the one global setting that does not act when written. The
value on ``o_glb_cfg.coinc_hold`` is taken from the register at the clock edge
at which ``o_run_start`` is high and ``i_run_busy`` is low, which is the edge
at which the shot sequencer begins a run, and it holds until the next such
edge. It therefore changes in the first cycle of the run. A start that the
sequencer ignores because a run is in progress leaves it unchanged. After
reset both hold 472.

A write of ``GLB_COINC`` is refused with PSLVERR, and leaves the register
unchanged, when the hold it would leave is below 464 or above
``COINC_HOLD_MAX``. The hold it would leave is the written value in the
bytes whose strobe is set and the present value in the others. The register
therefore always holds a hold in that range, and so does every run, whatever
the order of writes, commits and run starts. A build whose ``COINC_HOLD_MAX``
is below the reset hold of 472 is refused at elaboration.

Row set
-------

The row registers hold every field of ``row_cfg_t``. The fields and their
reset values are listed below. Bin widths are coded as shifts: a coarse bin
is ``16 << coarse_width`` TDC steps and a fine bin is ``1 << fine_width``
steps. The defaults give 256 coarse bins of 2 ns, two to four fine windows of
32 bins of 125 ps, 64 shots in each pass and a shot period of 4 us at
450 MHz. The default retire time of 1,024 cycles meets the minimum given
in section Shot Sequencer for the default row at 450 MHz with a link latency
of up to 291 cycles, and the default queue threshold of 48 is the lowest at
which the event router refuses no pixel-shot inside the sensor contract.

.. table:: Row register fields

   ===============  ======  =====================  =======  ==================================
   Register         Bits    Field                  Reset    Unit
   ===============  ======  =====================  =======  ==================================
   ``ROW_COARSE``   9:0     ``coarse_bins``        256      bins
   ``ROW_COARSE``   13:12   ``coarse_width``       1        code, 0 to 3 for 1 to 8 ns
   ``ROW_COARSE``   26:16   ``coarse_shots``       64       shots
   ``ROW_FINE``     6:0     ``fine_bins``          32       bins a window
   ``ROW_FINE``     9:8     ``fine_width``         1        code, 0 to 3 for 62.5 to 500 ps
   ``ROW_FINE``     14:12   ``num_windows``        E        windows a pixel, E is ``NUM_ECHOES``
   ``ROW_FINE``     26:16   ``fine_shots``         64       shots
   ``ROW_TIMING``   15:0    ``shot_period``        1800     cycles
   ``ROW_TIMING``   31:16   ``retire_time``        1024     cycles
   ``ROW_REF``      15:0    ``ref_timeout``        64       cycles
   ``ROW_REF``      30:16   ``ref_limit``          1024     TDC steps
   ``ROW_SHOT``     7:0     ``dither_mask``        255      TDC steps
   ``ROW_SHOT``     13:8    ``queue_threshold``    48       queue entries
   ``ROW_PILEUP``   2:0     ``coarse_spads_log2``  0        SPADS is ``1 << value``
   ``ROW_PILEUP``   6:4     ``fine_spads_log2``    0        SPADS is ``1 << value``
   ``ROW_PILEUP``   14:8    ``fine_dead_span``     0        fine bins, 0 is the whole window
   ``ROW_PILEUP``   25:16   ``coarse_dead_span``   0        coarse bins, 0 is the whole window
   ``ROW_AMBIENT``  9:0     ``ambient_min_bins``   32       coarse bins
   ``ROW_AMBIENT``  31:16   ``min_signal``         1        corrected counts an echo
   ``ROW_PEAK``     3:0     ``num_taps``           3        taps
   ``ROW_PEAK``     8       ``interp_parabola``    0        1 for parabola, 0 for centroid
   ``ROW_PEAK``     31:16   ``k_thresh``           1024     UQ8.8, 4.0
   ``ROW_TAPS_LO``  7:0     ``taps[0]``            1        unsigned
   ``ROW_TAPS_LO``  15:8    ``taps[1]``            2        unsigned
   ``ROW_TAPS_LO``  23:16   ``taps[2]``            1        unsigned
   ``ROW_TAPS_LO``  31:24   ``taps[3]``            0        unsigned
   ``ROW_TAPS_HI``  7:0     ``taps[4]``            0        unsigned
   ``ROW_TAPS_HI``  15:8    ``taps[5]``            0        unsigned
   ``ROW_TAPS_HI``  23:16   ``taps[6]``            0        unsigned
   ``ROW_TAPS_HI``  31:24   ``taps[7]``            0        unsigned
   ``ROW_DUMP``     0       ``dump_coarse``        0        dump coarse histograms
   ``ROW_DUMP``     1       ``dump_fine``          0        dump fine histograms
   ``ROW_COINC``    0       ``coinc_en``           0        filter the row
   ``ROW_COINC``    5:4     ``coinc_min``          1        neighbors with a partner
   ``ROW_COINC``    15:8    ``coinc_window``       16       TDC steps
   ``ROW_COINC``    16      ``totals_beat``        0        third pixel record beat
   ``ROW_GHOST``    0       ``ghost_en``           0        reject ghosts in the row
   ``ROW_GHOST``    6:4     ``ghost_tol``          1        coarse bins, ``B``
   ``ROW_GHOST``    11:8    ``ghost_span``         2        pixels, ``D``
   ``ROW_GHOST``    19:12   ``ghost_ratio``        64       1/256 of the source, ``q``
   ``ROW_GHOST``    31:20   ``ghost_thresh``       1024     UQ4.8 photons per SPAD and shot, ``T``
   ===============  ======  =====================  =======  ==================================

Tables
------

The walk table has 64 entries of a signed 16-bit correction in units of
1/16 TDC step, at ``0x400 + 4 x i`` for entry ``i``, indexed as section Range
Estimator gives. The calibration table has ``NUM_PIXELS`` entries of a signed
12-bit offset in TDC steps, at ``0x800 + 4 x p`` for pixel ``p``. An entry is written from bits
15:0 or 11:0 of the data, under the byte strobes of those bits, and the
upper bits are ignored. A read returns the entry sign-extended to 32 bits.
Every entry resets to zero. Reads of a row register or a table entry always
return the shadow value.

Shadow and active sets
----------------------

APB writes go to the shadow set, which is the row registers, the walk table
and the calibration table. The datapath sees two active sets, one for each
row parity, on ``o_row_cfg[parity]``, ``o_walk[parity]`` and
``o_cal[parity]``. Both active sets hold the reset values after reset.

At a clock edge where ``i_row_start`` is high, the active set of parity
``i_row_parity`` is loaded, and it changes in the next cycle:

* If a commit is pending, the whole shadow set is copied into it. The
  pending state ends, ``COMMIT_ROW`` takes ``i_row_number`` and the
  ``COMMIT_DONE`` interrupt status bit is set.
* Otherwise the active set loaded at the latest row start is copied into
  it. Within a run this is the set of the other parity. Every run starts at
  row 0, so row 0 of a run takes the set of the previous run's last row,
  whatever its parity.

An active set changes at no other time. A row therefore keeps its own set
from its start to its trailer while the shadow set is rewritten, and one
commit applies to the row that takes it and to every later row. For example,
after a commit taken at the start of row 4 (parity 0), row 5 copies set 0
into set 1, and rows 4, 5, 6 and on all use the new values. If row 4 is the
last row of its run, row 0 of the next run copies set 0 into itself and
uses the new values too.

Commit
------

A commit runs through three states, shown in ``STATUS``: idle, checking and
pending. Writing ``CTRL`` with ``COMMIT`` set in the idle state starts the
check in the cycle after the write completes, and clears ``COMMIT_REFUSED``
and ``COMMIT_RULES``. The check takes ``NUM_PIXELS + 4`` cycles. If every rule
holds, the commit becomes pending in the next cycle. If any rule fails, the
state returns to idle, ``COMMIT_REFUSED`` is set, ``COMMIT_RULES`` shows every
failed rule, and the ``COMMIT_REFUSED`` interrupt status bit is set. A refused
commit leaves the shadow set and both active sets unchanged.

While a commit is checking or pending, writes to the shadow set and writes of
``CTRL`` with ``COMMIT`` set are refused with PSLVERR, so the set that is
copied is exactly the set that was checked. Reads, the global settings, the
interrupt registers and ``CTRL`` writes without ``COMMIT`` are served as
usual. A row start while the check runs, including its last cycle, loads
its set as without a commit. The first row start that can
take the commit is the one in the first cycle in which ``STATUS`` shows it
pending. A pending commit cannot be withdrawn.

A commit does not depend on the run. Requested while the run is idle, it
stays pending and is taken at the next row start, which is the first row of
the next run.

Commit checks
-------------

A commit is refused when any condition below holds. The range sum is
``(coarse_bins << (4 + coarse_width)) + dither_mask + ref_limit + C``,
where ``C`` is the largest calibration offset of the shadow table if it is
positive and zero otherwise. ``E`` is ``NUM_ECHOES``.

.. table:: Commit rules

   ===  =================  ====================================================  =================================================
   Bit  Rule               Refused when                                          Reason
   ===  =================  ====================================================  =================================================
   0    ``COARSE_BINS``    ``coarse_bins`` < 128 or > 512                        histogram size
   1    ``FINE_BINS``      ``fine_bins`` < 16 or > 64                            window size
   2    ``COARSE_SHOTS``   ``coarse_shots`` < 16 or > 1024                       shot count
   3    ``FINE_SHOTS``     ``fine_shots`` < 16 or > 1024                         shot count
   4    ``WINDOWS``        ``num_windows`` < 1 or > E                            windows a pixel record holds
   5    ``TAPS``           ``num_taps`` < 1 or > 8                               template length
   6    ``SPADS``          either ``spads_log2`` field > 4                       SPADS is 1 to 16
   7    ``RANGE``          range sum > 32,768                                    last coarse bin reachable by every shot
   8    ``REF_TIMEOUT``    ``ref_timeout`` >= ``shot_period``                    at most one shot waits for its reference
   9    ``RETIRE``         ``retire_time`` <= ``ref_timeout``                    a shot's reference is decided before it retires
   10   ``FINE_SPAN``      ``fine_bins << fine_width`` < ``16 << coarse_width``  a fine window covers at least one coarse bin
   11   ``DEAD_SPAN``      ``coarse_dead_span`` > 128                            the lanes sum a dead span of at most 128 bins
   12   ``MIN_SIGNAL``     ``min_signal`` = 0                                    an empty window must not give an echo
   13   ``COINC``          ``coinc_en`` set and ``coinc_min`` is 0 or 3, or a    section Coincidence Filter
                           dead span is 0
   14   ``GHOST``          ``ghost_en`` set and ``ghost_span`` is 0 or above 8   section Ghost Rejection
   ===  =================  ====================================================  =================================================

With no dither, reference limit or calibration, 512 coarse bins are legal at
1, 2 and 4 ns and 256 bins at 8 ns. With the reset values of the other
fields (dither 255, reference limit 1,024), 512 bins are legal at 1 and 2 ns
and up to 246 bins at 8 ns. The ``FINE_SPAN`` rule refuses, for example,
64 fine bins of 62.5 ps (4 ns) with 8 ns coarse bins, which would let an
echo that the coarse pass placed in one bin fall outside its fine window.

The lower limit of the retire time, which depends on the clock frequency, is
given by the shot sequencer and is not checked at commit. The fine dead
span, the ambient minimum and the queue threshold take any value.

Interrupts
----------

``o_irq`` is high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set,
and follows both registers in the same cycle. A status bit is set at the
clock edge after its event and stays set until software writes a one to it.
If an event and a clearing write meet at one edge, the bit stays set.
Enabling a bit that is already set raises ``o_irq``, and clearing an enable
masks it without clearing the status.

.. table:: Interrupt status bits

   ===  ======================  =====================================================
   Bit  Name                    Set by
   ===  ======================  =====================================================
   0    ``ROW_DONE``            ``i_irq_event.row_done``, from the shot sequencer
   1    ``RUN_DONE``            ``i_irq_event.run_done``, from the shot sequencer
   2    ``COMMIT_REFUSED``      a refused commit
   3    ``COMMIT_DONE``         a row start that loaded a pending commit
   4    ``PORT_DOWN``           a rising edge of any bit of ``i_port_down``
   5    ``ERR_OVERFLOW``        ``i_irq_event.err_overflow``, from the output formatter
   6    ``DMA_ERROR``           ``i_irq_event.dma_error``, from the histogram DMA
   7    ``OVERRUN``             ``i_irq_event.overrun``, from the event router
   ===  ======================  =====================================================

Bits 2 to 4 have no event input. The register block sets them from its own
commit state and from ``i_port_down``. The port-down edge is taken against
the value of the previous cycle, which is zero after reset, so a port that is
down in the first cycle after reset sets ``PORT_DOWN``.

Statistics
----------

Statistic slot ``s`` is read at ``0x600 + 4 x s``. Each slot is a 32-bit
saturating counter in the unit that sees the event, and a read returns its
value in the first access cycle of the transfer. Writing ``STATS_CLEAR``
clears every counter. The slots are listed below. Slot ``8 x p + k`` belongs
to port ``p``. The slots of ports that the build lacks and slots 81 to 95
have no counter. The register block reads them as zero, and like every slot
they refuse writes. The counters reach the register block as
``i_port_stats`` (``port_stats_t``, one a port) and ``i_stats``
(``block_stats_t``) of the shared package.

.. table:: Statistics slots

   ==========  =========================  =======================================
   Slot        Name                       Counts
   ==========  =========================  =======================================
   8p + 0      ``P_SINGLE``               single-bit parity errors of port p
   8p + 1      ``P_MULTI``                multi-bit errors of port p (PRBS mode)
   8p + 2      ``P_SLIP``                 segment slips of port p
   8p + 3      ``P_DOWN``                 port-down events of port p
   8p + 4      ``P_PRBS_SINGLE``          PRBS single-bit mismatches of port p
   8p + 5      ``P_PRBS_MULTI``           PRBS multi-bit mismatches of port p
   8p + 6      ``P_OVERRUN``              events lost to overrun of port p
   8p + 7      ``P_DOWN_SHOTS``           valid shots overlapping a down interval of port p
   64          ``SHOTS``                  shots fired
   65          ``INVALID_SHOTS``          invalid shots
   66          ``STRAY_STROBES``          strobes with no shot waiting
   67          ``LATE_EVENTS``            events after their shot retired
   68          ``ORPHANS``                orphan events
   69          ``DISCARDS``               discarded pixel-shots
   70          ``OUT_OF_WINDOW``          events outside the window
   71          ``SATURATIONS``            bin saturations
   72          ``BINNED``                 events binned
   73          ``ROWS``                   rows closed
   74          ``ERR_DROPPED``            error events lost, at a full queue or before it
   75          ``DMA_ERRORS``             DMA error responses
   76          ``INVALID_EVENTS``         events of invalid shots
   77          ``ECHOES``                 echoes reported
   78          ``PASS_WAIT``              cycles of laser idle beyond one shot period at the pass
                                          boundaries of interleaved runs (section Shot Sequencer)
   79          ``COINC_REJECTS``          coincidence rejects (section Coincidence Filter)
   80          ``GHOSTS``                 ghost candidates rejected (section Ghost Rejection)
   ==========  =========================  =======================================

The exact event that each counter counts is given in the section of the unit
that holds it.

Reset
-----

A reset returns every register to the reset value in the register map, both
active sets and the shadow set to the default row set, every table entry to
zero and the commit to idle. No pulse is raised and ``o_irq`` is low.
