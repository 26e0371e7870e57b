+incdir+rtl
-f rtl/common.f
-f rtl/opstore.f
-f rtl/dma.f
-f rtl/regs.f
-f rtl/array.f
-f rtl/alu.f
-f rtl/seq.f
-f rtl/fault.f
rtl/ozp_pka.v
