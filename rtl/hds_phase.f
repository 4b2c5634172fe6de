// ============================================================================
// hds_phase.f : RTL of the phase-only build
// ============================================================================

-f rtl/hds_shared.f
-f rtl/hds_units.f
