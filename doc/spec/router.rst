Event Router
============

The router takes the corrected events of every port, decides once per
pixel-shot whether the pixel-shot is admitted, and carries admitted events to
the eight banks. Each port has its own admission stage (``mlh_admit``) holding
the state of its 16 pixels. Admitted events enter a port FIFO through the
port's coincidence marker (``mlh_coinc``, section Coincidence Filter), which
passes events of unfiltered rows in the same cycle. A crossbar moves the head
of each port FIFO into the elastic queue of its bank
(``mlh_bank_queue``). The port FIFOs, the crossbar and the bank queues form
``mlh_crossbar``. Each bank queue feeds bin mapping through a valid/ready
interface. Pixel ``p``
goes to bank ``p mod 8`` and is served by port ``p div 16``.

Admitted events are never dropped after the port FIFO. A full bank queue
stalls the ports whose FIFO head targets it. Only the port FIFO can lose an
admitted event, when it is full as an event arrives (a port overrun), because
the sensor die cannot be stopped.

Interface
---------

The ports of ``mlh_router`` are listed below. P stands for ``NUM_PORTS`` and
N for ``NUM_PIXELS``. Every output is registered except ``o_bq_valid`` and
``o_bq``, which come from the bank queue registers, and ``o_irq_overrun``,
which is the OR of registered per-port pulses. The ports of the filter are
described in section Coincidence Filter.

.. table:: Router ports

   ============================  ===  ================  ================================================
   Port                          Dir  Width             Description
   ============================  ===  ================  ================================================
   ``i_row_cfg``                 in   2 sets            ``queue_threshold``, ``coinc_en``, ``coinc_min``,
                                                        ``coinc_window``, ``coarse_bins`` and
                                                        ``coarse_width`` of each row parity
   ``i_shot_table``              in   8 entries         ``live``, ``ctx.half`` and ``ctx.parity`` of each
                                                        tag are used, through the shot view
   ``i_link_halves``             in   2                 halves that a link error flags
   ``i_cal``                     in   2 x N x 12        calibration table of each row parity
   ``i_coinc_hold``              in   10                hold of the run
   ``i_valid``, ``i_event``      in   P, P x cevent     corrected events, at most one a port a cycle
   ``i_port_down``               in   P                 port down, level
   ``i_link_err``                in   P                 link error pulse with ``i_link_err_pixel``
   ``i_retire``                  in   1                 retire pulse with tag, valid-shot bit and
                                                        context, through the shot view
   ``i_pass_start``              in   1                 pass start pulse with ``i_pass_start_info``
   ``o_bq_valid``, ``o_bq``      out  8, 8 x bevent     bank queue heads
   ``i_bq_ready``                in   8                 bank queue head taken
   ``o_discards``                out  2 x N x 11        discarded pixel-shots per half and pixel
   ``o_pix_overrun``             out  2 x N             overrun flag per half and pixel
   ``o_pix_link``                out  2 x N             link flag per half and pixel
   ``o_reject``                  out  2 x N x 16        coincidence reject total per half and pixel
   ``o_reject_dec``              out  2 x 12            coincidence rejects of each half
   ``o_inflight_dec``            out  2 x P             in-flight decrement pulses
   ``o_inflight_dec_half``       out  2 x P             half of each decrement
   ``o_cnt_overrun``             out  P x 32            overrun statistic per port
   ``o_cnt_down_shots``          out  P x 32            down-shot statistic per port
   ``o_stat_orphans``            out  32                orphan statistic
   ``o_stat_discards``           out  32                discarded pixel-shot statistic
   ``o_stat_coinc_rejects``      out  32                ``COINC_REJECTS`` statistic
   ``o_irq_overrun``             out  1                 pulse for every cycle with a port overrun
   ``o_err_valid``, ``o_err``    out  1, err_event      error event
   ============================  ===  ================  ================================================

The statistics are updated two cycles after the event that they count. The
flags are updated at the clock edge that ends the cycle of the event or link
error that sets them, and the discard counts at the clock edge that ends the
cycle in which the shot view takes the retire.

Shot view
---------

Time correction reads the shot table two cycles before its event reaches
``i_valid`` (section Event Path, Time correction). The router takes the shot
table and the retire through a pipeline of the same length
(``CORR_LATENCY``, two register stages), and every rule of this section reads
this shot view. In a cycle ``t`` the view holds the ``live``, ``ctx.half`` and
``ctx.parity`` bits of ``i_shot_table`` of cycle ``t - 2``, and a retire
pulse of cycle ``t - 2`` with its tag, valid-shot bit and half. An event
therefore meets the table that time correction saw at its lookup.

For a shot fired in cycle F with a retire time ``T``, the sequencer's tag is
live from F to F + T - 1 and ``o_retire`` pulses in F + T (section Shot
Sequencer, Tags and shot table). In the view, the tag is usable from F + 2 to
F + T + 1 and the retire is taken in F + T + 2. Time correction forwards an
event looked up in F + T - 1 at the latest, and it reaches the router in
F + T + 1, so every forwarded event is classified against its own live
pixel-shot. An event that reaches the router in the cycle of the view's
retire or later was refused as late by time correction, and only a
testbench that drives the router directly can present one.

``i_port_down``, ``i_link_err``, ``i_link_halves``, ``i_pass_start`` and the
row settings are not delayed.

Admission
---------

Each port keeps a 2-bit state for every one of its pixels and every shot tag.
The state records whether the pixel-shot is open and whether it is lost. Bit 1
of the state is the pixel-shot's discarded bit. The states are listed below.

.. table:: Pixel-shot states

   ========  =====  =========  =====================================================
   State     Code   Discarded  Meaning
   ========  =====  =========  =====================================================
   IDLE      00     no         no event of the pixel-shot seen yet
   OPEN      01     no         admitted, every event is delivered
   REJECT    10     yes        refused at admission, events are dropped
   LOST      11     yes        orphan seen or port down, events are orphans
   ========  =====  =========  =====================================================

An event with a valid input (``i_valid``) is classified in the cycle it is
presented, in the order given below. A tag is usable when its entry in the
shot view is live and the view does not retire the tag in that cycle.

.. table:: Event classification

   ====  ===========================================  ==========================  ===========
   Step  Condition                                    Outcome                     Next state
   ====  ===========================================  ==========================  ===========
   1     pixel not served by the port, or tag not     orphan                      unchanged
         usable
   2     state OPEN                                   delivered to the port FIFO  OPEN
   3     state IDLE, ``first`` set, bank queue level  delivered to the port FIFO  OPEN
         below the threshold
   4     state IDLE, ``first`` set, level at or       discarded (admission)       REJECT
         above the threshold
   5     state IDLE, ``first`` clear                  orphan                      LOST
   6     state REJECT                                 discarded (admission)       REJECT
   7     state LOST                                   orphan                      LOST
   ====  ===========================================  ==========================  ===========

The level is the registered occupancy of the target bank queue at the start
of the cycle. The threshold is ``queue_threshold`` of the active set of the
event's own row parity (``row_cfg[ctx.parity]``). A threshold of 0 refuses
every pixel-shot. The queue holds 96 entries, so a level of 96 is always at or
above any threshold.

A ``first`` event on an open pixel-shot is delivered as an ordinary event. A
``first`` event on a LOST pixel-shot is an orphan, because the pixel-shot has
already been counted as discarded and must not add counts to the histogram.

Every event that is not delivered raises one in-flight decrement with its own
half. Discards run at the full input rate of one event per cycle per port,
so discarded traffic never backs up a port.

Port down
---------

While ``i_port_down`` of a port is high, every usable tag is marked for every
pixel of the port: IDLE and OPEN become LOST, and REJECT and LOST are kept.
Open pixel-shots are therefore closed and their later events are orphans. A
tag that is fired while the port is down is marked in the same way. If an
event and the port-down condition meet in one cycle, the port-down marking is
applied first, so the event is an orphan.

While the port is down, the link flag of every pixel of the port is set in the
half of each usable tag. After relock, pixel-shots of tags that were usable
during the down interval stay LOST until their tag retires. Tags fired after
relock start IDLE.

In a filtered row the boundary pixels of the adjacent ports are marked too
(section Coincidence Filter, Down ports and link errors). While port ``k`` is
down, pixel ``16k - 1`` of port ``k - 1`` and pixel ``16k + 16`` of port
``k + 1`` are marked LOST for every usable tag whose row parity has
``coinc_en`` set, and their link flag is set in the half of each such tag.
The marking follows the same rules as for a port's own pixels, and the
down-shot statistic of the neighbor port does not count it.

Retire and denominators
-----------------------

At a retire of the shot view (``i_retire`` with ``i_retire_tag`` two cycles
earlier), the state of that tag is returned to IDLE for every pixel. If the
shot is valid (``i_retire_valid_shot``), each pixel whose state had the
discarded bit set adds one to its discard count in the retiring shot's half
(``i_retire_ctx.half``).
The count of a pixel therefore grows by at most one per valid shot, whatever
mix of admission discards, orphans and port-down intervals hit that
pixel-shot. The shot denominator of pixel ``p`` for a pass is

   D[p] = valid shots of the pass - ``o_discards[half][p]``

and D[p] is never negative. A retire of an invalid shot clears the state and
counts nothing.

The discard counts are 11 bits and saturate at 2,047. They are updated at the
clock edge that ends the cycle of the view's retire, two cycles after the
``o_retire`` pulse of the sequencer in cycle R, so they are final from R + 3.
The ``o_pass_end`` of the shot's pass pulses no earlier than R + 8 (section
Shot Sequencer, Pass end), so the denominators read at the pass end include
every retire of the pass.

Per-half state
--------------

The router keeps the state listed below separately for each half. All of it is
cleared at ``i_pass_start`` for the half in ``i_pass_start_info.ctx.half``.
The other half is not touched, so discards raised in C(r+1) never change the
counts of R(r). A set or increment in the same cycle as the clear of its half
takes effect after the clear.

.. table:: Per-half state

   ===================  =============  ==============================================
   Output               Width          Set by
   ===================  =============  ==============================================
   ``o_discards``       2 x P x 11     retire of a valid shot with the discarded bit
   ``o_pix_overrun``    2 x P          port overrun of an event of the pixel
   ``o_pix_link``       2 x P          link error naming the pixel or, in a filtered
                                       half, a neighbor pixel, or port down
   ``o_reject``         2 x P x 16     coincidence reject (section Coincidence Filter)
   first-overrun mark   2 per port     first port overrun of the half (error event)
   ===================  =============  ==============================================

Here P is ``NUM_PIXELS``. The overrun flag is set in the half of the lost
event. A link error (``i_link_err`` with ``i_link_err_pixel``) sets the flag in
every half named by ``i_link_halves``, which are the halves with a live tag,
or the half of the latest pass start when no tag is live (section Shot
Sequencer, Live tags). A link error whose pixel
is not served by its port is ignored. In each of those halves whose latest
pass start was of a row with ``coinc_en`` set, the link error also sets the
flag of pixels ``p - 1`` and ``p + 1`` that exist, on the same or the adjacent
port. The router takes ``coinc_en`` of each half at its pass start.

Port FIFO and overrun
---------------------

Each port FIFO holds 16 events. A delivered event of an unfiltered row that
finds its port FIFO full is lost. It raises one in-flight decrement with its
half, adds one to the port's overrun count, sets the pixel's overrun flag for
its half and pulses ``o_irq_overrun``. The first overrun of a port in each
half since that half's pass start also raises an error event. The pixel-shot
stays OPEN and no discard is counted for it.

A delivered event of a filtered row waits in the marker and is pushed only
when the port FIFO has room. It is lost only when its copy leaves the line
while it still waits, and the marker reports it one cycle later. The loss is
then counted as a port overrun of that event, with the same decrement, count,
flag, interrupt and error event. When it meets the overrun of an unfiltered
event in the same cycle, the unfiltered event is counted first and the
marker's loss one cycle later.

Crossbar and bank queues
------------------------

Each bank queue takes, in one cycle, every port FIFO head that targets its
bank, provided its level at the start of the cycle leaves room for one event
from every port (level at most 96 minus ``NUM_PORTS``). Otherwise it takes no
head in that cycle. Heads taken together enter the queue in port order, lowest
port first. The decision does not depend on ``i_bq_ready``. A port FIFO pops at
most one event per cycle.

Ports whose heads target the same bank therefore never block each other. A
flat return on every pixel, with every port sending its pixels in the same
order, sends all heads to one bank at once, and a single grant a cycle would
let the port FIFOs overrun on clean traffic.

Events of one port that target one bank leave the bank queue in the order they
arrived at the port. Events of different ports, or of one port to different
banks, have no defined order. A full bank queue stalls a port whose FIFO head
targets it, and events of that port to other banks wait behind the head.

Each bank queue is a 96-entry FIFO. ``o_bq_valid`` is high while the queue is
not empty, ``o_bq`` is its head, and the head is removed in a cycle with
``o_bq_valid`` and ``i_bq_ready`` both high. ``o_bq_valid`` does not depend on
``i_bq_ready``, and ``o_bq`` holds while it is not taken. An event of an
unfiltered row needs two cycles from ``i_valid`` to ``o_bq_valid`` when no
other event waits. An event of a filtered row whose partner was already held
needs seven.

In-flight decrements
--------------------

The router drives the lower ``2 x NUM_PORTS`` bits of the in-flight decrement
vector, as shown below. Each bit is a one-cycle pulse, registered, in the cycle
after the event was presented, with the event's half on the matching bit of
``o_inflight_dec_half``.

.. table:: Decrement bits

   ======================  ======================================================
   Bit                     Pulsed for
   ======================  ======================================================
   ``port``                an orphan or an admission discard on port ``port``
   ``NUM_PORTS + port``    a port overrun on port ``port``
   ======================  ======================================================

Coincidence rejects are not pulses. ``o_reject_dec`` gives the number of
rejects of each half, the sum over the ports of the markers' own
``o_reject_dec``, registered once more, so it follows the markers' count by
one cycle. An admitted event of a filtered row stays in flight until it is
pushed, rejected or lost. A discarded or orphaned event of a filtered row
raises its decrement at admission as before, and its copy in the marker only
serves as a partner.
Statistics and error events
---------------------------

The statistics below are 32-bit saturating counters cleared by
``i_stats_clear``.

.. table:: Router statistics

   ======================  ======================================================
   Statistic               Counts
   ======================  ======================================================
   ``STAT_P_OVERRUN``      events of the port lost to a port overrun
   ``STAT_P_DOWN_SHOTS``   valid shots whose span overlapped a down interval of
                           the port, both halves
   ``STAT_ORPHANS``        orphan events of every port
   ``STAT_DISCARDS``       discarded pixel-shots, the sum of every increment of
                           ``o_discards``
   ``STAT_COINC_REJECTS``  coincidence rejects of every port and half, the sum
                           of ``o_reject_dec``
   ======================  ======================================================

The span of a shot is the time its tag is usable in the shot view, from two
cycles after its fire to the cycle after its ``o_retire``. The down-shot count
is a statistic. Its effect on the denominator is carried by the discarded
bits.

The router raises one error event (source ``ERR_SRC_ROUTER``) for the first
overrun of a port in each half since that half's pass start, with the fields
below. Events of several ports in one cycle are queued, one per port and
half, and sent lowest port and half 0 first, one per cycle.

.. table:: Overrun error event

   ============  ===========================================================
   Field         Value
   ============  ===========================================================
   ``code``      0x01, port overrun
   ``parity``    row parity of the lost event
   ``pixel_ok``  1
   ``pixel``     pixel of the lost event
   ``unit``      port index
   ``info``      bit 0 is the half, bit 1 the pass, other bits zero
   ============  ===========================================================

Same-cycle outcomes
-------------------

Where two requests meet on one piece of state in one cycle, the outcome is as
listed below.

.. table:: Same-cycle outcomes

   ===========================================  ==========================================
   Requests                                     Outcome
   ===========================================  ==========================================
   event and port down                          port-down marking first, event is an orphan
   retire and port down                         the retiring tag is not marked
   pass start and a flag or count set, one      the clear comes first, the set is kept
   half
   several ports targeting one bank             all are taken, in port order
   unfiltered push and marker push, one port    the unfiltered event is pushed, the
                                                marker's waits
   unfiltered overrun and marker loss, one      the unfiltered event is counted first,
   port                                         the marker's loss one cycle later
   ===========================================  ==========================================

Queue sizing
------------

The load of the throughput target at 450 MHz is 400 kHz shots, 128 pixels and
8 events a pixel-shot on average. That is 0.91 events a cycle in total, 0.114
a port and 0.114 a bank. A port carries at most one event every two cycles,
because each event is sent as two halves. The accumulator serves at least one
update every two cycles in a bank, and one a cycle on mixed traffic.

A burst of 64 events on one pixel reaches the router at the port rate, 0.5 a
cycle for 128 cycles, into one bank. The other seven ports add about 0.1 a
cycle to that bank. Against the minimum service of 0.5 a cycle the queue grows
by about 13 events over the burst, plus the Poisson spread of the background.
With the threshold at 48 or more, the level stays under the threshold inside
the contract, so no pixel-shot is refused. Even when the burst is admitted at
the largest threshold (63) with a queue level of 62, the 34 entries above it
(96 minus 62) hold the whole growth, and the queue never fills.

While no bank queue is near full, a port FIFO pops its head every cycle, so
it holds at most the event that arrived in the same cycle. Its 16 entries
cover a bank queue without room for 32 cycles of port traffic. Overrun
therefore cannot happen inside the sensor contract and the load above. The
lane stall of 25% does not reach the router, because readout works on the
other half.

One probe can make many copies of a marker final at once, for example a
64-event burst on a boundary pixel whose partner arrives after the burst.
Released at one a cycle, such a burst would reach its bank queue at twice the
port rate and grow it by about 32 events, which at the largest threshold (63)
could fill the queue, stall the port FIFOs that target the bank and lose an
unfiltered event of the other row parity to a port overrun. The marker
therefore paces its filtered pushes with a credit to at most
``floor(n / 2) + 2`` in any ``n`` cycles (section Coincidence Filter, Marker
timing). A filtered burst then reaches its bank no faster than an unfiltered
one, the growth above holds for it, and the margin at the threshold of 63
is the same 34 entries less the two events of the credit.

A filtered burst that waits for a late partner leaves the marker after its
events have passed the pins, so in an interleaved run it can meet events of
the next pass on the same port. When that pass is of an unfiltered row, the
port pushes up to one event a cycle, the unfiltered events at the port rate
and the filtered ones in the cycles between. Both streams are then on the
same bank only when the two rows' pixels of the port fall in that bank, and
the bank takes two bursts on different pixels as mixed traffic. This case is
run by the test of interleaved filtered and unfiltered rows at the threshold
of 63 (section Coincidence Filter), and its margin rests on that test and on
the accumulator's rates, not on a bound of this section.

The storage is 96 x 33 bits a bank queue (3,168 bits) and 16 x 33 bits a port
FIFO, all in flops. A bank queue is held as rows of ``NUM_PORTS`` entries, so
the heads taken in one cycle fall into different columns. They are written
into the array one cycle after the take, and a head that is read in that
cycle is taken from the write stage, so the queue behaves as described above.
``NUM_PORTS`` must be a power of two that divides the queue depth. The
oldest event of each port is held in a head register with its bank decoded,
and an event that finds the port empty is written straight into it. The FIFO
behind the head has 16 entries, of which 15 are used to keep its pointers a
power of two, so the port still holds 16 events and a head can still be taken
in the cycle after its push.

Assertions and formal proof
---------------------------

The router carries concurrent assertions on the bank queue handshake, on FIFO
overflow and underflow, on the bank queue level and on the pixel-shot
state (a retired tag is IDLE, a port-down marking leaves the discarded bit
set).

The formal job (``dv/formal/router/router.sby``, started from the repository
root) checks the whole ``mlh_router`` (admission, port FIFOs, crossbar and
bank queues) with 2 ports, 16 pixels, 2-entry port FIFOs and 4-entry bank
queues. Shots are fired and retired by tag in the harness, which follows the
router's shot view for the tracked pixel-shot, and thresholds,
the first flag, port down, the valid-shot bit of each retire and every bank
ready are free inputs, and so are the coarse bins and width of each parity.
A watched event and a tracked pixel-shot are picked by free inputs. The properties below are proved by k-induction with a depth of
2, so they hold after any number of cycles.

.. table:: Formal properties

   ==============  ==================================================================
   Property        Statement
   ==============  ==================================================================
   ``p_watch``     the watched event leaves once, unchanged and from its own bank,
                   and only if it was not dropped at admission or by an overrun
   ``p_overtake``  no later event of its port leaves its bank before it
   ``p_drain``     after 13 cycles without events and with every bank ready, every
                   presented event has left or raised its one in-flight decrement
   ``p_whole``     at a valid retire, the tracked pixel's discard count rises by one
                   exactly when an event of the pixel-shot was dropped or its port
                   went down, and a discarded pixel-shot delivered no event unless
                   its port went down
   ``p_once``      no discard count rises by more than one at a retire
   ==============  ==================================================================

The delivery properties use local pixels 0 and 1 of each port, which are
banks 0 and 1 for both ports, and the other banks have the same logic. The
discard properties take every pixel and tag. Link errors, error events and
statistics are outside the proof. The same properties and their invariants run
in the simulator as concurrent assertions (``rt_fv_sim``).

The rows of these properties are unfiltered. The induction also uses
invariants that the coincidence marker and admission keep in their own
assertion sections: the marker's line and output stage agree with their
pointers and counts, and every event that the marker owes to the port FIFO,
every reject on its way to the decrement and every marker loss held by
admission belongs to a parity whose filter is on (section Coincidence
Filter, Marker interface). Filtered rows through the router are checked only
by a bounded task of depth 19, which the test plan describes. The marker
alone has a job of its own (``dv/formal/coinc/coinc.sby``), which proves by
k-induction at depth 4, with lines of 4 and 8 copies, that every owed event
leaves exactly once as a push, a counted reject or a reported loss, as the
test plan describes.
