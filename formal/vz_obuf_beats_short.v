// =============================================================================
// vz_obuf_beats_short.v : short symbol lengths for buffer proofs
// =============================================================================

// Stands in for vz_obuf_beats so that a bounded proof reaches whole symbols.
// A symbol gets two to four beats from the two low bits of its index, so odd
// and even lengths and a low beat that ends a symbol all occur. The admission,
// header and word logic of the buffer is unchanged.
module vz_obuf_beats (
  // Only the symbol index sets the length
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [2:0]  ncode,
  input  wire [1:0]  dcode,
  input  wire [7:0]  sym,
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [11:0] beats
);

  assign beats = (sym[1:0] == 2'd3) ? 12'd2 : 12'd2 + {10'd0, sym[1:0]};

endmodule
