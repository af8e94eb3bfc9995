Event Path
==========

Each event port has its own receiver (``mlh_event_rx``) and its own port-side
time correction (``mlh_time_corr``). The receiver rebuilds 32-bit events from
two 16-bit halves, checks them and tracks the lock state of the port. Time
correction looks up the shot of each event by its tag and subtracts the
shot's dither and reference time. Neither unit has a ready, so both take one
half or one event every cycle and never stall. A port carries at most one
event every two cycles, and an event may follow the previous one with no idle
cycle.

Event port protocol
-------------------

A half is transferred in every cycle in which ``i_ev_valid`` is high. An event
is sent as two halves, the upper half first. The halves of one event may be
separated by idle cycles. The event word and its split are given below.

.. table:: Event word

   =======  =====  ============  ===============================================
   Bits     Width  Field         Description
   =======  =====  ============  ===============================================
   31:25    7      ``pixel``     Pixel number
   24:10    15     ``stamp``     Time from the undithered shot start, steps
   9:4      6      ``tot``       Time over threshold
   3:1      3      ``tag``       Shot tag
   0        1      ``first``     First event of the pixel in this shot
   =======  =====  ============  ===============================================

.. table:: Event halves

   ============  ==========  =================================================
   ``i_ev_seg``  Event bits  Parity
   ============  ==========  =================================================
   0             31:16       XOR of the 16 data bits and ``i_ev_parity`` is 0
   1             15:0        XOR of the 16 data bits and ``i_ev_parity`` is 0
   ============  ==========  =================================================

Sensor contract
---------------

The sensor die must keep the rules below. Each violation has the outcome
given, and none of them can stop a port or the block.

.. table:: Sensor contract

   ==============================================  ==============================================================
   Rule                                            Outcome when broken
   ==============================================  ==============================================================
   Halves alternate, upper half first              Segment slip, see the receiver rules
   Even parity on every half                       Parity error, see the receiver rules
   Pixel ``p`` is sent only on port ``p div 16``   Event dropped and counted as a multi-bit error
   The shot strobe precedes every event of a shot  Event refused as early, the shot becomes invalid
   Every event arrives within the retire time      Event refused as late and counted
   Events of a pixel-shot in order, first flagged  Handled by the router (orphan)
   ==============================================  ==============================================================

An event whose pixel is served by another port most likely carries an even
number of flipped bits in its upper half, which parity cannot see, so it is
counted with the multi-bit errors.

Receiver
--------

The receiver registers the port, then classifies each half against its
segment state. The state is one of ``EXPECT_UPPER``, ``EXPECT_LOWER`` (a good
upper half is held) and ``DROP_LOWER`` (an upper half failed parity, so its
lower half is dropped silently). After reset, and whenever ``prbs_mode``
changes, the state is ``EXPECT_UPPER`` and no half is held. The action for
every state and half is listed below. A good half has correct parity and a bad
half has not.

.. table:: Receiver segment rules

   ================  ===================  =========================================  ======================  ================
   State             Half                 Action                                     Counted                 Next state
   ================  ===================  =========================================  ======================  ================
   ``EXPECT_UPPER``  good upper           hold it                                    none                    ``EXPECT_LOWER``
   ``EXPECT_UPPER``  bad upper            drop it                                    single-bit              ``DROP_LOWER``
   ``EXPECT_UPPER``  good lower           drop it                                    segment slip            ``EXPECT_UPPER``
   ``EXPECT_UPPER``  bad lower            drop it                                    single-bit              ``EXPECT_UPPER``
   ``EXPECT_LOWER``  good lower           complete the event                         see below               ``EXPECT_UPPER``
   ``EXPECT_LOWER``  bad lower            drop it and the held upper half            single-bit              ``EXPECT_UPPER``
   ``EXPECT_LOWER``  good upper           drop the held half, hold the new one       segment slip            ``EXPECT_LOWER``
   ``EXPECT_LOWER``  bad upper            drop the held half and the new one         single-bit              ``DROP_LOWER``
   ``DROP_LOWER``    lower, any parity    drop it                                    none                    ``EXPECT_UPPER``
   ``DROP_LOWER``    good upper           hold it                                    none                    ``EXPECT_LOWER``
   ``DROP_LOWER``    bad upper            drop it                                    single-bit              ``DROP_LOWER``
   ================  ===================  =========================================  ======================  ================

A completed event whose pixel satisfies ``pixel div 16 = port`` is forwarded if
the port is up in that cycle. Otherwise it is dropped and counted as a
multi-bit error. A completed event of a pixel of this port that arrives while
the port is down is dropped and counted nowhere. So one injected fault counts exactly once, in one
class. The event leaves the receiver two cycles after the cycle in which its
lower half was on the port.

``o_link_err`` pulses with ``o_link_err_pixel`` when an event of a known pixel
of this port is lost to a link error. This happens whenever a held upper half
is dropped (a bad lower half, or any upper half arriving in ``EXPECT_LOWER``),
because the held half has good parity and names the pixel. It does not pulse
for a pixel served by another port, for an event whose upper half was lost, or
in PRBS mode.

Port down and relock
--------------------

Every half outcome is either a link error, a good event or neither, as given
below. At most one outcome occurs a cycle on a port.

.. table:: Link outcomes

   =========  ================================================  ==========================================
   Mode       Link error                                        Good event
   =========  ================================================  ==========================================
   Event      single-bit, segment slip or multi-bit count       completed event of a pixel of this port
   PRBS       compared word with one or more differing bits     compared word with no differing bit
   =========  ================================================  ==========================================

The port is up after reset. Two 8-bit counters follow the outcomes, and
``link_err_limit`` and ``link_recover`` come from the global settings.

#. While the port is up, a link error adds one to the error run and a good
   event clears it. When the error run reaches ``link_err_limit``, the port
   goes down. A limit of 0 keeps the port up.
#. While the port is down, a good event adds one to the good run and a link
   error clears it. When the good run reaches ``link_recover`` (0 acts as 1),
   the port relocks and both runs are cleared.
#. The change takes effect after the outcome that caused it, so the good event
   that completes the recovery is still dropped.

``o_port_down`` is high while the port is down. Going down adds one to the
port-down counter and raises an error event. A relock raises an error event.
Each of these changes raises one event for every row parity set in
``i_err_parities`` in the cycle of the change, which are the parities with a
live tag, or the parity of the latest pass start when no tag is live (section
Shot Sequencer, Live tags). The lock state is kept across a change of
``prbs_mode``.

The receiver holds one waiting event for each parity. A change writes the
place of every parity that it names, and the events are presented on
``o_err_valid`` and ``o_err`` one a cycle from the cycle after the change,
parity 0 first. With two parities set, the event of parity 0 is therefore
presented in the cycle after the change and that of parity 1 in the next
cycle. Without interleaving exactly one parity is set, and the event of every
change is presented in the cycle after it.

A change can follow the previous one in the next cycle: in PRBS mode, or in
event mode when a good upper half arriving in ``EXPECT_LOWER`` takes the port
down at a limit of 1 and its lower half relocks it at a recovery of 1. The
parity 1 event of the first change then still waits. An event that finds the
place of its parity still waiting, and not presented in that cycle, is lost.
It is reported on ``o_err_lost``, one bit a parity, in the cycle after the
change, and counted with the other losses (section Errors and Reset). The
event of parity 0 is never lost, because it is presented in the cycle after
its change.

.. table:: Receiver error events

   ======  ==========  ===========  =========  ============================
   Code    Source      ``unit``     ``info``   Condition
   ======  ==========  ===========  =========  ============================
   1       receiver    port         0          port went down
   2       receiver    port         0          port relocked
   ======  ==========  ===========  =========  ============================

Counters
--------

Every counter is 32 bits, saturates at its maximum and is cleared by a
statistics clear. The per-port statistics are listed below.

.. table:: Receiver counters

   ================  ================================================================================
   Counter           Counts
   ================  ================================================================================
   Single-bit        halves with a parity error (event mode), PRBS words with one differing bit
   Multi-bit         events of a pixel of another port (event mode), PRBS words with more differing bits
   Segment slip      segment slips of the receiver rules
   Port down         transitions of the port from up to down
   PRBS single-bit   PRBS words with one differing bit
   PRBS multi-bit    PRBS words with two or more differing bits
   ================  ================================================================================

PRBS mode
---------

While ``prbs_mode`` is set the sensor die sends a pattern instead of events,
and no event is forwarded. The pattern is the sequence of PRBS15, polynomial
x^15 + x^14 + 1, that is ``s[n] = s[n-14] XOR s[n-15]``, started from any
non-zero state. Word ``k`` carries ``s[16k]`` in data bit 15 down to
``s[16k+15]`` in data bit 0. Its parity bit is the XOR of its 16 data bits, so
the half has even parity. The sensor sends segment flag 0 for even words and
1 for odd words, and the receiver ignores the flag. Every half with valid is
one word, and idle cycles may fall anywhere.

The checker (``mlh_prbs_check``) seeds itself from the stream. The first word
after reset, after a change of ``prbs_mode`` or after a loss of sync is taken
as the seed and not compared. From then on the local generator runs from its
own state, and it predicts each next word from the previous prediction, not
from the received data. A received word is compared with its prediction over
the 16 data bits and the parity bit. The number of differing bits classifies
the word as good (0), single-bit (1) or multi-bit (2 to 17). Four errored
words in a row drop the sync, and the next word seeds again. The four errored
words are counted, and the seed word is not.

Reset
-----

While ``i_rst_n`` is low, halves on the port are ignored. After reset the
segment state is ``EXPECT_UPPER`` with no half held, the port is up with both
runs at zero, the PRBS checker waits for a seed word, and every counter is
zero. A half on the port in the first cycle after reset is taken. Time
correction has no state beyond its pipeline, which is emptied by reset.

Time correction
---------------

Time correction reads the shot table entry of the event's tag in the cycle in
which the event leaves the receiver, and takes exactly one of the actions
below.

.. table:: Time correction outcomes

   ======================================  ================================================  ==========================
   Entry in the lookup cycle               Action                                            Pulse
   ======================================  ================================================  ==========================
   not live                                refused as late                                   ``o_late``
   live, invalid                           refused                                           ``o_invalid``
   live, valid, reference not yet seen     refused as early, the shot is made invalid        ``o_early``, ``o_invalid``
   live, valid, reference seen             forwarded                                         ``o_inflight_inc``
   ======================================  ================================================  ==========================

A forwarded event carries the pass context of its shot and the corrected time
``ctime = stamp - dither - ref_time`` as a 17-bit two's complement value with
no saturation (the range is -33,022 to 32,767). A dither larger than the
stamp gives a negative time, which is forwarded and refused later by bin
mapping. The calibration offset is subtracted on the bank side.
``o_early`` with ``o_early_tag`` is high in the lookup cycle. ``o_late`` and
``o_invalid`` are high one cycle later. The forwarded event and
``o_inflight_inc`` with the half of the shot appear two cycles after the
lookup. The router reads the shot table and the retire two cycles late as
well (section Event Router, Shot view), so a forwarded event meets there the
entry that its lookup saw. Refused events raise no in-flight increment. The
late and invalid pulses of all ports are summed into two statistics counters
(late events and invalid-shot events), and several ports may pulse in one
cycle.
