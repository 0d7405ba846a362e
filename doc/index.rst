Ballater-LDPC
=============

Ballater-LDPC is a GF(64) non-binary LDPC codec subsystem for the NAND read
path of an SSD controller. It decodes with Extended Min-Sum on two cores in
the large build and one in the small build, encodes systematic codes, and
recovers pages by re-reading them at offset thresholds. You drive it through
AXI4-Lite registers and descriptor rings in memory.

The chapters are:

* `Interface specification <interface.rst>`_, the ports, registers,
  descriptors and records, and the outcome wherever requests meet
* `Decoding and encoding algorithm <algorithm.rst>`_, what the codec
  computes, bit for bit
* `Microarchitecture <microarchitecture.rst>`_, the units and their ports
* `Check node processor <cnp.rst>`_
* `Decoder core <core.rst>`_
* `Load and output side of the decoder core <core_load.rst>`_
* `DMA <dma.rst>`_
* `Encoder <encoder.rst>`_
* `Verification <verification.rst>`_, the subsystem testbench, coverage,
  CI and mutants
* `Unit verification <verification_units.rst>`_
* `Formal proofs <formal.rst>`_
* `Implementation <implementation.rst>`_, synthesis, layout and gate-level
  runs
* `Design review <design_review.rst>`_
