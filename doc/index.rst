.. ============================================================================
.. index.rst : documentation of the compression controller
.. ============================================================================

==========================
Mobridge-MCC Documentation
==========================

Mobridge-MCC is a memory-side compression controller for one 64-bit DDR5
channel. It compresses host lines into 2 KiB segments, protects the packed
bursts with chipkill ECC and tracks row hammer per bank. The documents below
describe it.

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   design_review
   test_plan
   protocol_models
   known_issues
