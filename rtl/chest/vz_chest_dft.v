// =============================================================================
// vz_chest_dft.v : DFT estimate sets, control and storage
// =============================================================================

module vz_chest_dft #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                          clk,
  input  wire                          rst_n,

  // symbol start
  input  wire                          sym_sos,
  input  wire                          sym_break,
  input  wire                          sym_cubic,
  input  wire                          sym_pre,
  input  wire [2:0]                    sym_ncode,
  input  wire [1:0]                    sym_dcode,
  input  wire                          sym_snap,
  input  wire                          sym_noisi,
  input  wire [3:0]                    sym_tag,
  input  wire [15:0]                   sym_seq,
  input  wire [7:0]                    sym_lcode,
  input  wire [10:0]                   sym_spread,
  input  wire [10:0]                   sym_woff,

  // parameter registers
  input  wire [10:0]                   reg_dft_pre,
  input  wire [10:0]                   reg_dft_post,
  input  wire [10:0]                   reg_dft_edge,

  // references of the snapshot
  input  wire                          ref_valid,
  input  wire [31:0]                   ref_slope,
  input  wire [31:0]                   ref_pset,
  input  wire [5:0]                    ref_bexp,

  // capture of the grid
  input  wire                          cap_valid,
  input  wire [LOG2_NMAX-2:0]          cap_index,
  input  wire                          cap_last,
  input  wire [NUM_ANT*32-1:0]         cap_data,
  output wire                          cap_open,

  // front-half read
  input  wire                          rd_en,
  input  wire                          rd_half,
  input  wire [LOG2_NMAX-1:0]          rd_addr,
  output wire [NUM_ANT*32-1:0]         rd_data,

  // front record
  output reg                           front_half,
  output wire                          front_valid,
  output wire [2:0]                    front_ncode,
  output wire [1:0]                    front_dcode,
  output wire [3:0]                    front_tag,
  output wire [15:0]                   front_seq,
  output wire [31:0]                   front_pset,
  output wire [5:0]                    front_eset,
  output wire [10:0]                   front_edge,

  // status
  output reg  [3:0]                    dft_event,
  output wire                          set_busy
);

`include "vz_dft.vh"

  localparam AW      = LOG2_NMAX - 1;
  localparam SET_AW  = LOG2_NMAX;
  localparam CAP_W   = NUM_ANT * DFT_LANE_W;
  localparam SET_W   = NUM_ANT * 32;
  localparam integer AW_I   = AW;
  localparam [3:0]   AW4    = AW_I[3:0];
  localparam integer LAST_I = NUM_ANT - 1;

  // set states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_FILL = 2'd1;
  localparam [1:0] ST_TURN = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  wire [1:0]            eng_slot;
  wire                  eng_valid;
  wire                  eng_first;
  wire [15:0]           eng_i;
  wire [15:0]           eng_q;
  wire                  eng_abandon;
  wire                  res_valid;
  wire                  res_last;
  wire [1:0]            res_ant;
  wire [17:0]           res_i;
  wire [17:0]           res_q;
  wire                  res_done;
  wire [LOG2_NMAX+1:0]  res_sat_count;

  wire                  fill_ram_rd;
  wire [AW-1:0]         fill_ram_addr;
  wire                  fill_rot_valid;
  wire [15:0]           fill_rot_i;
  wire [15:0]           fill_rot_q;
  wire [10:0]           fill_rot_phase;
  wire                  fill_valid;
  wire                  fill_first;
  wire [15:0]           fill_i;
  wire [15:0]           fill_q;

  wire                  turn_ram_en;
  wire                  turn_ram_wr;
  wire [AW-1:0]         turn_ram_addr;
  wire [CAP_W-1:0]      turn_ram_wdata;
  wire                  turn_rot_valid;
  wire [15:0]           turn_rot_i;
  wire [15:0]           turn_rot_q;
  wire [10:0]           turn_rot_phase;
  wire                  turn_valid;
  wire                  turn_first;
  wire [15:0]           turn_i;
  wire [15:0]           turn_q;
  wire [4:0]            tap_bits;

  wire [15:0]           rot_out_i;
  wire [15:0]           rot_out_q;
  wire [CAP_W-1:0]      cap_ram_q;

  // status read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  eng_busy;
  wire                  res_first;
  wire                  res_sat;
  wire [4:0]            res_exp;
  wire                  fill_busy;
  wire                  turn_busy;
  wire                  tap_ready;
  wire                  rot_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Set state and sampled values
  // ===========================================================================
  reg  [1:0]        state;
  reg  [2:0]        set_ncode;
  reg  [1:0]        set_dcode;
  reg  [3:0]        set_log2n;
  reg  [1:0]        set_log2g;
  reg  [3:0]        set_log2m;
  reg  [10:0]       set_cp_len;
  reg  [10:0]       set_woff;
  reg  [10:0]       set_spread;
  reg  [10:0]       set_pre;
  reg  [10:0]       set_post;
  reg  [AW-1:0]     set_size_last;
  reg               have_ref;
  reg  [31:0]       set_slope;
  reg  [5:0]        set_bexp;
  reg               cap_done;
  reg  [2:0]        pass_count;
  reg               check;

  wire              in_progress = (state == ST_FILL) | (state == ST_TURN);
  wire              back_half   = ~front_half;

  // size of the snapshot's configuration
  wire [3:0]        sym_log2m   = 4'd7 + {1'b0, sym_ncode} - {2'd0, sym_dcode};
  wire [12:0]       sym_span    = {2'd0, reg_dft_pre} + {2'd0, sym_spread} + {2'd0, reg_dft_post};
  wire              sym_long    = ((sym_span >> sym_log2m) != 13'd0);

  // ===========================================================================
  // Rules at the symbol start
  // ===========================================================================
  reg               rec_valid [0:1];
  reg  [2:0]        rec_ncode [0:1];
  reg  [1:0]        rec_dcode [0:1];
  reg  [3:0]        rec_tag   [0:1];
  reg  [15:0]       rec_seq   [0:1];
  reg  [31:0]       rec_pset  [0:1];
  reg  [5:0]        rec_eset  [0:1];
  reg  [10:0]       rec_edge  [0:1];

  wire              sym_other   = (sym_ncode != set_ncode) | (sym_dcode != set_dcode);
  wire              kill_set    = sym_sos & (state != ST_IDLE) &
                                  (sym_break | sym_cubic | (sym_pre & sym_other));
  wire              swap        = sym_sos & (state == ST_DONE) & ~kill_set;
  wire              snap_skip   = sym_sos & sym_snap & in_progress & ~kill_set;
  wire              snap_refuse = sym_sos & sym_snap & ~snap_skip & (sym_noisi | sym_long);
  wire              snap_take   = sym_sos & sym_snap & ~snap_skip & ~snap_refuse;

  // check cycle after every res_done of the set
  wire              check_sat   = check & (res_sat_count != {(LOG2_NMAX+2){1'b0}});
  wire              check_fill  = check & (state == ST_FILL);
  wire              check_turn  = check & (state == ST_TURN);
  wire              set_refuse  = (check_fill | check_turn) & check_sat & ~kill_set;
  wire              set_drop    = (check_fill | check_turn) & check_sat;
  wire              set_end     = check_turn & ~check_sat & (pass_count == ((3'd1 << set_log2g) - 3'd1));
  wire              fwd_start   = check_fill & ~check_sat & ~kill_set;
  wire              set_clear   = kill_set | set_drop;
  wire              ref_take    = ref_valid & (snap_take | ((state == ST_FILL) & ~have_ref));

  // e_set lies within -22 to +19, so six bits hold the sum
  wire [5:0]        eset_sum    = set_bexp + {2'd0, (set_log2m + 4'd1) >> 1} + {1'b0, tap_bits} - 6'd16;

  assign eng_abandon = set_clear;
  assign set_busy    = in_progress;
  assign cap_open    = (state == ST_FILL) & ~cap_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) check <= 1'b0;
    else check <= res_done & in_progress & ~set_clear;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      front_half   <= 1'b0;
      have_ref     <= 1'b0;
      cap_done     <= 1'b0;
      pass_count   <= 3'd0;
      dft_event    <= 4'd0;
      rec_valid[0] <= 1'b0;
      rec_valid[1] <= 1'b0;
    end else begin
      dft_event <= 4'd0;

      // voids and abandons
      if (sym_sos & (sym_break | sym_cubic)) begin
        rec_valid[0] <= 1'b0;
        rec_valid[1] <= 1'b0;
      end else if (sym_sos & sym_pre) begin
        if ((rec_ncode[0] != sym_ncode) | (rec_dcode[0] != sym_dcode)) rec_valid[0] <= 1'b0;
        if ((rec_ncode[1] != sym_ncode) | (rec_dcode[1] != sym_dcode)) rec_valid[1] <= 1'b0;
      end
      if (kill_set) begin
        state                     <= ST_IDLE;
        dft_event[DFT_EV_ABANDON] <= 1'b1;
      end

      // end of the set
      if (set_drop) state <= ST_IDLE;
      if (set_refuse) dft_event[DFT_EV_REFUSE] <= 1'b1;
      if (fwd_start) begin
        state      <= ST_TURN;
        pass_count <= 3'd0;
      end
      if (check_turn & ~check_sat) pass_count <= pass_count + 3'd1;
      if (set_end & ~kill_set) state <= ST_DONE;

      // publication
      if (swap) begin
        state                     <= ST_IDLE;
        front_half                <= back_half;
        rec_valid[back_half]      <= 1'b1;
        rec_valid[front_half]     <= 1'b0;
        dft_event[DFT_EV_PUBLISH] <= 1'b1;
      end

      // snapshot
      if (snap_skip) dft_event[DFT_EV_SKIP] <= 1'b1;
      if (snap_refuse) dft_event[DFT_EV_REFUSE] <= 1'b1;
      if (snap_take) begin
        state    <= ST_FILL;
        have_ref <= 1'b0;
        cap_done <= 1'b0;
        rec_valid[swap ? front_half : back_half] <= 1'b0;
      end

      // references and capture of the set in flight
      if (ref_take) have_ref <= 1'b1;
      if (cap_valid & cap_open & cap_last) cap_done <= 1'b1;
    end
  end

  // The back half is the front one before a swap in the same cycle
  wire set_half = swap ? front_half : back_half;

  always @(posedge clk) begin
    if (snap_take) begin
      set_ncode     <= sym_ncode;
      set_dcode     <= sym_dcode;
      set_log2n     <= 4'd8 + {1'b0, sym_ncode};
      set_log2g     <= sym_dcode + 2'd1;
      set_log2m     <= sym_log2m;
      set_cp_len    <= {sym_lcode, 3'd0};
      set_woff      <= sym_woff;
      set_spread    <= sym_spread;
      set_pre       <= reg_dft_pre;
      set_post      <= reg_dft_post;
      set_size_last <= {AW{1'b1}} >> (AW4 - sym_log2m);

      rec_ncode[set_half] <= sym_ncode;
      rec_dcode[set_half] <= sym_dcode;
      rec_tag[set_half]   <= sym_tag;
      rec_seq[set_half]   <= sym_seq;
      rec_edge[set_half]  <= reg_dft_edge;
    end

    if (ref_take) begin
      set_slope <= ref_slope;
      set_bexp  <= ref_bexp;
      rec_pset[snap_take ? set_half : back_half] <= ref_pset;
    end

    if (set_end) rec_eset[back_half] <= eset_sum;
  end

  assign front_valid = rec_valid[front_half];
  assign front_ncode = rec_ncode[front_half];
  assign front_dcode = rec_dcode[front_half];
  assign front_tag   = rec_tag[front_half];
  assign front_seq   = rec_seq[front_half];
  assign front_pset  = rec_pset[front_half];
  assign front_eset  = rec_eset[front_half];
  assign front_edge  = rec_edge[front_half];

  // ===========================================================================
  // Capture RAM
  // ===========================================================================
  wire              cap_write = cap_valid & cap_open;
  wire [AW-1:0]     cap_addr  = cap_index & set_size_last;
  reg  [CAP_W-1:0]  cap_word;
  integer           a;

  always @(*) begin
    for (a = 0; a < NUM_ANT; a = a + 1)
      cap_word[a*36 +: 36] = {{2{cap_data[a*32+31]}}, cap_data[a*32+16 +: 16],
                              {2{cap_data[a*32+15]}}, cap_data[a*32 +: 16]};
  end

  vz_ram_sp #(
    .DEPTH   (1 << AW),
    .WIDTH   (CAP_W)
  ) u_capture (
    .clk     (clk),
    .rst_n   (rst_n),
    .en      (cap_write | fill_ram_rd | turn_ram_en),
    .wr_en   (cap_write | turn_ram_wr),
    .addr    (cap_write ? cap_addr : (fill_ram_rd ? fill_ram_addr : turn_ram_addr)),
    .wr_data (cap_write ? cap_word : turn_ram_wdata),
    .rd_data (cap_ram_q)
  );

  // ===========================================================================
  // Fill, window and rotator
  // ===========================================================================
  vz_chest_dft_fill #(
    .NUM_ANT     (NUM_ANT),
    .LOG2_NMAX   (LOG2_NMAX)
  ) u_fill (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_start  (snap_take),
    .fill_clear  (set_clear),
    .set_log2n   (set_log2n),
    .set_log2g   (set_log2g),
    .set_log2m   (set_log2m),
    .slope_valid (have_ref & (state == ST_FILL)),
    .slope       (set_slope),
    .cap_valid   (cap_write),
    .cap_index   (cap_addr),
    .cap_data    (cap_data),
    .cap_done    (cap_done),
    .ram_rd      (fill_ram_rd),
    .ram_addr    (fill_ram_addr),
    .ram_data    (cap_ram_q),
    .rot_valid   (fill_rot_valid),
    .rot_i       (fill_rot_i),
    .rot_q       (fill_rot_q),
    .rot_phase   (fill_rot_phase),
    .rot_res_i   (rot_out_i),
    .rot_res_q   (rot_out_q),
    .eng_slot    (eng_slot),
    .feed_valid  (fill_valid),
    .feed_first  (fill_first),
    .feed_i      (fill_i),
    .feed_q      (fill_q),
    .fill_busy   (fill_busy)
  );

  vz_chest_dft_turn #(
    .NUM_ANT     (NUM_ANT),
    .LOG2_NMAX   (LOG2_NMAX)
  ) u_turn (
    .clk         (clk),
    .rst_n       (rst_n),
    .turn_clear  (set_clear),
    .win_start   (snap_take),
    .set_log2n   (set_log2n),
    .set_log2g   (set_log2g),
    .set_log2m   (set_log2m),
    .slope       (set_slope),
    .win_cp_len  (set_cp_len),
    .win_offset  (set_woff),
    .win_spread  (set_spread),
    .win_pre     (set_pre),
    .win_post    (set_post),
    .fwd_start   (fwd_start),
    .tap_bits    (tap_bits),
    .tap_ready   (tap_ready),
    .turn_busy   (turn_busy),
    .inv_phase   (state == ST_FILL),
    .res_valid   (res_valid),
    .res_last    (res_last),
    .res_ant     (res_ant),
    .res_i       (res_i),
    .res_q       (res_q),
    .ram_en      (turn_ram_en),
    .ram_wr      (turn_ram_wr),
    .ram_addr    (turn_ram_addr),
    .ram_wdata   (turn_ram_wdata),
    .ram_data    (cap_ram_q),
    .rot_valid   (turn_rot_valid),
    .rot_i       (turn_rot_i),
    .rot_q       (turn_rot_q),
    .rot_phase   (turn_rot_phase),
    .rot_res_i   (rot_out_i),
    .rot_res_q   (rot_out_q),
    .eng_slot    (eng_slot),
    .feed_valid  (turn_valid),
    .feed_first  (turn_first),
    .feed_i      (turn_i),
    .feed_q      (turn_q)
  );

  // fill and forward feed never overlap, so the rotator is shared
  vz_chest_dft_rot u_rot (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (fill_rot_valid | turn_rot_valid),
    .in_i      (fill_rot_valid ? fill_rot_i : turn_rot_i),
    .in_q      (fill_rot_valid ? fill_rot_q : turn_rot_q),
    .in_phase  (fill_rot_valid ? fill_rot_phase : turn_rot_phase),
    .out_valid (rot_out_valid),
    .out_i     (rot_out_i),
    .out_q     (rot_out_q)
  );

  // ===========================================================================
  // Transform engine
  // ===========================================================================
  assign eng_valid = fill_valid | turn_valid;
  assign eng_first = fill_first | turn_first;
  assign eng_i     = fill_valid ? fill_i : turn_i;
  assign eng_q     = fill_valid ? fill_q : turn_q;

  vz_chest_engine #(
    .NUM_ANT       (NUM_ANT),
    .LOG2_NMAX     (LOG2_NMAX)
  ) u_engine (
    .clk           (clk),
    .rst_n         (rst_n),
    .eng_slot      (eng_slot),
    .eng_valid     (eng_valid),
    .eng_first     (eng_first),
    .eng_log2m     (set_log2m),
    .eng_inverse   (state == ST_FILL),
    .eng_fixed     (state != ST_FILL),
    .eng_i         (eng_i),
    .eng_q         (eng_q),
    .eng_abandon   (eng_abandon),
    .eng_busy      (eng_busy),
    .res_valid     (res_valid),
    .res_first     (res_first),
    .res_last      (res_last),
    .res_ant       (res_ant),
    .res_i         (res_i),
    .res_q         (res_q),
    .res_sat       (res_sat),
    .res_done      (res_done),
    .res_exp       (res_exp),
    .res_sat_count (res_sat_count)
  );

  // ===========================================================================
  // Forward output into the back half
  // ===========================================================================
  function [AW-1:0] bitrev_n;
    input [AW-1:0] value;
    input [3:0]    log2m;
    integer        k;
    reg   [AW-1:0] full;
    begin
      for (k = 0; k < AW; k = k + 1) full[k] = value[AW-1-k];
      bitrev_n = full >> (AW4 - log2m);
    end
  endfunction

  // the two bits below the result are dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  function [15:0] round_q;
    input [17:0] v;
    reg   [18:0] y;
    begin
      y = ({v[17], v} + 19'd2);
      round_q = (y[18:17] == 2'b01) ? 16'h7FFF : y[17:2];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [AW-1:0]     fw_pos;
  reg  [2:0]        fw_residue;
  reg  [AW-1:0]     fw_bin;
  reg  [SET_AW-1:0] fw_addr;
  reg  [SET_W-1:0]  fw_word;
  reg               fw_write;
  wire              fw_item   = res_valid & (state == ST_TURN);
  wire              fw_end    = fw_item & (res_ant == LAST_I[1:0]);
  wire [SET_AW-1:0] fw_raw    = ({{(SET_AW-AW){1'b0}}, fw_bin} << set_log2g) | {{(SET_AW-3){1'b0}}, fw_residue};
  wire [SET_AW-1:0] fw_top    = {{(SET_AW-1){1'b0}}, 1'b1} << (set_log2n - 4'd1);
  wire              fw_sign   = |(fw_raw & fw_top);
  wire [SET_AW-1:0] fw_high   = {SET_AW{1'b1}} << set_log2n;
  wire              set_write = fw_write & (state == ST_TURN) & ~set_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_pos     <= {AW{1'b0}};
      fw_residue <= 3'd0;
      fw_write   <= 1'b0;
    end else if (state != ST_TURN) begin
      fw_pos     <= {AW{1'b0}};
      fw_residue <= 3'd0;
      fw_write   <= 1'b0;
    end else begin
      fw_write <= fw_end;
      if (fw_end) fw_pos <= fw_pos + 1'b1;
      if (fw_item & res_last) fw_residue <= fw_residue + 3'd1;
    end
  end

  always @(posedge clk) begin
    for (a = 0; a < NUM_ANT; a = a + 1)
      if (fw_item & (res_ant == a[1:0])) fw_word[a*32 +: 32] <= {round_q(res_q), round_q(res_i)};
    if (fw_item & (res_ant == 2'd0)) fw_bin <= bitrev_n(fw_pos, set_log2m);
    fw_addr <= fw_raw | (fw_sign ? fw_high : {SET_AW{1'b0}});
  end

  // ===========================================================================
  // Estimate-set RAM, two halves
  // ===========================================================================
  wire [SET_W-1:0] half_q [0:1];
  reg              rd_half_q;
  genvar           h;

  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      wire half_wr = set_write & (back_half == h);
      wire half_rd = rd_en & (rd_half == h);

      vz_ram_sp #(
        .DEPTH   (1 << SET_AW),
        .WIDTH   (SET_W)
      ) u_set (
        .clk     (clk),
        .rst_n   (rst_n),
        .en      (half_wr | half_rd),
        .wr_en   (half_wr),
        .addr    (half_wr ? fw_addr : rd_addr),
        .wr_data (fw_word),
        .rd_data (half_q[h])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) rd_half_q <= rd_half;
  end

  assign rd_data = half_q[rd_half_q];

endmodule
