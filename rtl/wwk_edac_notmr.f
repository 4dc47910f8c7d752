+define+WWK_TMR_OFF
-f rtl/wwk_edac.f
