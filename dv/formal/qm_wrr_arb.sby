# amp_qm_wrr_arb: full proofs (k-induction, smtbmc yices) with 4 queues (bring-up) and 5 (a
# count that is not a power of two) (harness amp_fv_qm_wrr_arb.sv).
[tasks]
n4
n5

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
n4: read_slang -G NUM_QUEUES=4 --top amp_fv_qm_wrr_arb amp_qm_wrr_arb.sv amp_fv_qm_wrr_arb.sv
n5: read_slang -G NUM_QUEUES=5 --top amp_fv_qm_wrr_arb amp_qm_wrr_arb.sv amp_fv_qm_wrr_arb.sv
prep -top amp_fv_qm_wrr_arb

[files]
../../rtl/qm/amp_qm_wrr_arb.sv
amp_fv_qm_wrr_arb.sv
