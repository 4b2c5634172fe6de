// ============================================================================
// hds_cfr.f : RTL of the crest-factor reduction engine, both builds
// ============================================================================

-f rtl/hds_shared_ram.f
-f rtl/hds_cfr_units.f
