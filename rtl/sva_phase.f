// ============================================================================
// sva_phase.f : Bound checkers of the phase-only build
// ============================================================================

-f rtl/sva_shared.f
-f rtl/sva_units.f
