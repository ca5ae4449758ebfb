+incdir+rtl/include
+incdir+rtl/build/small
rtl/common/emb_ram_1p.v
rtl/common/emb_ram_1r1w.v
rtl/common/emb_fifo.v
rtl/common/emb_rst_sync.v
rtl/common/emb_rr_arb.v
rtl/units/emb_crd_arb.v
rtl/emb_top.v
