Lulua-RC
========

.. toctree::
   :maxdepth: 2

   specification
   interface
   registers
   units/index
   models
   verification
   coverage
   formal
   synthesis
   layout
   reference_model
   design_review
