# =============================================================================
# model.tcl
# Timing and Liberty timing models of a unit per corner
# =============================================================================

source [file join [file dirname [info script]] timing.tcl]

# The slow corner's model keeps the plain name, which synthesis reads
foreach corner $::env(CORNERS) {
  set suffix [expr {$corner eq $::env(CORNER) ? "" : "_[string tolower $corner]"}]
  write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)$suffix \
    $::env(RESULTS_DIR)/$::env(DESIGN_NAME)$suffix.lib
}
