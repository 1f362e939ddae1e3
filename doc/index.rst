..
   ===========================================================================
   index.rst
   Englewood-PAE datasheet
   ===========================================================================

Englewood-PAE Datasheet
=======================

.. toctree::
   :maxdepth: 2
   :numbered:

   overview
   operation
   interface
   numerics
   microarchitecture
   performance
   verification
   design_review
   known_issues
