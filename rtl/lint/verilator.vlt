// =============================================================================
// lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Macro simulation models stand in for hard macros and are not design logic
lint_off -rule DECLFILENAME -file "*rtl/macros/*"

// The synchronizer's last stage is the asynchronous reset of the logic it
// serves, which is its purpose
lint_off -rule SYNCASYNCNET -file "*rtl/common/vz_reset_sync.v"
