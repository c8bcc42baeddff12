// =============================================================================
// vz_ofdmrx_large.f : source list of the large build
// =============================================================================

-F vz_ofdmrx.f
top/vz_ofdmrx_large.v
