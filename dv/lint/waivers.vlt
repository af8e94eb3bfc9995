// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// macro model: port names are the PDK's
lint_off -rule DECLFILENAME -file "*/rtl/models/fakeram7_2048x39.sv"
