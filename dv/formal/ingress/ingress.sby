[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D FORMAL xt_ingress_quant.v xt_ingress_capture.v xt_ingress.v xt_ingress_formal_sva.sv ingress_formal.sv --top ingress_formal
prep -top ingress_formal

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/ingress/xt_ingress_quant.v
../../../rtl/ingress/xt_ingress_capture.v
../../../rtl/ingress/xt_ingress.v
../../sva/xt_ingress_formal_sva.sv
ingress_formal.sv
