[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . xt_codegen_gen.v xt_codegen_gen_gate.v miter.sv --top miter
prep -top miter

[files]
rtl/include/xt_defs.vh
rtl/codegen/xt_codegen_gen.v
build/equiv/M25/xt_codegen_gen_gate.v
dv/mutants/equiv/M25/miter.sv
