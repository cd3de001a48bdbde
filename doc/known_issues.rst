============
Known Issues
============

.. sectnum::

Open Items
==========

This list holds every failing test case, missed target and feature not yet
built, with its reason. A failing case is written as ``BENCH: CASE`` exactly as
the bench names it, and the bench's make target accepts that failure and no
other. A case that passes again must leave the list.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Kind
     - Item
     - Reason
   * - failing test
     - ``tb_cmpl: interrupt by timer after a partial acknowledgement``
     - The timer restarts when a CQ_HEAD write leaves records unacknowledged,
       so the interrupt comes late after a partial acknowledgement. The rule of
       the specification needs the write time of every unacknowledged record,
       up to 4,095 per queue, which the completion unit does not keep.
