[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL xt_csr_rec_fifo.v xt_csr_rec_fifo_formal_sva.sv rec_fifo_formal.sv --top rec_fifo_formal
prep -top rec_fifo_formal

[files]
../../../rtl/csr/xt_csr_rec_fifo.v
../../sva/xt_csr_rec_fifo_formal_sva.sv
rec_fifo_formal.sv
