# ============================================================================
# reset_timed.tcl : predistorter constraints restored after placement
# ============================================================================

# Placement has buffered the reset net, so the constraints of synthesis
# apply whole from here on, reset paths included
read_sdc [file join [file dirname [file normalize [info script]]] .. hds_dpd.sdc]
