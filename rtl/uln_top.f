-f rtl/uln.f
-f rtl/core/datapath.f
-f rtl/core/core.f
-f rtl/dma/dma.f
-f rtl/fe/fe.f
-f rtl/seg/seg.f
-f rtl/rr/rr.f
-f rtl/harq/harq.f
-f rtl/enc/enc.f
rtl/top/uln_top.sv
