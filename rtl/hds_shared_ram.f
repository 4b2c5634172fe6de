// ============================================================================
// hds_shared_ram.f : RAM wrapper of the separator, engine and predistorter
// ============================================================================

rtl/hds_ram_2p.sv
