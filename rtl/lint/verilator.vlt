// =============================================================================
// verilator.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Macro simulation models stand in for hard macros and are not design logic
lint_off -rule DECLFILENAME -file "*/rtl/macros/*"

// Shared include files declare every field and code; each unit uses a part
lint_off -rule UNUSEDPARAM -file "*/rtl/include/*"
