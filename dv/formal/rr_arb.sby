# amp_rr_arb: full proofs (abc pdr) for N = 4 (the server table builder's lanes), 3 (a count
# that is not a power of two) and 2 (bring-up lanes) (harness amp_fv_rr_arb.sv).
[tasks]
n4
n3
n2

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -G N=4 --top amp_fv_rr_arb amp_rr_arb.sv amp_fv_rr_arb.sv
n3: read_slang -G N=3 --top amp_fv_rr_arb amp_rr_arb.sv amp_fv_rr_arb.sv
n2: read_slang -G N=2 --top amp_fv_rr_arb amp_rr_arb.sv amp_fv_rr_arb.sv
prep -top amp_fv_rr_arb

[files]
../../rtl/common/amp_rr_arb.sv
amp_fv_rr_arb.sv
