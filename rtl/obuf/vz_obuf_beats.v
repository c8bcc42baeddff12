// =============================================================================
// vz_obuf_beats.v : data subcarriers per symbol
// =============================================================================

`include "vz_ports.vh"

module vz_obuf_beats (
  input  wire [2:0]  ncode,
  input  wire [1:0]  dcode,
  input  wire [7:0]  sym,
  output reg  [11:0] beats
);

  // stagger phase (sym - 1) mod 3, from base-4 digit sums
  wire [3:0] digits;
  wire [2:0] folded;
  wire [1:0] rem;
  wire [1:0] phase;

  assign digits = {2'b00, sym[1:0]} + {2'b00, sym[3:2]} + {2'b00, sym[5:4]} + {2'b00, sym[7:6]};
  assign folded = {1'b0, digits[1:0]} + {1'b0, digits[3:2]};
  assign rem    = (folded == 3'd6) ? 2'd0 :
                  (folded >= 3'd3) ? folded[1:0] + 2'd1 : folded[1:0];
  assign phase  = (rem == 2'd0) ? 2'd2 : rem - 2'd1;

  // data subcarrier count by N, D and phase
  always @(*) begin
    case ({ncode, dcode, phase})
      {3'd0, 2'd0, 2'd0}: beats = 12'd174;
      {3'd0, 2'd0, 2'd1}: beats = 12'd173;
      {3'd0, 2'd0, 2'd2}: beats = 12'd173;
      {3'd0, 2'd1, 2'd0}: beats = 12'd192;
      {3'd0, 2'd1, 2'd1}: beats = 12'd190;
      {3'd0, 2'd1, 2'd2}: beats = 12'd190;
      {3'd0, 2'd2, 2'd0}: beats = 12'd200;
      {3'd0, 2'd2, 2'd1}: beats = 12'd199;
      {3'd0, 2'd2, 2'd2}: beats = 12'd199;
      {3'd1, 2'd0, 2'd0}: beats = 12'd348;
      {3'd1, 2'd0, 2'd1}: beats = 12'd346;
      {3'd1, 2'd0, 2'd2}: beats = 12'd346;
      {3'd1, 2'd1, 2'd0}: beats = 12'd382;
      {3'd1, 2'd1, 2'd1}: beats = 12'd381;
      {3'd1, 2'd1, 2'd2}: beats = 12'd381;
      {3'd1, 2'd2, 2'd0}: beats = 12'd400;
      {3'd1, 2'd2, 2'd1}: beats = 12'd398;
      {3'd1, 2'd2, 2'd2}: beats = 12'd398;
      {3'd2, 2'd0, 2'd0}: beats = 12'd694;
      {3'd2, 2'd0, 2'd1}: beats = 12'd693;
      {3'd2, 2'd0, 2'd2}: beats = 12'd693;
      {3'd2, 2'd1, 2'd0}: beats = 12'd764;
      {3'd2, 2'd1, 2'd1}: beats = 12'd762;
      {3'd2, 2'd1, 2'd2}: beats = 12'd762;
      {3'd2, 2'd2, 2'd0}: beats = 12'd798;
      {3'd2, 2'd2, 2'd1}: beats = 12'd797;
      {3'd2, 2'd2, 2'd2}: beats = 12'd797;
      {3'd3, 2'd0, 2'd0}: beats = 12'd1388;
      {3'd3, 2'd0, 2'd1}: beats = 12'd1386;
      {3'd3, 2'd0, 2'd2}: beats = 12'd1386;
      {3'd3, 2'd1, 2'd0}: beats = 12'd1526;
      {3'd3, 2'd1, 2'd1}: beats = 12'd1525;
      {3'd3, 2'd1, 2'd2}: beats = 12'd1525;
      {3'd3, 2'd2, 2'd0}: beats = 12'd1596;
      {3'd3, 2'd2, 2'd1}: beats = 12'd1594;
      {3'd3, 2'd2, 2'd2}: beats = 12'd1594;
      {3'd4, 2'd0, 2'd0}: beats = 12'd2774;
      {3'd4, 2'd0, 2'd1}: beats = 12'd2773;
      {3'd4, 2'd0, 2'd2}: beats = 12'd2773;
      {3'd4, 2'd1, 2'd0}: beats = 12'd3052;
      {3'd4, 2'd1, 2'd1}: beats = 12'd3050;
      {3'd4, 2'd1, 2'd2}: beats = 12'd3050;
      {3'd4, 2'd2, 2'd0}: beats = 12'd3190;
      {3'd4, 2'd2, 2'd1}: beats = 12'd3189;
      {3'd4, 2'd2, 2'd2}: beats = 12'd3189;
      // Illegal codes reserve the largest symbol
      default:            beats = 12'd3190;
    endcase
  end

endmodule
