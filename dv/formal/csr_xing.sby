# Register unit crossing (amp_csr whole): full proofs (abc pdr) with two free clocks (multiclock)
# and the synchronizer model amp_cdc_sync.sv of this folder (latency 2 or 3, free per instance
# and per change) in place of the cell (harness amp_fv_csr_xing.sv). After the first reset of
# both domains: core1, one assertion of core_rst_ni alone; reg1, one of reg_rst_ni alone; any,
# both resets free.
[tasks]
core1
reg1
any

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
core1: read_slang -G RST_CORE=1 -G RST_REG=0 --top amp_fv_csr_xing -F csr_xing.f
reg1: read_slang -G RST_CORE=0 -G RST_REG=1 --top amp_fv_csr_xing -F csr_xing.f
any: read_slang -G RST_CORE=2 -G RST_REG=2 --top amp_fv_csr_xing -F csr_xing.f
prep -top amp_fv_csr_xing
setundef -zero -init

[files]
csr_xing.f
../../rtl/pkg/amp_pkg.sv
../../rtl/pkg/amp_csr_if.sv
amp_cdc_sync.sv
../../rtl/common/amp_cdc_handshake.sv
../../rtl/csr/amp_csr_rst_hs.sv
../../rtl/csr/amp_csr_axil.sv
amp_csr_regfile.sv
../../rtl/csr/amp_csr.sv
amp_fv_csr_xing.sv
