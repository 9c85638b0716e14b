rtl/wdma/amp_wdma_pack.sv
rtl/wdma/amp_wdma_buf.sv
rtl/wdma/amp_wdma_sts.sv
rtl/wdma/amp_wdma_arb.sv
rtl/wdma/amp_wdma_ids.sv
rtl/wdma/amp_wdma_wch.sv
rtl/wdma/amp_wdma.sv
