.. =============================================================================
.. verification.rst : top-level testbench, models and test plan
.. =============================================================================

=========================================
Montrose-LHP Top-Level Verification Plan
=========================================

.. sectnum::

Testbench
=========

The top-level testbench (``tb_top``) places ``mlh_top`` among behavioral
models of everything at its ports. It is written from the specification and
the port list of ``mlh_top`` only, and it runs in the simulator and in
Verilator. The build is chosen at compile time: ``MLH_SMALL`` selects 32
pixels, two ports and two echoes, and its absence the large build of 128
pixels, eight ports and four echoes. Each test is one define (``MLH_TEST_*``)
in the same testbench. The models are listed below.

.. table:: Testbench models

   =======================  ==========================  ==================================================
   Model                    Module or class             Behavior
   =======================  ==========================  ==================================================
   Laser and photodiode     ``mlh_tb_laser``            emission delay with gaussian jitter, strobe after
                                                        dither plus delay plus a photodiode latency,
                                                        dropped, late and stray strobes on request
   Sensor die               ``mlh_tb_sensor``,          Poisson ambient and laser photons, gaussian pulse,
                            ``mlh_tb_scene``            SPADs a pixel with non-paralyzable dead time,
                                                        calibration skew, TDC gate, 64-event bursts,
                                                        event link with the four error classes and PRBS15
   Link monitor             ``mlh_tb_link_monitor``     decodes the ports and checks the sensor contract
   APB4 master              ``mlh_tb_apb_master``       read, write and checked read tasks
   Stream sink              ``mlh_tb_stream_sink``      random and long stalls, handshake checks, packets
   AXI4 write slave         ``mlh_tb_axi_slave``        byte memory, random ready, SLVERR and DECERR by
                                                        burst, protocol checks
   Watchdog                 ``mlh_tb_watchdog``         ends a run with an error past its cycle limit
   =======================  ==========================  ==================================================

Photon draws use a xorshift generator of their own with a fixed seed, so a
scene gives the same events in every simulator and under every test seed. The
test seed changes only the initial state of the block and the stall patterns.

Sensor die
----------

For each shot the sensor draws, for every pixel, the ambient photons over the
TDC gate and the laser photons of every target of the pixel. A photon hits one
of the pixel's SPADs at random, and a SPAD that fired is dead for the dead
time. Each detection becomes one event with the raw stamp
``c + dither + ref + cal``, where ``c`` is the photon's corrected time. The gate
is the coarse range plus the dither mask, the reference limit and the largest
calibration offset, so no event is later than the retire time.

Events follow the sensor contract of the event path section. An event is sent
no earlier than its photon time plus the link latency and no earlier than the
cycle after its shot's strobe. Each port sends the events of its own 16 pixels
in the order they become ready, so the events of a pixel-shot stay in stamp
order and the first is flagged. The link monitor checks every rule on the
pins. A test that injects faults switches the contract check off.

The error classes are injected on the next event a port sends. The injected
faults and the receiver outcome they are meant to give are listed below.

.. table:: Injected link faults

   ===================  ========================================  =========================
   Fault                Effect on the port                        Receiver outcome
   ===================  ========================================  =========================
   ``INJ_SINGLE_HI``    one bit flipped in the upper half         single-bit, lower dropped
   ``INJ_SINGLE_LO``    one bit flipped in the lower half         single-bit
   ``INJ_MULTI``        three bits flipped in the upper half,     single-bit
                        two bits of a word in PRBS mode           PRBS multi-bit
   ``INJ_SLIP``         the upper half is never sent              segment slip
   ``INJ_DOWN``         bad parity on every cycle for a given     port down, relock after
                        number of cycles, events then due lost    good events
   ===================  ========================================  =========================

Transaction model
=================

The transaction model (``mlh_model_pkg``) is built in layers. The table below
gives the state of each layer.

.. table:: Model layers

   ===========================  ======================================================  ============
   Layer                        Content                                                 State
   ===========================  ======================================================  ============
   Register map                 addresses, row set words, commit rules, retire minimum  built
   Dither                       16-bit LFSR of the sequencer, checked on every fire     built
   Valid shots                  strobe timeout and reference limit of each shot         built
   Coarse binning               corrected time, window, bin, 12-bit saturation          built
   Fine binning                 window start and bin, exact against the fine dump       built
   Framing                      header, record positions, error records, trailer        built
   Denominators                 valid shots minus discards                              valid shots
                                                                                        only
   Pile-up, filter, candidates  Coates live count, matched filter, suppression          not built
   Zoom placement               window centring, clipping and overlap resolution        not built
   Range                        offset, walk, millimetres, intensity, confidence        not built
   ===========================  ======================================================  ============

Because the windows chosen by the zoom controller are not yet predicted, the
fine dump is checked by search: for every dumped window the testbench finds
the start at which the fine events of the pixel give exactly the dumped bins.
A window that matches no start is a mismatch. The found starts also feed the
floating-point model.

Admission discards depend on bank queue levels that the model does not track.
Tests that expect clean traffic use a queue threshold of 48, below which the
router section states no pixel-shot is refused, and check that the discard,
orphan and late counters stay at zero.

The scoreboard compares each packet field by field and prints every mismatch
with row, pixel, field, expected and seen value. Echo fields are checked only
for their format (echo count, empty slots zero, a range present) until the
range layer exists.

Floating-point model
====================

``dv/model/accuracy.py`` reads a file that the testbench writes under
``build/dv_dumps``. It holds the row settings, the coarse histograms and
fine windows that the transaction model binned, the scene, and the echoes and
ambient fields the block reported. It applies the Coates correction in
floating point, estimates the ambient from the coarse bins outside the fine
windows, and locates each echo by the ambient-subtracted centroid, or the
parabola vertex, around the filtered maximum of its window. It passes when
99% of the echoes lie within a quarter of a fine bin of the model and every
ambient field is within 10% (at least half a count) of the model. It exits 0
on a pass, 1 on a miss and 2 when nothing can be measured. With
``--measure`` a miss exits 0, so a measurement test fails only when it cannot
measure. It needs NumPy only.

Tests
=====

Every test prints ``TEST PASSED`` only when all its checks passed and has a
cycle watchdog. Top-level tests run with assertions on and from a random
initial state of ``mlh_top``. The common checks of every top-level row test
are the sensor contract on the pins, the stream and AXI handshakes, the
dither of every fire, every packet through the scoreboard, the coarse and fine
dumps of the latest row of each parity, the shot count, and on clean traffic
``BINNED + OUT_OF_WINDOW`` against the events received. The model self-tests
run without the block.

A fine window with few counts matches several starts. The search tries first
the starts that the zoom placement gives to a window centred on a coarse bin,
and then any start.

.. table:: Model self-tests

   ================  ================================================================  =========
   Test              Checks                                                            State
   ================  ================================================================  =========
   ``env_sensor``    loopback of every event through the link monitor, contract,       passes
                     ambient and signal counts of one pixel against the scene within
                     five standard deviations, fault classes counted once each
   ``env_stream``    loopback of 270 packets, stall share of 25% within 3%, long       passes
                     stalls, no protocol error on a legal source
   ``env_axi``       40 bursts with 8 outstanding, memory image, SLVERR and DECERR     passes
                     on chosen bursts leave memory unwritten
   ``env_apb``       300 random accesses with byte strobes and wait states, PSLVERR    passes
   ``env_model``     register words against the reset values, commit rules, dither     passes
                     LFSR, binning, saturation, scoreboard on a good and a corrupted
                     packet, floating-point model on exact and shifted echoes
   ================  ================================================================  =========

The top-level tests are listed below with the requirement or design review
row they cover. The tests that fail, or cannot yet measure, are marked known
in the list and given in the section on known failures.

.. table:: Top-level tests

   ==========================  ===============================================================  ===============
   Test                        Stimulus and checks                                              Covers
   ==========================  ===============================================================  ===============
   ``top_row_large``           one row, 128 bins of 1 ns, 16 shots, large build                 one row end to
                                                                                                end
   ``top_row_small``           the same in the small build                                      small build
   ``top_rows_overlap``        three rows back to back, coarse pass over the fine readout       row overlap
   ``top_stall``               two rows, stream stalled 25%, AXI ready 70%                      backpressure
   ``top_hits``                one event a step on one pixel every shot                         two hits on one
                                                                                                bin
   ``top_dither_edges``        targets at 2 steps and one bin before the window end             dither past
                                                                                                either end
   ``top_edge_bins``           echoes in the first and last coarse bin                          first and last
                                                                                                bin
   ``top_saturate``            64 events a shot in one 8 ns bin for 72 shots                    bin saturating
                                                                                                mid-pass
   ``top_shadow``              commit during the first row's coarse pass                        shadow update
                                                                                                mid-row
   ``top_all_overflow``        queue threshold 0, every record empty and flagged                every pixel
                                                                                                overflowed
   ``top_reset_mid``           reset during the coarse pass, ID read in the first cycle         reset in
                               after reset, then a full row                                     traffic
   ``top_apb_first``           ID, BUILD and a row register read from the first cycle           access after
                                                                                                reset
   ``top_dr01_retire``         246 bins of 8 ns, dither 255, reference 1,024, echoes and a      DR-1
                               burst in the last bins, then an over-long range refused
   ``top_dr02_halves``         three rows with heavy out-of-window traffic                      DR-2, partly
   ``top_dr03_suppression``    flat-topped return, eight returns with an 8-tap template         DR-3
   ``top_dr05_error_rows``     missing strobe in row 1's coarse pass during row 0's readout     DR-5
   ``top_dr06_shadow``         commit mid-row changing calibration, fine width, walk, template  DR-6
   ``top_dr07_port_down``      port 1 down for 300 cycles in the coarse pass                    DR-7
   ``top_dr08_dma_error``      SLVERR on the first burst, DECERR on burst 40, three rows        DR-8
   ``top_dr09_link_classes``   one fault of each class, then PRBS single and multi-bit words    DR-9
   ``top_dr10_coarse_dump``    the 512-bin measurement of 2 ns with the coarse dump on, zoom    DR-10
                               latency with a coarse dump and row latency with a fine dump
   ``top_dr12_spads16``        SPADS 16, weak echoes, through the floating-point model          DR-12
   ``top_dr13_intensity``      64-event burst every shot for 1,024 shots                        DR-13
   ``top_dr14_clamp``          echoes in the first fine bin with the largest walk entry         DR-14, clamp
                                                                                                only
   ``top_meas_*``              400 kHz, 8 events a pixel-shot on average, 64-event bursts,      throughput,
                               stream stalled 25%, at 512 bins of 1 and 2 ns and 246 bins       zoom, row,
                               of 8 ns, with 16 and 1,024 shots                                 accuracy,
                                                                                                DR-11
   ==========================  ===============================================================  ===============

Cover points
------------

Every pixel record of every top-level test is sampled into one covergroup
(``record_cg``), listed below. No coverage goal is checked yet.

.. table:: Record cover points

   ================  ====================================================
   Point             Bins
   ================  ====================================================
   ``cp_echoes``     echoes in the record, 0 to 4
   ``cp_edge``       edge bit of the first echo
   ``cp_clamped``    clamped bit of the first echo
   ``cp_no_denom``   to ``cp_truncated``, each pixel flag set and clear
   ================  ====================================================

Measurements
------------

Each measurement test prints ``MEASURE <name> <value> <unit> target <target>
<met|missed>``. A missed target does not fail the test, but a test that
cannot measure does. The figures are taken from the ports as follows.

.. table:: Measurements

   ===============  ==========================================================  ==========
   Figure           Taken as                                                    Target
   ===============  ==========================================================  ==========
   Zoom latency     last coarse ``o_fire`` to the first fine ``o_fire``, which  12 us
                    follows the fine pass start by one cycle, so the figure is
                    at most two cycles above the decision
   Row latency      last fine ``o_fire`` to the handshake of the trailer        15 us
   Throughput       orphans, discards, late events and port overruns, read      0 events
                    from the statistics after the row
   Accuracy         share of echoes within a quarter fine bin of the model      99%
   ===============  ==========================================================  ==========

Known failures
--------------

The listed tests below fail or cannot measure. Each stays in the list.

.. table:: Known failures

   ==========================  ==============================================================
   Test                        Reason
   ==========================  ==============================================================
   ``top_meas_b512_w1_s1024``  1,024 shots at 400 kHz need millions of cycles at this load,
                               so the run ends on the watchdog and nothing is measured
   ``top_meas_b246_w3_s1024``  as above
   ==========================  ==============================================================

The accuracy figure of ``top_meas_b512_w1_s16`` (97.7%) and
``top_meas_b246_w3_s16`` (98.3%) misses the 99% target. The floating-point
model approximates the dead-span seed of the fine pass and the candidate set
of the ambient estimate, so part of the gap may lie in the model.

Not yet built
-------------

The items below do not exist yet.

* Bit-exact prediction of pile-up correction, filtering, candidates, zoom
  windows and echo fields. Echo fields are checked for format only, and
  DR-4 has no test because it needs the fine live counts.
* A test of DR-2 with threshold discards, because the model does not predict
  which pixel-shots the router refuses.
* The plateau case of DR-14 in parabola mode.
* Cover points other than those of the pixel records. The planned points
  are the injected fault class by port half, the stall pattern, the bin width
  and count ends, a commit in each row phase, and an echo in each window
  position (first bin, last bin, inside).
* Verilator runs of the top level in the coverage flow. The register block
  assertion that stopped ``top_row_small`` in Verilator was rewritten with
  registered copies, and the top-level tests have not been run in Verilator
  since.
* The measurement tests at 1,024 shots end on the watchdog, so the targets
  are not yet measured at the upper end of the shot-count range.

Formal proofs
=============

``make formal`` runs every job in ``dv/formal`` with SymbiYosys. A job fails
on a failed, unknown or timed-out proof. Each property is also written as
concurrent SVA in the same checker, which runs in the simulator test named
below. The README of each job folder lists the properties, invariants and
restrictions. The jobs are listed below.

.. table:: Formal jobs

   ==========================  =====================================  ==========================  =======================
   Job                         Size                                   Method                      Simulator twin
   ==========================  =====================================  ==========================  =======================
   ``accum/accum.sby``         one bank, 8 words, 2-bit bins          k-induction, depth 4;       ``acc_count_sva``
                                                                      read-back bounded to 14
   ``router/router.sby``       whole router, 2 ports, 16 pixels,      k-induction, depth 2        ``rt_fv_sim``
                               2-entry port FIFOs, 4-entry bank
                               queues
   ``framing/framing.sby``     formatter at 2 and 4 pixels, framing   k-induction, depth 2        ``fr_two``, ``fr_four``
                               and error records
   ``framing/framing_prove``   formatter at 2 pixels with error       property directed           ``fr_two``
                               queues of 2 places, framing            reachability
   ``framing/framing_record``  formatter at 8 pixels, pixel records   bounded to 8                ``fr_tiny``
   ``framing/framing_rows``    formatter at 2 pixels, progress        bounded to 13               ``fr_two``
   ==========================  =====================================  ==========================  =======================

The router proof shows that a watched event, any one presented, leaves its
bank queue once and unchanged, or not at all when it was dropped, that no
later event of its port overtakes it in its bank, and that every event has
left or been dropped 13 quiet cycles after the last one. For a tracked
pixel-shot it shows that the pixel's discard count rises at the retire exactly
when one of its events was dropped or its port went down, and that a
pixel-shot counted as discarded delivered nothing unless its port went down.

The framing proof shows, for any number of rows and any backpressure, the
header, the pixel records in order, exactly the error records that the queue
of the row's parity held at the last pixel beat, and the trailer with its row
and count. Pixel record contents and the progress bound are bounded checks
only, and the bound of ``p_progress`` lies beyond the depth of its job.

Open questions
==============

The questions below go back to the designers. The testbench follows the
reading given in the last column.

.. table:: Open questions

   ===  ==============================================================  ======================================
   No.  Question                                                        Reading taken
   ===  ==============================================================  ======================================
   1    How does the sensor die learn the tag of a shot? The ports      the sensor counts ``o_fire`` from
        carry no tag toward it.                                         reset, tag is that count mod 8
   2    The budgets section gives the retire-time example as about      the sequencer formula is used
        2.05 us "or 4,600 cycles", but 2.05 us is 922 cycles at
        450 MHz, and its backlog term (432 cycles) differs from the
        sequencer formula (464 cycles).
   3    The ambient field is called counts a coarse bin. Is it the      the coarse ambient, in both passes
        coarse-pass value in every record, or scaled in the fine pass?
   4    Is a dump write of a bin whose ``bin_ok`` is low always         written as zero and compared as zero
        written, or may it be skipped?
   5    The register section gives ``BUILD`` as 0x00604280 in the       the value is built from the fields
        large build, but its own fields (8 ports in bits 11:8) give
        0x00604880.
   6    With an ambient estimate of zero the fine threshold is zero,    echoes of windows without counts are
        so a placed window with no counts reports an echo. Is that      left out of the accuracy figure
        intended?
   ===  ==============================================================  ======================================
