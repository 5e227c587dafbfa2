+define+PPR_LEAN
-f rtl/ppr_default.f
