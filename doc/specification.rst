=====================================
Panacade-PMU Functional Specification
=====================================

Panacade-PMU controls 27 power domains on six voltage rails and seven PLLs of a
16-core client SoC. It runs on the 480 MHz control clock, apart from an
always-on part on the 24 MHz reference clock that keeps the microsecond time
base and wakes the package. Each unit below is specified at its own ports and
at the top-level ports it drives. Port protocols and the register map are
given in the Panacade-PMU Interface Specification.

.. sectnum::

.. include:: spec/overview.rst
.. include:: spec/rst_clk.rst
.. include:: spec/regs.rst
.. include:: spec/idle_mon.rst
.. include:: spec/predict.rst
.. include:: spec/breakeven.rst
.. include:: spec/flush_if.rst
.. include:: spec/domain_seq.rst
.. include:: spec/dep.rst
.. include:: spec/dvfs.rst
.. include:: spec/est.rst
.. include:: spec/cap.rst
.. include:: spec/retention.rst
.. include:: spec/formal.rst
