// amp_rdma_bind: binds the read DMA checkers to amp_rdma and its submodules (compilation-unit
// scope, so the binds apply whatever the top of the run is).
bind amp_rdma amp_rdma_axi_sva #(
  .DATA_BYTES (DATA_BYTES),
  .OUTSTANDING(OUTSTANDING)
) u_axi_sva (.*);

bind amp_rdma amp_rdma_idle_sva #(
  .NUM_PORTS  (NUM_PORTS),
  .OUTSTANDING(OUTSTANDING)
) u_idle_sva (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .port_idle  (port_idle),
  .in_use     (u_idfree.in_use_q),
  .release_reg(u_idfree.free_valid_q)
);

bind amp_rdma_idfree amp_rdma_idfree_sva #(
  .NUM_PORTS  (NUM_PORTS),
  .OUTSTANDING(OUTSTANDING),
  .PORT_MIN   (PORT_MIN),
  .PORT_CAP   (PORT_CAP)
) u_idfree_sva (.*);

bind amp_rdma_fifo amp_rdma_fifo_sva #(.DEPTH(DEPTH)) u_fifo_sva (.*);

bind amp_rdma_walker amp_rdma_walker_sva u_walker_sva (
  .out_err(out_next.resp[1]),
  .*
);

bind amp_rdma_retctl amp_rdma_retctl_sva #(.CREDITS(CREDITS)) u_retctl_sva (.*);

bind amp_rdma_pack amp_rdma_pack_sva #(.DATA_BYTES(DATA_BYTES)) u_pack_sva (.*);
