dv/sva/wdma/amp_wdma_sva.sv
dv/sva/wdma/amp_wdma_pack_sva.sv
dv/sva/wdma/amp_wdma_buf_sva.sv
dv/sva/wdma/amp_wdma_ids_sva.sv
dv/sva/wdma/amp_wdma_wch_sva.sv
dv/sva/wdma/amp_wdma_sts_sva.sv
dv/sva/wdma/amp_wdma_bind.sv
