// =============================================================================
// vz_ofdmrx_small.f : source list of the small build
// =============================================================================

-F vz_ofdmrx.f
top/vz_ofdmrx_small.v
