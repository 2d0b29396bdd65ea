Rockford-DSP
============

.. toctree::
   :maxdepth: 1

   specification
   interface
   units
   ingest
   tr
   fft
   cdc
   mimo
   upd
   cdiv
   sync
   cpr
   demap
   ctl
   budget
   design_review
   timing
   flow
   formal
