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
pixels, eight ports and four echoes. The test is chosen at run time, so every
test of one build runs on the same compiled testbench. The plusarg
``+test=NAME`` selects the test, and the measurement settings (``+meas_*``)
and the random row seed (``+rand_seed``) are plusargs too. The plusarg
``+interleave`` sets ``interleave_mode``, and every run start then writes
``CTRL`` with ``INTERLEAVE`` beside ``RUN_START``. A missing or
unknown test name ends the run with a fatal error. The models are listed
below.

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
   Pin log                  ``mlh_tb_pin_log``          records every event half, strobe, fire with
                                                        its dither and row, and completed APB transfer
                                                        after the last reset
   Overrun monitor          ``mlh_tb_overrun_monitor``  bound into the router, records every port
                                                        overrun pulse with its port, half and the cycle
                                                        of the lost event, and every rise of a per-half
                                                        overrun flag
   Admission monitor        ``mlh_tb_admit_monitor``    records every event at the router's admission
                                                        stages with the level of its bank queue, the
                                                        threshold and its outcome, and checks the
                                                        levels against the bank queue heads
   Fire monitor             ``mlh_tb_fire_monitor``     records every ``o_fire`` with ``o_fire_row``,
                                                        finds the pass boundaries and checks the fire
                                                        interval across each and the ``PASS_WAIT``
                                                        statistic, from the pins only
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

Each shot takes its scene from ``o_fire_row``, which the laser model passes
on with the shot. A row with a scene of its own in ``row_scene`` uses it,
and every other row uses the common scene, so tests that set no row scene
run as before. A scene also sets the gain of the time-over-threshold
(``tot_gain``, 12 by default), so two rows can have different ToT
distributions. An event that the block bins in the wrong row therefore
changes that row's records.

A port sends the events of a shot in the order they become ready unless a
test gives it a pixel order (``order_pixels``, ``send_first``,
``send_last``). The port then sends a shot's events by pixel rank, each no
earlier than it is ready, so a boundary pixel can be sent first or last of
its port and its partners on the adjacent port arrive up to a whole port
backlog apart. The scene can place one target over a span of pixels
(``add_span``), flat for a wall or with a slope for an extended target.

The sensor can also withhold the ``first`` flag of one pixel's pixel-shots
from a given shot on (``strip_pixel``), so that the router discards them as
orphans. The error classes are injected on the next event a port sends. The injected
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

The transaction model (``mlh_model_pkg``) predicts every output of the block
from what crossed its input pins: the event halves, the reference strobes, the
fire requests with their dither, and the APB transfers. It runs once a test
has ended, over the records of ``mlh_tb_pin_log``, and the records start again
at every reset, so a test that resets in mid-traffic is predicted from the
reset on. The lane fields come from the lane model (``mlh_lane_model_pkg``),
which the transaction model calls for every pixel of every row. The layers
are listed below in the order in which they run.

.. table:: Model layers

   ======================  ==================================================================
   Layer                   Content
   ======================  ==================================================================
   Register block          shadow set with byte strobes, PSLVERR of every transfer (also a
                           ``GLB_COINC`` write that would leave the hold outside 464 to
                           ``COINC_HOLD_MAX``), commit check, pending commit taken at a row
                           start, the two active sets,
                           ``COMMIT_ROW``, ``COMMIT_RULES``, global settings by cycle
   Rows and shots          rows from the fires and the active set of each row, tags, retire
                           and timeout cycles, the LFSR dither of every fire
   Receivers               segment states, parity, slips, other-port events, lock and
                           relock, PRBS15 checker, link-error pulses, port counters
   Shot table              strobes matched to waiting shots, stray strobes, invalid shots by
                           timeout, early event or reference limit, with their reason
   Time correction         late, invalid and forwarded events, corrected time
   Admission               pixel-shot states, orphans, refusals from the decisions seen by
                           the admission monitor (at threshold 0 only, where no monitor is
                           attached), port-down marking, discards at retire, down shots,
                           link flags, denominators, port overruns from the overrun monitor
                           with their statistics, flags, error records and interrupt
   Coincidence marker      events of filtered rows with a usable tag, partners by tag, pixel,
                           window and the pin cycles of the lower halves, coincidence by
                           ``coinc_min``, reject totals, ``COINC_REJECTS``, boundary pixels
                           of a down port, link flags of the neighbors of a link error
   Bin mapping             calibration, coarse bins, fine windows from the lane model's zoom
                           placement, out-of-window totals, 12-bit saturation, ToT sums
   Lanes                   the lane model: pile-up, filter, candidates, ambient, threshold,
                           zoom windows, seeds, echo fields, ambient field and lane flags
   Records                 header, every beat of every pixel record with the totals beat,
                           error records with their packet, trailer counts
   Statistics, interrupts  all 96 slots, ``IRQ_STATUS``, ``STATUS`` after the run
   Dump                    every burst of every dumped pass in readout order, address,
                           length, ID and every 16-bit bin
   ======================  ==================================================================

Some decisions depend on the cycle in which a signal inside the block
changes, which the pins show only up to a pipeline offset. The model uses the
offsets of the specification where it gives them (two cycles from the lower
half to the lookup and two more to the router) and nominal ones otherwise:
three cycles from the half that changes a port's lock state to the router's
marking, and three cycles from a row start to its first fire. It prints a
note for every shot span, commit or error record whose outcome lies within
four cycles of such an edge. No test in the list has printed one.

Which pixel-shots are refused depends on bank queue levels, which the
specification leaves to timing. The admission tests (``top_admit_*``)
therefore attach the admission monitor, which taps the ports of every
admission stage (``mlh_admit``) inside the router. For each event presented
it records the port, pixel, tag, first flag, the threshold of the event's
row parity, the level of the target bank queue in that cycle, and whether
the port's in-flight decrement bits pulsed in the next cycle (dropped, or
lost to overrun). The model matches each event that it sends to the router
with the record of that port at its nominal cycle, or within four cycles of
it. For the first event of an idle pixel-shot it takes the decision seen and
checks it against the rule of the router section: refused exactly when the
level is at or above the ``queue_threshold`` of the row's active set, and
that threshold equals the one the stage was given. Every other event is
checked as delivered or dropped from the model's own pixel-shot state. The
rest of the prediction follows from the decisions, so the dump of each pass
is compared with the histograms of the admitted pixel-shots only, and the
denominators, records, statistics, error records and trailers with their
discards.

The monitor also checks the levels it uses against what the router shows at
its ports. In every cycle each bank's level is the same at every port, is
zero exactly when ``o_bq_valid`` of that bank is low, and from one cycle to
the next falls by at most the head taken and rises by at most
``NUM_PORTS``. Over a test the rises of each bank, the events delivered to it
and the heads taken from it must be equal. Without the monitor, as in every
other top-level test, the model refuses every pixel-shot at threshold 0 and
admits every one at other thresholds, which holds for thresholds of 48 and
above inside the sensor contract.
The admission tests exceed the load that the router's queue sizing covers
on purpose, with strong returns on the pixels of one bank from every port,
and keep each bank queue short of full through their thresholds and return
strengths, so they see no overrun.

Port overrun depends on the bank queue levels too, so the model does not
predict which events are lost. It takes them from the overrun monitor, which
gives the port and the cycle in which the lost event was presented to the
router, and matches each one to the event of that port that the model has
at the router in that cycle (the lower half plus four cycles). The model
then predicts every consequence from the specification: the event is missing
from its histogram and from the dump, the pixel-shot stays open and its
denominator is kept, and the port's overrun statistic, the pixel's overrun
flag in the half of the event, the first-overrun error record of each port
and half, and the interrupt follow. A monitor record that matches no event
admitted by the model, or whose half is not that of the event's shot, is a
mismatch. The pixel record shows the overrun flags of both halves combined,
so the rises of the router's per-half flags are compared too: each must
name a pixel that lost an event in that pass, and each such pixel must have
one. With no overrun seen, as in every test inside the sensor contract,
the overrun statistics, flags and interrupt are compared against zero.
``top_cover_port_bursts`` runs the 1 MHz worst load with a burst in every
shot on every port in turn and checks that nothing is lost, and
``top_port_overrun`` sends a load beyond the contract that overruns every
port in both halves.

Interleaved runs
----------------

The model reads the run mode, the row count and the first stop from the
``CTRL`` and ``GLB_ROWS`` writes seen on the APB pins. Each fire belongs to
the row that ``o_fire_row`` names, and a row counts ``coarse_shots`` fires
for its coarse pass and then ``fine_shots`` for its fine pass. Runs of fires
of one row and pass form the passes of the run, in fire order. In an
interleaved run the first pass takes half 0 and every later pass the other
half, and without interleaving coarse passes take half 0 and fine passes
half 1. Everything the model keeps per pass (histograms, discards, flags,
denominators, ToT sums, the coarse record that seeds the fine pass) is
kept per row, which is what the state per half and per parity of the
specification gives when it works.

The order of the passes is predicted from the rules of the section Shot
Sequencer, Interleaved runs: pairs C(r), C(r+1), F(r), F(r+1), a lone row
at an odd count or after a stop, and a row whose active set enables the
coarse dump run alone after every earlier pass. A row is started when a
row is left by the row count and no stop was taken before its row start.
An interleaved row start comes two cycles after the last fire of the pass
before it, or later if a row of its parity is still open, and a row that
follows a lone coarse-dump row, or any row without interleaving, waits for
the fine pass end before it. The predicted order, the shot count of every
pass, the shot period between fires (across the whole run when
interleaved) and the rule that no tag fires again while live are all
checked against the fires seen.

Faults that carry no tag take the live tags of the shot table as the model
has them. A tag is live from its fire for the ``retire_time`` of its pass,
and one cycle past the tag fired before it where that one retires later,
because tags retire in fire order. A receiver link pulse flags its pixel
in the pass of every half with a live tag, and a port-down or relock event
is raised once for each parity with a live tag, parity 0 first. With no tag live, and for a stray strobe, the
latest pass start decides. ``PASS_WAIT`` is the sum, over the first fire of
every pass but the run's first, of the interval from the fire before it
less the pass's shot period, where positive.

The pins do not show when a pass or an interleaved row starts. In an
interleaved run the model takes each pass start from a tap on the router's
``i_pass_start`` and ``i_pass_start_info`` (row, pass and half, which must
be those of the schedule), because the next pass may start long before its
first fire. Without the tap (the netlist build) and without interleaving it
takes a pass start as the cycle before its first fire. It takes the row start of
an interleaved row as two cycles after the fire before it, or two cycles
after the trailer of the row two before it if that is later, and no later
than three cycles before its first fire. It prints a note for every fault
within four cycles of a change of the live tags and for every stop within
four cycles of a start decision.

Scoreboard
==========

The scoreboard compares every field bit for bit and prints each mismatch with
its row, pixel, field, expected and seen value. The comparisons are listed
below.

.. table:: Scoreboard comparisons

   ===================  =========================================================================
   Output               Fields
   ===================  =========================================================================
   Header               type, row, parity, both valid-shot counts, bin counts and widths,
                        pixels, echoes, interpolation, reserved bits, TLAST
   Pixel record         pixel, echo count, row bits, reserved bits, every field of all four
                        echo slots (range, intensity, pulse width, confidence, edge, clamped,
                        saturated), ambient, each of the eight flags, TLAST
   Error records        every beat, in order, in the packet of its row parity whose last pixel
                        beat follows it; receiver, sequencer, lane and DMA records, the DMA
                        record naming the row of its burst
   Trailer              type, row, records sent, records lost, reserved bits, TLAST
   Dump                 address, length and ID (row bits 1:0 and pass) of every burst, and
                        every bin of every beat
   Statistics           all 96 slots, read after the sensor has gone idle
   Registers            ``IRQ_STATUS``, ``STATUS`` (run, commit and port-down bits, row),
                        ``COMMIT_ROW``, ``COMMIT_RULES``, PSLVERR of every transfer, and
                        the read data of every transfer to a register whose value does
                        not depend on the datapath (identifier, build, control, global
                        settings, interrupt enable, row registers and table entries)
   Fire                 the dither of every ``o_fire`` against the LFSR and the row's mask
   Schedule             the row of every ``o_fire``, the pass order, the shots of every pass,
                        the shot period and tag reuse, the rows started after a stop,
                        ``PASS_WAIT`` and ``STATUS.RUN_INTERLEAVED``
   ===================  =========================================================================

Three relaxations follow from the specification and are applied only where it
leaves the outcome open. An error record whose event falls within four cycles
of its packet's snapshot may come in that packet or the next one of its
parity. The zero-denominator records of the lanes may come in any order inside
their packet, because the order of the eight lanes in their merge is not
visible at the pins, and where a full queue cuts through one local pixel's
group, which of that group are sent is open while their number is not. After
a DMA error response, bursts of the stopped row may be missing or carry
strobes low, and every beat with strobes high is still compared.

Floating-point model
====================

``dv/model/accuracy.py`` reads a file that the testbench writes under
``build/dv_dumps``. It holds the row settings, the coarse histograms and
the fine windows that the transaction model binned, the scene, and the
echoes and ambient fields the block reported. Its method and pass rule are
described in the model itself. In a filtered row the file also holds the
filter settings and every pixel's reject and out-of-window totals, and the
model corrects the histograms by the filtered-row rule of section Pile-up
Correction in floating point. Its self-test checks that rule against the
integer lanes (``dv/model/lane_fixed.py``) to within 1% of a bin.

Photon physics model
====================

``dv/model/coinc_physics.py`` checks the coincidence filter and its pile-up
rule against the photon physics, not against the rule. It draws Poisson
photons on every SPAD of every pixel of a row (ambient light uniform over the
TDC gate, the Gaussian pulse of an extended target over adjacent pixels),
applies a non-paralyzable dead time per SPAD and the partner test of the
filter to the detections inside the coarse range, and tallies binned counts, reject and out-of-window totals and the
kept shares of ambient and echo detections. The flat ambient that an ideal
correction returns is the pixel's ambient photons a bin, as if no SPAD were
dead, times the chance of an ambient partner in the neighbors. The model
assumes that the hold covers every partner pair, as the sensor contract
ensures. It draws 16 shots for every shot of the row it checks, and every
comparison passes within four standard deviations of the drawn spread.

``--range`` prints the table of quarter-range corrected ambient against the
ideal flat value over ambient rate and dead time. The check of a dumped row
compares the block's coarse dump and totals beat with the model, pixel class
by pixel class (row ends, pixels inside the target, its edge pixels and the
others), and the corrected ambient of each quarter of the range, taken by
the integer lane model from the dump as the lanes take it, with the model
and with the ideal flat value within 10% and the statistical bound.

``dv/model/ghost_physics.py`` checks the photon estimates of ghost rows
against the physics, not against the ghost rule. From the scene (Gaussian
pulse, ambient light, SPAD count and a non-paralyzable dead time stepped one
TDC step at a time) it predicts for every coarse bin the detection
probability per SPAD and shot that the lane estimates as ``h / live``, with
saturation at 4,095 and the dead-span sum of the row, the photons behind it,
their binomial spread and the chance that the bin is at the cap. The top-level
test ``ghost_phys`` dumps the scene and the transaction model's ghost notes
of the row, and the model checks every note: ``lambda`` equal to the table
of its ``prob``, the cap bit possible under the physics, and ``prob`` and
``lambda`` of a bin not at the cap within four standard deviations plus the
quantization bound (1.04 units of ``prob`` and 2 units of ``lambda``). A count
outside that bound still passes when the exact binomial law of the bin's live
SPADs gives it a chance of at least 3.2e-5, which is the normal tail at four
standard deviations. A candidate of ambient light alone is the largest count
of its pixel, so its chance is taken over all the pixel's coarse bins. It then
names each candidate a bloom or a real target from the scene and checks that
every bloom that lies inside the rejection range (section Ghost Rejection)
is rejected, every real target inside it is kept and every source that is
surely a retroreflector is one. Candidates outside the range are printed with
their decision and are not checked. ``--selftest`` draws the design review's
rows photon by photon at 16 and 1,024 shots and checks that they pass and
that the same rows with their estimates raised by 15% fail, and the test runs
it before the check. ``--range`` prints the table of the specification.

Tests
=====

Every test prints ``TEST PASSED`` only when all its checks passed and has a
cycle watchdog. Top-level tests run with assertions on and from a random
initial state of ``mlh_top``. Every top-level test that runs a row ends with
the full scoreboard, and also checks the sensor contract on the pins where
it injects no fault, and the stream and AXI handshakes. The model self-tests
run without the block.

.. table:: Model self-tests

   ================  ================================================================
   Test              Checks
   ================  ================================================================
   ``env_sensor``    loopback of every event through the link monitor, contract,
                     ambient and signal counts of one pixel against the scene within
                     five standard deviations, fault classes counted once each
   ``env_stream``    loopback of 270 packets, stall share of 25% within 3%, long
                     stalls, no protocol error on a legal source
   ``env_axi``       40 bursts with 8 outstanding, memory image, SLVERR and DECERR
                     on chosen bursts leave memory unwritten
   ``env_apb``       300 random accesses with byte strobes and wait states, 100
                     back-to-back pairs with the second setup phase in the cycle
                     after the first completes, PSLVERR
   ``env_model``     register words against the reset values, commit rules, dither
                     LFSR, the event path from hand-made pin records (binning, out of
                     window, parity and slip counts, link flag, orphan and its
                     discard, stray strobe, zero-denominator record, timeout), the
                     scoreboard on a model packet and on one with three faults
   ================  ================================================================

Unit tests
----------

Each unit testbench under ``dv/unit`` is compiled once for each size and
picks its scenario at run time, as the top-level testbench does. Numbered
scenarios are chosen with ``+scenario=N`` and named ones with ``+test=NAME``
(the DMA testbench also takes ``+err_resp=N``, the response of its erring
burst). A missing or unknown scenario ends the run with an error. Defines are
kept only for sizes that set a parameter or an array width (``PIXB``,
``SMALL``, ``OF_SMALL``, ``ZM_SMALL``, ``SQRT_WIDE`` and the ``FR_`` sizes
of the framing testbench). The test runner builds one model for each
testbench, file list and set of defines in Verilator, and every test of that
build runs on it. The simulator compiles and runs each test in one call.

The coincidence markers have a testbench of their own (``tb_coinc``), which
chains the markers of every port as the router does and drives the admission
outcome, the retire, the pass start and the port FIFO full input directly. A
reference class written from section Coincidence Filter predicts, cycle by
cycle, every push and its event, every reject decrement, every reject total
and every event lost at the end of its hold. Its tests (``cm_`` in
``dv/tests/coinc.list``) are listed below.

.. table:: Coincidence marker tests

   ======================  ==============================================================
   Test                    Stimulus
   ======================  ==============================================================
   ``cm_adjacent``         partners on adjacent pixels of one port, both orders, and
                           pairs out of the window
   ``cm_boundary``         partners across every port boundary in the same cycle and
                           one cycle apart either way, and one pair out of the window
   ``cm_back_to_back``     partners on one port at the port rate, with one and two
                           neighbors needed, and across a boundary in consecutive cycles
   ``cm_window_edge``      calibrated times ``W`` and ``W + 1`` apart at ``W`` of 0, 17
                           and 255, with calibration offsets up to -2,047
   ``cm_hold_edge``        partners ``H - 1`` and ``H`` cycles apart at the smallest and
                           largest hold, in one port and across a boundary
   ``cm_hold_edge_mixed``  partners ``H - 1`` and ``H - 2`` apart with an unfiltered
                           event of the other parity on the same port in the cycle the
                           first copy leaves
   ``cm_minimum``          ``coinc_min`` 1 and 2 with one and two neighbors
   ``cm_row_end``          pixels 0 and ``NUM_PIXELS - 1`` with and without their one
                           neighbor
   ``cm_burst``            64 events on a boundary pixel with partners on both sides
   ``cm_retire``           a retire counting the copies of every port in one cycle, a
                           partner in the tag's last usable cycle and an orphan in the
                           retire cycle, and holds that end around the retire
   ``cm_tag_reuse``        a tag fired again in the cycle after its retire, with events
                           next to the old shot's copies
   ``cm_saturate``         65,540 rejects on one pixel, the total stays at 65,535
   ``cm_pass_start``       a pass start clearing one half, and rejects one cycle before,
                           in and after the cycle of a clear
   ``cm_unfiltered``       random traffic with no filtered row and a full port FIFO
   ``cm_mixed``            one parity filtered and the other not, shots interleaved
   ``cm_reset``            reset while copies are held, events in the first cycle after
   ``cm_partner_only``     discarded and orphaned events as partners, unusable events
                           and an event in the retire cycle as none
   ``cm_loss``             final events lost at the end of their hold behind a full
                           port FIFO and a full output stage
   ``cm_random``           random shots with targets, bursts, late events and discards,
                           both parities filtered, on fixed seeds
   ``cm_random_bp``        the same with the port FIFO full in stretches
   ``cm_random_il``        mixed parities with the port FIFO full in stretches
   ``cm_fv_sim``           the router with the filtered-row checker of the formal job
   ``cm_track_fv``         the marker with the tracked event checker of its formal job,
                           random traffic with the port FIFO full in stretches, both
                           parities filtered, and ``_mixed`` with one
   ======================  ==============================================================

Directed rows
-------------

The directed top-level tests are listed below with the requirement or design
review row they cover.

.. table:: Directed top-level tests

   ============================  ===============================================================  ================
   Test                          Stimulus                                                         Covers
   ============================  ===============================================================  ================
   ``top_row_large``             one row, 128 bins of 1 ns, 16 shots, large build                 one row end to
                                                                                                  end
   ``top_row_small``             the same in the small build                                      small build
   ``top_rows_overlap``          three rows back to back, coarse pass over the fine readout       row overlap
   ``top_stall``                 two rows, stream stalled 25%, AXI ready 70%                      backpressure
   ``top_hits``                  one event a step on one pixel every shot                         two hits on one
                                                                                                  bin
   ``top_dither_edges``          targets at 2 steps and one bin before the window end             dither past
                                                                                                  either end
   ``top_edge_bins``             echoes in the first and last coarse bin                          first and last
                                                                                                  bin
   ``top_saturate``              64 events a shot in one 8 ns bin for 72 shots                    bin saturating
                                                                                                  mid-pass
   ``top_shadow``                commit during the first row's coarse pass                        shadow update
                                                                                                  mid-row
   ``top_all_overflow``          queue threshold 0, every record empty and flagged                every pixel
                                                                                                  overflowed
   ``top_reset_mid``             reset during the coarse pass, ID read in the first cycle         reset in
                                 after reset, then a full row                                     traffic
   ``top_apb_first``             ID, BUILD and a row register read from the first cycle           access after
                                                                                                  reset
   ``top_err_overflow``          twenty invalid shots in one row, four records lost               error queue
                                                                                                  full
   ``top_err_strays``            twenty stray strobes before the run, four records lost           error queue
                                                                                                  full
   ``top_dr01_retire``           246 bins of 8 ns, dither 255, reference 1,024, echoes and a      DR-1
                                 burst in the last bins, then an over-long range refused
   ``top_dr02_halves``           three rows with heavy out-of-window traffic                      DR-2
   ``top_dr02_discards``         commit in row 0 refuses every pixel-shot of row 1, whose         DR-2
                                 coarse pass runs during row 0's readout; commit in row 1
                                 restores row 2
   ``top_dr03_suppression``      flat-topped return, eight returns with an 8-tap template         DR-3
   ``top_dr04_fine_discards``    three quarters of one pixel's fine pixel-shots discarded as      DR-4
                                 orphans, fine denominator a quarter of the coarse one, strong
                                 returns and a coarse dead span
   ``top_dr05_error_rows``       missing strobe in row 1's coarse pass during row 0's readout     DR-5
   ``top_dr06_shadow``           commit mid-row changing calibration, fine width, walk, template  DR-6
   ``top_dr07_port_down``        port 1 down for 300 cycles in the coarse pass                    DR-7
   ``top_dr08_dma_error``        SLVERR on the first burst, DECERR on burst 40, three rows        DR-8
   ``top_dr08_next_row``         the error response of row 0's last fine burst held until row 2   DR-8
                                 has started its dump; only row 0 stops, and the record comes
                                 in row 2's packet naming row 0
   ``top_dr09_link_classes``     one fault of each class, then PRBS single and multi-bit words    DR-9
   ``top_dr10_coarse_dump``      the 512-bin measurement of 2 ns with the coarse dump on          DR-10
   ``top_dr12_spads16``          SPADS 16, weak echoes, through the floating-point model          DR-12
   ``top_dr13_intensity``        64-event burst every shot for 1,024 shots                        DR-13
   ``top_dr14_clamp``            echoes in the first fine bin with the largest walk entry         DR-14, clamp
   ``top_dr14_plateau``          parabola mode, a 64-step burst whose fine window clamps in       DR-14, plateau
                                 every bin, so three equal filtered values give a zero
                                 denominator and the centroid takes over
   ``top_dr15_flat``             the same return time on every pixel of the large build           DR-15
   ``top_dr16_seed``             a strong return 70 steps before a weaker one, one SPAD, coarse   DR-16
                                 and fine dead spans reaching into the second window
   ``top_dr16_seed_leave``       strong return 6 ns before a weaker one, every corrected fine     DR-16
                                 bin at the pile-up outputs against the per-bin seed
   ``top_lane_zero_denom``       every pixel-shot refused, one zero-denominator record a pixel    zero
                                 and pass                                                         denominator
   ``top_empty_window``          no ambient, targets on even pixels only, minimum signal count,   MIN_SIGNAL
                                 then a commit with a minimum of 0 refused
   ``top_cover_commit_phases``   in the row wait after reset a commit taken by row 0 and a        commit in each
                                 second request refused; in row 0's zoom decision a commit        phase
                                 taken by row 1, a shadow write and a request refused; at the
                                 run end a set refused by a rule and one accepted, which the
                                 first row of the next run takes
   ``top_cover_slip_upper``      the lower half of an event never sent, on every port, and once   upper-half slip
                                 followed by an upper half with a parity error
   ``top_cover_port_bursts``     1 MHz, 8 events a pixel-shot on every pixel, a 64-event burst    no overrun
                                 in every shot on the next port and bank, stream stalled 25%
   ``top_cover_dma_same_slot``   five rows, the write response of row 0's last coarse burst       DMA slot wait
                                 held until row 4 has read out part of its coarse pass
   ``top_cover_row_ends``        fifteen rows, each taking its own set by commit: every bin       row set ranges
                                 width pair the commit rules allow, bin counts, windows, taps,
                                 SPADS and interpolation at both ends, thresholds 0 and 63,
                                 64 coarse shots, with a parity fault, a port down, SLVERR and
                                 a missing strobe in the run
   ``top_cover_two_parities``    small build, two interleaved rows, a retire time of six shot     two-parity
                                 periods, a port down of 40 cycles from the first fire of C(1),   relock
                                 so that the down and the relock each raise one event for both
                                 parities, checked in the model's error events
   ``top_port_overrun``          two rows, about 51 events a shot at one return time on pixel     port overrun
                                 16 x port of every port (all in bank 0), 16 SPADs with a dead
                                 time of 16 steps, one shot every 1,500 cycles so that every
                                 pixel-shot is admitted, full scoreboard with the lost events
                                 from the overrun monitor, overruns on every port in both
                                 halves, flags on exactly the bank 0 pixels, one error record
                                 a port and half in each packet
   ``top_admit_burst_large``     two rows at threshold 20, returns of about 6 events on the two   admission at
                                 pixels of bank 3 on every port, the second of each port 400      mid
                                 steps later and each port 20 steps after the previous one,       thresholds
                                 stream stalled 25%, both dumps on
   ``top_admit_burst_small``     the same in the small build at threshold 2                       small build
   ``top_admit_shadow_large``    three rows, threshold 40 in row 0, a commit after 8 shots sets   shadow update
                                 8, which rows 1 and 2 take                                       mid-row
   ``top_admit_shadow_small``    the same in the small build, thresholds 1 and 4                  small build
   ``top_admit_high_large``      one row at threshold 48, returns of about 11 events on the       refusal at 48
                                 first bank 6 pixel of every port at once and of 2 on the second
                                 500 steps later, so that the level passes 48 while the second
                                 ones open
   ``top_admit_dr02_large``      three rows at threshold 12 with returns on bank 0 and heavy      DR-2
                                 ambient. Discard counts and denominators of both halves are
                                 compared at each fine pass start, and a refusal in C(r+1)
                                 during R(r) is required
   ``top_admit_dr02_small``      the same in the small build at threshold 2                       DR-2
   ``top_meas_*``                400 kHz, 8 events a pixel-shot on average, 64-event bursts,      throughput,
                                 stream stalled 25%, at 512 bins of 1 and 2 ns and 246 bins       zoom, row,
                                 of 8 ns, with 16 and 1,024 shots                                 accuracy,
                                                                                                  DR-11
   ``top_coinc_physics_small``   small build, one filtered row of 512 bins of 1 ns, 256 coarse    CF-5
                                 shots, 16 SPADs with a 64-step dead time, 1 ambient photon a
                                 SPAD over the range, a wall on pixels 8 to 23 with 3 photons a
                                 shot, coarse dump and totals beat, checked by the photon
                                 physics model
   ``top_coinc_physics_min2``    the same with ``coinc_min`` 2                                    CF-5
   ``top_coinc_physics_b128``    the same row at 128 coarse bins of 1 ns, 1,024 coarse shots and  CF-5, range
                                 2 ambient photons a SPAD per 512 ns, so that about 15% of the    of the reject
                                 detections fall outside the range                                density
   ``top_coinc_physics_b128m2``  the same with ``coinc_min`` 2                                    CF-5
   ``top_stall_hang_*``          four rows of 128 bins of 1 ns, 16 shots at 120 cycles, three     RD-1
                                 windows of 16 bins of 125 ps (one to four in the ``_il_``
                                 variants), stream ready runs of 1 to 400 cycles and stalls of
                                 1 to 300, in both builds and modes
   ``top_retire_last_live``      retire time 550 at the rule minimum, strobe 3 cycles after the   RD-2
                                 fire, an event of the last pixel looked up by time correction
                                 at fire + 546 + k in shots k = 0 to 7 of each pass, so in the
                                 last two live cycles and after them; ``_small`` in the small
                                 build
   ``top_commit_next_run_*``     set A over two rows, set B committed and taken by a one-row      RD-3
                                 run, then a one-row run with no commit, scored in full; ``_il_``
                                 in interleaved runs
   ``top_commit_second_run_*``   a first one-row run from reset with a committed set, then a      RD-3
                                 second one-row run with no commit
   ``top_reset_one_*``           a reset of one clock edge after two rows (``_mid_`` during a     RD-4
                                 row, ``_mid_il_`` during an interleaved pair), an ID read in the
                                 first cycle after it, a commit and two rows
   ``top_meas_sp1_*``            the measurement point of 512 bins of 1 ns and 62.5 ps with one   RD-5
                                 SPAD a pixel, dead spans of 4 and 48 bins and no burst, at 16
                                 shots (four seeds large, five small) and in ``make measure``
                                 also at 1,024
   ============================  ===============================================================  ================

Interleaved rows
----------------

The interleaved tests run in both builds, as ``top_il_<name>_large`` and
``top_il_<name>_small``, with short passes of 16 shots and no coarse dump
unless stated. They are listed below.

.. table:: Interleaved top-level tests

   ===================  ===============================================================  ================
   Name                 Stimulus                                                         Covers
   ===================  ===============================================================  ================
   ``ir1``              two rows with scenes of their own, targets near and far and ToT  IR-1, fire row
                        gains of 4 and 18, a walk table from -1,600 to 1,550 steps
   ``ir2``              a lower-half parity error and a port down 20 cycles after the    IR-2
                        first fire of C(1), stray strobes 100 cycles after the last
                        fire of C(1) and 40 cycles after the first fire of F(0), a
                        parity error 20 cycles into F(1); the faults must reach both
                        rows in the model
   ``ir3``              four rows, row 1 takes a set with the coarse dump by commit      IR-3
                        and row 2 the first set again
   ``odd``              three rows, the last alone                                       odd count
   ``stop``             four runs with no row count, stopped in the fifth shot of C(0),  stop in each
                        C(1), F(0) and F(1)                                              pass
   ``commit``           four rows; while rows 0 and 1 are open a commit refused by a     commits with two
                        rule, a commit taken by row 2 and a commit request refused       rows open
                        while one is pending; while rows 2 and 3 are open a commit
                        left pending at the run end
   ``stall``            four rows, the stream stalled 10% and for 40,000 cycles from     long output
                        the first fire of F(1), so row 2 waits for row 0 to close        stall
   ``dma_error``        four rows, fine dumps, SLVERR on row 0's second burst and        DMA error
                        DECERR on a burst of row 1
   ``reset``            reset three shots into F(0) of a four-row run, ID read in the    reset in a pair
                        first cycle after it, then a two-row run
   ``short``            four rows of 512 coarse bins and 64 fine bins at a shot          readouts
                        period of 140 cycles, so passes are shorter than the             queued,
                        readouts they overlap, and the stream stalled for 20,000         ``PASS_WAIT``
                        cycles from the first fire of F(0); ``PASS_WAIT`` must be
                        above zero
   ===================  ===============================================================  ================

Coincidence filter
------------------

The model takes every event of a filtered row that reaches the router with a
usable tag, admitted, refused or orphaned, into the compare. Two events are
partners when they belong to one shot, their pixels are adjacent, their
calibrated times differ by at most ``coinc_window`` and their lower halves
were on the pins less than the hold apart. The hold is the ``GLB_COINC``
value at the run start. The same latency from the pins to the router on
every port makes the pin cycles exact, so only a usable tag within four
cycles of its retire gives a note. An admitted event whose calibrated time
lies outside the coarse range of its row is final at entry and goes on to bin
mapping, which counts it out of window, and its copy is still a partner. An
admitted event inside the range that is not coincident is added to the reject
total of its pixel and pass and to ``COINC_REJECTS`` and never reaches bin
mapping. The header of an unfiltered row shows the filter fields as zero
(open question 6).

The tests of the filter run in both builds, as ``tc_coinc_<name>_large`` and
``tc_coinc_<name>_small``, with short passes of 16 shots, a coarse dead span
of 4 bins, a fine dead span of 8 bins and the totals beat. Interleaved runs
dump only the fine passes, since a row with a coarse dump runs unpaired. Every field of
every record, the dumps and the statistics are compared with the model, and
the admission monitor gives the model the decisions at the router. They are
listed below.

.. table:: Coincidence filter top-level tests

   ==================  ====================================================================  ==============
   Name                Stimulus                                                              Covers
   ==================  ====================================================================  ==============
   ``smoke``           a wall over the row at half the range and ambient light, one          filter, totals
                       partner needed; ``smoke_il`` runs two interleaved rows; the edge      beat, both
                       pixels and pixel 8 of every port must push and reject events in       modes
                       the first coarse pass
   ``cf1``             400 kHz, a wall of about 8 detections a pixel-shot over the row,      CF-1
                       port 0 sending pixel 15 last and port 1 sending pixel 16 first,
                       two partners needed; their events must lie 200 cycles or more
                       apart, within the hold
   ``stall``           the ``smoke`` scene over two rows, the stream stalled on 25% of       backpressure
                       cycles and the dump's address and data ready on 70%
   ``cal``             two rows with calibration offsets of about +150 and -150 steps        calibration
                       on alternate pixels and of opposite sign in the second row, a         of each row
                       wall and ambient light; ``cal_il`` runs them interleaved              parity
   ``mixed_il``        two interleaved rows, the first filtered and the second not           both modes,
                       (taken by a commit after the first fire)                              mixed rows
   ``cf1_limit``       400 kHz, no ambient light, about 13.5 detections a pixel-shot on      CF-1 at the
                       pixels 0 to 31 (216 events a shot on ports 0 and 1), the same         contract
                       port orders, two partners needed, hold 464; the events of pixels      backlog
                       15 and 16 must lie 380 to 463 cycles apart, and neither may have
                       a reject
   ``hold_edge``       the ``cf1_limit`` scene; ``GLB_COINC`` writes of 300, 463, 481,       hold range,
                       0, 1,023 and 0xFFFFFC00, and byte-strobed writes that leave 256,      byte strobes
                       208, 481, 976 or 300, must be refused and read back unchanged in
                       the first cycle after; 0xFFFFFDD0, strobes on the upper bytes
                       only, no strobe, 480 and 464 by byte 0 are taken; the run at the
                       kept 464 must have no reject on pixels 15 and 16
   ``hold_refused``    the ``cf1_limit`` scene committed with a hold of 464, then 481 and    refusal after
                       300 written, each refused with a read of 464 in the first cycle       a commit
                       after it, and the run started; the run must keep 464 and pixels
                       15 and 16 no reject
   ``hold_ends``       the ``cf1_limit`` scene with pixel 16 calibrated 1,000 steps early,   both ends of
                       so nearest partners of pixel 15 lie up to 470 cycles away, run at     the hold range
                       464 and at 480 with the same photons; pixel 15 must have rejects
                       at 464 and none at 480
   ``hold_exact``      the ``hold_ends`` scene run at 480, which finds the largest           hold bound
                       distance D from an event of pixel 15 to its nearest partner in
                       pixel 16 (464 to 479), then at D, where pixel 15 must have a
                       reject, and at D + 1, where it must have none
   ``window_edge``     sharp returns of about 8 detections a pixel-shot, pixel ``p``         window bound
                       at ``200 + 8p + p/2`` steps, window 8, two partners needed; only
                       the two row-end pixels may keep events
   ``cf3``             no ambient light, a wall over pixels 12 to 19 and two pixels at       CF-3, row ends
                       each row end, two partners needed; pixels 15 and 16 must enter
                       their ports in one cycle and port 0 must send partners back to
                       back
   ``cf4_part``        port 1 down for 300 cycles from the fifth shot, two partners          CF-4
                       needed
   ``cf4_whole``       port 1 down from before the first shot to the end of the row          CF-4
   ``cf4_parity``      a lower-half parity error on pixel 16, the only pixel of port 1       CF-4
                       with events
   ``link_il``         two interleaved rows, the first filtered and the second not,          CF-4, IR-2
                       port 1 sending only pixel 16, a lower-half parity error on it
                       while the tags of both coarse passes are live; pixel 16 must be
                       flagged in both rows and its neighbors in the first only
   ``down_il``         the rows of ``link_il`` with a wall and ambient light on every        CF-4, IR-2
                       pixel, two partners needed, port 1 down for 60 cycles while the
                       tags of both coarse passes are live; pixel 15 must lose
                       pixel-shots and take the link flag in the first row only
   ``rule13``          reset values of ``GLB_COINC`` and ``ROW_COINC``, commits with         rule 13, hold
                       ``coinc_min`` 0 and 3 and each dead span 0, writes of 463, 464,       at run start
                       480, 481, 0 and 1,023 each followed by a commit that must be
                       taken, then a run at a hold of 464 with ``GLB_COINC`` written to
                       4 (refused) and 470 once it runs
   ``pace_il``         two interleaved rows at the queue threshold of 63, the first          paced release,
                       filtered with a 64-event burst within 4 ns on pixel 15 every shot,    threshold 63
                       whose only partner, pixel 16, port 1 sends after some 200 events,
                       the second unfiltered with a flat return of about 8 detections a
                       pixel-shot on every pixel; at both pass boundaries into the
                       unfiltered row, events of its first shot must reach port 0 within
                       128 cycles of the release, and no event may be lost to an overrun
                       (statistic, flag, error record or interrupt)
   ``pace_burst_il``   the same with a 64-event burst on pixel 7 (bank 7 and port 0, as      filtered and
                       pixel 15) in the unfiltered row instead, 16 or more of whose events   unfiltered
                       must arrive within 128 cycles of each release                         bursts, one
                                                                                             bank
   ==================  ====================================================================  ==============

The tests of framing, tag reuse, bursts, saturation, commits, interleaving,
stops and resets are named in the same way and run with 128 coarse bins of
1 ns and 16 shots a pass unless stated. Their dead spans are 16 coarse and 8
fine bins. Every filtered row is scored in full against the model, which
takes the router's admission decisions from the admission monitor, and an
admission fault of the model fails the test. Each test also checks, from the stream alone, the filter fields of every header
against the row's own set, the pixel field and beat count of every record and
the trailer with ``TLAST``. An unfiltered row must send its minimum and
window as zero, as the output stream section requires. Every test programs a hold no smaller than
the specification's minimum for its window at the testbench clock. The tests
are listed below.

.. table:: Further coincidence filter top-level tests

   ===============  ===============================================================  ================
   Name             Stimulus                                                         Covers
   ===============  ===============================================================  ================
   ``all_reject``   even pixels return at 40 steps and odd ones 100 steps before     a row of rejects,
                    the range end, no ambient and no pulse spread, so no event has   framing, reject
                    a partner; ``H`` 480 and a retire time 40 cycles short of the    at expiry and at
                    minimum. No record holds an echo, every pixel's reject totals    retire
                    equal the events the sensor sent it in each pass, both
                    out-of-window totals are zero and ``COINC_REJECTS`` equals
                    the sum
   ``tag_reuse``    shot period 20, retire time 160 and no dither, so every tag      tag reuse
                    fires again as it retires while the old shot's copies are
                    inside the hold; returns of 0.6 photons at 300 steps on
                    pixels 0 to 2 and 14 to 15 of every port, so many events have
                    their only neighbor event in the old shot of their tag
   ``burst``        a 64-event burst every shot on pixel 15 at 700 to 763 steps,     64-event burst
                    returns on pixels 16 and 14 at 730 and 760 steps, ``W`` 16;      on a boundary
                    row 0 needs one neighbor and row 1, by a commit in mid-row,      pixel
                    two
   ``saturate``     1,024 coarse shots of a 64-event burst on pixel 5 with no        reject total
                    other event, ``W`` 0 and ``H`` 464, so 65,536 rejects: the       saturation
                    coarse reject total reads 65,535, the fine one the fine burst
                    events, and ``COINC_REJECTS`` counts all of them
   ``commit``       four rows with a wall return and ambient: sets A (``W`` 8, one   commit of filter
                    neighbor, totals beat), B (``W`` 120, two neighbors) by a        settings
                    commit in mid-row 0, B carried into row 2, and an unfiltered
                    set with the totals beat by a commit in mid-row 2; the window
                    each row ran must be the intended one
   ``il``           four interleaved rows with windows 4, 200 and 64 and an          filtered pairs,
                    unfiltered row 3, each set committed three fires into the row    filtered next to
                    before; rows must pair                                           unfiltered
   ``stop``         two runs with no row count, stopped in the fifth shot of the     stop in a
                    coarse and of the fine pass of a filtered row; one row must      filtered pass
                    be sent
   ``reset``        reset 40 cycles after the sixth shot of a filtered row, with     reset with copies
                    an ID read and an event on port 0 in the first cycle after       held, first cycle
                    it (its upper half at the first edge out of reset, tag 0, no     access
                    shot fired), then a filtered row with other settings and
                    ``H`` 466, the smallest for its ``W`` of 48
   ``pairs``        hand-placed returns with no spread: pixels 15 and 16 at once     pair geometry,
                    on adjacent ports, 3 and 4 back to back on port 0, the           ``coinc_min``
                    row-end pixels with their one neighbor, 9 between 8 and 10,      both ways, port
                    and 12 alone; row 0 needs one neighbor and row 1 two, and        down in a
                    port 1 goes down for 150 cycles in row 1                         filtered row
   ``outside``      two rows under ambient light of about 0.06 photons a pixel a     events outside
                    coarse bin over the whole arrival span, walls 3 steps after the  the coarse
                    range start on the lower half of the row and 3 steps before its  range, in
                    end on every pixel, calibration offsets of about 40 steps,       release and
                    opposite in row 1, which also needs two neighbors with ``W``     interleaved
                    24, and a coarse dead span of 4 bins; ``outside_il`` runs the    runs
                    rows interleaved. From the sensor's and laser's records, every
                    coarse out-of-window total must equal the events outside the
                    range, the fine one be at least that, the reject totals at most
                    the events inside it, and in the coarse dump of row 0 binned
                    and rejected events must add up to the events inside it
   ===============  ===============================================================  ================

The ``tag_reuse`` case needs a retire time below the sequencer minimum, which
the register block accepts. With a retire time at or above the minimum, a
copy has always expired or been closed by its retire before a later shot of
its tag can deliver an event within ``W`` of it, so the closure at the retire
cannot be seen at the pins. The light scene keeps every event of the test
inside its retire time.

Ghost rejection
---------------

The ghost tests place retroreflectors in the scene with ``add_retro``, which
puts a bloom of a chosen fraction of the source's photons on the pixels beside
it at the same time, and with ``add_bloom`` for a bloom on one pixel only. A
bloom remembers its source pixel, so the test knows which candidates are
scattered light. Returns are sharp (a pulse of one step) and placed at the
centre of a coarse bin, the lanes count the scene's SPADs, and the coarse dead
span covers the scene's dead time of 64 steps, so the detection probability of
a bin is that of the scene. The photon figures below are per SPAD and shot.

Every field of every record, the statistics and the dumps are compared with
the model by the scoreboard. Beside it, every ghost test checks from the
stream and the model's ghost notes (``ghost_notes``) that:

* header bits 40 to 12 hold the three-beat bit and the ghost settings of the
  row's active set, and zero in a row without rejection, other than bit 40
  for the totals beat,
* every packet has three-beat records in a ghost row, and the third beat
  names its pixel,
* the ghost count of every third beat equals the ghosts of the pixel in the
  notes, the retroreflector bits equal those of the model's record, and a
  bit of an empty slot, of a slot past ``NUM_ECHOES`` or of a row without
  rejection is zero,
* ``GHOSTS`` (slot 80) equals the sum of the ghost counts of the records,
* every note's ``lambda`` equals the table of section Ghost Rejection for its
  ``prob``, computed again by the test, no ghost is a retroreflector or at the
  cap, and a row without rejection has no note.

The scene checks then follow the rule of section Ghost Rejection on the
scene. A bloom within ``D`` pixels and ``B`` bins of its source is a ghost
(every candidate in its bin and the bins beside it), unless a real target
shares its bin or ``q`` is 0. A bloom further away is kept. The strongest
target of a source pixel is a retroreflector, and a real target above a
given signal is kept. The scenes keep blooms well below the ratio of their
source and real targets well above it, within the spread of 16 shots, so that
the rule decides them the same way for any photon draw. The tests run in both
builds as ``tg_ghost_<name>_large`` and ``tg_ghost_<name>_small`` with 128
coarse bins of 1 ns and 16 shots a pass unless stated. They are listed below.

.. table:: Ghost rejection top-level tests

   ==================  ====================================================================  ==============
   Name                Stimulus                                                              Covers
   ==================  ====================================================================  ==============
   ``gr1``             16 SPADs, ``T`` 1.0 and ``q`` 40, in every block of 32 pixels: a      GR-1
                       source at the cap with 2% blooms (0.5) over three pixels and a real
                       target of 2.5 beside it, and a weak source of 1.5 with 5% blooms
                       (0.075) and real targets of 0.5 beside it, above its limit of about
                       0.23; every bloom rejected, every real target kept
   ``gr1_s1024``       small build, 1,024 shots and four SPADs, the case of the review:      GR-1
                       100 photons with 2% blooms, 5 photons with 2% blooms and a 10% real
                       target beside it, ``q`` 16 and ``T`` 0.875
   ``gr2``             a source on pixel 15 with blooms across the port boundary, a weak     GR-2
                       source on pixel 16 with a real target on pixel 15, port 1 down for
                       three shot periods of the coarse pass, and pixel-shots of pixels 14
                       and 17 discarded as orphans; the denominators must differ
   ``gr3_*``           large build, 512 bins of 1 and of 2 ns and 128 bins at 1 MHz, 16      GR-3
                       shots, no dumps, a source in every group with blooms at 1, 2 and 8
                       pixels and four targets a pixel, a row without rejection and then
                       a ghost row on the same scene, in release and interleaved runs
                       (``gr3_il_*``); the zoom decision, from the last coarse fire to
                       the sequencer's zoom-done input, must come within 12 us and within
                       the budget of section Budgets (retire time, readout, 114 cycles
                       of pipeline and 32 of the ghost stage in the ghost row) plus 16
                       cycles, and the ghost row's at most 32 cycles after the other's
   ``gr4``             1 MHz, a source in every group on pixel ``8k + k mod 8`` with its     GR-4
                       blooms only at ``D`` = 8 in the groups on both sides, seven targets
                       and three weak ones a pixel; every pixel must have eight
                       candidates and every bloom be rejected
   ``gr5``             64 shots and four SPADs, ``NUM_ECHOES + 1`` targets a pixel, the      GR-5
                       first ``p mod (NUM_ECHOES + 1)`` above ``T``, blooms on pixels
                       ``8k + 1``; some record must fill every slot, every slot's
                       retroreflector bit must be set in some record and some record
                       must count a ghost
   ``span``            blooms at every distance 1 to 9 on both sides of a source, rows at    ``D`` edges
                       ``D`` 1 and 8
   ``tol``             blooms at bin offsets 0 to 8 around a source, rows at ``B`` 0 and 7   ``B`` edges
   ``ratio``           a source at the cap (``lambda`` 2,838) and a burst of 4 events a      ``q`` edges,
                       shot in its bin on the next pixel (``prob`` 16,384 and ``lambda``     estimate
                       73 exactly), four rows at ``q`` 0, 6, 7 and 255: the burst is kept
                       at 6 and rejected from 7, a 0.5 bloom only at 255, nothing at 0;
                       ``prob`` and ``lambda`` of both against the specification
   ``ends``            sources on pixel 0, the last pixel, pixels 7 and 8 in other bins      row ends,
                       with blooms on each other, and two adjacent sources in one bin        groups,
                                                                                             adjacent
   ``all``             no ambient light, pixel 4 sees only blooms of pixels 3 and 5 in two   every
                       bins and pixel 2 one; every candidate of both is a ghost, they send   candidate a
                       no echo and count their ghosts                                        ghost
   ``cap_s1024``       small build, 1,024 shots and 16 SPADs: the source saturates at        cap
                       4,095, a 5% bloom saturates and is kept at the cap behind a wider
                       real target on pixel 13, the one on pixel 11 is its pixel's first
                       candidate at the cap and a retroreflector, 0.5% blooms are rejected
                       at ``q`` 255 (a bin saturated at 4,095 gives ``lambda`` 73 only, the
                       lower bound, against about 32 for the blooms)
   ``denom``           a source beside a pixel with every pixel-shot discarded (no           zero and part
                       candidate) and one with every second one discarded                    denominators
   ``coinc``           the ``gr1`` scene and walls in a filtered row with the totals beat    filter and
                                                                                             ghosts
   ``il``              four interleaved rows with scenes of their own (a source at the cap,  interleaved,
                       a weak one of 3.0 with 5% blooms): ``D`` 2 and ``T`` 2.0, then        settings a row
                       ``D`` 8, ``B`` 3, ``q`` 200 and ``T`` 1.0, then no rejection, then
                       the first set, each committed three fires into the row before
   ``commit``          three rows: no rejection, a ghost set committed in mid-row 0, a       row boundary,
                       ``ROW_GHOST`` write without commit in mid-row 1 that row 1 must not   shadow write
                       see, and its commit after row 1's last fire, which row 2 takes        mid-row
   ``reset``           reset half way through the readout of a ghost row's coarse pass       reset in the
                       (before its zoom-done), an ID read in the first cycle after it and    zoom decision
                       ``ROW_GHOST`` read at its reset value, then a ghost row at ``D`` 4
                       and ``B`` 2
   ``rule14``          ``ghost_span`` 0, 9 and 15 with rejection on refused with only rule   rule 14
                       14 in ``COMMIT_RULES``, ``D`` 1 taken; in mid-row 0 a refused set
                       and a taken one without rejection and with ``ghost_span`` 0
   ==================  ====================================================================  ==============

A kept real target may miss the candidate list when its pixel already has
eight stronger candidates, and is then not required. The 1,024-shot cases run
in the small build only, to keep the test time short. The zoom latency of
ghost rows at 1,024 shots is left to the measurement points.

Random rows
-----------

The random rows (``top_rand_large_1`` to ``_10``, ``_22`` and ``_25``, and
``top_rand_small_11`` to ``_20``, ``_27`` and ``_28``) each take a fixed
seed from their list line (``+rand_seed``), which draws everything below,
and a different initial state of the block. The run mode is drawn from a
generator of its own, seeded from the same seed, so a seed draws every
other setting as it did before the mode was drawn. Seeds 1, 3, 4, 6, 9, 11,
12, 14, 17, 19, 20, 22, 25, 27 and 28 run interleaved, which gives each
build more than three interleaved random rows. A row set is drawn as
follows, always legal:

* coarse bins from 128 to the largest that the range rule allows (at most
  512), at 1, 2, 4 or 8 ns,
* 16 to 20 shots in each pass, so that a test stays short,
* 1 to ``NUM_ECHOES`` fine windows of 16 to 64 bins at 62.5 to 500 ps, with
  the window at least one coarse bin wide,
* 1 to 8 taps, ``k_thresh`` from 1.0 to 8.0, a random walk table, random
  calibration offsets, centroid or parabola,
* SPADS 1 to 16 in each pass, dead spans of 0 to 128 coarse and 0 to 64 fine
  bins, minimum ambient bins 0 to 160,
* dither mask 0 to 255, reference limit 64 to 1,024, reference timeout 24 to
  100 cycles, the retire time from the sequencer minimum, and a shot period
  at or above one eighth of it and at least 1 MHz,
* queue threshold 0 in one row set in ten, otherwise 48 to 63,
* coarse and fine dumps on or off.

The scene gives every pixel 0 to 3 targets of 0.3 to 8 photons a shot, an
ambient of up to six events a pixel-shot, 1 to 16 SPADs with a dead time of
1 to 15 ns, a pulse of 0.5 to 8 steps and, on about one seed in three, a
64-event burst on one pixel. Each test runs two rows, with a second row set committed
in mid-row of the first, and then the checks below.

.. table:: Stimulus of the random rows

   ===========================  ===================================================================
   Stimulus                     Where
   ===========================  ===================================================================
   Link faults                  2 to 6 of single-bit upper and lower, multi-bit and slip on random
                                ports; a port-down interval on seeds divisible by 3, except
                                the PRBS runs
   Strobe faults                up to three dropped strobes, a late strobe on about one seed in four
                                (invalid shot by timeout, then a stray strobe)
   PRBS rows                    seeds 2, 7, 12 and 17: a PRBS run of one or two rows with one
                                single-bit and one multi-bit word
   Stream backpressure          0 to 50% of cycles, long stalls on about one seed in four
   AXI backpressure and errors  address and data ready 30 to 100%, responses delayed up to 40
                                cycles, SLVERR or DECERR on one burst of the first 60 on about
                                one seed in three
   Commit in mid-row            every run
   Reset in mid-traffic         seeds 3, 7, 11, 15 and 19: reset during the first coarse pass with
                                an ID read in the first cycle after it, then the run
   Refused accesses             writes and reads of read-only, unmapped and misaligned addresses,
                                a shadow write during a commit check, a commit that breaks a rule
   ===========================  ===================================================================

The random rows ``top_rand_coinc_large_31`` to ``_38`` and
``top_rand_coinc_small_39`` to ``_46`` run as above and, with
``+rand_coinc``, also draw the filter settings of each row set from a
generator of their own, seeded from the same seed. The earlier seeds draw
none and keep their stimulus. A row set is filtered with a chance of one half,
with ``coinc_min`` 1 or 2 and a window of 0 steps in one draw of eight, of
255 in another eight and otherwise of 1 to 254 steps. The totals beat is set
in one draw of three, filtered or not. A filtered set takes dead spans of 1 to 128 coarse and 1 to 64 fine
bins where its draw gave 0. A run with a filtered row writes a hold from
``464 + ceil(W / 35.55)`` for the wider window up to 480, and gets a return
of 0.5 to 3 photons across a random span of adjacent pixels at one random
time, each pixel within 4 steps of it. Its refused-access probes read the
hold back and, on one draw in two, also break the filter rule of the refused
commit. These seeds give the model the admission decisions at the router,
as the filter tests do, because a wall can fill a bank queue past its
threshold. The draws of the listed seeds are given below.

.. table:: Filter draws of the random rows

   ========  ===========  ===========================  ===========================
   Seed      Run          First set                    Second set
   ========  ===========  ===========================  ===========================
   31        release      unfiltered                   ``W`` 44, one, totals
   32        release      ``W`` 115, two               unfiltered, totals
   33        interleaved  unfiltered                   ``W`` 208, two
   34        release      ``W`` 124, two               ``W`` 0, one, totals
   35        interleaved  unfiltered                   ``W`` 189, one, totals
   36        interleaved  unfiltered                   unfiltered
   37        release      ``W`` 170, two, totals       ``W`` 0, two, totals
   38        interleaved  unfiltered                   ``W`` 204, one
   39        release      unfiltered, totals           unfiltered
   40        release      ``W`` 29, two                unfiltered, totals
   41        interleaved  unfiltered                   ``W`` 0, two
   42        release      ``W`` 255, two               unfiltered
   43        interleaved  unfiltered, totals           unfiltered
   44        interleaved  unfiltered                   unfiltered, totals
   45        release      ``W`` 28, two                ``W`` 175, two
   46        interleaved  unfiltered                   ``W`` 0, one
   ========  ===========  ===========================  ===========================

The random rows ``top_rand_ghost_large_51`` to ``_54`` and
``top_rand_ghost_small_55`` to ``_58`` run with ``+rand_ghost`` and draw the
ghost settings of each row set from a generator of their own, seeded from the
same seed, so the earlier seeds keep their stimulus. A set rejects ghosts
with a chance of two in three, with ``D`` 1 to 8, ``B`` 0 to 7, ``q`` 0 or 255
in one draw of eight and otherwise 1 to 254, and ``T`` 0 or 4,095 in one draw
of eight and otherwise 64 to 2,048. A run with a ghost set gets one to four
retroreflectors of 20 to 400 photons at random pixels and times, with blooms
of 0.5% to 5% over 1 to 4 pixels, or 5 to 8 on one draw in four. The refused
commit of the probes breaks rule 14 on one draw in two. Seeds 53 and 57 also
draw the filter settings. These seeds give the model the admission decisions
at the router. Only the scoreboard checks them, since the scene does not fix
the decisions.

The admission rows (``top_admit_rand_large_1`` to ``_4`` and
``top_admit_rand_small_5`` to ``_8``) draw two legal row sets in the same
way, except the threshold. Seed ``s`` takes for its two sets the bands
``(2s) mod 5`` and ``(2s + 1) mod 5`` of the list 0, 1 to 15, 16 to 47, 48
to 63 and any value from 0 to 63, so the four seeds of each build draw from
every band. In the small build the second band is 1 to 4 and the third 5 to
47, because its bank queues rarely hold more than a few events. The first set dumps
its coarse pass and the second its fine pass. The scene of the random rows
gets returns on the two pixels of one random bank on every port, with a
random gap, port offset and start, of about 6 events (3 where a threshold is
40 or more, to keep the queue short of full), and on one seed in two a
64-event burst on another pixel of that bank. The stream is stalled 10 to 50%
of cycles and the AXI ready 50 to 100%, and the second set is committed in
mid-row of the first. They inject no link or strobe faults.

Cover points
------------

Every pixel record of every top-level test is sampled into ``record_cg``, and
every scored row into ``row_cg``, with the row set it ran and the conditions
the model saw. Every admission decision of the admission tests is sampled
into ``admit_cg``. The groups are listed below. The groups of
``mlh_tb_cover`` sample link faults, error classes, stalls, row sets, commit
phases and echo positions on the pins. Its groups of interleaved runs use
only the block's ports: the APB writes of ``CTRL`` and ``GLB_ROWS``, ``o_fire``
with ``o_fire_row``, the burst IDs of the dump, the stream's trailers and
receiver error records, and the statistics as read. They are listed in the
second table below.

.. table:: Cover points

   =====================  ==============================================================
   Point                  Bins
   =====================  ==============================================================
   ``cp_echoes``          echoes in the record, 0 to 4
   ``cp_edge``            edge bit of the first echo
   ``cp_clamped``         clamped bit of the first echo
   ``cp_no_denom`` and    each pixel flag set and clear
   the other flags
   ``cp_coarse_width``    coarse bin width code, 0 to 3, crossed with the fine one
   ``cp_coarse_bins``     128 to 191, 192 to 447, 448 to 512
   ``cp_fine_width``      fine bin width code, 0 to 3
   ``cp_fine_bins``       16 to 31, 32 to 64
   ``cp_windows``         windows a pixel, 1 to 4
   ``cp_taps``            template taps, 1 to 8
   ``cp_spads``           fine SPADS, 1 to 16
   ``cp_threshold``       queue threshold 0, or 48 to 63
   ``admit_cg``           each decision of the admission tests: threshold 0, 1 to 15,
                          16 to 47 and 48 to 63, the level seen, 0, 1 to 15, 16 to 47
                          and 48 to 96, and refused or admitted at a threshold of 1 to 47
   ``cp_parabola``        centroid or parabola
   ``cp_shots``           valid coarse shots, under 32, 32 to 1,023, 1,024
   ``ghost_cg``           from the model's ghost notes of every scored ghost row: a ghost
                          row in release and interleaved runs, a ghost rejected at each
                          pixel distance 1 to 8 (the nearest source that rejects it), at
                          the tolerance edge ``B`` of 0, 1 to 6 and 7, a source at the
                          cap, a candidate at the cap kept within reach of a source, a
                          pixel whose every candidate is a ghost, and a ghost rejected by
                          a source in the neighbouring group
   ``cp_link_fault``,     a parity or slip fault, a port down, a DMA error response, an
   ``cp_port_down``,      invalid shot in the run
   ``cp_dma_error``,
   ``cp_invalid_shot``
   =====================  ==============================================================

A pass boundary of an interleaved run is seen as a change of ``o_fire_row``
between two fires. The new pass is fine when its row has fired before in the
run, and the pass before it was fine when its row had fired in an earlier
block. A row is lone when all its fires came in one block. Its reason is
taken at its trailer: a coarse dump burst of its own row slot or of the next
row's, a stop written during the run, or else its being the last row of the
run. The groups of interleaved runs are listed below.

.. table:: Cover points of interleaved runs

   ================================  ========================================================
   Point                             Bins
   ================================  ========================================================
   ``run_mode_cg.cp_mode``           release or interleaved at every run start, in the large
                                     and the small build
   ``boundary_cg.cp_kind``           pass kinds at each boundary of an interleaved run:
                                     coarse to coarse, coarse to fine, fine to fine, fine to
                                     coarse
   ``boundary_cg.cp_other_live``     the first fire of the new pass comes while the last tag
                                     of the pass before it is live (fewer than the retire
                                     time cycles after its fire), so the pass started with
                                     the other half's tags live, or after they retired
   ``lone_row_cg.cp_reason``         a lone row of an interleaved run, by odd row count, stop
                                     or coarse dump
   ``two_parities_cg.cp_kind``       a port-down and a relock event raised for both
                                     parities, seen when a port's down or relock records in
                                     the stream exceed its ``P_DOWN`` statistic as read (a
                                     port relocks at most once for each time it went down,
                                     and a lost record only lowers the count); not sampled
                                     after a statistics clear
   ``pass_wait_cg.cp_pass_wait``     ``PASS_WAIT`` read as zero and as non-zero
   ================================  ========================================================

The groups of the coincidence filter in ``mlh_tb_cover`` take their pairs
and decisions from a tracker of the rule of their own. It reads the event
halves on the pins, ``o_fire`` with ``o_fire_row`` (a tag's shot is the
count of fires since reset), and the APB writes of ``CAL``, ``GLB_LINK``,
``GLB_COINC`` and ``CTRL``, skips the pattern words of the PRBS mode, and
takes the row settings and retire time from the active sets that the row set
cover already reads inside the block (``row_cfg``). It cannot see invalid
shots, refused commits or admission, so it treats every intact event of a
filtered row as an admitted event of a valid shot. The totals are read from
the stream and the port-down counts from the port statistics. The groups are
listed below.

.. table:: Cover points of the coincidence filter

   ======================================  ========================================================
   Point                                   Bins
   ======================================  ========================================================
   ``coinc_pair_cg.cp_kind``               a partner pair on one port, back to back on one port
                                           (lower halves two cycles apart), across a port boundary,
                                           and in the same cycle on adjacent ports
   ``coinc_decision_cg.cp_min_1``,         an event of a filtered row that is not a row end kept or
   ``cp_min_2``                            rejected, with ``coinc_min`` 1 and 2
   ``coinc_decision_cg.cp_row_end``        a row-end pixel's event kept or rejected
   ``coinc_decision_cg.cp_reject_at``      a rejected event whose copy ended at its hold or at its
                                           tag's retire
   ``coinc_total_cg.cp_saturated``         a totals beat with a reject total of 65,535
   ``coinc_boundary_cg.cp_filtered``       a pass boundary of an interleaved run from a filtered
                                           row to a filtered or an unfiltered one, and from an
                                           unfiltered row to a filtered one
   ``coinc_down_cg.cp_filtered_row``       a port-down count rising while a filtered row fires
   ======================================  ========================================================

Coverage goal
-------------

``make coverage`` runs every test of the lists once in Verilator, on the first
seed of its line, and merges line, branch and cover-bin counts over the
passing tests. The run passes only when all of the following hold:

* every test passed, except those marked as known issues,
* lines and branches of the RTL each reach 90%, with the exclusions of
  ``dv/coverage/exclusions.txt``,
* every bin of every covergroup was hit, or is listed below as unreachable.

Each testbench and size is built once with line, branch and user coverage,
and every test of that build runs on its model. The zero-count points of
``mlh_top`` at both sizes come from a run of the first access test on each
top-level model, with its counts set to zero, so logic that no test reaches
still counts. These models hold the same line and branch points as
``mlh_top`` built alone at the same size.

Each bin of an array, an automatic set or a cross counts on its own, under
the name ``group.point.bin`` that the coverage report prints. The bins below
cannot be reached with legal settings. The coverage run reads this table.
A bin name that the data does not hold, a listed bin that was hit, or a row
that does not follow the table's columns fails the run.

.. table:: Unreachable cover bins

   ========================================  ======================================================
   Bin                                       Reason
   ========================================  ======================================================
   ``record_cg.cp_truncated.auto_1``         a commit refuses more windows than a record holds
                                             echoes, so at most ``NUM_ECHOES`` echoes are found
                                             and no record is truncated
   ``row_cg.x_widths.code[3]_x_code[0]``     8 ns coarse bins with 62.5 ps fine bins are refused
                                             by the fine span rule of a commit, and Verilator
                                             ignores ``binsof``, so the bin cannot be excluded
                                             in the covergroup
   ========================================  ======================================================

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
   Fire interval    interval between consecutive ``o_fire`` pulses across       shot period
                    every pass boundary of an interleaved run, the worst one
                    printed
   Boundaries       pass boundaries seen, two a row less one                    all seen
   ===============  ==========================================================  ==========

The measurement points run from ``dv/tests/measure/measure.list`` by ``make
measure``: 512 coarse bins of 1 ns with fine bins of 62.5 ps and 500 ps, 512
bins of 2 ns with 125 ps, 246 bins of 8 ns with 500 ps, and 128 bins of
1 ns at 1 MHz, each at 16 and 1,024 shots, two rows a point with four
targets a pixel, a 64-event burst on one pixel and the stream stalled 25% of
cycles. The 16-shot points also run in ``make test``. The watchdog of each
point is sized to its shot count. Every point fails on a missed target
(``+meas_judge``), the accuracy judged over the rows of its run.

The same ten points run again in interleaved mode (``top_meas_il_*``, with
``+interleave``). The points of 512 bins of 1 ns with 62.5 ps at 400 kHz and
of 128 bins at 1 MHz run four rows, the others two. In an interleaved run
the first fine fire of a row follows the coarse pass of the next row, so the
zoom latency is taken from the row's last coarse ``o_fire`` to the pulse of
the shot sequencer's ``i_zoom_done`` input that belongs to the row, the
pulses coming one for each coarse readout in row order. In release runs that
pulse comes three cycles before the first fine ``o_fire``. Both passes of a
row are found by ``o_fire_row`` and the shot counts. The fire monitor fails
the test on any boundary interval other than the shot period and on a
boundary count other than two a row less one. Every test that runs
``meas`` also reads ``PASS_WAIT``, which the monitor checks against the sum,
over the first fire of every pass but the run's first, of the cycles by
which the interval from the previous fire exceeds the shot period, counted
in interleaved runs only.

The twenty points run again with filtered rows (``top_meas_cf_*`` and
``top_meas_cf_il_*``, with ``+meas_coinc``): ``coinc_min`` 1, a window of
16 steps, the totals beat on, and dead spans that cover the scene's 64-step
dead time. Each target then lies on a group of four adjacent pixels, so that
echoes find their partners. The late points (``top_meas_cf_*_late``, with
``+meas_late``) measure the zoom and row latency of filtered rows at 512
coarse bins of 1 and 2 ns, 16 and 1,024 shots, with the 64-event burst at
the end of the window in every shot, so that the last shot's events reach
the ports at the end of the retire time.

The twenty points run once more with ghost rows (``top_meas_gr_*`` and
``top_meas_gr_il_*``, with ``+meas_ghost``): ``T`` of one photon, ``q`` of
64, ``D`` of 2 and ``B`` of 1, and dead spans that cover the scene's 64-step
dead time. Every 16th pixel from pixel 9 holds a retroreflector of 2 photons
a SPAD and shot, centred in a coarse bin a quarter or three quarters into the
range, between the targets, with 2% blooms on the two pixels to each side.
The source is resolved at 16 shots and saturates at 1,024, and its blooms lie
inside the rejection range at both. The test also reads the ``GHOSTS``
statistic and fails when no ghost was rejected. The floating-point model
places the fine windows by the integer lane rule without the ghost stage, so
an echo in a window that a rejected ghost freed counts as outside every
placed window and is left out of the accuracy share. The blooms are weaker
than the four targets of their pixels, so at these points a rejected ghost
seldom holds a window that a target needs.

Gate-level runs
---------------

``make gls`` runs the small build's netlist from ``make synth`` with the
cell models of the library and no timing, in place of ``mlh_top``. The
testbench is compiled with ``MLH_GLS``, which leaves out everything that
reads block internals: the cover module, the lane probes, the zoom-done and
pass start taps, and the admission and overrun monitors. The model then takes
each pass start as the cycle before its first fire, admits every
pixel-shot at a queue threshold other than 0 and compares the overrun
fields with zero. Every field of every record, the dumps, the statistics
and the registers are compared as in the RTL run. A run stops at the first
unknown control output after reset, and a run that does not end within
``GLS_WALL_S`` seconds (2,400 by default) fails. The runs are listed below
in their order. Each top-level test takes the plusargs of its line in
``dv/tests/top.list``.

.. table:: Gate-level runs

   ================================  ===========================  ==============================================
   Run                               Start                        Checks
   ================================  ===========================  ==============================================
   ``reset_x``                       unknown state                every control output known and every handshake
                                                                  output low in reset, and known over 256 idle
                                                                  cycles after it
   ``top_row_small_random``          random register values       one unfiltered row
   ``top_row_small``                 unknown state                one unfiltered row
   ``tc_coinc_smoke_small_random``   random register values       one filtered row through both markers
   ``tc_coinc_smoke_small``          unknown state                one filtered row through both markers
   ================================  ===========================  ==============================================

The filtered row of ``tc_coinc_smoke_small`` has ``coinc_en`` set, one
partner needed, a window of 16 steps, the totals beat on and the reset hold
of ``GLB_COINC`` (472 cycles). Its scene is a wall over all 32 pixels with
ambient light, so every pixel has partners and non-partners. The test
requires, from the model, that pixels 0, 8, 15, 16, 24 and 31 each push and
reject events in the coarse pass, and that the filtered row as a whole has
coincident events and rejects.

Not predicted
-------------

The items below are not predicted, or are predicted only in part.

* Admission at queue thresholds 1 to 47 without the admission monitor. Only
  the ``top_admit_*`` tests use these thresholds.
* Which of a group of zero-denominator records a full error queue keeps, and
  their order inside a packet (their number and content are compared).
* Error events that a source loses before the queues (an invalid shot whose
  tag's previous event still waits, a stray strobe beyond 15 of its parity,
  a receiver change whose parity's place still waits).
  The model counts every such event as written to the queue. No test reaches
  these losses.
* The cycle of a pass start and of an interleaved row start, which the pins
  do not show. The model takes the estimates given in section Interleaved
  runs of the model, which matter only for a fault or commit close to them.
* The random rows draw 16 to 20 shots a pass, so the upper end of the
  shot-count range is reached only by ``top_dr13_intensity`` and the
  measurement tests at 1,024 shots.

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
   ``router/router.sby``       whole router, 2 ports, 16 pixels,      k-induction, depth 2;       ``rt_fv_sim``,
                               2-entry port FIFOs, 4-entry bank       filtered rows bounded to    ``cm_fv_sim``
                               queues, 2-copy marker lines            17
   ``coinc/coinc.sby``         one coincidence marker, 4 pixels a     k-induction, depth 4, at    ``cm_track_fv``, and
                               port, tracked event and marker         4 and 8 copies; reach       every ``cm_`` and
                               invariants                             covered to 16               ``rt_`` test
   ``framing/framing.sby``     formatter at 2 and 4 pixels, framing   k-induction, depth 2        ``fr_two``, ``fr_four``
                               of two- and three-beat records and
                               error records
   ``framing/framing_prove``   formatter at 2 pixels with error       property directed           ``fr_two``
                               queues of 2 places, framing            reachability
   ``framing/framing_record``  formatter at 8 pixels, pixel records   bounded to 8                ``fr_tiny``
   ``framing/framing_rows``    formatter at 2 pixels, progress        bounded to 13               ``fr_two``
   ``ghost/ghost.sby``         ghost stage at 16 pixels, one free     bounded: 48 for order,      ``gf_check``,
                               result a cycle in the slot's lane,     fields and leave bound,     ``gf_check_small``,
                               reduced candidate data                 40 for candidates, 36       ``gf_check_large``
                                                                      with a free reset; reach
                                                                      of each way out
   ==========================  =====================================  ==========================  =======================

The router proof shows that a watched event, any one presented, leaves its
bank queue once and unchanged, or not at all when it was dropped, that no
later event of its port overtakes it in its bank, and that every event has
left or been dropped 13 quiet cycles after the last one. For a tracked
pixel-shot it shows that the pixel's discard count rises at the retire exactly
when one of its events was dropped or its port went down, and that a
pixel-shot counted as discarded delivered nothing unless its port went down.

The marker job proves, for any traffic with the filter enables held from
reset, that a tracked event, any one that enters the line, leaves the marker
exactly once if it is owed: pushed with its own fields, rejected once and
counted in its pixel's total of its half, or lost behind a full output stage
and reported by ``o_overrun`` with its fields. A copy that is not owed never
leaves, an event outside the coarse range is never a reject, and under a
hold ``H`` kept from reset the copy leaves the line by cycle ``c0 + H + 2``.
It also proves that the reject totals and decrement follow the rejects
decided, and that filtered pushes keep to the specified push credit and
happen whenever credit and port FIFO allow. It proves these with lines of 4
and of 8 copies, together with the marker's own invariants. It does not
check marks or matches, so which of the three ways an event takes is not
proved. The owed invariant indexes the output stage as a pointer sum,
because the formal reader misreads an index cast from an integer sum (see
the known issues).

The ghost stage job checks that every result taken from a lane leaves the
stage once, with its own fields and candidates in order, a candidate at the
cap never dropped and a ghost count that matches, that a row without
rejection passes in the cycle it is taken, that a ghost row's results leave
in pixel order within the bound of section Ghost Rejection, and the ghost
statistic. It is bounded, because the checker sees only the stage's ports
and induction needs invariants over the stage's group slots and queues. It
does not decide which candidates are ghosts, which the unit and top-level
tests check against their references.

The router statements above are proved with unfiltered rows. With the
coincidence marker in the router, their induction closes on invariants that
the marker and admission carry in their own assertion sections, which show
among other things that the marker owes nothing while no row parity is
filtered. The router job's README lists them, and they run as concurrent
assertions in every router and marker test.

With every row filtered, task ``coinc`` of the router job shows from reset,
for 19 cycles, that an admitted event leaves once, is counted in one reject
total or is lost when its copy leaves the line, never two of these, that
nothing leaves or is counted that was not admitted, that the reject
decrement follows the totals, and that every presented event is settled in
its half once the router has drained. The coarse bins and width of each
parity are free and corrected times run from -2, so events outside the
coarse range are reached. It is a bounded check with events in the first 9
cycles only, and its restrictions are listed in the job's README.

The framing proof shows, for any number of rows and any backpressure, the
header, the pixel records in order, exactly the error records that the queue
of the row's parity held at the last pixel beat, and the trailer with its row
and count. Pixel record contents and the progress bound are bounded checks
only, and the bound of ``p_progress`` lies beyond the depth of its job.

Fault table
===========

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv``
to a copy of the repository and runs the tests whose names start with the
prefix in its row, shortest first, until one of them fails. A fault that
none of its tests catches needs a new or extended test, an equivalence
proof with eqy, or one of at most two waivers with a reason. A copy that
does not build and a test that reaches the wall-clock limit count as
failures, never as kills. At release the table held 32 faults drawn across
the units. Row interleaving added 12, drawn only from the lines it changed:
5 in the sequencer and shot table, 4 in the histogram bank and 3 in the
pile-up lane. The split of the shot sequencer into three modules rewrote the
lines of three sequencer rows, which left the table, and added 4 drawn from
the lines it changed. Coincidence filtering added 9, again drawn from the lines
it changed: 4 in the marker, 2 in the pile-up lane and one each in the register
block, the formatter and the pass tracker. It rewrote the decrement line of one
sequencer row, which left the table. The table's README gives the draws, the
outcome of each fault and the proofs.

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
   2    Where does the lane source stand in the same-cycle order of     lane records may come anywhere in
        the error queues? The stream section lists the receivers,       their packet
        sequencer, router and DMA only.
   3    What are ``unit``, ``pixel`` and ``pixel_ok`` of the receiver   all zero
        and sequencer records?
   4    What is the parity of a stray strobe between the fine pass      the row of the latest pass start
        end of one row and the start of the next?
   5    An event checked in the last live cycle of its tag is           the router section is followed, the
        forwarded, but reaches the router after the retire, where it    event is an orphan
        is an orphan with no discard counted.
   6    The header gives ``coinc_min`` and ``coinc_window`` of the      zero when ``coinc_en`` is clear, so
        row, whose reset values are 1 and 16. Are they sent for an      an unfiltered header is that of
        unfiltered row?                                                 release 1.1
   7    Does the admission stage of the neighbor port see a port go     the same cycle
        down in the same cycle as the port's own stage?
   ===  ==============================================================  ======================================
