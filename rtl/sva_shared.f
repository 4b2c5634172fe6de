// ============================================================================
// sva_shared.f : package of every block's bound checkers
// ============================================================================

rtl/sva/hds_sva_pkg.sv
