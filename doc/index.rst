Degu-VLSU
=========

Degu-VLSU is the RVV 1.0 vector load-store unit of an out-of-order RV64
vector unit.

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   protocol_models
   design_review
   verification
