// =============================================================================
// vz_chest_wtrom.v : interpolation weights, written by gen_tables.py
// =============================================================================

module vz_chest_wtrom (
  input  wire [7:0] addr,
  output reg  [71:0] data
);

  always @(*) begin
    case (addr)
      8'd0   : data = 72'h000010000000000000;
      8'd1   : data = 72'hFC000900024003F000;
      8'd8   : data = 72'h000010000000000000;
      8'd9   : data = 72'hFC800D20011803F600;
      8'd10  : data = 72'hFC000900024003F000;
      8'd11  : data = 72'hFD800460034803F200;
      8'd16  : data = 72'h000010000000000000;
      8'd17  : data = 72'hFDD00EC4008703FAC0;
      8'd18  : data = 72'hFC800D20011803F600;
      8'd19  : data = 72'hFBF00B2C01AD03F240;
      8'd20  : data = 72'hFC000900024003F000;
      8'd21  : data = 72'hFC9006B402CB03EFC0;
      8'd22  : data = 72'hFD800460034803F200;
      8'd23  : data = 72'hFEB0021C03B103F740;
      8'd32  : data = 72'h400000000000000000;
      8'd33  : data = 72'h14000F000EC0001000;
      8'd40  : data = 72'h400000000000000000;
      8'd41  : data = 72'h268009A00EF8000E00;
      8'd42  : data = 72'h14000F000EC0001000;
      8'd43  : data = 72'h078010E00F28000A00;
      8'd48  : data = 72'h400000000000000000;
      8'd49  : data = 72'h325005640F5F0008C0;
      8'd50  : data = 72'h268009A00EF8000E00;
      8'd51  : data = 72'h1C700CCC0EC5001040;
      8'd52  : data = 72'h14000F000EC0001000;
      8'd53  : data = 72'h0D1010540EE3000DC0;
      8'd54  : data = 72'h078010E00F28000A00;
      8'd55  : data = 72'h033010BC0F89000540;
      8'd64  : data = 72'h000000000400000000;
      8'd65  : data = 72'h04003B0003C0005000;
      8'd72  : data = 72'h000000000400000000;
      8'd73  : data = 72'h02803CA00438001E00;
      8'd74  : data = 72'h04003B0003C0005000;
      8'd75  : data = 72'h03803BE00268009A00;
      8'd80  : data = 72'h000000000400000000;
      8'd81  : data = 72'h01503E24042F000CC0;
      8'd82  : data = 72'h02803CA00438001E00;
      8'd83  : data = 72'h03703B8C0415003440;
      8'd84  : data = 72'h04003B0003C0005000;
      8'd85  : data = 72'h04103B1403330071C0;
      8'd86  : data = 72'h03803BE00268009A00;
      8'd87  : data = 72'h02303D7C015900C940;
      8'd96  : data = 72'h000010000000000000;
      8'd97  : data = 72'hFB000A0001E003FC00;
      8'd104 : data = 72'h000010000000000000;
      8'd105 : data = 72'hFBE00DC000DC03FD80;
      8'd106 : data = 72'hFB000A0001E003FC00;
      8'd107 : data = 72'hFCA0054002F403FC80;
      8'd112 : data = 72'h000010000000000000;
      8'd113 : data = 72'hFD7C0F18006783FEB0;
      8'd114 : data = 72'hFBE00DC000DC03FD80;
      8'd115 : data = 72'hFB140C08015A83FC90;
      8'd116 : data = 72'hFB000A0001E003FC00;
      8'd117 : data = 72'hFB8C07B8026983FBF0;
      8'd118 : data = 72'hFCA0054002F403FC80;
      8'd119 : data = 72'hFE2402A8037C83FDD0;
      8'd128 : data = 72'h000010000000000000;
      8'd129 : data = 72'hF6000F00014003E800;
      8'd136 : data = 72'h000010000000000000;
      8'd137 : data = 72'hF995500AB092AFF455;
      8'd138 : data = 72'hF6000F00014003E800;
      8'd139 : data = 72'hF4C00D2001F803DD00;
      8'd144 : data = 72'h000010000000000000;
      8'd145 : data = 72'hFC68102C004503FA60;
      8'd146 : data = 72'hF995500AB092AFF455;
      8'd147 : data = 72'hF7780FA400E703EE20;
      8'd148 : data = 72'hF6000F00014003E800;
      8'd149 : data = 72'hF51D4E26B19BAFE235;
      8'd150 : data = 72'hF4C00D2001F803DD00;
      8'd151 : data = 72'hF4D80BF4025303D8A0;
      8'd161 : data = 72'hFA00050003C003D800;
      8'd169 : data = 72'hF74007E0034803D300;
      8'd170 : data = 72'hFA00050003C003D800;
      8'd171 : data = 72'hFD15424AB402AFE655;
      8'd177 : data = 72'hF628094C02FD03D360;
      8'd178 : data = 72'hF74007E0034803D300;
      8'd179 : data = 72'hF88D466EB389AFD475;
      8'd180 : data = 72'hFA00050003C003D800;
      8'd181 : data = 72'hFB88039C03E903DDE0;
      8'd182 : data = 72'hFD15424AB402AFE655;
      8'd183 : data = 72'hFE980114040B03F1A0;
      8'd192 : data = 72'h000010000000000000;
      8'd193 : data = 72'hFF000780028003EC00;
      8'd200 : data = 72'h000010000000000000;
      8'd201 : data = 72'hFF200BD0015003F280;
      8'd202 : data = 72'hFF000780028003EC00;
      8'd203 : data = 72'hFF600370037003EF80;
      8'd208 : data = 72'h000010000000000000;
      8'd209 : data = 72'hFF740DF200AA03F890;
      8'd210 : data = 72'hFF200BD0015003F280;
      8'd211 : data = 72'hFEFC09A601EE03EE30;
      8'd212 : data = 72'hFF000780028003EC00;
      8'd213 : data = 72'hFF24056A030203EC50;
      8'd214 : data = 72'hFF600370037003EF80;
      8'd215 : data = 72'hFFAC019E03C603F5F0;
      default: data = 72'd0;
    endcase
  end

endmodule
