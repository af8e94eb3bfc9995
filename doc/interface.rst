.. =============================================================================
.. interface.rst : Montrose-LHP interface specification
.. =============================================================================

==============================================
Montrose-LHP Histogramming and Ranging Engine
==============================================

.. sectnum::

.. contents::
   :depth: 2

.. include:: spec/overview.rst
.. include:: spec/ports.rst
.. include:: spec/event_path.rst
.. include:: spec/sequencer.rst
.. include:: spec/router.rst
.. include:: spec/coincidence.rst
.. include:: spec/accumulator.rst
.. include:: spec/pileup.rst
.. include:: spec/peak.rst
.. include:: spec/ghost.rst
.. include:: spec/zoom.rst
.. include:: spec/range.rst
.. include:: spec/stream.rst
.. include:: spec/dma.rst
.. include:: spec/registers.rst
.. include:: spec/errors.rst
.. include:: spec/budgets.rst
