+define+IKR_RAM_MACROS
-f rtl/ikr_default.f
