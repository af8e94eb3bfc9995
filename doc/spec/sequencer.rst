Shot Sequencer
==============

The shot sequencer (``mlh_shot_seq``) runs the rows of a run. It fires the
laser, keeps a table of the eight shots that may be in flight, matches the
reference strobes to their shots and decides when each pass has ended. Only
one pass fires at a time. Its pass settings are taken from the active set of
the row's parity in the cycle of ``o_pass_start`` and held for the pass.

The sequencer is built from the modules in the table below, all inside
``mlh_shot_seq``.

.. table:: Sequencer modules

   ===================  ==========================================================
   Module               Contents
   ===================  ==========================================================
   ``mlh_shot_seq``     run, row and pass schedule, half, zoom and row gates, and
                        the row and pass start outputs
   ``mlh_shot_fire``    settings of the pass that fires, period check, dither
                        LFSR, laser outputs, pass wait and shot count
   ``mlh_shot_table``   tags, reference strobe matching, invalid shots and their
                        error events
   ``mlh_pass_track``   record of each half's pass, in-flight counts, valid-shot
                        counts and pass end
   ===================  ==========================================================

Run control
-----------

A run starts on ``i_run_start`` when no run is in progress, and
``o_run_busy`` is high from then until the run ends. A start while busy and a
stop while idle are ignored. The run covers ``row_count`` rows, or runs until
stopped when ``row_count`` is 0. ``i_run_stop`` lets the row in progress
(in an interleaved run, every started row) finish its fine pass and starts
no further row. A stop between rows starts no
further row either. The run ends when no row is left to start and every started row
has closed. ``o_irq_run_done`` pulses then, and ``o_irq_row_done`` pulses for
every ``i_row_closed``.

A write of ``RUN_START`` and ``RUN_STOP`` together while no run is in
progress starts the run, and the stop is ignored.

Row and pass schedule
---------------------

Rows are numbered from 0 at run start, and the parity of a row is bit 0 of its
number. Each row runs the steps below in order.

.. table:: Row steps

   ====  ========================  ==============================================================
   Step  Output                    Start condition
   ====  ========================  ==============================================================
   1     ``o_row_start``           half 0 clear, and the previous row of the same parity closed
   2     coarse ``o_pass_start``   two cycles after ``o_row_start``
   3     coarse shots              ``coarse_shots`` fires
   4     coarse ``o_pass_end``     pass end rule
   5     fine ``o_pass_start``     zoom table written (``i_zoom_done``) and half 1 clear
   6     fine shots                ``fine_shots`` fires
   7     fine ``o_pass_end``       pass end rule, then the next row may start at step 1
   ====  ========================  ==============================================================

Each output pulses in the cycle after its start condition holds. The coarse
pass waits one cycle after ``o_row_start`` so that its settings come from the
active set loaded at the row start. A half is clear from the ``i_half_clear``
pulse of that half until the next pass start of that half. After reset neither half is clear. ``i_zoom_done`` is
taken as a one-cycle pulse, remembered until the next fine pass start and
cleared at run start. A row is open from its ``o_row_start`` until
``i_row_closed`` with its parity. The coarse pass of row r+2 therefore waits
for the trailer of row r, so a long output stall can never let row r+2 load
row r's active set or write into row r's error queue. The coarse pass of row
r+1 runs during the fine readout of row r.

Without interleaving, coarse passes use half 0 and fine passes half 1. ``o_pass_start`` and
``o_pass_end`` each carry the row number and the pass context (half, pass
type and row parity) of their own pass. The valid-shot field is 0 at the
pass start.

Interleaved runs
----------------

A run is interleaved when ``i_run_interleave`` is high in the cycle of the
``i_run_start`` that starts it (``CTRL.INTERLEAVE``). The mode holds from the
run's first shot to its end, and ``o_run_interleaved`` shows the mode of the
latest run started since reset (0 after reset). A run started without the bit
follows the schedule above exactly, and every rule of this section applies to
interleaved runs only.

Passes still fire one at a time, but the next pass may start as soon as the
last shot of the pass before it has fired, while the tags of that pass are
still live. The halves alternate pass by pass: the first pass of the run takes
half 0 and every later pass the half that the pass before it did not take.
Rows are taken in pairs, and the four passes of the pair r, r+1 fire in the
order given below. The readout named in the third column normally runs while
the pass fires.

.. table:: Passes of an interleaved pair

   ========  ======================  =========================  ==========================================
   Pass      Follows the last shot   Readout during the pass    Start condition
   ========  ======================  =========================  ==========================================
   C(r)      of the previous row's   R(r-1)                     its half clear, row r-2 closed
             fine pass
   C(r+1)    of C(r)                 Z(r)                       its half clear, row r-1 closed
   F(r)      of C(r+1)               Z(r+1)                     zoom of row r done, its half clear
   F(r+1)    of F(r)                 R(r)                       zoom of row r+1 done, its half clear
   ========  ======================  =========================  ==========================================

The next pass is chosen in the cycle after the ``o_fire`` of the last shot of
a pass (the choice cycle), by the rules below. The first pass of the run is
chosen in the cycle after the ``i_run_start`` that starts it. A row is started
as its coarse pass becomes the next pass: ``o_row_start`` pulses in the cycle
after the first cycle, from the choice cycle on, in which no row of the same
parity is open. Unlike a run without interleaving, the row start does not wait
for its half to be clear. The coarse ``o_pass_start`` follows two cycles after
``o_row_start`` if the pass's start condition then holds, or in the cycle after
it first holds. A fine ``o_pass_start`` pulses in the cycle after the first
cycle, from the choice cycle on, in which its start condition holds. A start
condition that names a readout input (``i_half_clear``, ``i_zoom_done``,
``i_row_closed``) holds from the cycle after that input's pulse, as without
interleaving. The condition that every earlier pass has ended holds from the
cycle of the last of their ``o_pass_end`` pulses.

#. After C(r) of the first row of a pair, the next row r+1 is started if a row
   is left to start. If the active set of row r+1, loaded at its row start,
   has ``dump_coarse`` clear, C(r+1) is the next pass and r+1 is the second
   row of the pair. Otherwise row r runs alone and F(r) is the next pass,
   chosen two cycles after the ``o_row_start`` of row r+1. If no row is left
   to start, F(r) is the next pass. It is chosen in the choice cycle when the
   row count is reached, and after a stop in the choice cycle or two cycles
   after the ``i_run_stop`` pulse, whichever is later, so a stop while row
   r+1 waits to start leaves row r alone.
#. After C(r+1) of the second row of a pair, F(r) is the next pass, and after
   F(r), F(r+1).
#. After the fine pass of the second row of a pair, or of a row that ran
   alone, the next row, if one is left, is started as the first row of a new
   pair.
#. A row whose active set enables ``dump_coarse`` runs alone. Its coarse pass
   starts only when every earlier pass of the run has ended (``o_pass_end``),
   F follows its C, and the row after it starts only once its fine pass has
   ended. This holds also for a row started under rule 1, whose coarse pass
   then follows the fine pass of row r.

A row runs alone when it has no partner: the last row of an odd row count, a
row whose run was stopped before its partner started, and a row next to a
coarse dump. A stop lets every started row finish and starts no further row,
so a stop during C(r) of a first row leaves r alone, and a stop at any later
pass of a pair finishes both rows. A stop is taken in the cycle after its
``i_run_stop`` pulse, so no ``o_row_start`` pulses later than that cycle.
``i_zoom_done`` pulses once for every coarse readout, in the order of the
coarse pass ends, and the sequencer credits each pulse to the row parity of
the oldest coarse pass that has ended and not yet been credited. A pulse with
no such pass is ignored. The credit of a parity is cleared at its fine pass
start and at run start.

A pass ends by the pass end rule below, applied to its own tags and half, so
the tags of the next pass may be live while it ends. Passes end in the order
in which they started: a pass whose rule holds waits for the end of the pass
before it, and its ``o_pass_end`` pulses no earlier than the cycle after the
``o_pass_end`` of that pass. Readouts run one at a time in the order of the
pass ends.

Each shot keeps the retire time, reference timeout and reference limit of its
own pass, so the settings of the next pass never change a live tag of the pass
before it.

Interleaving needs no change to the active sets, the error queues or the
commit rule, because the two rows of a pair have different parities and a
row starts only after the row two before it has closed.

Pass wait
^^^^^^^^^

In an interleaved run the first shot of every pass except the run's first
waits, as every other shot, until ``shot_period`` cycles (0 acts as 1) after
the previous ``o_fire`` of the run, so that the fire interval across a pass
boundary stays one shot period while the next pass is ready in time. When the
next pass waits for its start condition, the laser idles longer. At the first
``o_fire`` of every pass except the run's first, the number of cycles by which
the interval from the previous ``o_fire`` exceeds the new pass's
``shot_period`` (0 acts as 1) is added to the ``PASS_WAIT`` statistic, if it
is positive. The interval is counted to at least 16,777,215 cycles. A run
started without ``INTERLEAVE`` adds nothing to ``PASS_WAIT``.

Fire row
^^^^^^^^

``o_fire_row`` gives, in the cycle of every ``o_fire`` and in both modes, the
row number of the pass that fires, which is the row field of that row's
packet header. It keeps its value between fires and is 0 after reset.

Fire and dither
---------------

Within a pass, a shot fires when all of the following hold in the cycle
before ``o_fire``:

#. fewer than the pass's shot count have fired,
#. the ``o_fire`` will come at least ``shot_period`` cycles (0 acts as 1) after
   the last one of the pass, which does not apply to the first shot (in an
   interleaved run, after the last one of the run, which does not apply to
   the run's first shot),
#. the next tag is not live.

So the sequencer waits rather than reuse a live tag. The first shot fires no
earlier than the cycle after ``o_pass_start``.

The dither comes from a 16-bit Fibonacci LFSR with the polynomial x^16 + x^14
+ x^13 + x^11 + 1. The register is loaded with 0xACE1 at every clock edge at
which ``i_rst_n`` is low and steps at every other edge, running or not. A step
shifts the register left by one and puts bits 15, 13, 12 and 10 XORed together
into bit 0. ``o_fire_dither`` is the low byte of the register in the cycle in
which ``o_fire`` is high, ANDed with ``dither_mask``. If the register holds
0xACE1 in a cycle, it holds 0x59C3 in the next one.

Tags and shot table
-------------------

Shots take the eight tags in turn, starting from tag 0 after reset. A tag is
live from the cycle in which its ``o_fire`` is high for exactly
``retire_time`` cycles (0 acts as 1) of its own pass. In the next cycle ``o_retire`` pulses
with the tag, the shot's context and whether the shot was valid, and the tag
is no longer live. Tags retire in the order in which they fired, one a cycle.
In an interleaved run the first tags of a pass can come due before the last
tags of the pass before it, when that pass has the longer retire time. Such a
tag stays live until the tag fired before it has retired, and its
``o_retire`` pulses in the cycle after that tag's ``o_retire``. Without
interleaving every live tag belongs to one pass, so this never happens. The shot table entry of a tag is given below. It is
written at the fire and keeps its values until the tag is fired again.

.. table:: Shot table entry

   ==============  =====  =================================================
   Field           Width  Description
   ==============  =====  =================================================
   ``live``        1      fired and not yet retired
   ``ref_seen``    1      the reference strobe has been taken
   ``invalid``     1      the shot is invalid
   ``ctx``         3      half, pass type and row parity of the shot
   ``dither``      8      dither sent with ``o_fire``
   ``ref_time``    15     ``i_ref_time`` of the strobe taken
   ==============  =====  =================================================

Reference strobe
----------------

A shot waits for its reference from its fire until a strobe is taken for it
or its timeout expires. A strobe (``i_ref_valid``) is taken by the oldest
waiting shot, and its ``ref_time`` is stored. A strobe with no shot waiting is
a stray strobe. It is counted, raises an error event and is dropped. A shot
fired in cycle F times out at the end of cycle F + ``ref_timeout`` - 1 (0
acts as 1, the timeout of its own pass) if no strobe was taken for it by
then, so a strobe in that last cycle is still taken. A shot that retires while it still waits is treated as
timed out in its last live cycle.

Invalid shots
-------------

A shot becomes invalid, once, for the first of these reasons:

#. its reference times out,
#. an event of the shot reaches time correction before its reference
   (``i_early`` with ``i_early_tag``),
#. the ``ref_time`` it takes is above the ``ref_limit`` of its own pass.

An invalid shot keeps waiting for its strobe after an early event, so the
strobe that follows is taken and not counted as stray. Every later event of an
invalid shot is refused by time correction. An invalid shot is left out of the
valid-shot count and retires with ``o_retire_valid_shot`` low. Each invalid
shot adds one to the invalid-shot counter and raises one error event. Where
several things meet in one cycle, the outcome is as follows.

* A strobe and the timeout of the same shot: the strobe is taken.
* A strobe and an early event of the same shot: the strobe is taken and the
  shot is invalid.
* An early event in the last live cycle of a shot: the shot retires invalid.
* An early event in the last cycle of the reference wait, with no strobe
  taken: the shot is invalid with reason 0 (timeout).
* Early events of several ports for one shot: the shot is counted once.

.. table:: Sequencer error events

   ======  ==========  ==================================================  ======================
   Code    Source      ``info``                                            Parity
   ======  ==========  ==================================================  ======================
   1       sequencer   bits 2:0 tag, bits 5:4 reason (0 timeout, 1 early,   parity of the shot
                       2 reference above limit)
   2       sequencer   0                                                   parity of current row
   ======  ==========  ==================================================  ======================

Code 1 is an invalid shot and code 2 a stray strobe. The parity of a stray
strobe is that of the current row in the cycle the strobe arrives. While
``o_run_interleaved`` is high (an interleaved run, and after it until the next
run start) it is that of the latest pass start instead, which during a run is
the pass that fires. The current
row is the row of the latest ``o_row_start`` since reset, also after its fine
pass has ended and across a run end, and row 0 before the first row start. The events
are presented on ``o_err_valid`` and ``o_err`` one a cycle, two cycles after
the shot turns invalid or the strobe arrives at the earliest. Invalid shots
wait one for each tag and leave lowest tag first. Stray strobes wait as a
count for each parity, of up to 15, and the two parities take turns. When
events of both kinds wait, the two kinds take turns, one event each.

An event that finds no place is lost. This is a shot that turns invalid while
the event of the previous shot of its tag still waits, or a stray strobe that
finds the count of its parity at 15. ``o_err_lost`` gives, for each parity,
the number of events lost in the previous cycle, and the formatter counts
them with the events lost at its queues (section Errors and Reset).

Pass end
--------

A pass ends after its last shot has fired, when no tag of the pass's half is
live, the in-flight count of the pass's half is zero and no bank reports that
half busy, and no earlier than seven cycles after the last ``o_retire`` pulse
of a shot of that half. Without interleaving only one pass has live tags, so
this is the same as waiting for every tag. ``o_pass_end``
pulses in the cycle after these hold, and in an interleaved run no earlier
than the cycle after the ``o_pass_end`` of the pass before it. The in-flight count of a half adds every
``i_inflight_inc`` bit and subtracts every ``i_inflight_dec`` bit whose half
bit names that half, and the count ``i_reject_dec[half]`` of the router's
coincidence rejects, every cycle, with two cycles of pipeline. A retire can
reject many events of one half in one cycle, so ``i_reject_dec`` is a count of
up to 4,095 rather than one bit a source. An event that
time correction checks in the last live cycle of its tag is forwarded, and its
increment reaches the count three cycles after the retire pulse, before the
wait is over. The router takes the retire two cycles after ``o_retire``
(section Event Router, Shot view), so the event still finds its pixel-shot
open there and is handled like every other event of the shot. An event
checked in the retire cycle or later is late. So an event is either counted
or late, never lost between the two.

The valid-shot count of a half is cleared at the pass start of that half and
adds one for every valid shot of that half that retires. ``o_valid_shots``
shows both counts, and ``o_pass_end`` carries the count of its pass.

Retire time
-----------

The retire time must cover the latest event of a shot. An event at the end of
the coarse range arrives on the port after the raw time
``c + dither + ref + cal`` plus the link latency, and it may queue behind the
largest load of one port in one shot. In clock cycles at ``f_clk``, the
minimum is

``retire_time >= ceil(f_clk x 62.5 ps x (coarse_bins x 16 x 2^coarse_width + dither_mask + ref_limit + cal_max)) + L_link + 2 + 2 x (184 + 48)``

where ``cal_max`` is the largest positive calibration offset in steps,
``L_link`` is the sensor die's latency in cycles from the photon to the lower
half on the port, and 2 is the receiver pipeline up to the lookup. The backlog term
covers 16 pixels at 8 events plus a 64-event burst on one of them (184
events) and a margin of 48 events, which is just over four standard deviations
of the 128-event Poisson load, all at one event per two cycles (464 cycles).

For 512 coarse bins of 2 ns, a dither mask of 255, a reference limit of 512
steps, the largest calibration offset of 2,047 steps and a link latency of 32
cycles, the range term is 19,198 steps (1.200 us), or 540 cycles at 450 MHz.
The minimum is then 540 + 32 + 2 + 464 = 1,038 cycles (2.31 us). The register
block does not check this, so software must program a retire time no smaller
than the minimum. A retire time above eight shot periods slows the shot rate,
because a tag is never reused before it retires.

Reset
-----

After reset the sequencer is idle with no run in progress, the mode is not
interleaved, no tag is live, the tag pointer is at tag 0, neither half is clear, no row is open, the dither
LFSR holds 0xACE1 and every counter is zero. ``o_fire`` is low while
``i_rst_n`` is low. A reset in the middle of a run ends it with no pass end, no
retire and no interrupt. A run start in the first cycle after reset is taken,
and the first row then waits for ``i_half_clear`` of half 0 (in an interleaved
run its row start does not, and its coarse pass start does).

Live tags
---------

Faults that carry no shot tag are given to the passes whose tags are live.
``o_live_halves`` has bit h set when a tag of a shot of half h is live, and
``o_live_parities`` has bit p set when a tag of a shot of row parity p is
live, each as the shot table shows in the same cycle. When no tag is live,
each shows the half or parity of the latest pass start (0 before the first
one since reset), so exactly one bit is set. Without interleaving the live tags all belong to the
latest pass, so both show that pass alone. The receivers and the router use
them as the section Event Path and the router section give.

Statistics
----------

The sequencer keeps four 32-bit saturating counters, cleared by a statistics
clear: shots fired, invalid shots, stray strobes and pass wait cycles. They
count every shot and strobe, including those whose error event is lost.
