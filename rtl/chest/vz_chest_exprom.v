// =============================================================================
// vz_chest_exprom.v : exp2 fraction table
// =============================================================================

module vz_chest_exprom (
  input  wire [5:0] addr,
  output reg  [15:0] data
);

  always @(*) begin
    case (addr)
      6'd0   : data = 16'd32768;
      6'd1   : data = 16'd33125;
      6'd2   : data = 16'd33486;
      6'd3   : data = 16'd33850;
      6'd4   : data = 16'd34219;
      6'd5   : data = 16'd34591;
      6'd6   : data = 16'd34968;
      6'd7   : data = 16'd35349;
      6'd8   : data = 16'd35734;
      6'd9   : data = 16'd36123;
      6'd10  : data = 16'd36516;
      6'd11  : data = 16'd36914;
      6'd12  : data = 16'd37316;
      6'd13  : data = 16'd37722;
      6'd14  : data = 16'd38133;
      6'd15  : data = 16'd38548;
      6'd16  : data = 16'd38968;
      6'd17  : data = 16'd39392;
      6'd18  : data = 16'd39821;
      6'd19  : data = 16'd40255;
      6'd20  : data = 16'd40693;
      6'd21  : data = 16'd41136;
      6'd22  : data = 16'd41584;
      6'd23  : data = 16'd42037;
      6'd24  : data = 16'd42495;
      6'd25  : data = 16'd42958;
      6'd26  : data = 16'd43425;
      6'd27  : data = 16'd43898;
      6'd28  : data = 16'd44376;
      6'd29  : data = 16'd44859;
      6'd30  : data = 16'd45348;
      6'd31  : data = 16'd45842;
      6'd32  : data = 16'd46341;
      6'd33  : data = 16'd46846;
      6'd34  : data = 16'd47356;
      6'd35  : data = 16'd47871;
      6'd36  : data = 16'd48393;
      6'd37  : data = 16'd48920;
      6'd38  : data = 16'd49452;
      6'd39  : data = 16'd49991;
      6'd40  : data = 16'd50535;
      6'd41  : data = 16'd51085;
      6'd42  : data = 16'd51642;
      6'd43  : data = 16'd52204;
      6'd44  : data = 16'd52773;
      6'd45  : data = 16'd53347;
      6'd46  : data = 16'd53928;
      6'd47  : data = 16'd54515;
      6'd48  : data = 16'd55109;
      6'd49  : data = 16'd55709;
      6'd50  : data = 16'd56316;
      6'd51  : data = 16'd56929;
      6'd52  : data = 16'd57549;
      6'd53  : data = 16'd58176;
      6'd54  : data = 16'd58809;
      6'd55  : data = 16'd59449;
      6'd56  : data = 16'd60097;
      6'd57  : data = 16'd60751;
      6'd58  : data = 16'd61413;
      6'd59  : data = 16'd62081;
      6'd60  : data = 16'd62757;
      6'd61  : data = 16'd63441;
      6'd62  : data = 16'd64132;
      6'd63  : data = 16'd64830;
      default: data = 16'd0;
    endcase
  end

endmodule
