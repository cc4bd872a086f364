-f rtl/csr/csr.f
-f dv/macros/macros.f
dv/sva/xt_csr_sva.sv
dv/sva/xt_csr_bind.sv
dv/unit/csr/tb_xt_csr.sv
dv/sva/xt_csr_rec_fifo_formal_sva.sv
