Sundowner-AOA
=============

Sundowner-AOA estimates the azimuth and elevation of up to three Bluetooth LE
sources per packet from the IQ samples of a 16-element rectangular array, and
writes one 64-byte record per packet to a ring in system memory.

.. toctree::
   :maxdepth: 2

   interface
   units
   microarchitecture
   ctx_ordering
   verification
   implementation
   design_review
   known_issues
