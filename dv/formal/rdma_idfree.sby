# amp_rdma_idfree: full proof (k-induction, smtbmc yices) with 3 ports and 6 IDs (harness
# amp_fv_rdma_idfree.sv).
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top amp_fv_rdma_idfree amp_pkg.sv amp_rdma_idfree.sv amp_fv_rdma_idfree.sv
prep -top amp_fv_rdma_idfree

[files]
../../rtl/pkg/amp_pkg.sv
../../rtl/rdma/amp_rdma_idfree.sv
amp_fv_rdma_idfree.sv
