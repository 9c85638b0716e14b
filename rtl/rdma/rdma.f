rtl/rdma/amp_rdma_pkg.sv
rtl/rdma/amp_rdma_fifo.sv
rtl/rdma/amp_rdma_walker.sv
rtl/rdma/amp_rdma_split.sv
rtl/rdma/amp_rdma_idfree.sv
rtl/rdma/amp_rdma_issue.sv
rtl/rdma/amp_rdma_rob.sv
rtl/rdma/amp_rdma_rot.sv
rtl/rdma/amp_rdma_retctl.sv
rtl/rdma/amp_rdma_pack.sv
rtl/rdma/amp_rdma.sv
