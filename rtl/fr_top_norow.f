+define+FR_NO_ROW_REPAIR
-f rtl/fr_top.f
