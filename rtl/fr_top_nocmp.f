+define+FR_NO_COMPARE
-f rtl/fr_top.f
