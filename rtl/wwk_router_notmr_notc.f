+define+WWK_TMR_OFF
+define+WWK_TIMECODE_OFF
-f rtl/wwk_router.f
