mixite-llc
==========

.. toctree::
   :maxdepth: 2

   interface
   architecture
   ordering_models
   excl_monitor
   design_review
   test_plan
