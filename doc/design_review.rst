.. =============================================================================
.. design_review.rst : faults found in the architecture and their cover
.. =============================================================================

=============
Design Review
=============

.. sectnum::

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan against the
requirements gave six more cases, and integration of the units found ten
more. The accumulator specification for four sub-banks per half had a review
of its own, by a reviewer who had only the requirements and that section,
and so had the plan of row interleaving. Each fault
is listed below with its fix and the tests or runs that cover it. Test names
are those of the lists in ``dv/tests/``, and every listed test passes unless
the row says otherwise.

Architecture review
===================

The faults of the first review are given in the table below.

.. list-table:: Architecture review
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - Late photons of a shot near the window end arrive after a retire time
       of window plus link latency, so they are dropped as late after earlier
       events of their pixel-shot were binned.
     - The retire-time minimum counts the coarse range, dither, reference
       limit, calibration, link latency and the port backlog. In-flight
       counting starts at the receiver. A coarse range that does not fit
       32,768 steps with the margins is refused at commit.
     - ``seq_edge``, ``bm_edges``, ``acc_hits``, ``ro_order``,
       ``rg_regs_rules``, ``top_dr01_retire``
   * - DR-2
     - high
     - Discard counts, out-of-window totals and flags had one copy per pixel,
       so the next coarse pass changed the row being read out.
     - All per-pixel pass state is kept per half.
     - ``rt_two_pass``, ``bm_edges``, ``acc_saturate``, ``acc_random``,
       ``top_dr02_halves``, ``top_dr02_discards`` (threshold discards in
       both rows under the full scoreboard), ``top_admit_dr02_large`` and
       ``top_admit_dr02_small`` (refusals at a mid threshold in C(r+1)
       during R(r), discard counts of both halves compared), the random rows
   * - DR-3
     - high
     - Two maxima of one broad return were both kept, so the ambient went
       negative. Eight candidates could leave no bin outside the spans.
     - Non-maximum suppression on insertion, union count of the excluded
       bins, clamp at zero, and a flagged whole-range fallback.
     - ``pk_flat``, ``pk_dr3``, ``top_dr03_suppression``
   * - DR-4
     - medium
     - A seed scaled by the fine denominator was written before that
       denominator was known.
     - The zoom table holds the unscaled coarse sum and coarse denominator,
       and the lane scales them at readout.
     - ``pu_dr4``, ``top_dr04_fine_discards``
   * - DR-5
     - medium
     - One error queue served two rows in flight.
     - Two queues by row parity, and the formatter drains only its row's.
     - ``of_next_row_err``, ``top_dr05_error_rows``, the random rows, formal
       job ``framing`` (error-event group by induction at 2 and 4 pixels)
   * - DR-6
     - high
     - A commit during the fine pass changed the settings of the row in
       flight.
     - Two active sets selected by row parity, loaded at the row start.
     - ``rg_regs_midrow``, ``top_dr06_shadow``, ``top_shadow``
   * - DR-7
     - high
     - A port down for part of a pass left the denominators at the full shot
       count.
     - A down port closes its open pixel-shots, and every valid shot that
       overlaps a down interval is subtracted once for each of its pixels.
     - ``rx_down``, ``rt_port_down``, ``rt_once``, ``top_dr07_port_down``
   * - DR-8
     - high
     - Stopping a dump after an error response left issued bursts without
       their data, so the row never ended.
     - After an error the DMA issues no address, completes every issued burst
       with strobes low, collects every response, then releases readout.
     - ``dma_slverr_first``, ``dma_decerr_first``, ``dma_slverr_mid``,
       ``dma_decerr_mid``, ``dma_err_late``, ``dma_err_next_row``,
       ``dma_decerr_next``, ``top_dr08_dma_error``, ``top_dr08_next_row``.
       A response that returned after the next row of the same parity had
       started its dump stopped that row instead. Each burst now carries its
       row in its write ID, and an error stops only its own row's dump.
   * - DR-9
     - medium
     - One parity fault was counted both as a parity error and as a segment
       slip.
     - The partner half of a parity-dropped event is dropped silently, and a
       slip counts only with good parity on both halves.
     - ``rx_segment``, ``top_dr09_link_classes``
   * - DR-10
     - high
     - A coarse dump of 512 bins cannot leave through the 128-bit port within
       the zoom budget.
     - None is possible at this port width. The specification states that a
       row with a coarse dump misses the zoom target.
     - ``dma_rate``, ``top_dr10_coarse_dump`` (20.6 us measured)
   * - DR-11
     - medium
     - The zoom budget left out the port backlog.
     - The budget was recomputed with the backlog term.
     - ``top_meas_b512_w0_s16``, ``top_meas_b512_w1_s16``,
       ``top_meas_b246_w3_s16``. The 1,024-shot cases do not finish within
       the watchdog and are listed as known issues.
   * - DR-12
     - high
     - With SPADS of 16 the corrected bin was scaled down by SPADS, so the
       square-root threshold missed weak echoes.
     - The corrected bin is ``h x D x SPADS / live``.
     - ``pu_dr12``, ``top_dr12_spads16``
   * - DR-13
     - medium
     - A 64-event burst every shot for 1,024 shots overflowed a 16-bit
       intensity.
     - Intensity is signal per shot in UQ10.6 and saturates with a flag.
     - ``rg_directed``, ``top_dr13_intensity``
   * - DR-14
     - medium
     - A plateau gave a zero parabola denominator, and a large walk entry on a
       first-bin echo wrapped the range.
     - The parabola falls back to the centroid, and a negative time is
       clamped to zero with a flag.
     - ``rg_directed``, ``rg_random``, ``lm_directed``, ``top_dr14_clamp``,
       ``top_dr14_plateau``. With the peak at the lowest bin of the largest
       value, a plateau inside a window gives a positive denominator and the
       vertex half a bin on. A zero denominator arises only at bin 0
       through the padding, and both cases are tested.
   * - DR-15
     - high
     - Found after the first units ran. With two single-port sub-banks per
       half, every update read one and later wrote the same one, so on
       uniform random words each sub-bank was busy every cycle and the
       write buffer could not drain (0.824 updates a cycle).
     - Four sub-banks per half, interleaved by the two low word-address bits
       after the word swap, and a write buffer that drains into every
       sub-bank that is not read in the cycle.
     - ``acc_rate`` (0.998 a cycle on uniform random words, 1.000 on a flat
       return, one word and two alternating words, 0.502 on distinct words
       of one sub-bank), ``acc_rate_small``, formal job ``accum``
       (``count`` by induction, ``readback`` bounded), ``acc_count_sva``
   * - DR-16
     - high
     - Found after the first units ran. One dead-span seed per fine window
       kept coarse events before the window counting after they had left
       the dead span, so the live count of a bin 4 ns into a window after a
       strong earlier return was 40% of the true value.
     - The fine lane subtracts, for every fine bin, the coarse counts that
       have left its dead span, pro rata inside a coarse bin. The coarse
       counts are kept in each lane as a record of the pixel's coarse
       readout (running sum and count, behind the RAM wrapper) rather than
       per window in the zoom table, because a per-window copy could only be
       filled after the window is placed, which would need a second buffer
       of the same bins.
     - ``pu_seed_leave``, ``pu_random``, ``pu_dr4``,
       ``top_dr16_seed_leave`` (2,048 fine bins, 1,062 with a partly left
       seed), ``top_meas_*`` (accuracy)

Second reading of the plan
==========================

The six cases of the second reading are given in the table below.

.. list-table:: Second reading
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-1
     - high
     - A row start copied the shadow set only when a commit was pending, so a
       single commit applied to every other row.
     - Without a pending commit, a row start copies the other parity's set.
     - ``rg_regs_rows``
   * - SR-2
     - high
     - An admission discard followed by an orphan, or a port-down shot
       followed by an orphan, subtracted one lost pixel-shot twice, and the
       denominator could go negative.
     - One discarded bit per pixel and tag, counted once when a valid shot
       retires.
     - ``rt_once``
   * - SR-3
     - high
     - The retire-time minimum allowed a backlog of 64 events, while a flat
       return at the full load with a burst queues 184 events on one port.
     - The backlog term is 184 events plus a margin of 48, 464 cycles. The
       budgets were recomputed.
     - ``top_dr01_retire``, ``top_meas_b512_w0_s16``
   * - SR-4
     - medium
     - One seed per fine window keeps subtracting earlier coarse events after
       they have left the dead span inside the window.
     - Fixed with DR-16. The fine lane subtracts each coarse count as its
       bin leaves the dead span.
     - ``pu_seed_leave``, ``top_dr16_seed_leave``
   * - SR-5
     - medium
     - Legal settings gave fine windows narrower than a coarse bin, so a
       short pulse fell outside its window.
     - A commit is refused when the fine window span is shorter than one
       coarse bin.
     - ``rg_regs_rules``
   * - SR-6
     - high
     - A long output stall let the coarse pass of row r+2 start while row r
       still used its active set and error queue.
     - The coarse pass of row r+2 waits until row r's trailer is accepted.
     - ``seq_schedule``

Integration
===========

The faults found when the units ran together, and later under the full
scoreboard and the measurements, are given in the table below.

.. list-table:: Integration
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - IN-1
     - high
     - A flat return on every pixel, with each port sending its pixels in the
       same order, sent most port heads to one bank at once. A bank queue
       took one head a cycle, so the port FIFOs overran on clean traffic
       (855 events in one test).
     - A bank queue takes every head that targets it in the same cycle while
       it has room for all ports.
     - ``top_dither_edges``, ``top_edge_bins``, ``top_dr15_flat``,
       ``top_meas_b512_w0_s16``
   * - IN-2
     - medium
     - Events of every pixel of a bank at the same bin fell in one sub-bank,
       which serves one update per two cycles.
     - The two low bits of the word index are XORed with the local pixel
       modulo 4, so a flat return spreads over all four sub-banks of a half.
     - ``acc_rate`` and ``acc_rate_small`` (flat return at 1.000 updates a
       cycle, with the spread over the sub-banks checked), ``acc_random``,
       ``bm_random``, ``ro_order``

   * - IN-3
     - medium
     - With an ambient of zero the threshold was zero, so a placed fine
       window with no counts reported an echo of zero signal.
     - A programmable minimum signal count (``MIN_SIGNAL``, at least one,
       refused at zero by a commit rule) is added to the fine echo test.
     - ``pk_empty``, ``top_empty_window``
   * - IN-4
     - high
     - Accuracy missed 99% at 2 ns (97.73%) and 8 ns (98.25%). The single
       fine seed per window counted the coarse bins between the window start
       and the candidate's bin twice and never left the dead span, which
       moved the peak by 0.3 to 1 bin in live-clamped pixels. The accuracy
       script also took window starts from the events, which was wrong for
       sparse windows.
     - Fixed with DR-16, and the script takes the windows from the zoom
       placement of the model. The measurement rows now set 16 SPADs and
       the sensor's dead span, as the scene has.
     - ``make measure`` (100% at every point, at least 1,018 echoes each)
   * - IN-5
     - medium
     - More than seven stray strobes waiting lost error events silently, and
       a later stray could overwrite the parity of an earlier one.
     - Strays wait as a count of up to 15 for each parity, take turns with
       invalid shots, and an event that finds no place is counted as lost in
       its row's trailer and in ``ERR_DROPPED``. Every place an error event
       can wait is listed in the errors section with what happens when it
       fills.
     - ``seq_errors``, ``top_err_strays``, ``of_err_overflow``
   * - IN-6
     - medium
     - From a random start state ``o_fire`` was high at the first clock edge
       in reset, and the stream, AXI and APB handshake outputs could be high
       before the first reset edge.
     - These outputs are gated by ``i_rst_n``, so they are low from the
       start of reset.
     - ``top_apb_first``, ``top_stall`` and ``top_reset_mid`` from random
       start states, ``make gls`` (reset from unknown state)
   * - IN-7
     - high
     - In the first row the pile-up lanes loaded the coarse denominator of
       the zoom entry for coarse items too. The entry is not written before
       the row's zoom decision and its flops have no reset, so on the
       netlist from unknown state the value was unknown, passed the seed
       products although the seed is zero, and reached the candidates, the
       zoom entries, the fine pass and the handshake outputs. The row never
       ended.
     - A coarse item takes a denominator of one, and an assertion checks
       that no coarse item loads the zoom entry. The peak detector and the
       readout sequencer read the zoom entry for fine items only.
     - ``make gls`` (``top_row_small`` from unknown state and from a random
       start), every top-level test (assertion ``a_coarse_denom``)
   * - IN-8
     - medium
     - The whole-block synthesis missed 2,222 ps by about 95 ps in both
       builds. The row settings ran from the register block into the peak
       detector's products, and each stage was sized down until its own
       estimate had no time left, which the wires of the whole die then
       exceeded.
     - The peak detector and the pile-up lane register the row settings
       they use, and the wide sums and products of the peak detector are
       split into halves over more stages. A set loads at its row start,
       long before the first bin of that row reaches a lane, so every pixel
       still uses the set of its own row. The router holds each port FIFO
       head in a register and writes the bank queue from a registered stage.
       The divider, the range sums and millimetre product, the bin mapping
       picks, the ToT sum update, the DMA issue, the shot table search and
       the APB write merge are split or started a stage earlier. Synthesis
       builds every stage for 80% of the period.
     - ``make synth``, ``top_shadow``, ``top_dr06_shadow``, ``pk_random``,
       the router, accumulator, range, DMA, sequencer and register unit
       tests, ``make formal`` (router, accumulator)
   * - IN-9
     - low
     - The bank queue head was read at a 7-bit pointer into the 96-entry
       array, so a pointer past entry 95, which no reset reaches, read past
       the end of the array. Simulation gave x there and the netlist any
       value, and the proof of the routed netlist had to take that read as
       any value.
     - Each column's entry is picked by a compare with every existing row,
       so a row past the last reads zero. The read pointer wraps at entry 95
       by a compare, and an assertion keeps both pointers inside the array.
       The routed netlist is proved with undefined values free.
     - ``make elab`` (no read past an array end), the router unit tests,
       ``make formal`` (router), ``make pnr`` (bank queue and router)
   * - IN-10
     - low
     - The RAM wrapper selected the read data of a macro memory by a
       registered tile index one bit wide even when the memory had one tile,
       as the coarse record of the pile-up lane has, so an index of one read
       past the single tile. The flop form read its array at an address past
       the depth when the depth was no power of two.
     - The tile of a read is registered one-hot and selects the read data
       by an AND-OR, and a memory of one tile reads its macro directly. The
       flop form ignores an address past its depth.
     - ``make elab``, ``ram_shapes``, the accumulator and pile-up unit
       tests, ``make pnr`` (histogram bank and pile-up lane)

Accumulator specification
=========================

The faults found in the specification of the four-sub-bank accumulator,
before its RTL was written, are given in the table below. Each was fixed in
the specification and the RTL.

.. list-table:: Accumulator specification review
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - AR-1
     - high
     - An update accepted during the clear after reset met a row zero on the
       same sub-bank, or read a word kept from before the reset, and an
       update of a half accepted during the clear of that half was erased.
     - An update of a half comes only after a pass start of that half, and
       the pass control starts a pass only after the half's clear. A pass
       end that arrives during a clear waits in the queue.
     - ``acc_reset``, ``top_reset_mid``, assertion
       ``a_update_after_pass_start``
   * - AR-2
     - medium
     - The room rule of the item buffer ignored reads in flight, so a lane
       stall could lose an item whose word had already been zeroed.
     - The rule counts every read until its item is taken. The RTL already
       did so.
     - ``ro_order`` with a 300-cycle lane stall, assertion ``a_item_room``
   * - AR-3
     - medium
     - Bin mapping was given a fixed latency of four cycles, which bank
       backpressure cannot honour.
     - The stages advance together, and out-of-window events hold with
       them.
     - ``bm_random``, ``bm_random_small``
   * - AR-4
     - medium
     - A readout could start while sums of its half were still in the write
       buffer, so a count was missed by the readout and landed in the
       cleared half.
     - A pass ends only when the bank is no longer busy with that half, and
       a readout command on a busy half is a protocol error.
     - ``top_dr02_halves``, ``top_rows_overlap``, assertions
       ``a_half_exclusive`` and ``a_buf_write_issued``
   * - AR-5
     - medium
     - The in-flight decrement of an out-of-window event had no port or
       cycle, so it could fall in the cycle of an update's decrement and be
       lost.
     - Bin mapping has its own decrement outputs with a stated cycle.
     - ``bm_edges``, ``bm_random``
   * - AR-6
     - low
     - The merge in the sum stage did not name the bin, so an even and an
       odd hit on one word could both land on the even bin.
     - Each update adds one to its own bin, each bin held at 4,095 on its
       own.
     - ``acc_saturate``
   * - AR-7
     - low
     - Matching by address alone merged an update of one half into a word
       of the other at a pass change.
     - Every match is by half and address.
     - ``acc_hits``
   * - AR-8
     - low
     - The saturation pulse was given as two or three cycles after
       acceptance.
     - Three cycles for an update that read its word, two for one that
       merged.
     - ``acc_saturate``
   * - AR-9
     - low
     - Readout commands that break the one-access-per-sub-bank rule were
       stated only as sequencer behaviour.
     - They are protocol errors at the bank, with assertions.
     - assertions in every bank test
   * - AR-10
     - low
     - The area ratio of the small build was given as 9.7.
     - Corrected to 9.8.
     - none needed

Row interleaving
================

Row interleaving, which is later work and not built, was reviewed before its
design by a reviewer who had the requirements, the plan and the block's
specification, and no RTL. The faults shown are given in the table below
with the fix now in the plan. Each will be covered by the test named when
the feature is built.

.. list-table:: Row interleaving review
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - IR-1
     - high
     - The ToT sums have one copy per pixel and window, cleared at every
       fine pass start. Interleaved, F(r+1) starts while R(r) has not yet
       read row r's sums, so every echo of row r takes the walk entry of a
       near-zero mean ToT.
     - ToT sums per half, written by the event's half, cleared only at a
       pass start of their own half and read by the readout item's half.
     - ``top_il_ir1_large``, ``top_il_ir1_small`` (two interleaved rows
       with different scenes and ToT distributions and a steep walk table,
       ranges against the model), ``acc_interleave``,
       ``acc_interleave_small`` (sums of each half kept while the other
       accumulates), ``pk_`` tests (sums read by the item's half)
   * - IR-2
     - medium
     - Events and faults without a shot tag are credited to the latest
       pass. With C(r) tags still live after C(r+1) starts, a parity error
       of row r flags row r+1's pixel, a port-down record goes to row r+1
       only, and a stray strobe takes the latest row's parity.
     - While tags of two passes are live, a tagless link error flags the
       pixel in every half with a live tag, port-down and relock events are
       raised once for each parity with a live tag, and a stray strobe takes
       the parity of the pass that is firing.
     - ``top_il_ir2_large``, ``top_il_ir2_small`` (parity error, port
       down and stray strobes in the retire window of a pass boundary, flags
       and error records of both rows against the model), ``rx_parities``,
       ``rt_interleave``, ``rt_random_il``, ``seq_il_invalid``
   * - IR-3
     - medium
     - A coarse dump slows one coarse readout to about 18 us, so the other
       row of an interleaved pair misses the zoom target, and a dump on the
       second row delays the first row's fine readout past 15 us.
     - A row whose active set enables a coarse dump runs unpaired. Fine
       dumps keep the pairing.
     - ``top_il_ir3_large``, ``top_il_ir3_small`` (a coarse dump on a
       middle row of an interleaved run), ``seq_il_dump_first``,
       ``seq_il_dump_second``

Row interleaving integration
============================

Building and integrating row interleaving found the faults below, in the
plan, the specification or the model. Each is fixed as given.

.. list-table:: Row interleaving integration
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - IL-1
     - medium
     - The tags of the pass before took the retire time, reference timeout
       and limit of the sequencer's latched settings, which the next pass
       start overwrote while those tags were live. With a shorter retire
       time in the next row's set, a tag of row r retired early and its late
       events became orphans.
     - Each shot keeps the settings of its own pass, and tags retire in fire
       order, one a cycle, so a tag that comes due before the tag fired
       ahead of it retires in the cycle after that one.
     - ``seq_il_vary`` (odd rows with other shot counts, period and retire
       time), ``seq_il_pairs``
   * - IL-2
     - medium
     - With tags of both parities live, a port can go down and relock in
       consecutive cycles (PRBS mode, or limits of 1). The receiver raises
       two events for each change, one a parity, and can present one a
       cycle, so the second change finds the first change's copy still
       waiting.
     - The receiver keeps one waiting event a parity, parity 0 first. The
       copy that finds its place taken is lost and counted in the trailer of
       its parity, in ``ERR_DROPPED`` and by the overflow interrupt, like any
       error event lost before the queues.
     - ``rx_parities``
   * - IL-3
     - low
     - An interleaved pass starts up to one shot period before its first
       fire, because the first shot waits for the period after the last
       shot of the pass before. A stray strobe in that window belongs to
       the new pass by the rule of the latest pass start, and the model took
       it for the old one from the fires.
     - The specification keeps the rule. The model takes each interleaved
       pass start from a monitor and lists that tap among the known
       weaknesses.
     - ``top_rand_large_9``, ``top_il_ir2_*``
   * - IL-4
     - low
     - A pass start of a half clears that half's ToT sums. If a fine
       readout of the half were still in the lanes, the peak detector would
       read cleared sums for its last windows.
     - No change: a coarse pass starts only after the row two before it has
       closed, which is after its fine readout has left the lanes, and a
       fine pass follows a coarse readout, whose sums are not read. The
       accumulator section states the rule.
     - ``acc_interleave``, ``top_il_short_*``

Coincidence filtering
=====================

The neighbor coincidence filter was reviewed before its design by a reviewer
who had the requirements, the plan and the block's specification, and no
RTL. The faults shown are given in the table below with the fix that the
plan and the specification now hold, and the tests and runs that cover
each.

.. list-table:: Coincidence filtering review
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - CF-1
     - high
     - A hold sized from one 64-event burst (128 cycles) misses partners
       on adjacent ports that are a whole port backlog apart. A wall across
       the row with port 0 sending pixel 15 last and port 1 sending pixel
       16 first puts every partner pair 226 to 254 cycles apart, and both
       pixels lose the echo into their reject totals.
     - The minimum hold covers the backlog of one port and shot (464
       cycles) plus the window, and commit rule 13 checks the 464. The
       line holds ``COINC_HOLD_MAX / 2`` = 240 copies a port in flops
       (section Coincidence Filter, Minimum hold and Line size).
     - ``tc_coinc_cf1_*`` (wall across a port boundary at the target load,
       boundary pixel last on one port and first on the next, every record
       against the model), ``tc_coinc_cf1_limit_*`` (partners at the
       contract's backlog), ``cm_hold_edge``, ``cm_boundary``
   * - CF-2
     - high
     - Events held until their hold ends or their tag retires leave
       together at the retire, so the last coarse shot's events reach the
       bank queues about 230 cycles late and the 512-bin zoom decision
       misses 12 us.
     - An admitted event leaves once its mark is final and only its copy
       stays. A retire counts the tag's unmatched admitted copies in one
       cycle and sends the count to the in-flight count, so a pass end
       needs no flush of the line.
     - ``cm_retire``, ``cm_tag_reuse``, ``cm_random`` (push and reject
       cycles against the reference), ``seq_reject``, ``seq_il_reject``,
       the filtered points of ``make measure`` (``top_meas_cf_*``,
       including the late-event points)
   * - CF-3
     - medium
     - The first echo events of pixels 15 and 16 enter the markers of
       ports 0 and 1 in the same cycle. Each compares only with held copies
       of the other, so the pair is never tested and both are rejected.
     - Each probe is compared with the probes of the adjacent ports in the
       same cycle and with the copies in its own line, which the probe
       enters in its compare cycle, so every pair is tested once.
     - ``tc_coinc_cf3_*`` (same-cycle partners on adjacent ports and
       back-to-back partners on one port, both builds), ``cm_adjacent``,
       ``cm_back_to_back``, ``cm_boundary``
   * - CF-4
     - medium
     - Port 1 down for a whole filtered row with ``coinc_min`` 2: pixels
       15 and 32 lose every partner on one side and report a full
       denominator, no echo, zero ambient and no flag.
     - In a filtered row a valid shot that overlaps a down interval of
       port ``k`` is a discarded pixel-shot of the two pixels next to the
       port's group and sets their link flag. A link error also flags the
       neighbors of its pixel.
     - ``tc_coinc_cf4_part_*``, ``tc_coinc_cf4_whole_*``,
       ``tc_coinc_cf4_parity_*``, ``tc_coinc_down_il_*``,
       ``tc_coinc_link_il_*`` (denominators and flags against the model)
   * - CF-5
     - medium
     - With a dead span of 0 and strong ambient, the uniform reject rule
       leaves the neighbors' live fraction in the filtered bins, so the
       corrected ambient falls from 1.00 to 0.22 across the range.
     - The lane adds the rejects to the dead-span sums as a uniform
       density and divides out the neighbors' live fraction once more for
       ``coinc_min`` 1 and row ends and twice for ``coinc_min`` 2. A
       filtered row with a dead span of 0 is refused at commit.
     - ``pu_filtered``, ``pu_lane_*``, ``lm_coinc_cases`` (integer rule
       against the lane model), ``tc_coinc_rule13_*``, ``rg_regs_coinc``
       (dead span 0 refused), ``top_coinc_physics_*`` (surviving shares and
       flatness against the photon-physics model)

Coincidence filtering integration
=================================

Building and integrating the coincidence filter found the faults below, in
the specification, the RTL or the testbench. Each is fixed as given.

.. list-table:: Coincidence filtering integration
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - CFI-1
     - high
     - Partners H - 1 and H - 2 cycles apart, with an unfiltered event of
       the other parity on the same port in the cycle the first copy
       leaves: the copy became final only in its leave cycle, lost the push
       to the unfiltered event and was lost as an overrun, inside the
       sensor contract.
     - A two-entry output stage takes a final copy a cycle before its push,
       also in its leave cycle, so the unfiltered push no longer competes
       with the line.
     - ``cm_hold_edge_mixed``, ``cm_loss``, ``tc_coinc_mixed_il_*``
   * - CFI-2
     - high
     - The top level left the router's calibration and hold inputs
       undriven and did not take the reject decrements to the shot
       sequencer, so every filtered row with an event hung after its coarse
       pass, and statistic slot 79 read a random start value.
     - The top connects the router's filter ports, and the pass tracker
       subtracts the reject decrements from each half's in-flight count.
     - ``tc_coinc_smoke_*``, ``seq_reject``, ``seq_il_reject``, every
       top-level test (slot 79 read after reset)
   * - CFI-3
     - medium
     - The header table gave the row's ``coinc_min`` and window in every
       header, which would change every unfiltered header from release 1.1
       (those bits were reserved zeros).
     - Bits 50:41 are zero when ``coinc_en`` is clear. The stream section
       states it, and the model follows it.
     - every unfiltered top-level test, ``of_totals``
   * - CFI-4
     - medium
     - After the marker was added, the router proof's induction for
       unfiltered rows no longer closed: the step could start with stale
       owed copies in the line, which pushed events or raised overrun
       decrements with nothing behind them.
     - Invariants of the marker's line, output stage and owed events, and
       of admission's held loss, proved with the router and in a marker
       job of their own.
     - ``make formal`` (router tasks ``deliver`` and ``whole``,
       ``dv/formal/coinc``)
   * - CFI-5
     - medium
     - The hold was taken at the edge of a ``CTRL`` write with
       ``RUN_START`` while ``RUN_BUSY`` was clear, but a run ending at that
       edge still let the sequencer start the next run, which then kept
       the old hold.
     - The hold is taken at the edge where the start pulse finds the
       sequencer idle.
     - ``rg_regs_coinc``, ``tc_coinc_rule13_*``
   * - CFI-6
     - medium
     - A short reset could store the reciprocal of ``coarse_bins`` of row
       parity 1 under parity 0, so the first filtered pixel after it took
       the wrong reject density.
     - The parity tag of the reciprocal's pipeline is kept out of reset,
       so a reset never stores one parity's result under the other, and an
       assertion checks that the reciprocal has settled before a filtered
       item.
     - ``pu_filt_reset``, ``pu_filt_il``
   * - CFI-7
     - low
     - The filtered CF tests of the top level handed the model no
       admission decisions, so the model fell back to the threshold rule
       and its admission faults went unreported.
     - The tests enable the admission monitor and fail on any admission
       fault of the model.
     - ``tc_coinc_*``
   * - CFI-8
     - low
     - Fault M59 (a truncated window start in the fine reject term)
       survived every pile-up test, because no filtered fine window lay
       just past a multiple of 8,192 steps.
     - New pile-up case with a filtered window starting at step 8,256.
     - ``pu_far_window``
   * - CFI-9
     - low
     - The new random totals of the accumulator testbench moved its later
       draws, and in Verilator its interleaved case then ended a pass while
       one readout waited and another ran, which the shot sequencer never
       does, so the readout sequencer's schedule assertion stopped it.
     - The testbench ends a pass only while at most one readout waits or
       runs, as the sequencer does.
     - ``acc_interleave`` in both simulators

Coincidence filtering fixes
===========================

A review of the built filter found the faults below before its release. Each
is fixed as given, in the specification first and then in the RTL and the
transaction model.

.. list-table:: Coincidence filtering fixes
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - CFF-1
     - medium
     - A filtered row at 128 coarse bins of 1 ns with strong ambient light:
       the reject total counted non-coincident events at any corrected
       time, and the pile-up lane spread it over the coarse range, so the
       dead-span sums overstated the rejects by about 15% (4.5% at 512
       bins of 1 ns) and the corrected ambient rose along the range.
     - An admitted event outside the coarse range is final at entry. It is
       pushed and bin mapping counts it out of window, so the reject total
       holds only rejects inside the range and every admitted event is
       still counted once.
     - ``tc_coinc_outside_*`` and ``tc_coinc_outside_il_*`` (128 bins of
       1 ns, ambient over the whole arrival span, every field against the
       model, out-of-window and reject totals against the sensor's own
       count), ``top_coinc_physics_b128``, ``top_coinc_physics_b128m2``
       (flat corrected ambient), ``cm_coarse_range``, ``cm_coarse_range_s``
   * - CFF-2
     - high
     - Commit rule 13 checked ``GLB_COINC`` only when a filtered row was
       committed, and a run took the hold at its start unchecked. A write
       of 300 after the commit ran the filter below the minimum hold, so
       partners a port backlog apart were lost into the reject totals.
     - A write of ``GLB_COINC`` that would leave the hold below 464 or
       above ``COINC_HOLD_MAX`` is refused with PSLVERR and changes
       nothing. Rule 13 no longer names the hold.
     - ``tc_coinc_hold_refused_*`` (illegal writes after the commit, a
       read in the first cycle after each refusal, the run keeps the legal
       hold), ``tc_coinc_hold_ends_*`` (464 and 480), ``tc_coinc_hold_edge_*``,
       ``tc_coinc_hold_exact_*``, ``tc_coinc_rule13_*``, ``rg_regs_coinc``,
       assertion ``a_hold_in_range``
   * - CFF-3
     - high
     - Interleaved filtered and unfiltered rows at queue threshold 63: a
       64-event burst on a filtered boundary pixel whose partner came late
       was released at one event a cycle, filled its bank queue, and an
       unfiltered event of the other row on the same port could be lost to
       a port overrun inside the sensor contract.
     - The marker paces its filtered pushes with a credit to at most
       ``floor(n / 2) + 2`` in any ``n`` cycles, the port rate, so a
       filtered burst loads its bank as an unfiltered one does.
     - ``tc_coinc_pace_il_*``, ``tc_coinc_pace_burst_il_*`` (threshold 63,
       a late-partnered 64-event burst beside an unfiltered row on the same
       port, nothing lost), ``cm_late_burst``, ``cm_paced_mixed``, assertion
       ``a_pace``, property ``p_pace`` of ``dv/formal/coinc``
   * - CFF-4
     - medium
     - With the pushes paced, the two-entry output stage is full at the
       start of every other cycle of a drain, so a copy made final only in
       its last compare (a late partner of one burst event) found the stage
       full at its expiry and was lost as an overrun.
     - The output stage holds four events. Ordinary takes use two of them,
       and the expiring owed final copy may use all four.
     - ``cm_late_burst``, ``cm_late_burst_s`` (late partners finalizing
       copies in their last compare, both pace phases), ``cm_paced_mixed``,
       ``cm_loss``; both late-burst cases lose events with the two-entry
       stage
   * - CFF-5
     - medium
     - The marker's accounting had no unbounded proof: only its line
       bookkeeping was proved, and filtered rows through the router were
       checked to depth 17, so an owed event pushed twice or never counted
       could pass.
     - Induction proof at a small line that every owed event leaves
       exactly once, as a push, a reject or a counted loss, with a tracked
       event chosen by the prover, and the same property as an assertion in
       the simulator.
     - ``make formal`` (tasks ``line`` and ``deep`` of ``dv/formal/coinc``,
       induction at depth 4 with lines of 4 and 8 copies; the router task
       ``coinc`` is bounded to depth 19), ``cm_track_fv``,
       ``cm_track_fv_mixed``, assertion ``a_account``
   * - CFF-6
     - medium
     - No gate-level run passed through a marker, and the marker was laid
       out only with a 32-copy line, which hides the probe broadcast to
       every copy and the oldest-first pick over the whole line.
     - A filtered row of the small build in the gate-level run from unknown
       state, and a layout of a full 240-copy marker at both corners.
     - ``make gls`` (``tc_coinc_smoke_small`` from a random register start
       and from unknown state), ``make pnr UNIT=mlh_coinc
       COINC_UNIT_DEPTH=240``
   * - CFF-7
     - medium
     - The filtered gate-level row from unknown state: the halves and the
       pixel of the marker's reject counts had no reset and followed retire
       inputs that stay unknown until the first retire, so the cell models
       made the first expiry reject's total unknown, and the unknown
       reached the in-flight count and ``o_tvalid``.
     - The three registers are reset and load only with a count behind
       them, which leaves every output unchanged.
     - ``make gls`` (``tc_coinc_smoke_small`` from unknown state)
   * - CFF-8
     - low
     - The minimum hold left out the calibration: partners within ``W`` in
       calibrated time of pixels whose offsets differ by ``D`` steps are up
       to ``W + D`` steps apart in raw time, so pixel 16 calibrated 1,000
       steps early puts partners 470 cycles apart inside the contract.
     - The specification's minimum hold adds ``D``, and states what a hold
       below it loses. The term is left to software as the ``W`` term is.
     - ``tc_coinc_hold_ends_*``, ``tc_coinc_hold_exact_*``

Retroreflector ghost rejection
==============================

Ghost rejection was reviewed before its design by a reviewer who had the
requirements, the plan and the block's specification, and no RTL. The
faults shown are given in the table below with the fix that the plan and
the specification now hold, and the tests and runs that cover each.

.. list-table:: Ghost rejection review
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - GR-1
     - high
     - The ratio compared corrected strengths, which estimate the
       detection probability and cap near one detection a SPAD and shot. A
       2% bloom of a 100-photon return reads 0.86 of its source, and a real
       target at 10% beside a 5-photon source reads 0.39, so no ratio
       rejects the ghost and keeps the target. At 1,024 shots and 16 SPADs
       the bloom's bin also clips at 4,095.
     - The stage compares photon estimates, ``-ln(1 - p)`` of each
       candidate's bin from a table, with ``p = h / live`` from the pile-up
       lane. A saturated or live-clamped bin is at the cap, a ghost at the
       cap is kept, and the specification states the range of shots, SPADs
       and bloom fractions in which every ghost is rejected (section Ghost
       Rejection, Rejection range). The review's own example lies partly
       outside that range (see GRI-2).
     - ``tg_ghost_gr1_*`` (a source at the cap and a weak source, blooms
       below and real targets above the ratio, 16 shots),
       ``tg_ghost_gr1_s1024_small`` (1,024 shots and four SPADs),
       ``top_ghost_physics_s16`` and ``_s1024`` (estimates against the
       photon physics model), ``pu_prob``, ``pk_prob``, ``lm_ghost_cases``
   * - GR-2
     - medium
     - Strengths count the shots of their own pixel. With port 0 down for
       600 of 1,024 shots, a 5% ghost on pixel 16 of a source on pixel 15
       is kept and a 10% real target on pixel 15 beside a source on pixel
       16 is rejected.
     - The photon estimate is per SPAD and shot, so pixels with different
       denominators compare directly, and ``T`` is given per shot.
     - ``tg_ghost_gr2_*`` (a source and its blooms across a port boundary
       with the port down for part of the pass, discarded pixel-shots on
       one side), ``tg_ghost_denom_*``
   * - GR-3
     - medium
     - Holding group ``k`` until group ``k+1`` arrived and deciding one
       group in 64 cycles left about 136 cycles after the row's last
       result, and 512 coarse bins of 2 ns then came to 12.06 us.
     - Group ``k`` is compared with ``k-1`` and ``k`` once complete and
       with ``k+1`` when that is complete, one pixel a cycle. The row's
       last result leaves at most 26 cycles after the last result was
       taken (limit 32), and the zoom budget includes them (section
       Budgets).
     - ``tg_ghost_gr3_*`` and ``tg_ghost_gr3_il_*`` (512 bins of 1 and 2 ns
       and 128 bins at 1 MHz, release and interleaved), the ghost points
       of ``make measure``, ``gh_period``, assertion
       ``a_last_group_bound``
   * - GR-4
     - medium
     - At 128 coarse bins a group comes every 67 cycles, so a 64-cycle
       decision and its hand-off overran the next group, a result was lost
       at full buffers, the zoom write count stopped at 127 and the row
       hung.
     - The stage decides a group, one pixel a cycle, in 17 cycles and
       hands it on before the next arrives. Four group slots, a job queue
       of four and an output queue of 16 are asserted never to overflow.
     - ``tg_ghost_gr4_*`` (1 MHz, eight candidates in every pixel, sources
       in every group and blooms at ``D`` = 8 across group boundaries),
       ``gh_period``, the ``dv/formal/ghost`` proof, assertions
       ``a_slot_free``, ``a_job_room``, ``a_out_room``
   * - GR-5
     - low
     - The two-beat pixel record had 6 spare bits, while four
       retroreflector bits and a ghost count of 0 to 8 need 8, and each
       bit must follow its echo slot.
     - A ghost row sends the third record beat, with the ghost count in
       bits 67:64 and the retroreflector bit of echo slot ``n`` in bit
       ``68 + n``, taken from the window whose echo fills the slot.
     - ``tg_ghost_gr5_*`` (echoes in every slot), ``of_ghost``,
       ``of_il_ghost``, the framing proofs of ``dv/formal/framing``

Ghost rejection integration
===========================

Building and integrating ghost rejection found the faults and limits below.
Each is fixed as given, or listed in the known issues.

.. list-table:: Ghost rejection integration
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - GRI-1
     - medium
     - A row of 1,024 shots and 16 SPADs whose source and 5% bloom
       saturate their fine bins: the range estimator's assertion that a
       mean ToT past 63 needs a zero count fired, because saturated bins
       count fewer events than the ToT sum holds. The records were right.
     - The assertion now checks what the specification gives, that such a
       mean takes walk entry 63.
     - ``tg_ghost_cap_s1024_small``
   * - GRI-2
     - medium
     - The review's GR-1 example with 16 SPADs: at 1,024 shots every bin
       above about 0.29 photons saturates at 4,095, so the 2% bloom of the
       100-photon source is at the cap and kept, and at 16 shots the
       5-photon source reaches the cap in about one row in five and then
       reads 11.09 photons, so no ratio both rejects the bloom and keeps
       the 10% target beside it.
     - None in the rule. The specification states the range in which
       every ghost is rejected and every real target kept, and the tests
       place their scenes inside it. The limit is listed in the known
       issues.
     - ``top_ghost_physics_s16``, ``top_ghost_physics_s1024`` (the review's
       example, each candidate judged against the range)
   * - GRI-3
     - low
     - The ghost measurement scene put every retroreflector in bank 1. At
       1 MHz, and at 400 kHz with 1,024 shots and 512 bins of 1 ns, four of
       them met the 64-event burst of pixel 17 in that bank, above the
       8 events a pixel-shot of the throughput target, the router
       discarded pixel-shots or lost events to port overruns as specified,
       and the measurement test's model, which replays neither, predicted
       none.
     - The failing points stay in the list as known. New points place one
       retroreflector in each bank (``top_meas_gr_*_spread``).
     - ``make measure`` (the ``_spread`` points)
   * - GRI-4
     - low
     - A bin just after a saturated retroreflector can have its live
       count clamped, so a weak candidate there reads at the cap with the
       largest estimate and becomes a source of its pixel. It can reject a
       real target within ``B`` bins of it on a neighbour pixel.
     - None. The rule follows the specification, and the case is listed in
       the known issues.
     - not covered by a test

Release 1.3 defects
===================

The defects below were found in release 1.3 by tests beyond its lists. Each
is fixed as given, and each fixed unit was laid out again.

.. list-table:: Release 1.3 defects
   :header-rows: 1
   :widths: 6 7 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RD-1
     - high
     - Large build, four rows of 128 coarse bins of 1 ns and three fine
       windows a pixel, with stream stalls of 1 to 300 cycles between
       ready runs of 1 to 400. The range estimator granted its lanes
       round-robin, so it took an item of pixel 103 ahead of the last item
       of pixel 88. The formatter held pixel 95 in the slot of bank 7 and
       waited for pixel 88, whose last item sat behind pixel 103 in the
       estimator's buffer, and the stream stopped for good.
     - The estimator counts the finished pixels of each lane and takes a
       lane's item only while every lower lane has finished as many pixels
       and every higher lane one fewer (as many at a row's first pixel), so
       it keeps the formatter's order at any backpressure. An assertion at
       the formatter input checks the order.
     - ``rg_drift``, ``rg_rate``, ``top_stall_hang_*``
   * - RD-2
     - high
     - Both builds, retire time 550 at its minimum: events that time
       correction forwarded in the last two live cycles of their tag
       reached the router in the retire cycle or after it and became
       orphans, so their histogram lost them while the denominator kept
       the shot.
     - The router takes the shot table and the retire through two
       registers, the latency of time correction, so admission and the
       coincidence markers see every forwarded event inside its live
       pixel-shot. The router section's same-cycle row for an event and
       the retire of its tag is gone.
     - ``rt_retire_edge``, the router proofs (delayed view invariant),
       ``top_retire_last_live``, ``top_retire_last_live_small``
   * - RD-3
     - medium
     - A set committed and taken by a one-row run was dropped by the next
       run, whose row 0 copied the stale set of the other parity (set A, or
       the reset defaults after a first one-row run).
     - A row start without a pending commit takes the set of the latest
       row start. The register section states the rule.
     - ``rg_regs_runs``, ``top_commit_next_run_*``,
       ``top_commit_second_run_*``
   * - RD-4
     - medium
     - A reset of one clock edge after rows stopped any simulation: the
       active-set assertion compared the reset set with a copy registered
       before the reset edge. Next-cycle assertions of 14 other modules
       had the same hazard in the simulator.
     - The copies and next-cycle checks exclude the cycle after a reset
       edge and are unchanged otherwise.
     - ``rg_regs_short_reset``, ``top_reset_one_*``
   * - RD-5
     - medium
     - One SPAD a pixel at 16 shots with 512 coarse bins of 1 ns: the
       fine-pass seed was floored inside a coarse bin and rounded to whole
       counts, which moved live counts of 10 or less by 2% to 5%, and
       accuracy fell to 96.0% to 98.8%.
     - The seed, the reject term and the live count carry 8 fraction
       bits, and the live-count reciprocal takes the 23-bit value. The
       pile-up section gives the arithmetic.
     - ``pu_seed_frac``, ``lm_directed``, ``top_meas_sp1_*``
