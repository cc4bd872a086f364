[tasks]
link0
link1
link2
link3
link4
link5
link6
link7

[options]
mode prove

[engines]
abc pdr

[script]
link0: read_slang -D FORMAL -D XT_TRK_GEN_LINK=0 xt_trk_ctx.v xt_trk_gen_formal_sva.sv trk_gen_formal.sv --top trk_gen_formal
link1: read_slang -D FORMAL -D XT_TRK_GEN_LINK=1 xt_trk_ctx.v xt_trk_gen_formal_sva.sv trk_gen_formal.sv --top trk_gen_formal
link2: read_slang -D FORMAL -D XT_TRK_GEN_LINK=2 xt_trk_ctx.v xt_trk_gen_formal_sva.sv trk_gen_formal.sv --top trk_gen_formal
link3: read_slang -D FORMAL -D XT_TRK_GEN_LINK=3 xt_trk_ctx.v xt_trk_gen_formal_sva.sv trk_gen_formal.sv --top trk_gen_formal
link4: read_slang -D FORMAL -D XT_TRK_GEN_LINK=4 xt_trk_ctx.v xt_trk_gen_formal_sva.sv trk_gen_formal.sv --top trk_gen_formal
link5: read_slang -D FORMAL -D XT_TRK_GEN_LINK=5 xt_trk_ctx.v xt_trk_gen_formal_sva.sv trk_gen_formal.sv --top trk_gen_formal
link6: read_slang -D FORMAL -D XT_TRK_GEN_LINK=6 xt_trk_ctx.v xt_trk_gen_formal_sva.sv trk_gen_formal.sv --top trk_gen_formal
link7: read_slang -D FORMAL -D XT_TRK_GEN_LINK=7 xt_trk_ctx.v xt_trk_gen_formal_sva.sv trk_gen_formal.sv --top trk_gen_formal
prep -top trk_gen_formal

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/trk/xt_trk_ctx.v
../../sva/xt_trk_gen_formal_sva.sv
trk_gen_formal.sv
