[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
prep -top mem_formal

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/mem/xt_mem_xbar.v
../../../rtl/mem/xt_mem.v
xt_ram_abstract.v
../../sva/xt_mem_formal_sva.sv
mem_formal.sv
