// =============================================================================
// vz_chest_rcprom.v : prefix reciprocal table, written by gen_tables.py
// =============================================================================

module vz_chest_rcprom (
  input  wire [7:0] addr,
  output reg  [16:0] data
);

  always @(*) begin
    case (addr)
      8'd0   : data = 17'd65536;
      8'd1   : data = 17'd65408;
      8'd2   : data = 17'd65281;
      8'd3   : data = 17'd65154;
      8'd4   : data = 17'd65028;
      8'd5   : data = 17'd64902;
      8'd6   : data = 17'd64777;
      8'd7   : data = 17'd64652;
      8'd8   : data = 17'd64528;
      8'd9   : data = 17'd64404;
      8'd10  : data = 17'd64281;
      8'd11  : data = 17'd64158;
      8'd12  : data = 17'd64035;
      8'd13  : data = 17'd63913;
      8'd14  : data = 17'd63792;
      8'd15  : data = 17'd63671;
      8'd16  : data = 17'd63550;
      8'd17  : data = 17'd63430;
      8'd18  : data = 17'd63310;
      8'd19  : data = 17'd63191;
      8'd20  : data = 17'd63072;
      8'd21  : data = 17'd62954;
      8'd22  : data = 17'd62836;
      8'd23  : data = 17'd62719;
      8'd24  : data = 17'd62602;
      8'd25  : data = 17'd62485;
      8'd26  : data = 17'd62369;
      8'd27  : data = 17'd62253;
      8'd28  : data = 17'd62138;
      8'd29  : data = 17'd62023;
      8'd30  : data = 17'd61909;
      8'd31  : data = 17'd61795;
      8'd32  : data = 17'd61681;
      8'd33  : data = 17'd61568;
      8'd34  : data = 17'd61455;
      8'd35  : data = 17'd61343;
      8'd36  : data = 17'd61231;
      8'd37  : data = 17'd61119;
      8'd38  : data = 17'd61008;
      8'd39  : data = 17'd60897;
      8'd40  : data = 17'd60787;
      8'd41  : data = 17'd60677;
      8'd42  : data = 17'd60568;
      8'd43  : data = 17'd60458;
      8'd44  : data = 17'd60350;
      8'd45  : data = 17'd60241;
      8'd46  : data = 17'd60133;
      8'd47  : data = 17'd60026;
      8'd48  : data = 17'd59919;
      8'd49  : data = 17'd59812;
      8'd50  : data = 17'd59705;
      8'd51  : data = 17'd59599;
      8'd52  : data = 17'd59494;
      8'd53  : data = 17'd59388;
      8'd54  : data = 17'd59283;
      8'd55  : data = 17'd59179;
      8'd56  : data = 17'd59075;
      8'd57  : data = 17'd58971;
      8'd58  : data = 17'd58867;
      8'd59  : data = 17'd58764;
      8'd60  : data = 17'd58662;
      8'd61  : data = 17'd58559;
      8'd62  : data = 17'd58457;
      8'd63  : data = 17'd58356;
      8'd64  : data = 17'd58254;
      8'd65  : data = 17'd58153;
      8'd66  : data = 17'd58053;
      8'd67  : data = 17'd57952;
      8'd68  : data = 17'd57852;
      8'd69  : data = 17'd57753;
      8'd70  : data = 17'd57654;
      8'd71  : data = 17'd57555;
      8'd72  : data = 17'd57456;
      8'd73  : data = 17'd57358;
      8'd74  : data = 17'd57260;
      8'd75  : data = 17'd57163;
      8'd76  : data = 17'd57065;
      8'd77  : data = 17'd56968;
      8'd78  : data = 17'd56872;
      8'd79  : data = 17'd56776;
      8'd80  : data = 17'd56680;
      8'd81  : data = 17'd56584;
      8'd82  : data = 17'd56489;
      8'd83  : data = 17'd56394;
      8'd84  : data = 17'd56299;
      8'd85  : data = 17'd56205;
      8'd86  : data = 17'd56111;
      8'd87  : data = 17'd56017;
      8'd88  : data = 17'd55924;
      8'd89  : data = 17'd55831;
      8'd90  : data = 17'd55738;
      8'd91  : data = 17'd55646;
      8'd92  : data = 17'd55554;
      8'd93  : data = 17'd55462;
      8'd94  : data = 17'd55370;
      8'd95  : data = 17'd55279;
      8'd96  : data = 17'd55188;
      8'd97  : data = 17'd55098;
      8'd98  : data = 17'd55007;
      8'd99  : data = 17'd54917;
      8'd100 : data = 17'd54828;
      8'd101 : data = 17'd54738;
      8'd102 : data = 17'd54649;
      8'd103 : data = 17'd54560;
      8'd104 : data = 17'd54471;
      8'd105 : data = 17'd54383;
      8'd106 : data = 17'd54295;
      8'd107 : data = 17'd54207;
      8'd108 : data = 17'd54120;
      8'd109 : data = 17'd54033;
      8'd110 : data = 17'd53946;
      8'd111 : data = 17'd53859;
      8'd112 : data = 17'd53773;
      8'd113 : data = 17'd53687;
      8'd114 : data = 17'd53601;
      8'd115 : data = 17'd53516;
      8'd116 : data = 17'd53431;
      8'd117 : data = 17'd53346;
      8'd118 : data = 17'd53261;
      8'd119 : data = 17'd53177;
      8'd120 : data = 17'd53092;
      8'd121 : data = 17'd53009;
      8'd122 : data = 17'd52925;
      8'd123 : data = 17'd52842;
      8'd124 : data = 17'd52759;
      8'd125 : data = 17'd52676;
      8'd126 : data = 17'd52593;
      8'd127 : data = 17'd52511;
      8'd128 : data = 17'd52429;
      default: data = 17'd0;
    endcase
  end

endmodule
