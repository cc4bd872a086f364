[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL xt_seq_excise.v xt_seq_excise_sva.sv xt_seq_excise_bind.sv seq_excise_formal.sv --top seq_excise_formal
prep -top seq_excise_formal

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/seq/xt_seq_excise.v
../../sva/xt_seq_excise_sva.sv
../../sva/xt_seq_excise_bind.sv
seq_excise_formal.sv
