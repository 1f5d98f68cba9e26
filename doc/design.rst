Karlstad-LDPC design
====================

The block is one clock domain at 600 MHz. A job enters as a descriptor, runs up to eight recovery passes in the sequencer, and leaves as one completion entry. Each pass senses two replicas, receives their soft reads into a soft-buffer slot, merges them into channel LLRs at decoder load, decodes them in one of the layered min-sum cores and checks the CRC in the writeback. The decoder cores are the only units with a throughput target of their own, and every other unit is sized so that four cores stay busy.

.. include:: design/arithmetic.rst

.. include:: design/units.rst

.. include:: design/front.rst

.. include:: design/seq.rst

.. include:: design/sense.rst

.. include:: design/mapper.rst

.. include:: design/decoder.rst

.. include:: design/writeback.rst

.. include:: design/calib.rst

.. include:: design/model.rst

.. include:: design/implementation.rst

.. include:: design/formal.rst
