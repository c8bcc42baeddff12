// =============================================================================
// vz_chest_logrom.v : log2 fraction table
// =============================================================================

module vz_chest_logrom (
  input  wire [5:0] addr,
  output reg  [9:0] data
);

  always @(*) begin
    case (addr)
      6'd0   : data = 10'd11;
      6'd1   : data = 10'd34;
      6'd2   : data = 10'd57;
      6'd3   : data = 10'd79;
      6'd4   : data = 10'd100;
      6'd5   : data = 10'd122;
      6'd6   : data = 10'd143;
      6'd7   : data = 10'd164;
      6'd8   : data = 10'd184;
      6'd9   : data = 10'd204;
      6'd10  : data = 10'd224;
      6'd11  : data = 10'd244;
      6'd12  : data = 10'd264;
      6'd13  : data = 10'd283;
      6'd14  : data = 10'd302;
      6'd15  : data = 10'd320;
      6'd16  : data = 10'd339;
      6'd17  : data = 10'd357;
      6'd18  : data = 10'd375;
      6'd19  : data = 10'd393;
      6'd20  : data = 10'd411;
      6'd21  : data = 10'd428;
      6'd22  : data = 10'd445;
      6'd23  : data = 10'd462;
      6'd24  : data = 10'd479;
      6'd25  : data = 10'd495;
      6'd26  : data = 10'd512;
      6'd27  : data = 10'd528;
      6'd28  : data = 10'd544;
      6'd29  : data = 10'd560;
      6'd30  : data = 10'd576;
      6'd31  : data = 10'd591;
      6'd32  : data = 10'd607;
      6'd33  : data = 10'd622;
      6'd34  : data = 10'd637;
      6'd35  : data = 10'd652;
      6'd36  : data = 10'd667;
      6'd37  : data = 10'd681;
      6'd38  : data = 10'd696;
      6'd39  : data = 10'd710;
      6'd40  : data = 10'd724;
      6'd41  : data = 10'd738;
      6'd42  : data = 10'd752;
      6'd43  : data = 10'd766;
      6'd44  : data = 10'd780;
      6'd45  : data = 10'd793;
      6'd46  : data = 10'd807;
      6'd47  : data = 10'd820;
      6'd48  : data = 10'd833;
      6'd49  : data = 10'd846;
      6'd50  : data = 10'd859;
      6'd51  : data = 10'd872;
      6'd52  : data = 10'd885;
      6'd53  : data = 10'd898;
      6'd54  : data = 10'd910;
      6'd55  : data = 10'd922;
      6'd56  : data = 10'd935;
      6'd57  : data = 10'd947;
      6'd58  : data = 10'd959;
      6'd59  : data = 10'd971;
      6'd60  : data = 10'd983;
      6'd61  : data = 10'd995;
      6'd62  : data = 10'd1007;
      6'd63  : data = 10'd1018;
      default: data = 10'd0;
    endcase
  end

endmodule
