[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D FORMAL xt_seq_banks.v xt_seq_banks_formal_sva.sv seq_banks_formal.sv --top seq_banks_formal
prep -top seq_banks_formal

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/seq/xt_seq_banks.v
../../sva/xt_seq_banks_formal_sva.sv
seq_banks_formal.sv
