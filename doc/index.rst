Oriole-NoC documentation
========================

.. toctree::
   :maxdepth: 1

   architecture
   flit_link
   link
   common_cells
   router
   network
   ni_axi
   ni_si
   cdc
   registers
   reliability
   integration
   driver
   model
   testplan
   known_issues
