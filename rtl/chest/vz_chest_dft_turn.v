// =============================================================================
// vz_chest_dft_turn.v : tap window, exponent and turned forward inputs
// =============================================================================

module vz_chest_dft_turn #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                          clk,
  input  wire                          rst_n,

  // set control
  input  wire                          turn_clear,
  input  wire                          win_start,
  input  wire [3:0]                    set_log2n,
  input  wire [1:0]                    set_log2g,
  input  wire [3:0]                    set_log2m,
  input  wire [31:0]                   slope,
  input  wire [10:0]                   win_cp_len,
  input  wire [10:0]                   win_offset,
  input  wire [10:0]                   win_spread,
  input  wire [10:0]                   win_pre,
  input  wire [10:0]                   win_post,
  input  wire                          fwd_start,
  output reg  [4:0]                    tap_bits,
  output reg                           tap_ready,
  output wire                          turn_busy,

  // inverse pass output
  input  wire                          inv_phase,
  input  wire                          res_valid,
  input  wire                          res_last,
  input  wire [1:0]                    res_ant,
  input  wire [17:0]                   res_i,
  input  wire [17:0]                   res_q,

  // capture RAM
  output wire                          ram_en,
  output wire                          ram_wr,
  output wire [LOG2_NMAX-2:0]          ram_addr,
  output wire [NUM_ANT*36-1:0]         ram_wdata,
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
  output wire [15:0]                   feed_i,
  output wire [15:0]                   feed_q
);

`include "vz_dft.vh"

  localparam AW        = LOG2_NMAX - 1;
  localparam PH_W      = LOG2_NMAX;
  localparam ANT_W     = (NUM_ANT == 4) ? 2 : 1;
  localparam integer   AW_I     = AW;
  localparam [3:0]     AW4      = AW_I[3:0];
  localparam integer   LAST_I   = NUM_ANT - 1;
  localparam integer   START_I  = (NUM_ANT - (DFT_TURN_LAT % NUM_ANT)) % NUM_ANT;
  localparam integer   PRIME_I  = (START_I + NUM_ANT - 1) % NUM_ANT;
  localparam [ANT_W-1:0] ANT_LAST   = LAST_I[ANT_W-1:0];
  localparam [1:0]       PRIME_SLOT = PRIME_I[1:0];
  localparam TAG_LEN   = DFT_ROT_LAT + 1;

  // feed states
  localparam [1:0] ST_IDLE   = 2'd0;
  localparam [1:0] ST_WAIT   = 2'd1;
  localparam [1:0] ST_STREAM = 2'd2;

  // bit reversal over n bits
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

  // ===========================================================================
  // Tap window
  // ===========================================================================
  reg  [AW-1:0]              size_last;
  reg  signed [32:0]         delta_sum;
  reg  signed [11:0]         backoff;
  reg  signed [DFT_TAP_W-1:0] delta_neg;
  reg  signed [DFT_TAP_W-1:0] tap_base;
  reg  [12:0]                span;
  reg  [12:0]                tail;
  reg  signed [DFT_TAP_W-1:0] tap_first;
  reg  signed [DFT_TAP_W-1:0] tap_last;
  reg  signed [DFT_TAP_W-1:0] tap_zero;
  reg  [AW-1:0]              first_index;
  // Rs + 2^(31-log2 N) keeps 33 bits, and only the bits above the shift are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [32:0]         delta_shift = delta_sum >>> (6'd32 - {2'd0, set_log2n});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DFT_TAP_W-1:0]       size_mask = {{(DFT_TAP_W-AW){1'b0}}, size_last};

  always @(posedge clk) begin
    size_last <= {AW{1'b1}} >> (AW4 - set_log2m);

    // W1 rounded slope delay, x = L - w, window span
    delta_sum <= {slope[31], slope} + ($signed(33'd1) <<< (5'd31 - {1'b0, set_log2n}));
    backoff   <= $signed({1'b0, win_cp_len}) - $signed({1'b0, win_offset});
    span      <= {2'd0, win_pre} + {2'd0, win_spread} + {2'd0, win_post};
    tail      <= {2'd0, win_spread} + {2'd0, win_post};

    // W2 and W3 x - delta
    delta_neg <= delta_shift[DFT_TAP_W-1:0];
    tap_base  <= {{(DFT_TAP_W-12){backoff[11]}}, backoff} + delta_neg;

    // W4 first and last kept delay
    tap_first   <= tap_base - $signed({3'd0, win_pre});
    tap_last    <= tap_base + $signed({1'b0, tail});

    // W5 delay at index 0, the first multiple of M at or above a
    tap_zero    <= (tap_first + $signed(size_mask)) & ~$signed(size_mask);
    first_index <= tap_first[AW-1:0] & size_last;
  end

  // ===========================================================================
  // Inverse output into the capture RAM
  // ===========================================================================
  reg  [AW-1:0]         inv_pos;
  reg  [NUM_ANT*36-1:0] inv_word;
  reg                   inv_write;
  reg  [AW-1:0]         inv_addr;
  wire                  inv_item = inv_phase & res_valid;
  wire                  inv_end  = inv_item & (res_ant == LAST_I[1:0]);
  integer               a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_pos   <= {AW{1'b0}};
      inv_write <= 1'b0;
    end else if (turn_clear | ~inv_phase) begin
      inv_pos   <= {AW{1'b0}};
      inv_write <= 1'b0;
    end else begin
      inv_write <= inv_end;
      if (inv_end) inv_pos <= inv_pos + 1'b1;
    end
  end

  always @(posedge clk) begin
    for (a = 0; a < NUM_ANT; a = a + 1)
      if (inv_item & (res_ant == a[1:0])) inv_word[a*36 +: 36] <= {res_q, res_i};
    if (inv_item & (res_ant == 2'd0)) inv_addr <= bitrev_n(inv_pos, set_log2m);
  end

  // ===========================================================================
  // Exponent over the kept taps
  // ===========================================================================
  reg              k1_valid;
  reg              k1_last;
  reg  [AW-1:0]    k1_index;
  reg  [16:0]      k1_mag;
  reg              k2_valid;
  reg              k2_last;
  reg  [AW-1:0]    k2_dist;
  reg  [16:0]      k2_mag;
  reg              k3_valid;
  reg              k3_last;
  reg              k3_kept;
  reg  [16:0]      k3_mag;
  reg  [16:0]      mag_or;
  reg              mag_done;

  function [16:0] ones_mag;
    input [17:0] v;
    begin
      ones_mag = v[17] ? ~v[16:0] : v[16:0];
    end
  endfunction

  function [4:0] bit_length;
    input [16:0] v;
    integer      k;
    begin
      bit_length = 5'd0;
      for (k = 0; k < 17; k = k + 1)
        if (v[k]) bit_length = k[4:0] + 5'd1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1_valid  <= 1'b0;
      k2_valid  <= 1'b0;
      k3_valid  <= 1'b0;
      mag_done  <= 1'b0;
      mag_or    <= 17'd0;
      tap_ready <= 1'b0;
      tap_bits  <= 5'd0;
    end else if (turn_clear | win_start) begin
      k1_valid  <= 1'b0;
      k2_valid  <= 1'b0;
      k3_valid  <= 1'b0;
      mag_done  <= 1'b0;
      mag_or    <= 17'd0;
      tap_ready <= 1'b0;
    end else begin
      k1_valid <= inv_item;
      k2_valid <= k1_valid;
      k3_valid <= k2_valid;
      if (k3_valid & k3_kept) mag_or <= mag_or | k3_mag;
      mag_done <= k3_valid & k3_last;
      if (mag_done) begin
        tap_bits  <= bit_length(mag_or);
        tap_ready <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    k1_last  <= res_last;
    k1_index <= bitrev_n(inv_pos, set_log2m);
    k1_mag   <= ones_mag(res_i) | ones_mag(res_q);

    k2_last  <= k1_last;
    k2_dist  <= (k1_index - first_index) & size_last;
    k2_mag   <= k1_mag;

    k3_last  <= k2_last;
    k3_kept  <= ({{(13-AW){1'b0}}, k2_dist} <= span);
    k3_mag   <= k2_mag;
  end

  // ===========================================================================
  // Forward pass sequencer
  // ===========================================================================
  reg  [1:0]                  state;
  reg                         grp_on;
  reg  [ANT_W-1:0]            grp_ant;
  reg  [AW-1:0]               fwd_index;
  reg  [2:0]                  residue;
  reg  [2:0]                  residue_last;
  reg  signed [DFT_TAP_W-1:0] delay;
  reg  [PH_W-1:0]             turn;
  reg  [PH_W-1:0]             turn_zero;
  reg  [PH_W-1:0]             turn_first;
  wire                        grp_end    = grp_on & (grp_ant == ANT_LAST);
  wire                        pass_end   = grp_end & (fwd_index == size_last);
  wire                        set_end    = pass_end & (residue == residue_last);
  wire [AW-1:0]               next_index = pass_end ? {AW{1'b0}} : fwd_index + 1'b1;
  // b is registered in the cycle after mag_done, ahead of the first item
  wire                        prime      = ((state == ST_WAIT) | ((state == ST_IDLE) & fwd_start)) &
                                           (tap_ready | mag_done) & (eng_slot == PRIME_SLOT);
  wire [PH_W-1:0]             tap_zero_w = tap_zero[PH_W-1:0];
  wire [PH_W-1:0]             tap_first_w = tap_first[PH_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      grp_on       <= 1'b0;
      grp_ant      <= {ANT_W{1'b0}};
      fwd_index    <= {AW{1'b0}};
      residue      <= 3'd0;
      residue_last <= 3'd0;
      delay        <= {DFT_TAP_W{1'b0}};
      turn         <= {PH_W{1'b0}};
      turn_zero    <= {PH_W{1'b0}};
      turn_first   <= {PH_W{1'b0}};
    end else if (turn_clear) begin
      state  <= ST_IDLE;
      grp_on <= 1'b0;
    end else begin
      if (grp_on) grp_ant <= grp_ant + 1'b1;

      case (state)
        ST_IDLE, ST_WAIT: begin
          if (fwd_start) state <= ST_WAIT;
          if (prime) begin
            state        <= ST_STREAM;
            grp_on       <= 1'b1;
            grp_ant      <= {ANT_W{1'b0}};
            fwd_index    <= {AW{1'b0}};
            residue      <= 3'd0;
            residue_last <= (3'd1 << set_log2g) - 3'd1;
            delay        <= tap_zero;
            turn         <= {PH_W{1'b0}};
            turn_zero    <= {PH_W{1'b0}};
            turn_first   <= {PH_W{1'b0}};
          end
        end

        default: begin
          if (grp_end) begin
            fwd_index <= next_index;
            if (set_end) begin
              state  <= ST_IDLE;
              grp_on <= 1'b0;
            end else if (pass_end) begin
              // next residue starts at index 0 with delay n0
              residue    <= residue + 3'd1;
              delay      <= tap_zero;
              turn       <= turn_zero - tap_zero_w;
              turn_zero  <= turn_zero - tap_zero_w;
              turn_first <= turn_first - tap_first_w;
            end else if (next_index == first_index) begin
              delay <= tap_first;
              turn  <= turn_first;
            end else begin
              delay <= delay + 1'b1;
              turn  <= turn - {{(PH_W-3){1'b0}}, residue};
            end
          end
        end
      endcase
    end
  end

  assign turn_busy = (state != ST_IDLE);

  // ===========================================================================
  // Capture RAM port
  // ===========================================================================
  wire fwd_read = prime | (grp_end & ~set_end);

  assign ram_en    = inv_write | fwd_read;
  assign ram_wr    = inv_write;
  assign ram_addr  = inv_write ? inv_addr : (prime ? {AW{1'b0}} : next_index);
  assign ram_wdata = inv_word;

  // ===========================================================================
  // T0 : lane and rounding
  // ===========================================================================
  function [35:0] lane_of;
    input [NUM_ANT*36-1:0] word;
    input [ANT_W-1:0]      ant;
    integer                k;
    begin
      lane_of = 36'd0;
      for (k = 0; k < NUM_ANT; k = k + 1)
        if (ant == k[ANT_W-1:0]) lane_of = word[k*36 +: 36];
    end
  endfunction

  wire [35:0]       lane       = lane_of(ram_data, grp_ant);
  wire [2:0]        round_unit = (tap_bits >= 5'd15) ? (3'd1 << (tap_bits - 5'd15)) : 3'd0;
  // the rotator takes the eleven phase bits of its rounded table index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PH_W+2:0]   turn_ext   = {turn, 3'd0} >> (set_log2n - 4'd8);
  /* verilator lint_on UNUSEDSIGNAL */
  reg  signed [18:0] t1_i;
  reg  signed [18:0] t1_q;
  reg                t1_kept;
  reg  [10:0]        t1_phase;
  reg                t1_up;
  reg  [3:0]         t1_shift;

  always @(posedge clk) begin
    t1_i     <= $signed({lane[17], lane[17:0]}) + $signed({16'd0, round_unit});
    t1_q     <= $signed({lane[35], lane[35:18]}) + $signed({16'd0, round_unit});
    t1_kept  <= (delay <= tap_last);
    t1_phase <= turn_ext[10:0];
    t1_up    <= (tap_bits <= 5'd14);
    t1_shift <= (tap_bits <= 5'd14) ? (4'd14 - tap_bits[3:0]) : (tap_bits[3:0] - 4'd14);
  end

  // ===========================================================================
  // T1 : normalized tap
  // ===========================================================================
  // A kept tap is at most 2^14 after the shift, so 16 bits hold it. The
  // rounding constant is zero on the left-shift path.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [18:0] t1_up_i   = t1_i <<< t1_shift;
  wire signed [18:0] t1_up_q   = t1_q <<< t1_shift;
  wire signed [18:0] t1_down_i = t1_i >>> t1_shift;
  wire signed [18:0] t1_down_q = t1_q >>> t1_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [15:0]        t2_i;
  reg  [15:0]        t2_q;
  reg  [10:0]        t2_phase;

  always @(posedge clk) begin
    t2_i     <= ~t1_kept ? 16'd0 : (t1_up ? t1_up_i[15:0] : t1_down_i[15:0]);
    t2_q     <= ~t1_kept ? 16'd0 : (t1_up ? t1_up_q[15:0] : t1_down_q[15:0]);
    t2_phase <= t1_phase;
  end

  assign rot_i     = t2_i;
  assign rot_q     = t2_q;
  assign rot_phase = t2_phase;

  // ===========================================================================
  // Item tags to the engine input
  // ===========================================================================
  reg  [1:0] tag_line [1:TAG_LEN];
  integer    s;
  wire       item_first = (fwd_index == {AW{1'b0}}) & (grp_ant == {ANT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s <= TAG_LEN; s = s + 1) tag_line[s] <= 2'd0;
    end else if (turn_clear) begin
      for (s = 1; s <= TAG_LEN; s = s + 1) tag_line[s] <= 2'd0;
    end else begin
      tag_line[1] <= {grp_on, grp_on & item_first};
      for (s = 2; s <= TAG_LEN; s = s + 1) tag_line[s] <= tag_line[s-1];
    end
  end

  assign rot_valid = tag_line[2][1];

  // the rotator output is registered and goes to the engine as it is
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid <= 1'b0;
      feed_first <= 1'b0;
    end else begin
      feed_valid <= tag_line[TAG_LEN][1] & ~turn_clear;
      feed_first <= tag_line[TAG_LEN][0] & ~turn_clear;
    end
  end

  assign feed_i = rot_res_i;
  assign feed_q = rot_res_q;

endmodule
