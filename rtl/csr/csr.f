+incdir+rtl/include
rtl/csr/xt_csr_axil.v
rtl/csr/xt_csr_rec_fifo.v
rtl/csr/xt_csr_trk.v
rtl/csr/xt_csr.v
