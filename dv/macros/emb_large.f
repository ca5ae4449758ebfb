+define+EMB_MACROS
-f
rtl/emb_large.f
-f
dv/macros/models.f
