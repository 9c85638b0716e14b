# amp_wdma_sts: full proof (k-induction, smtbmc yices) with 4 slots and 2-bit burst counters
# (harness amp_fv_wdma_sts.sv).
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top amp_fv_wdma_sts amp_pkg.sv amp_wdma_sts.sv amp_fv_wdma_sts.sv
prep -top amp_fv_wdma_sts

[files]
../../rtl/pkg/amp_pkg.sv
../../rtl/wdma/amp_wdma_sts.sv
amp_fv_wdma_sts.sv
