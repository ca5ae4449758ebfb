+define+EMB_MACROS
-f
rtl/emb_small.f
-f
dv/macros/models.f
