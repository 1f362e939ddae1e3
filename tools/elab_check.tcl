# =============================================================================
# elab_check.tcl
# Elaboration checks, one unit at a time
# =============================================================================

set dir     $::env(EW_ELAB_DIR)
set latches {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
set flops   {$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre}

# Module that slang made for one instance of ew_top
proc part_module {part} {
  set found [string trim [yosys tee -q -s result.string select -list-mod "*\$ew_top.$part"]]
  if {[llength $found] != 1} {
    error "elab: no single module for instance $part: '$found'"
  }
  return $found
}

# =============================================================================
# Read the build once
# =============================================================================

proc read_step {} {
  global dir
  yosys read_slang -DSYNTHESIS --keep-hierarchy -f $::env(EW_ELAB_LIST) \
    syn/fakeram7_64x256_bb.sv --top ew_top
  yosys hierarchy -check -top ew_top
  yosys proc
  yosys write_rtlil $dir/design.il
}

# =============================================================================
# One unit, flattened
# =============================================================================

proc part_step {} {
  global dir latches flops
  set part $::env(EW_ELAB_PART)
  yosys read_rtlil $dir/design.il
  yosys hierarchy -top [part_module $part]
  yosys flatten
  yosys opt_clean
  yosys check -assert
  yosys select -assert-none {*}$latches

  # Keep the logic from inputs to outputs and every cell that reads an input,
  # so the top-level run still sees each combinational path and each used
  # input bit. Nets that lose their driver are tied to zero. Nothing is
  # cleaned or folded afterwards, because opt_clean would remove the readers
  # (and crashes on this netlist when they are marked keep).
  yosys select -set through o:* %ci*:-$flops
  yosys select -set readers i:* %co1 c:* %i
  yosys select -set dropped c:* @through @readers %u %d
  yosys delete @dropped
  yosys setundef -undriven -zero
  yosys write_rtlil $dir/$part.il
}

# =============================================================================
# Top level with every unit reduced to its ports
# =============================================================================

proc top_step {} {
  global dir latches
  yosys read_rtlil $dir/design.il
  yosys hierarchy -top ew_top
  foreach part $::env(EW_ELAB_PARTS) {
    yosys delete [part_module $part]
  }
  yosys hierarchy -top ew_top
  yosys flatten
  yosys opt_clean
  foreach part $::env(EW_ELAB_PARTS) {
    yosys read_rtlil $dir/$part.il
  }
  yosys hierarchy -check -top ew_top
  yosys flatten
  yosys check -assert
  yosys select -assert-none {*}$latches
}

${::env(EW_ELAB_STEP)}_step
