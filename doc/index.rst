==========
Poblano-L2
==========

.. toctree::
   :numbered:
   :maxdepth: 2

   spec
   interface
   l1
   xbar
   l2_slice
   l2_back
   sys_i
   sys_d
   reconfig
   implementation
   protocol_models
   design_review
   verification
   verification_l1
   verification_xbar
   verification_l2
   formal
