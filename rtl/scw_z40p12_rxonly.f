+define+SCW_Z=40
+define+SCW_N_PROC=12
-f rtl/scw_macros.f
-f rtl/scw_core.f
