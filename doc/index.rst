Hornblende-BF
=============

.. toctree::
   :maxdepth: 2

   design
   interface
   datapath
   verification
   synthesis
   design_review
   known_issues
