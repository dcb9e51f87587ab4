+define+TSN_CFG_FORMAL
-f rtl/full.f
