-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/qm/qm.f
-f rtl/rdma/rdma.f
-f rtl/wdma/wdma.f
-f rtl/seg/seg.f
-f rtl/mlane/mlane.f
-f rtl/tokbuf/tokbuf.f
-f rtl/enc/enc.f
-f rtl/htb/htb.f
-f rtl/ilane/ilane.f
-f rtl/dbg/dbg.f
rtl/top/amp_top.sv
