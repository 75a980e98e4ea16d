+define+FR_RELOAD_ONLY
-f rtl/fr_top.f
