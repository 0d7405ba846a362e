Ballater-LDPC
=============

Ballater-LDPC is a GF(64) non-binary LDPC codec subsystem for the NAND read
path of an SSD controller. It decodes with Extended Min-Sum on two cores in
the large build and one in the small build, encodes systematic codes, and
recovers pages by re-reading them at offset thresholds. You drive it through
AXI4-Lite registers and descriptor rings in memory.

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
