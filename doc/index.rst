Ikaite-RC
=========

.. toctree::
   :maxdepth: 1

   interface
   host_bridge
   dma_bridge
   ordering
   tlp
   completions
   credits
   flit
   replay
   link
   bifurcation
   errors
   registers
   builds
   design_review
   test_plan
