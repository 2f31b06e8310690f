+define+SCW_Z=40
+define+SCW_N_PROC=3
-f rtl/scw_macros.f
-f rtl/scw_core.f
-f rtl/scw_tx.f
