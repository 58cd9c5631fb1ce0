=========
Angler-HN
=========

.. toctree::
   :maxdepth: 2

   architecture
   interface
   design_review
