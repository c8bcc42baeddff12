# =============================================================================
# report.sby : report joiner order proofs
# =============================================================================

[tasks]
order
fields
fields_bmc

[options]
order: mode prove
order: depth 4
fields: mode prove
fields: depth 4
fields_bmc: mode bmc
fields_bmc: depth 12

[engines]
smtbmc yices

[script]
order: read_slang -I rtl/include --top vz_report_formal vz_fifo.v vz_report.v vz_report_formal.sv
fields: read_slang -I rtl/include -D VZ_FORMAL_FIELDS --top vz_report_formal vz_fifo.v vz_report.v vz_report_formal.sv
fields_bmc: read_slang -I rtl/include -D VZ_FORMAL_FIELDS --top vz_report_formal vz_fifo.v vz_report.v vz_report_formal.sv
prep -top vz_report_formal
flatten
memory_map
opt -full
opt_clean -purge

[files]
rtl/include/vz_ports.vh rtl/include/vz_ports.vh
rtl/include/vz_defs.vh rtl/include/vz_defs.vh
rtl/include/vz_desc.vh rtl/include/vz_desc.vh
rtl/include/vz_stream.vh rtl/include/vz_stream.vh
rtl/common/vz_fifo.v
rtl/report/vz_report.v
formal/vz_report_formal.sv
