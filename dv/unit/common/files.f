-f rtl/common/common.f
-f dv/macros/macros.f
dv/unit/common/tb_ram_sp.sv
