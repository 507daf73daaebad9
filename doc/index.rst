Eburonia-BC
===========

.. toctree::
   :maxdepth: 2

   architecture
   interface
   ingest
   model_eval
   commit
   resampler
   rotator
   pfb
   fft
   channel
   packetizer
   spectrometer
   ring
   scrubber
   verification
   design_review
