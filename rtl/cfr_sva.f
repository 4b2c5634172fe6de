// ============================================================================
// cfr_sva.f : bound checkers of the crest-factor reduction engine
// ============================================================================

-f rtl/sva_shared.f
-f rtl/cfr_sva_units.f
