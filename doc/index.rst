=====================================
Uraninite-TDMR combiner datasheet
=====================================

Uraninite-TDMR is a two-dimensional magnetic recording combiner for a hard-disk
read channel. It aligns the sample streams of a multi-reader head, recovers
timing by interpolation and fuses the readers with a jointly adapted MMSE
equalizer into one partial-response stream.

.. toctree::
   :maxdepth: 2

   overview
   interface
   fe
   interp
   timing
   align
   comb
   adapt
   pdet
   seq
   obuf
   mon
   budgets
   verification
   design_review
