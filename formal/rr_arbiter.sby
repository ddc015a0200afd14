[options]
mode prove

[engines]
abc pdr

[script]
read_slang bru_rr_arbiter.v bru_rr_arbiter_formal.sv --top bru_rr_arbiter_formal -G COUNT=11
prep -top bru_rr_arbiter_formal

[files]
../rtl/lib/bru_rr_arbiter.v
bru_rr_arbiter_formal.sv
