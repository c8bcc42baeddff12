// =============================================================================
// vz_stats.v : saturating event, clip and overflow counters
// =============================================================================

`include "vz_ports.vh"

module vz_stats #(
  parameter NUM_ANT = 4
) (
  input  wire                        clk,
  input  wire                        rst_n,
  input  wire [15:0]                 ev_vec,
  input  wire [NUM_ANT-1:0]          in_ovf,
  input  wire [NUM_ANT-1:0]          in_clip,
  input  wire                        st_clear,
  input  wire [`VZ_APB_ADDR_W-1:0]   st_rd_addr,
  output reg  [`VZ_APB_DATA_W-1:0]   st_rd_data,
  output reg                         st_rd_hit
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_events.vh"
`include "vz_regmap.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam CNT_W     = `VZ_APB_DATA_W;
  localparam ADDR_W    = `VZ_APB_ADDR_W;
  localparam NUM_CNT   = EV_W + 2 * NUM_ANT;
  localparam CLIP_BASE = EV_W;
  localparam OVF_BASE  = EV_W + NUM_ANT;
  localparam ANT_IDX_W = 2;
  localparam EV_IDX_W  = 4;

  // ===========================================================================
  // Counters
  // ===========================================================================
  wire [NUM_CNT-1:0] hit = {in_ovf, in_clip, ev_vec};
  reg  [CNT_W-1:0]   count_q [0:NUM_CNT-1];

  // A clear and an event in one cycle leave the counter at one
  integer idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (idx = 0; idx < NUM_CNT; idx = idx + 1)
        count_q[idx] <= RV_STAT[CNT_W-1:0];
    end else begin
      for (idx = 0; idx < NUM_CNT; idx = idx + 1) begin
        if (st_clear)
          count_q[idx] <= {{(CNT_W-1){1'b0}}, hit[idx]};
        else if (hit[idx] && (count_q[idx] != {CNT_W{1'b1}}))
          count_q[idx] <= count_q[idx] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read decode
  // ===========================================================================
  wire [EV_IDX_W-1:0]  ev_idx  = st_rd_addr[EV_IDX_W+1:2];
  wire [ANT_IDX_W-1:0] ant_idx = st_rd_addr[ANT_IDX_W+1:2];
  wire                 aligned = (st_rd_addr[1:0] == 2'b00);
  wire                 ant_ok  = ({1'b0, ant_idx} < NUM_ANT[ANT_IDX_W:0]);

  wire sel_ev   = aligned &&
                  (st_rd_addr[ADDR_W-1:EV_IDX_W+2] == RA_STAT_EVENT[ADDR_W-1:EV_IDX_W+2]);
  wire sel_clip = aligned && ant_ok &&
                  (st_rd_addr[ADDR_W-1:ANT_IDX_W+2] == RA_STAT_CLIP[ADDR_W-1:ANT_IDX_W+2]);
  wire sel_ovf  = aligned && ant_ok &&
                  (st_rd_addr[ADDR_W-1:ANT_IDX_W+2] == RA_STAT_OVF[ADDR_W-1:ANT_IDX_W+2]);

  // Antenna indices are padded to the largest build to keep reads in range
  wire [CNT_W-1:0] clip_word [0:RN_STAT_CLIP-1];
  wire [CNT_W-1:0] ovf_word  [0:RN_STAT_OVF-1];

  genvar a;
  generate
    for (a = 0; a < RN_STAT_CLIP; a = a + 1) begin : g_ant
      if (a < NUM_ANT) begin : g_used
        assign clip_word[a] = count_q[CLIP_BASE+a];
        assign ovf_word[a]  = count_q[OVF_BASE+a];
      end else begin : g_unused
        assign clip_word[a] = {CNT_W{1'b0}};
        assign ovf_word[a]  = {CNT_W{1'b0}};
      end
    end
  endgenerate

  always @* begin
    st_rd_hit  = sel_ev | sel_clip | sel_ovf;
    st_rd_data = {CNT_W{1'b0}};
    if (sel_ev)
      st_rd_data = count_q[{1'b0, ev_idx}];
    else if (sel_clip)
      st_rd_data = clip_word[ant_idx];
    else if (sel_ovf)
      st_rd_data = ovf_word[ant_idx];
  end

endmodule
