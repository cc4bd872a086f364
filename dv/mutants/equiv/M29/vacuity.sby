[options]
mode bmc
depth 2

[engines]
smtbmc yices

[script]
read_slang -D VACUITY --single-unit -I . segments.vh xt_codegen_gen.v xt_fold.v xt_fold_gate.v miter.sv --top miter
prep -top miter
setundef -zero

[files]
rtl/include/xt_defs.vh
rtl/codegen/xt_codegen_gen.v
rtl/fold/xt_fold.v
build/equiv/M29/xt_fold_gate.v
dv/mutants/equiv/fold/segments.vh
dv/mutants/equiv/fold/miter.sv
