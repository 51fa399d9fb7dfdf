[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS jun_fifo.sv jun_rr_arb.sv fv_reset.sv fv_common.sv --top fv_common
prep -top fv_common

[files]
../../rtl/common/jun_fifo.sv
../../rtl/common/jun_rr_arb.sv
fv_common.sv
fv_reset.sv
