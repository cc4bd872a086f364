[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL xt_trk_fifo.v xt_trk_fifo_formal_sva.sv trk_fifo_formal.sv --top trk_fifo_formal
prep -top trk_fifo_formal

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/trk/xt_trk_fifo.v
../../sva/xt_trk_fifo_formal_sva.sv
trk_fifo_formal.sv
