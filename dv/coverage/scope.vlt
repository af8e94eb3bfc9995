// =============================================================================
// scope.vlt : coverage points kept out of the models
// =============================================================================
`verilator_config

// The figures count the RTL under rtl/ without the macro models. Line and
// branch points elsewhere are counted in every cycle of every run and never
// read, so they are not built. Covergroup bins stay, because this rule
// leaves user coverage alone.
coverage_off -file "dv/*"
coverage_off -file "rtl/models/*"
coverage_off -file "*/verilated_std.sv"
