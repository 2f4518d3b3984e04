+define+IKR_RAM_MACROS
+define+IKR_CELL_CLOCK_GATE
-f rtl/ikr_default.f
