Rimini-IOCB
===========

Rimini-IOCB is an I/O-coherent bridge between the AXI5 DMA port of a PCIe or
CXL.io root complex and the home nodes of a coherent mesh. It carries ordered
DMA writes, reads and atomics at one 64-byte line per cycle, keeps the
producer-consumer order of each stream, and contains errors per stream.

.. toctree::
   :maxdepth: 2

   overview
   specification
   interface
   models
   verification
   running
   implementation
   design_review
   known_issues
