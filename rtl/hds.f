// ============================================================================
// hds.f : RTL of the default build
// ============================================================================

-f rtl/hds_shared.f
-f rtl/hds_units.f
-f rtl/hds_shared_ram.f
-f rtl/hds_cal_units.f
