Rifted-RDC read channel
=======================

Rifted-RDC reads 32 tape tracks with eight lanes of four tracks. This is its
specification. :doc:`design` explains the lane, the slot-locked pipeline and
the rules that keep tracks apart, :doc:`interface` gives every port and
register, and the unit chapters give each unit's arithmetic bit for bit.

.. toctree::
   :maxdepth: 1

   design
   interface
   units/fe
   units/agc
   units/pqual
   units/itr
   units/tdet
   units/eq
   units/sova
   units/sova_traceback
   units/stat
   units/frm
   units/ppp
   units/segbuf
   units/out
   units/wfmt
   units/servo
   memories
   verification
   model
   flow
   design_review
   known_issues
