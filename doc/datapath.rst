Datapath
========

The datapath sections fix every format and rounding point of the block, so
that a model written from them alone is bit-exact with the RTL.

.. include:: datapath/frontend.rst

.. include:: datapath/delay.rst

.. include:: datapath/lane.rst

.. include:: datapath/sum_iq.rst
