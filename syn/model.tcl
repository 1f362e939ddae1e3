# =============================================================================
# model.tcl
# Setup timing and Liberty timing model of a unit
# =============================================================================

source [file join [file dirname [info script]] timing.tcl]

write_timing_model -scene $::env(CORNER) -library_name $::env(DESIGN_NAME) \
  $::env(RESULTS_DIR)/$::env(DESIGN_NAME).lib
