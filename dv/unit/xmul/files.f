-f rtl/xmul/xmul.f
-f dv/macros/macros.f
dv/sva/xt_xmul_sva.sv
dv/sva/xt_xmul_bind.sv
dv/sva/xt_specwr_sva.sv
dv/sva/xt_specwr_bind.sv
dv/unit/xmul/tb_xt_xmul.sv
dv/unit/xmul/tb_xt_specwr.sv
