[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL xt_codegen_jump.v xt_codegen_jump_formal_sva.sv jump_formal.sv --top jump_formal
prep -top jump_formal

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/codegen/xt_codegen_jump.v
../../sva/xt_codegen_jump_formal_sva.sv
jump_formal.sv
