# =============================================================================
# gate_flatten.tcl : netlist flattened onto its cells' Liberty functions
# =============================================================================

yosys -import

foreach name {FLAT_TOP FLAT_NETLIST FLAT_LIBS FLAT_MACROS FLAT_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "gate_flatten.tcl: $name is not set"
    exit 1
  }
}

# Cells and macros
foreach lib $::env(FLAT_LIBS) {
  read_liberty -ignore_miss_func $lib
}
foreach model $::env(FLAT_MACROS) {
  read_verilog -lib $model
}

# Netlist
read_verilog $::env(FLAT_NETLIST)
hierarchy -check -top $::env(FLAT_TOP)
flatten
select -assert-none t:*_ASAP7_75t_*

# Only the ports keep their names. The cells' internal nets and the
# hierarchical register names would otherwise make up most of the file.
yosys rename -hide w:* c:*
opt_clean -purge

write_verilog -noattr $::env(FLAT_OUT)
