..
   ============================================================================
   index.rst : Schilthorn LLC documentation contents
   ============================================================================

==========================
Schilthorn LLC documents
==========================

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
