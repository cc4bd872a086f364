[tasks]
bank0
bank1
bank2
bank3
bank4
bank5
bank6
bank7
bank8
bank9
bank10
bank11
bank12
bank13
bank14
bank15
bank16
bank17
bank18
bank19
bank20
bank21
bank22
bank23
bank24
bank25
bank26
bank27

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
bank0: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=0 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank1: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=1 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank2: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=2 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank3: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=3 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank4: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=4 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank5: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=5 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank6: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=6 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank7: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=7 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank8: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=8 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank9: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=9 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank10: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=10 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank11: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=11 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank12: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=12 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank13: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=13 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank14: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=14 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank15: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=15 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank16: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=16 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank17: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=17 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank18: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=18 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank19: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=19 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank20: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=20 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank21: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=21 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank22: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=22 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank23: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=23 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank24: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=24 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank25: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=25 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank26: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=26 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
bank27: read_slang -D FORMAL -D XT_MEM_FORMAL_GROUP=1 -D XT_MEM_FORMAL_BANK=27 xt_mem_xbar.v xt_mem.v xt_ram_abstract.v xt_mem_formal_sva.sv mem_formal.sv --top mem_formal
prep -top mem_formal

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/mem/xt_mem_xbar.v
../../../rtl/mem/xt_mem.v
xt_ram_abstract.v
../../sva/xt_mem_formal_sva.sv
mem_formal.sv
