mixite-llc
==========

.. toctree::
   :maxdepth: 2

   interface
   architecture
   excl_monitor
   ordering_models
   synthesis
   design_review
   test_plan
