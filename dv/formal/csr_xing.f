amp_pkg.sv
amp_csr_if.sv
amp_cdc_sync.sv
amp_cdc_handshake.sv
amp_csr_rst_hs.sv
amp_csr_axil.sv
amp_csr_regfile.sv
amp_csr.sv
amp_fv_csr_xing.sv
