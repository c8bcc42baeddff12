// =============================================================================
// vz_chest_dft_fill.v : slope removal, DC and guard fill
// =============================================================================

module vz_chest_dft_fill #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                          clk,
  input  wire                          rst_n,

  // set control
  input  wire                          fill_start,
  input  wire                          fill_clear,
  input  wire [3:0]                    set_log2n,
  input  wire [1:0]                    set_log2g,
  input  wire [3:0]                    set_log2m,
  input  wire                          slope_valid,
  input  wire [31:0]                   slope,

  // capture stream
  input  wire                          cap_valid,
  input  wire [LOG2_NMAX-2:0]          cap_index,
  input  wire [NUM_ANT*32-1:0]         cap_data,
  input  wire                          cap_done,

  // capture RAM read
  output wire                          ram_rd,
  output wire [LOG2_NMAX-2:0]          ram_addr,
  input  wire [NUM_ANT*36-1:0]         ram_data,

  // shared rotator
  output wire                          rot_valid,
  output wire [15:0]                   rot_i,
  output wire [15:0]                   rot_q,
  output wire [10:0]                   rot_phase,
  input  wire [15:0]                   rot_res_i,
  input  wire [15:0]                   rot_res_q,

  // engine input
  input  wire [1:0]                    eng_slot,
  output reg                           feed_valid,
  output reg                           feed_first,
  output reg  [15:0]                   feed_i,
  output reg  [15:0]                   feed_q,
  output wire                          fill_busy
);

`include "vz_dft.vh"

  localparam AW        = LOG2_NMAX - 1;
  localparam ANT_W     = (NUM_ANT == 4) ? 2 : 1;
  localparam integer   AW_I     = AW;
  localparam [3:0]     AW4      = AW_I[3:0];
  localparam integer   LAST_I   = NUM_ANT - 1;
  localparam integer   START_I  = (NUM_ANT - (DFT_FILL_LAT % NUM_ANT)) % NUM_ANT;
  localparam integer   ALIGN_I  = (START_I + NUM_ANT - 1) % NUM_ANT;
  localparam [ANT_W-1:0] ANT_LAST = LAST_I[ANT_W-1:0];
  localparam [1:0]     ALIGN_SLOT = ALIGN_I[1:0];

  // item kinds
  localparam [1:0] KIND_PRE   = 2'd0;
  localparam [1:0] KIND_USED  = 2'd1;
  localparam [1:0] KIND_DC    = 2'd2;
  localparam [1:0] KIND_GUARD = 2'd3;

  // sequencer states
  localparam [1:0] ST_IDLE   = 2'd0;
  localparam [1:0] ST_PRE    = 2'd1;
  localparam [1:0] ST_ALIGN  = 2'd2;
  localparam [1:0] ST_STREAM = 2'd3;

  // ===========================================================================
  // Grid constants of the set size
  // ===========================================================================
  reg  [AW-1:0]  size_last;
  reg  [AW-1:0]  idx_high;
  reg  [AW-1:0]  idx_low;
  reg  [AW-1:0]  idx_gap_end;
  reg  [13:0]    step_quot;
  reg  [9:0]     step_rem;
  reg  [9:0]     two_gap;

  always @(posedge clk) begin
    size_last   <= {AW{1'b1}} >> (AW4 - set_log2m);
    idx_high    <= {{(AW-4){1'b0}}, 4'd13} << (set_log2m - DFT_LOG2M_MIN);
    idx_low     <= ({{(AW-1){1'b0}}, 1'b1} << set_log2m) - ({{(AW-4){1'b0}}, 4'd13} << (set_log2m - DFT_LOG2M_MIN));
    idx_gap_end <= ({{(AW-1){1'b0}}, 1'b1} << set_log2m) - ({{(AW-4){1'b0}}, 4'd13} << (set_log2m - DFT_LOG2M_MIN)) - 1'b1;
  end

  // guard weight step 2^17 = quot*2S + rem
  always @(posedge clk) begin
    case (set_log2m)
      4'd5:    begin step_quot <= 14'd10922; step_rem <= 10'd8;   two_gap <= 10'd12;  end
      4'd6:    begin step_quot <= 14'd5461;  step_rem <= 10'd8;   two_gap <= 10'd24;  end
      4'd7:    begin step_quot <= 14'd2730;  step_rem <= 10'd32;  two_gap <= 10'd48;  end
      4'd8:    begin step_quot <= 14'd1365;  step_rem <= 10'd32;  two_gap <= 10'd96;  end
      4'd9:    begin step_quot <= 14'd682;   step_rem <= 10'd128; two_gap <= 10'd192; end
      4'd10:   begin step_quot <= 14'd341;   step_rem <= 10'd128; two_gap <= 10'd384; end
      default: begin step_quot <= 14'd170;   step_rem <= 10'd512; two_gap <= 10'd768; end
    endcase
  end

  // ===========================================================================
  // Slope phases G*R and Ku*R
  // ===========================================================================
  reg  [31:0] grid_turn;
  reg  [31:0] grid_turn_neg;
  reg  [31:0] slope12;
  reg  [31:0] slope13;
  reg  [31:0] edge_turn;
  reg  [31:0] edge_turn_neg;
  reg  [2:0]  setup_cnt;
  wire        phases_ready = (setup_cnt != 3'd0);
  wire        phases_all   = (setup_cnt == 3'd4);

  always @(posedge clk) begin
    grid_turn     <= slope << set_log2g;
    grid_turn_neg <= 32'd0 - grid_turn;
    slope12       <= (slope << 3) + (slope << 2);
    slope13       <= slope12 + slope;
    edge_turn     <= slope13 << (set_log2n - 4'd5);
    edge_turn_neg <= 32'd0 - edge_turn;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) setup_cnt <= 3'd0;
    else if (fill_start | fill_clear) setup_cnt <= 3'd0;
    else if (slope_valid & (setup_cnt != 3'd4)) setup_cnt <= setup_cnt + 3'd1;
  end

  // ===========================================================================
  // Pre-read points
  // ===========================================================================
  // Reads start when G*R is ready. -G*R and Ku*R take up to three cycles
  // more, which the groups of slots 0 and 1 and of 0 to 3 cover.
  // Slots 0 to 3 feed the DC value (indices M-2, M-1, 1, 2), slots 4 and 5
  // hold the guard line ends (indices M-mH and mH).
  function [AW-1:0] slot_addr;
    input [2:0]    slot;
    input [AW-1:0] last;
    input [AW-1:0] high;
    input [AW-1:0] low;
    begin
      case (slot)
        3'd0:    slot_addr = last - 1'b1;
        3'd1:    slot_addr = last;
        3'd2:    slot_addr = {{(AW-1){1'b0}}, 1'b1};
        3'd3:    slot_addr = {{(AW-2){1'b0}}, 2'd2};
        3'd4:    slot_addr = low;
        default: slot_addr = high;
      endcase
    end
  endfunction

  function [31:0] slot_phase;
    input [2:0]  slot;
    input [31:0] grid;
    input [31:0] grid_neg;
    input [31:0] edge_pos;
    input [31:0] edge_neg;
    begin
      case (slot)
        3'd0:    slot_phase = grid << 1;
        3'd1:    slot_phase = grid;
        3'd2:    slot_phase = grid_neg;
        3'd3:    slot_phase = grid_neg << 1;
        3'd4:    slot_phase = edge_pos;
        default: slot_phase = edge_neg;
      endcase
    end
  endfunction

  // snooped capture word
  reg  [5:0]            slot_done;
  reg  [2:0]            snoop_slot;
  reg                   snoop_hit;
  wire [5:0]            cap_match;
  reg  [NUM_ANT*32-1:0] snoop_word;

  assign cap_match[0] = (cap_index == size_last - 1'b1);
  assign cap_match[1] = (cap_index == size_last);
  assign cap_match[2] = (cap_index == {{(AW-1){1'b0}}, 1'b1});
  assign cap_match[3] = (cap_index == {{(AW-2){1'b0}}, 2'd2});
  assign cap_match[4] = (cap_index == idx_low);
  assign cap_match[5] = (cap_index == idx_high);

  wire       snoop_take = cap_valid & phases_all & (cap_match != 6'd0);
  reg  [2:0] snoop_sel;

  always @(*) begin
    casez (cap_match)
      6'b?????1: snoop_sel = 3'd0;
      6'b????10: snoop_sel = 3'd1;
      6'b???100: snoop_sel = 3'd2;
      6'b??1000: snoop_sel = 3'd3;
      6'b?10000: snoop_sel = 3'd4;
      default:   snoop_sel = 3'd5;
    endcase
  end

  always @(posedge clk) begin
    if (snoop_take) begin
      snoop_word <= cap_data;
      snoop_slot <= snoop_sel;
    end
  end

  // ===========================================================================
  // Group sequencer
  // ===========================================================================
  reg  [1:0]       state;
  reg              grp_on;
  reg              grp_ram;
  reg  [1:0]       grp_kind;
  reg  [2:0]       grp_slot;
  reg  [ANT_W-1:0] grp_ant;
  reg  [2:0]       post_slot;
  reg  [AW-1:0]    str_index;
  reg  [1:0]       str_region;
  reg  [31:0]      str_phase;
  reg  [16:0]      gap_weight;
  reg  [9:0]       gap_rem;

  wire             grp_end    = grp_on & (grp_ant == ANT_LAST);
  wire             str_last   = (str_index == size_last);
  wire             pre_all    = (slot_done == 6'h3F);
  wire             post_go    = (state == ST_PRE) & cap_done & phases_ready & ~pre_all &
                                (~grp_on | grp_end) & ~snoop_hit;
  wire [10:0]      rem_try    = {1'b0, gap_rem} + {1'b0, step_rem} - {1'b0, two_gap};
  wire [AW-1:0]    next_index = str_index + 1'b1;

  // first pre-read point still missing
  always @(*) begin
    casez (slot_done)
      6'b?????0: post_slot = 3'd0;
      6'b????01: post_slot = 3'd1;
      6'b???011: post_slot = 3'd2;
      6'b??0111: post_slot = 3'd3;
      6'b?01111: post_slot = 3'd4;
      default:   post_slot = 3'd5;
    endcase
  end

  // region of the next stream index
  reg  [1:0]       next_region;

  always @(*) begin
    if (str_index == {AW{1'b0}}) next_region = KIND_USED;
    else if (str_index == idx_high) next_region = KIND_GUARD;
    else if (str_index == idx_gap_end) next_region = KIND_USED;
    else next_region = str_region;
  end

  // The stream follows slot 4 or 5 at once. Slot 3 then ends at least
  // NUM_ANT + 1 cycles before the first stream item, which the three cycles
  // of the DC sum need.
  wire             str_go   = (eng_slot == ALIGN_SLOT) &
                              ((state == ST_ALIGN) |
                               ((state == ST_PRE) & pre_all & cap_done & (~grp_on | (grp_end & grp_slot[2]))));

  // stream reads one word ahead of its group
  wire             str_read = (state == ST_STREAM) & grp_end & ~str_last & (next_region == KIND_USED);

  // A snooped word starts its group in the next cycle. Capture words come at
  // least NUM_ANT + 1 cycles apart, so the group before it has ended.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snoop_hit <= 1'b0;
    else snoop_hit <= snoop_take & ~fill_clear;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      grp_on     <= 1'b0;
      grp_ram    <= 1'b0;
      grp_kind   <= KIND_PRE;
      grp_slot   <= 3'd0;
      grp_ant    <= {ANT_W{1'b0}};
      slot_done  <= 6'd0;
      str_index  <= {AW{1'b0}};
      str_region <= KIND_DC;
      str_phase  <= 32'd0;
      gap_weight <= 17'd0;
      gap_rem    <= 10'd0;
    end else if (fill_clear) begin
      // a new set may start in the cycle that drops the old one
      state     <= fill_start ? ST_PRE : ST_IDLE;
      grp_on    <= 1'b0;
      slot_done <= 6'd0;
    end else begin

      if (grp_on) grp_ant <= grp_ant + 1'b1;
      if (grp_end & (state != ST_STREAM)) grp_on <= 1'b0;

      case (state)
        ST_IDLE: begin
          if (fill_start) begin
            state     <= ST_PRE;
            slot_done <= 6'd0;
          end
        end

        ST_PRE: begin
          // capture words that are pre-read points, once the slope is known
          if (snoop_hit) begin
            grp_on    <= 1'b1;
            grp_ram   <= 1'b0;
            grp_kind  <= KIND_PRE;
            grp_slot  <= snoop_slot;
            grp_ant   <= {ANT_W{1'b0}};
            slot_done <= slot_done | (6'd1 << snoop_slot);
          end

          // the rest from the RAM after the capture
          // groups follow each other, and the read comes a cycle ahead
          if (post_go) begin
            grp_on    <= 1'b1;
            grp_ram   <= 1'b1;
            grp_kind  <= KIND_PRE;
            grp_slot  <= post_slot;
            grp_ant   <= {ANT_W{1'b0}};
            slot_done <= slot_done | (6'd1 << post_slot);
          end

          if (pre_all & cap_done & ~grp_on) state <= ST_ALIGN;
        end


        ST_STREAM: begin
          if (grp_end) begin
            if (str_last) begin
              state  <= ST_IDLE;
              grp_on <= 1'b0;
            end else begin
              str_index  <= next_index;
              str_region <= next_region;
              grp_kind   <= next_region;

              // slope phase of the next used index
              if (str_index == idx_gap_end) str_phase <= edge_turn;
              else if ((str_region == KIND_USED) & (next_region == KIND_USED))
                str_phase <= str_phase + grid_turn_neg;

              // guard weight w(j) of the next guard index
              if (next_region == KIND_GUARD) begin
                if (!rem_try[10]) begin
                  gap_rem    <= rem_try[9:0];
                  gap_weight <= gap_weight + {3'd0, step_quot} + 17'd1;
                end else begin
                  gap_rem    <= gap_rem + step_rem;
                  gap_weight <= gap_weight + {3'd0, step_quot};
                end
              end
            end
          end
        end

        // ST_ALIGN holds until str_go
        default: ;
      endcase

      // stream start, group 0 is DC
      if (str_go) begin
        state      <= ST_STREAM;
        grp_on     <= 1'b1;
        grp_ram    <= 1'b1;
        grp_kind   <= KIND_DC;
        grp_ant    <= {ANT_W{1'b0}};
        str_index  <= {AW{1'b0}};
        str_region <= KIND_DC;
        str_phase  <= grid_turn_neg;
        gap_weight <= 17'd0;
        gap_rem    <= {1'b0, two_gap[9:1]};
      end
    end
  end

  assign fill_busy = (state != ST_IDLE);

  // capture RAM reads
  assign ram_rd   = post_go | str_read;
  assign ram_addr = str_read ? next_index : slot_addr(post_slot, size_last, idx_high, idx_low);

  // ===========================================================================
  // F0 : item issue
  // ===========================================================================
  function [31:0] lane_of;
    input [NUM_ANT*36-1:0] word;
    input [ANT_W-1:0]      ant;
    integer                a;
    begin
      lane_of = 32'd0;
      for (a = 0; a < NUM_ANT; a = a + 1)
        if (ant == a[ANT_W-1:0]) lane_of = {word[a*36+18 +: 16], word[a*36 +: 16]};
    end
  endfunction

  function [31:0] snoop_lane;
    input [NUM_ANT*32-1:0] word;
    input [ANT_W-1:0]      ant;
    integer                a;
    begin
      snoop_lane = 32'd0;
      for (a = 0; a < NUM_ANT; a = a + 1)
        if (ant == a[ANT_W-1:0]) snoop_lane = word[a*32 +: 32];
    end
  endfunction

  wire [31:0] item_word  = grp_ram ? lane_of(ram_data, grp_ant) : snoop_lane(snoop_word, grp_ant);
  // the rotator takes the eleven phase bits of its rounded table index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] item_phase = (grp_kind == KIND_PRE) ?
                           slot_phase(grp_slot, grid_turn, grid_turn_neg, edge_turn, edge_turn_neg) :
                           str_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        item_first = (state == ST_STREAM) & (str_index == {AW{1'b0}}) & (grp_ant == {ANT_W{1'b0}});

  assign rot_valid = grp_on & ((grp_kind == KIND_PRE) | (grp_kind == KIND_USED));
  assign rot_i     = item_word[15:0];
  assign rot_q     = item_word[31:16];
  assign rot_phase = item_phase[31:21];

  // item tags along the rotator
  localparam TAG_W = 1 + 1 + 2 + 3 + ANT_W;

  reg  [TAG_W-1:0] tag_line [1:DFT_ROT_LAT];
  integer          s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s <= DFT_ROT_LAT; s = s + 1) tag_line[s] <= {TAG_W{1'b0}};
    end else if (fill_clear) begin
      for (s = 1; s <= DFT_ROT_LAT; s = s + 1) tag_line[s] <= {TAG_W{1'b0}};
    end else begin
      tag_line[1] <= {grp_on, item_first, grp_kind, grp_slot, grp_ant};
      for (s = 2; s <= DFT_ROT_LAT; s = s + 1) tag_line[s] <= tag_line[s-1];
    end
  end

  wire             out_on    = tag_line[DFT_ROT_LAT][TAG_W-1];
  wire             out_first = tag_line[DFT_ROT_LAT][TAG_W-2];
  wire [1:0]       out_kind  = tag_line[DFT_ROT_LAT][TAG_W-3 -: 2];
  wire [2:0]       out_slot  = tag_line[DFT_ROT_LAT][ANT_W +: 3];
  wire [ANT_W-1:0] out_ant   = tag_line[DFT_ROT_LAT][ANT_W-1:0];

  // ===========================================================================
  // Pre-read results
  // ===========================================================================
  reg  [15:0]        high_i [0:NUM_ANT-1];
  reg  [15:0]        high_q [0:NUM_ANT-1];
  reg  [15:0]        low_i  [0:NUM_ANT-1];
  reg  [15:0]        low_q  [0:NUM_ANT-1];
  reg  [15:0]        dc_i   [0:NUM_ANT-1];
  reg  [15:0]        dc_q   [0:NUM_ANT-1];
  reg  signed [35:0] acc_i  [0:NUM_ANT-1];
  reg  signed [35:0] acc_q  [0:NUM_ANT-1];
  reg  signed [33:0] dc_prod_i;
  reg  signed [33:0] dc_prod_q;
  reg                dc_add;
  reg                dc_load;
  reg                dc_fin;
  reg                dc_last;
  reg  [ANT_W-1:0]   dc_ant;
  reg  [ANT_W-1:0]   dc_fin_ant;
  wire               pre_out   = out_on & (out_kind == KIND_PRE);
  wire signed [17:0] dc_weight = ((out_slot == 3'd0) | (out_slot == 3'd3)) ? DFT_DC_OUTER : DFT_DC_INNER;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_add <= 1'b0;
      dc_fin <= 1'b0;
    end else begin
      dc_add <= pre_out & ~out_slot[2] & ~fill_clear;
      dc_fin <= dc_add & dc_last & ~fill_clear;
    end
  end

  always @(posedge clk) begin
    dc_prod_i <= $signed(rot_res_i) * dc_weight;
    dc_prod_q <= $signed(rot_res_q) * dc_weight;
    dc_load   <= (out_slot == 3'd0);
    dc_last   <= (out_slot == 3'd3);
    dc_ant    <= out_ant;
    dc_fin_ant <= dc_ant;

    if (pre_out & (out_slot == 3'd4)) begin
      high_i[out_ant] <= rot_res_i;
      high_q[out_ant] <= rot_res_q;
    end
    if (pre_out & (out_slot == 3'd5)) begin
      low_i[out_ant] <= rot_res_i;
      low_q[out_ant] <= rot_res_q;
    end

    if (dc_add) begin
      acc_i[dc_ant] <= dc_load ? {{2{dc_prod_i[33]}}, dc_prod_i} : acc_i[dc_ant] + {{2{dc_prod_i[33]}}, dc_prod_i};
      acc_q[dc_ant] <= dc_load ? {{2{dc_prod_q[33]}}, dc_prod_q} : acc_q[dc_ant] + {{2{dc_prod_q[33]}}, dc_prod_q};
    end

    if (dc_fin) begin
      dc_i[dc_fin_ant] <= round_sat16(acc_i[dc_fin_ant]);
      dc_q[dc_fin_ant] <= round_sat16(acc_q[dc_fin_ant]);
    end
  end

  function [15:0] round_sat16;
    input signed [35:0] x;
    reg   signed [36:0] y;
    begin
      y = ($signed({x[35], x}) + 37'sd32768) >>> 16;
      if (y > 37'sd32767) round_sat16 = 16'h7FFF;
      else if (y < -37'sd32768) round_sat16 = 16'h8000;
      else round_sat16 = y[15:0];
    end
  endfunction

  // ===========================================================================
  // F1 to F4 : guard line
  // ===========================================================================
  reg  [16:0]        gap_w_f1;
  reg  [ANT_W-1:0]   gap_ant_f1;
  reg  [16:0]        gap_w_f2;
  reg  signed [16:0] gap_di_f2;
  reg  signed [16:0] gap_dq_f2;
  reg  signed [33:0] gap_pi_f3;
  reg  signed [33:0] gap_pq_f3;
  reg  signed [17:0] gap_ri_f4;
  reg  signed [17:0] gap_rq_f4;
  reg  [15:0]        gap_i_f5;
  reg  [15:0]        gap_q_f5;
  wire [ANT_W-1:0]   gap_ant_f4 = tag_line[4][ANT_W-1:0];
  // rounding drops the low half, and the line end sum fits 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [34:0] gap_si_f3  = {gap_pi_f3[33], gap_pi_f3} + 35'sd32768;
  wire signed [34:0] gap_sq_f3  = {gap_pq_f3[33], gap_pq_f3} + 35'sd32768;
  wire signed [17:0] gap_sum_i  = $signed({{2{low_i[gap_ant_f4][15]}}, low_i[gap_ant_f4]}) + gap_ri_f4;
  wire signed [17:0] gap_sum_q  = $signed({{2{low_q[gap_ant_f4][15]}}, low_q[gap_ant_f4]}) + gap_rq_f4;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    gap_w_f1   <= gap_weight;
    gap_ant_f1 <= grp_ant;

    gap_w_f2  <= gap_w_f1;
    gap_di_f2 <= $signed({high_i[gap_ant_f1][15], high_i[gap_ant_f1]}) -
                 $signed({low_i[gap_ant_f1][15], low_i[gap_ant_f1]});
    gap_dq_f2 <= $signed({high_q[gap_ant_f1][15], high_q[gap_ant_f1]}) -
                 $signed({low_q[gap_ant_f1][15], low_q[gap_ant_f1]});

    gap_pi_f3 <= $signed({1'b0, gap_w_f2}) * gap_di_f2;
    gap_pq_f3 <= $signed({1'b0, gap_w_f2}) * gap_dq_f2;

    gap_ri_f4 <= gap_si_f3[33:16];
    gap_rq_f4 <= gap_sq_f3[33:16];

    // the line lies between its ends, so the sum needs no saturation
    gap_i_f5 <= gap_sum_i[15:0];
    gap_q_f5 <= gap_sum_q[15:0];
  end

  // ===========================================================================
  // F5 : engine input
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid <= 1'b0;
      feed_first <= 1'b0;
    end else begin
      feed_valid <= out_on & (out_kind != KIND_PRE) & ~fill_clear;
      feed_first <= out_on & out_first & ~fill_clear;
    end
  end

  always @(posedge clk) begin
    case (out_kind)
      KIND_DC: begin
        feed_i <= dc_i[out_ant];
        feed_q <= dc_q[out_ant];
      end
      KIND_GUARD: begin
        feed_i <= gap_i_f5;
        feed_q <= gap_q_f5;
      end
      default: begin
        feed_i <= rot_res_i;
        feed_q <= rot_res_q;
      end
    endcase
  end

endmodule
