-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/qm/qm.f
-f rtl/rdma/rdma.f
-f rtl/wdma/wdma.f
rtl/top/amp_top.sv
