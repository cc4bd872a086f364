[tasks]
channel0
channel1
channel2
channel3
channel4
channel5
channel6
channel7
channel8
channel9
channel10
channel11
channel12
channel13
channel14
channel15
error

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
channel0: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=0 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel1: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=1 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel2: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=2 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel3: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=3 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel4: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=4 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel5: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=5 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel6: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=6 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel7: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=7 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel8: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=8 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel9: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=9 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel10: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=10 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel11: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=11 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel12: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=12 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel13: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=13 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel14: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=14 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
channel15: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=2 -D XT_MEM_FORMAL_CHANNEL=15 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
error: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=3 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
prep -top mem_formal

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/mem/xt_mem_xbar.v
../../../rtl/mem/xt_mem.v
xt_ram_abstract.v
../../sva/xt_mem_formal_sva.sv
mem_formal.sv
