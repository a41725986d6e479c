Hornblende-BF
=============

.. toctree::
   :maxdepth: 2

   design
   interface
   datapath
   verification
   design_review
   known_issues
