[options]
mode bmc
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D VACUITY -I . xt_csr_axil.v xt_csr_rec_fifo.v xt_csr_trk.v xt_csr.v xt_csr_gate.v miter.sv --top miter
prep -top miter
flatten
memory_map
techmap
opt -fast
setundef -zero

[files]
rtl/include/xt_defs.vh
rtl/include/xt_sat_count.vh
rtl/csr/xt_csr_axil.v
rtl/csr/xt_csr_rec_fifo.v
rtl/csr/xt_csr_trk.v
rtl/csr/xt_csr.v
build/equiv/M16/xt_csr_gate.v
dv/mutants/equiv/M16/miter.sv
