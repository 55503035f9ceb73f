Trogon-CPE reference manual
===========================

.. toctree::
   :maxdepth: 2

   architecture
   interface
   algorithm
   verification
   design_review
   formal
   physical
