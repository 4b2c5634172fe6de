// ============================================================================
// sva.f : Bound checkers of the default build
// ============================================================================

-f rtl/sva_shared.f
-f rtl/sva_units.f
-f rtl/sva_cal_units.f
