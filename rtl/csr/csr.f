rtl/csr/amp_csr_rst_hs.sv
rtl/csr/amp_csr_axil.sv
rtl/csr/amp_csr_regfile.sv
rtl/csr/amp_csr.sv
