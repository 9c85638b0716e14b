`verilator_config
// The output FIFO always has room by the return control's credits; only the bound checker reads
// its push_ready.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdma/amp_rdma_pack.sv" -match "*fifo_ready*"
