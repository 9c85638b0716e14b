rtl/common/amp_ram_1p.sv
rtl/common/amp_ram_1r1w.sv
rtl/common/amp_clkgate.sv
rtl/common/amp_cdc_sync.sv
rtl/common/amp_cdc_rst_sync.sv
rtl/common/amp_cdc_handshake.sv
rtl/common/amp_fifo_sync.sv
rtl/common/amp_skid_buffer.sv
rtl/common/amp_rr_arb.sv
