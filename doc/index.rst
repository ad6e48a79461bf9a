Apeldoorn-DSSS
==============

The specification of the block at its ports and registers is the interface document. The unit
documents give the formats and the exact arithmetic behind it, and the review table lists the
faults found in the plan and the tests that cover them.

.. toctree::
   :maxdepth: 1

   interface
   frontend
   codegen
   acq
   dll
   carrier
   symsync
   supervisor
   layout
   design_review
