// =============================================================================
// tb_coverage.vlt
// Line coverage of the top-level testbench limited to the RTL
// =============================================================================

`verilator_config

// Testbench and memory models: no line or branch points. The cover
// properties of the bind file are user points, which this leaves on.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
