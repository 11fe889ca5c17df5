Armadale-PBM
============

Armadale-PBM is a packet buffer manager for one 400 Gb/s port, with 512
queues of 128-byte cells in DRAM behind 4,096-cell head and tail SRAM caches.
The interface specification gives what you see at the ports and registers,
the microarchitecture describes the units that implement it, and the design
review lists the faults found in the plan and their fixes.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
