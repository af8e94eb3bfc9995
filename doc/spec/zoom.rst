Zoom Controller
===============

The zoom controller turns the coarse result of every pixel into up to
``NUM_ECHOES`` fine windows and writes them into the zoom table of the row's
parity. Bin mapping reads the table during the fine pass, and the lanes read it
again during the fine readout.

Input and table
---------------

The controller takes one ``zoom_result_t`` a cycle from the ghost stage on
``i_valid`` and ``i_result``, with no ready (section Ghost Rejection, Ghost
stage). The stage serves the eight lanes by a fixed slot, one lane a cycle,
which is eight times the rate that 128 coarse bins need (eight pixels every
64 cycles). A result of a row without ghost rejection reaches ``i_valid`` in
the cycle in which its lane's result is taken, so its timing is that of a
lane result taken directly. ``i_result.bank`` is the lane, and
``i_result.cands`` holds the candidates that are not ghosts, strongest first,
each with its retroreflector bit.

The table is ``o_zoom_table[parity][bank][lpix]`` of type ``zoom_pixel_t``,
held in flops (28,416 bits in the large build). It stays in flops because bin
mapping reads an entry for every event in each of the eight banks while the
lanes and the readout sequencer read others in the same cycle, which one port
of a macro cannot serve. The coarse counts that the fine pass needs before
each window are kept in the lanes (section Pile-up Correction, Coarse record).
A result is written into the entry given by its own ``parity``, its lane and
its ``lpix``, and into no other entry, so the set of the other parity is never
disturbed. The fields written are listed below.

.. table:: Zoom table entry

   ====================  ======================================================
   Field                 Value written
   ====================  ======================================================
   ``windows[w].valid``  window ``w`` is placed (see Window placement)
   ``windows[w].start``  first step of window ``w``, corrected time
   ``windows[w].retro``  ``cands[w].retro`` when window ``w`` is placed, else 0
   ``ghosts``            ``ghosts`` of the result
   ``coarse_denom``      ``denom`` of the result
   ``ambient``           ``ambient`` of the result
   ``coarse_flags``      ``flags`` of the result
   ``coarse_reject``     ``reject`` of the result
   ``coarse_oow``        ``oow`` of the result
   ====================  ======================================================

A window that is not placed is written with ``valid``, ``start`` and
``retro`` all zero. Windows ``NUM_ECHOES`` and above are always written as zero. The table
is not reset. An entry is defined once its pixel has been written.

The entry is written ``3 x NUM_ECHOES + 1`` clock edges after the edge at
which ``i_valid`` is high (for a row without ghost rejection, the edge at
which the lane's result was taken) (13 in the large build, 7 in the small). The controller
counts the writes of each parity. When the count of a parity reaches
``NUM_PIXELS`` it is cleared and ``o_zoom_done`` is high for one cycle, in the
cycle after the last write, when the table already holds every entry of the
row. The counts are reset by ``i_rst_n``. Every pixel must therefore be
delivered exactly once a row.

In an interleaved run the coarse readouts of the two rows of a pair come back
to back, and the results of row r+1 follow those of row r with no fine
readout between them. Each row is counted under its own parity, so
``o_zoom_done`` pulses once for each coarse readout, in the order of the
readouts, and row r+1 writes only the table of its own parity while row r's
table waits for its fine pass.

Reset
-----

The controller is reset with the ghost stage, whose ready is low while
``i_rst_n`` is low, so no result arrives. The reset empties the placement
pipeline and clears the
write counts of both parities and ``o_zoom_done``. A result that was taken and
not yet written is lost, and its entry is not written. The table itself is not
reset and keeps every entry written before. After a reset in the middle of a
row, every pixel of that row must be delivered again for ``o_zoom_done`` to
come.

Window placement
----------------

The configuration is read from ``row_cfg[parity]`` of the result. The
quantities below are integers in TDC steps.

.. table:: Placement quantities

   ======  ================================================  ===================
   Name    Value                                             Meaning
   ======  ================================================  ===================
   ``CW``  ``16 << coarse_width``                            coarse bin width
   ``R``   ``coarse_bins << (4 + coarse_width)``             coarse range
   ``S``   ``fine_bins << fine_width``                       window span
   ``H``   ``S >> 1``                                        half span, floored
   ``N``   ``min(num_windows, NUM_ECHOES)``                  windows a pixel
   ======  ================================================  ===================

Window ``w`` (``w < NUM_ECHOES``) is built from candidate ``cands[w]`` of
``i_result``, the ``w``-th candidate that is not a ghost in the lane's order,
strongest first. The window is active when ``w < N``,
``cands[w].valid`` is set and ``denom`` is not zero. A pixel with a zero
denominator or no valid candidate therefore gets no window. Candidates
``N`` and above are not used.

Each active window is first centred on the centre of its candidate's coarse
bin ``b`` and clipped to the coarse range::

   c = b x CW + CW / 2
   s = min(max(c - H, 0), R - S)

The windows are then resolved in order of strength. Window 0 keeps ``s``.
Window ``w`` is compared against every placed window ``j < w``, each of which
covers the steps ``[s_j, s_j + S)``. A placed window whose centre ``c_j`` is
below ``c`` is a left neighbour, and any other placed window is a right
neighbour. ``lo`` is the end ``s_j + S`` of the left neighbour with the largest
centre, or 0 when there is none. ``hi`` is the start of the right neighbour
with the smallest centre, or ``R`` when there is none. The window is placed
only if its centre lies in the free gap and the gap can hold it::

   placed = lo <= c  and  c < hi  and  hi - S >= lo
   start  = min(max(s, lo), hi - S)

A window whose centre falls inside a stronger window, or whose gap is narrower
than ``S``, is dropped, and its entry is written as not valid. A placed window
always contains ``c``, lies inside ``[0, R)`` and shares no step with a
stronger window. In effect a weaker window that overlaps a stronger one is
moved to abut it.

Placement assumes ``CW <= S <= R``. The register block refuses a commit with a
window narrower than one coarse bin (for example 8 ns coarse bins with 64 fine
bins of 62.5 ps), so the controller does not check it. Candidate bins of one
pixel are distinct, because the lane's suppression keeps them at least a
template span apart.

Latency
-------

A result waits at most seven cycles for its slot in the ghost stage. In a row
without ghost rejection, when all eight lanes raise the valids of their last
pixels at one clock edge, ``o_zoom_done`` is high in the cycle that starts at
most ``3 x NUM_ECHOES + 9`` edges later (21 in the large build, 47 ns at
450 MHz), as ``make test TESTS=zm_place`` checks. A ghost row adds the
stage's 26 cycles from its last result taken to its last result handed on
(at most 32 in the zoom budget).
