Firebrat-HN home node slice
===========================

.. toctree::
   :maxdepth: 2

   architecture
   protocol
   interface
   registers
   timing
   verification
   design_review
