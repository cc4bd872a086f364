-f rtl/mem/mem.f
-f dv/macros/macros.f
dv/sva/xt_mem_sva.sv
dv/sva/xt_mem_bind.sv
dv/unit/mem/tb_xt_mem.sv
dv/sva/xt_mem_formal_sva.sv
