// ============================================================================
// dpd_sva.f : bound checkers of the adaptive predistorter
// ============================================================================

-f rtl/sva_shared.f
-f rtl/dpd_sva_units.f
