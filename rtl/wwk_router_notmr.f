+define+WWK_TMR_OFF
-f rtl/wwk_router.f
