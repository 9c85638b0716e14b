`verilator_config
// FIFO status outputs the write DMA does not need; the bound checkers (dv/sva/wdma) observe them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/amp_wdma_buf.sv" -match "*desc_push_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/amp_wdma_buf.sv" -match "*desc_level*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/amp_wdma_ids.sv" -match "*fl_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/amp_wdma_ids.sv" -match "*fl_push_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/amp_wdma_ids.sv" -match "*fl_level*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/amp_wdma_wch.sv" -match "*wq_push_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/amp_wdma_wch.sv" -match "*wf_push_ready*"
// The write DMA returns statuses in open order per port and has no use for the job tag.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/amp_wr_if.sv" -match "*open_tag*"
