dv/sva/rdma/amp_rdma_axi_sva.sv
dv/sva/rdma/amp_rdma_idfree_sva.sv
dv/sva/rdma/amp_rdma_fifo_sva.sv
dv/sva/rdma/amp_rdma_walker_sva.sv
dv/sva/rdma/amp_rdma_retctl_sva.sv
dv/sva/rdma/amp_rdma_pack_sva.sv
dv/sva/rdma/amp_rdma_idle_sva.sv
dv/sva/rdma/amp_rdma_bind.sv
