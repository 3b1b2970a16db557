.. ============================================================================
.. index.rst : documentation index
.. ============================================================================

====================
Brisket-dToF
====================

.. toctree::
   :maxdepth: 2
   :numbered:

   architecture
   interface
   datapath
   units/ingress
   units/admit
   units/hist
   units/seq
   units/dsp_sched
   units/pileup
   units/xtalk
   units/mac
   units/peak
   units/range
   units/host
   units/dma
   synthesis
   verification
   verification_model
   design_review
