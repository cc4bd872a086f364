[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D XT_SEQ_FORMAL_GROUP=2 xt_seq_coverage.v xt_seq_queue.v xt_seq_setup_abstract.v xt_seq_cell.v xt_seq_budget_abstract.v xt_seq_banks.v xt_seq_sched_abstract.v xt_seq_excise.v xt_seq_control.v xt_seq.v xt_seq_formal_sva.sv seq_job_formal.sv --top seq_job_formal
prep -top seq_job_formal
flatten
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
../../../rtl/include/xt_defs.vh
../../../rtl/seq/xt_seq_coverage.v
../../../rtl/seq/xt_seq_queue.v
xt_seq_setup_abstract.v
../../../rtl/seq/xt_seq_cell.v
xt_seq_budget_abstract.v
../../../rtl/seq/xt_seq_banks.v
xt_seq_sched_abstract.v
../../../rtl/seq/xt_seq_excise.v
../../../rtl/seq/xt_seq_control.v
../../../rtl/seq/xt_seq.v
../../sva/xt_seq_formal_sva.sv
seq_job_formal.sv
