+define+TSN_CFG_LAYOUT
-f rtl/full.f
