=========
Angler-HN
=========

.. toctree::
   :maxdepth: 2

   architecture
   interface
   models
   design_review
