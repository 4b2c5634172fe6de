// ============================================================================
// hds_dpd.f : RTL of the adaptive predistorter, both builds
// ============================================================================

-f rtl/hds_shared.f
-f rtl/hds_shared_ram.f
-f rtl/hds_dpd_units.f
