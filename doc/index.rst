Saraburi-TDMR
=============

.. toctree::
   :maxdepth: 1

   design
   interface
   sample_path
   frontend
   timing
   sync
   equalizer
   defect
   sample_buffer
   scheduler
   bmu
   sova
   llr
   capture
   implementation
   verification
   results
   known_issues
   design_review
