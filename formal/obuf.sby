# =============================================================================
# obuf.sby : output buffer proofs
# =============================================================================

[tasks]
port
hdr
symbols
whole
whole_cover
drop
drop_cover
srst
srst_beats
srst_cover

[options]
port: mode prove
hdr: mode prove
symbols: mode bmc
symbols: depth 26
whole: mode bmc
whole: depth 24
whole_cover: mode cover
whole_cover: depth 24
drop: mode bmc
drop: depth 25
drop_cover: mode cover
drop_cover: depth 24
srst: mode prove
srst_beats: mode bmc
srst_beats: depth 24
srst_cover: mode cover
srst_cover: depth 30

[engines]
port: abc pdr
hdr: abc pdr
symbols: abc bmc3
whole: abc bmc3
whole_cover: smtbmc yices
drop: abc bmc3
drop_cover: smtbmc yices
srst: abc pdr
srst_beats: abc bmc3
srst_cover: smtbmc yices

[script]
port: read_slang -I rtl/include -D VZ_FORMAL_PORT -D VZ_FORMAL_ALL_BITS -D VZ_FORMAL_FREE_RAM --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats.v vz_obuf.v vz_obuf_formal.sv
hdr: read_slang -I rtl/include -D VZ_FORMAL_HDR -D VZ_FORMAL_FREE_RAM --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats.v vz_obuf.v vz_obuf_formal.sv
symbols: read_slang -I rtl/include -D VZ_FORMAL_PORT -D VZ_FORMAL_HDR -D VZ_FORMAL_ORDER -D VZ_FORMAL_TAG_STEP -D VZ_FORMAL_BEATS --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats.v vz_obuf.v vz_obuf_formal.sv
whole: read_slang -I rtl/include -D VZ_FORMAL_HDR -D VZ_FORMAL_ORDER -D VZ_FORMAL_TAG_STEP -D VZ_FORMAL_BEATS -D VZ_FORMAL_SHORT -D VZ_FORMAL_RAM_ROWS=16 --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats_short.v vz_obuf.v vz_obuf_formal.sv
whole_cover: read_slang -I rtl/include -D VZ_FORMAL_HDR -D VZ_FORMAL_ORDER -D VZ_FORMAL_TAG_STEP -D VZ_FORMAL_BEATS -D VZ_FORMAL_SHORT -D VZ_FORMAL_RAM_ROWS=16 --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats_short.v vz_obuf.v vz_obuf_formal.sv
drop: read_slang -I rtl/include -G BUF_WORDS=3 -D VZ_FORMAL_DROP -D VZ_FORMAL_HDR -D VZ_FORMAL_ORDER -D VZ_FORMAL_TAG_STEP -D VZ_FORMAL_BEATS -D VZ_FORMAL_SHORT --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats_short.v vz_obuf.v vz_obuf_formal.sv
drop_cover: read_slang -I rtl/include -G BUF_WORDS=3 -D VZ_FORMAL_DROP -D VZ_FORMAL_HDR -D VZ_FORMAL_ORDER -D VZ_FORMAL_TAG_STEP -D VZ_FORMAL_BEATS -D VZ_FORMAL_SHORT --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats_short.v vz_obuf.v vz_obuf_formal.sv
srst: read_slang -I rtl/include -D VZ_FORMAL_SRST -D VZ_FORMAL_ALL_BITS -D VZ_FORMAL_FREE_RAM --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats.v vz_obuf.v vz_obuf_formal.sv
srst_beats: read_slang -I rtl/include -G BUF_WORDS=3 -D VZ_FORMAL_SRST -D VZ_FORMAL_BEATS -D VZ_FORMAL_SHORT --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats_short.v vz_obuf.v vz_obuf_formal.sv
srst_cover: read_slang -I rtl/include -G BUF_WORDS=3 -D VZ_FORMAL_SRST -D VZ_FORMAL_BEATS -D VZ_FORMAL_SHORT --top vz_obuf_formal vz_fifo.v vz_ram_sp_model.v vz_obuf_beats_short.v vz_obuf.v vz_obuf_formal.sv
prep -top vz_obuf_formal
flatten
memory_map
splitcells
simplemap
setundef -undriven -anyseq
setundef -anyseq
opt -full
setattr -unset keep
setattr -mod -unset keep
opt_clean -purge

[files]
rtl/include/vz_ports.vh rtl/include/vz_ports.vh
rtl/include/vz_defs.vh rtl/include/vz_defs.vh
rtl/include/vz_desc.vh rtl/include/vz_desc.vh
rtl/include/vz_stream.vh rtl/include/vz_stream.vh
rtl/common/vz_fifo.v
formal/vz_ram_sp_model.v
rtl/obuf/vz_obuf_beats.v
formal/vz_obuf_beats_short.v
rtl/obuf/vz_obuf.v
formal/vz_obuf_formal.sv
