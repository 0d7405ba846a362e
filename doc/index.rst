Ballater-LDPC
=============

Ballater-LDPC is a GF(64) non-binary LDPC codec subsystem for the NAND read
path of an SSD controller. This guide starts with what firmware sees at the
ports and registers, then defines what the codec computes, and then
describes the units and how they are verified and implemented.

.. toctree::
   :maxdepth: 2

   interface
   algorithm
   microarchitecture
   cnp
   core
   core_load
   dma
   encoder
   verification
   verification_units
   formal
   implementation
   design_review
