Microarchitecture
=================

Each unit's section gives its exact arithmetic, so that the bit-true model and
the RTL can be written from it independently. The connections between units
are in :doc:`units`.

.. toctree::
   :maxdepth: 1
   :glob:

   uarch/ingest
   uarch/drift
   uarch/cov
   uarch/rvt
   uarch/ctx
   uarch/jac
   uarch/order
   uarch/steer
   uarch/search
   uarch/sched
   uarch/cfg
   uarch/wr
