xt user guide
=============

.. toctree::
   :maxdepth: 1

   interface
   units/xt_ingress
   units/xt_mem
   units/xt_codegen
   units/xt_wipe
   units/xt_fold
   units/xt_fft
   units/xt_xmul
   units/xt_excise
   units/xt_peak
   units/xt_verify
   units/xt_seq
   units/xt_trk
   units/xt_csr
   verification
   folding
   coverage
   formal
   design_review
