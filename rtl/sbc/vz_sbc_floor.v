// =============================================================================
// vz_sbc_floor.v : CFO energy floor of the current symbol
// =============================================================================

module vz_sbc_floor (
    input wire clk,
    input wire rst_n,

    input wire        pos_valid,
    input wire        pos_first,
    input wire        pos_above,
    input wire        pos_take,
    input wire [43:0] cur_p2,
    input wire [43:0] avg_p2,

    input wire       rgn_done,
    input wire [4:0] ctx_avg,

    output reg floor_ok
);

  localparam SUM_W = 44;
  localparam ENERGY_W = 48;
  localparam ENERGY_AVG_W = 52;
  localparam ENERGY_LO_W = 26;
  localparam CUR_HI_W = ENERGY_W - ENERGY_LO_W;
  localparam AVG_HI_W = ENERGY_AVG_W - ENERGY_LO_W;
  localparam SCALE_W = 7;

  // ---------------------------------------------------------------------------
  // E6: low halves
  // ---------------------------------------------------------------------------
  reg  [ ENERGY_LO_W-1:0] energy_cur_lo;
  reg  [ ENERGY_LO_W-1:0] energy_avg_lo;
  reg  [    CUR_HI_W-1:0] energy_cur_hi;
  reg  [    AVG_HI_W-1:0] energy_avg_hi;
  wire [    ENERGY_W-1:0] cur_wide;
  wire [ENERGY_AVG_W-1:0] avg_wide;
  wire [ ENERGY_LO_W-1:0] base_cur_lo;
  wire [ ENERGY_LO_W-1:0] base_avg_lo;
  wire [   ENERGY_LO_W:0] add_cur_lo;
  wire [   ENERGY_LO_W:0] add_avg_lo;

  assign cur_wide = {{(ENERGY_W - SUM_W) {1'b0}}, cur_p2};
  assign avg_wide = {{(ENERGY_AVG_W - SUM_W) {1'b0}}, avg_p2};
  assign base_cur_lo = pos_first ? {ENERGY_LO_W{1'b0}} : energy_cur_lo;
  assign base_avg_lo = pos_first ? {ENERGY_LO_W{1'b0}} : energy_avg_lo;
  assign add_cur_lo = {1'b0, base_cur_lo} + {1'b0, cur_wide[ENERGY_LO_W-1:0]};
  assign add_avg_lo = {1'b0, base_avg_lo} + {1'b0, avg_wide[ENERGY_LO_W-1:0]};

  reg                e6_valid;
  reg                e6_first;
  reg                e6_take;
  reg                e6_above;
  reg                e6_carry_cur;
  reg                e6_carry_avg;
  reg [CUR_HI_W-1:0] e6_cur_hi;
  reg [AVG_HI_W-1:0] e6_avg_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e6_valid <= 1'b0;
    else e6_valid <= pos_valid;
  end

  always @(posedge clk) begin
    if (pos_valid) begin
      energy_cur_lo <= pos_take ? add_cur_lo[ENERGY_LO_W-1:0] : base_cur_lo;
      energy_avg_lo <= pos_take ? add_avg_lo[ENERGY_LO_W-1:0] : base_avg_lo;
    end
    e6_first     <= pos_first;
    e6_take      <= pos_take;
    e6_above     <= pos_above;
    e6_carry_cur <= pos_take && add_cur_lo[ENERGY_LO_W];
    e6_carry_avg <= pos_take && add_avg_lo[ENERGY_LO_W];
    e6_cur_hi    <= cur_wide[ENERGY_W-1:ENERGY_LO_W];
    e6_avg_hi    <= avg_wide[ENERGY_AVG_W-1:ENERGY_LO_W];
  end

  // ---------------------------------------------------------------------------
  // E7: high halves and snapshot
  // ---------------------------------------------------------------------------
  reg  [    ENERGY_W-1:0] energy_cur_snap;
  reg  [ENERGY_AVG_W-1:0] energy_avg_snap;
  wire [    CUR_HI_W-1:0] base_cur_hi;
  wire [    AVG_HI_W-1:0] base_avg_hi;
  wire [    CUR_HI_W-1:0] next_cur_hi;
  wire [    AVG_HI_W-1:0] next_avg_hi;

  assign base_cur_hi = e6_first ? {CUR_HI_W{1'b0}} : energy_cur_hi;
  assign base_avg_hi = e6_first ? {AVG_HI_W{1'b0}} : energy_avg_hi;
  assign next_cur_hi = e6_take ? base_cur_hi + e6_cur_hi + {{(CUR_HI_W-1){1'b0}}, e6_carry_cur} :
                                 base_cur_hi;
  assign next_avg_hi = e6_take ? base_avg_hi + e6_avg_hi + {{(AVG_HI_W-1){1'b0}}, e6_carry_avg} :
                                 base_avg_hi;

  always @(posedge clk) begin
    if (e6_valid) begin
      energy_cur_hi <= next_cur_hi;
      energy_avg_hi <= next_avg_hi;
      if (e6_above) begin
        energy_cur_snap <= {next_cur_hi, energy_cur_lo};
        energy_avg_snap <= {next_avg_hi, energy_avg_lo};
      end else if (e6_first) begin
        energy_cur_snap <= {ENERGY_W{1'b0}};
        energy_avg_snap <= {ENERGY_AVG_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Floor test
  // ---------------------------------------------------------------------------
  // 4·M·E_cur > E_avg is split at bit 26 over three stages. The result is
  // ready long before the CORDIC angle, so the strobe does not move.
  localparam LO_PROD_W = ENERGY_LO_W + SCALE_W;
  localparam HI_PROD_W = CUR_HI_W + SCALE_W;
  localparam HI_DIFF_W = HI_PROD_W + 2;

  reg                     floor1_valid;
  reg                     floor2_valid;
  reg                     floor3_valid;
  reg  [   LO_PROD_W-1:0] floor1_lo_prod;
  reg  [   HI_PROD_W-1:0] floor1_hi_prod;
  reg  [ENERGY_AVG_W-1:0] floor1_avg;
  reg  [   ENERGY_LO_W:0] floor2_lo_diff;
  reg  [     HI_PROD_W:0] floor2_hi_sum;
  reg  [    AVG_HI_W-1:0] floor2_avg_hi;
  reg  [   HI_DIFF_W-1:0] floor3_hi_diff;
  reg                     floor3_lo_above;
  wire [     SCALE_W-1:0] floor_scale;

  assign floor_scale = {ctx_avg, 2'b00};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor1_valid <= 1'b0;
      floor2_valid <= 1'b0;
      floor3_valid <= 1'b0;
    end else begin
      floor1_valid <= rgn_done;
      floor2_valid <= floor1_valid;
      floor3_valid <= floor2_valid;
    end
  end

  always @(posedge clk) begin
    floor1_lo_prod <= floor_scale * energy_cur_snap[ENERGY_LO_W-1:0];
    floor1_hi_prod <= floor_scale * energy_cur_snap[ENERGY_W-1:ENERGY_LO_W];
    floor1_avg <= energy_avg_snap;
    floor2_lo_diff <= {1'b0, floor1_lo_prod[ENERGY_LO_W-1:0]} - {1'b0, floor1_avg[ENERGY_LO_W-1:0]};
    floor2_hi_sum   <= {1'b0, floor1_hi_prod} +
                       {{(HI_PROD_W + 1 - SCALE_W) {1'b0}}, floor1_lo_prod[LO_PROD_W-1:ENERGY_LO_W]};
    floor2_avg_hi <= floor1_avg[ENERGY_AVG_W-1:ENERGY_LO_W];
    floor3_hi_diff <= {1'b0, floor2_hi_sum} - {{(HI_DIFF_W - AVG_HI_W) {1'b0}}, floor2_avg_hi};
    floor3_lo_above <= !floor2_lo_diff[ENERGY_LO_W] &&
                       (floor2_lo_diff[ENERGY_LO_W-1:0] != {ENERGY_LO_W{1'b0}});
    if (floor3_valid)
      floor_ok <= (!floor3_hi_diff[HI_DIFF_W-1] && (floor3_hi_diff != {HI_DIFF_W{1'b0}})) ||
                      ((floor3_hi_diff == {HI_DIFF_W{1'b0}}) && floor3_lo_above);
  end

endmodule
