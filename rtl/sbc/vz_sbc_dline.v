// =============================================================================
// vz_sbc_dline.v : correlator delay line and taps
// =============================================================================

`include "vz_ports.vh"

module vz_sbc_dline #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire                    in_td_valid,
    input wire [             1:0] in_td_slot,
    input wire [`VZ_SAMPLE_W-1:0] in_td_i,
    input wire [`VZ_SAMPLE_W-1:0] in_td_q,
    input wire [  `VZ_TIME_W-1:0] in_td_time,

    input wire [2:0] tap_ncode,
    input wire [2:0] proc_ncode,

    output reg                    sbc_tap_valid,
    output reg [             1:0] sbc_tap_slot,
    output reg [  `VZ_TIME_W-1:0] sbc_tap_time,
    output reg [`VZ_SAMPLE_W-1:0] sbc_tap_cur_i,
    output reg [`VZ_SAMPLE_W-1:0] sbc_tap_cur_q,
    output reg [`VZ_SAMPLE_W-1:0] sbc_tap_half_i,
    output reg [`VZ_SAMPLE_W-1:0] sbc_tap_half_q,
    output reg [`VZ_SAMPLE_W-1:0] sbc_tap_full_i,
    output reg [`VZ_SAMPLE_W-1:0] sbc_tap_full_q,
    output reg [`VZ_SAMPLE_W-1:0] dl_lag_i,
    output reg [`VZ_SAMPLE_W-1:0] dl_lag_q
);

  // Shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 1 << LOG2_NMAX;
  localparam ADDR_W = LOG2_NMAX;
  localparam SAMP2_W = 2 * SAMPLE_W;
  localparam WORD_W = NUM_ANT * SAMP2_W;
  localparam BUS_W = 1 + SLOT_W + TIME_W + SAMP2_W;
  localparam BUS_DLY = 7;

  localparam [SLOT_W-1:0] PH_HALF = 2'd2;
  localparam [SLOT_W-1:0] PH_FULL = 2'd3;
  localparam [SLOT_W-1:0] PH_LAG = 2'd0;
  localparam [SLOT_W-1:0] PH_WR = 2'd1;
  localparam [SLOT_W-1:0] PH_FILL = 2'd0;
  localparam [SLOT_W-1:0] PH_HOLD = 2'd2;

  integer a;

  // ---------------------------------------------------------------------------
  // Group assembly
  // ---------------------------------------------------------------------------
  reg [WORD_W-1:0] asm_word;

  always @(posedge clk) begin
    for (a = 0; a < NUM_ANT; a = a + 1) begin
      if (in_td_valid && (in_td_slot == a[SLOT_W-1:0]))
        asm_word[a*SAMP2_W+:SAMP2_W] <= {in_td_q, in_td_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Address generation
  // ---------------------------------------------------------------------------
  // Slot 0 latches the group, slot 1 forms the addresses; the RAM then runs
  // half, full, lag and write in slots 2, 3, 0 and 1. The lag read comes
  // before the write because at N 2^LOG2_NMAX both address the same word.
  reg               grp_live;
  reg  [ADDR_W-1:0] grp_addr;
  reg               ram_live;
  reg               lag_read;
  reg  [ADDR_W-1:0] addr_half;
  reg  [ADDR_W-1:0] addr_full;
  reg  [ADDR_W-1:0] addr_lag;
  reg  [ADDR_W-1:0] addr_wr;
  reg  [WORD_W-1:0] wr_word;
  reg  [  ADDR_W:0] fill_q;
  reg               half_ok;
  reg               full_ok;
  reg               lag_ok;
  reg               hold_ok;

  wire [  ADDR_W:0] lag_tap;
  wire [  ADDR_W:0] lag_proc;

  // N = 2^LOG2_NMAX wraps to zero, which addresses the word about to be written
  assign lag_tap  = {{ADDR_W{1'b0}}, 1'b1} << (LOG2_NMIN + tap_ncode);
  assign lag_proc = {{ADDR_W{1'b0}}, 1'b1} << (LOG2_NMIN + proc_ncode);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_live <= 1'b0;
      ram_live <= 1'b0;
      lag_read <= 1'b0;
      fill_q   <= {(ADDR_W + 1) {1'b0}};
      half_ok  <= 1'b0;
      full_ok  <= 1'b0;
      lag_ok   <= 1'b0;
      hold_ok  <= 1'b0;
    end else begin
      if (in_td_slot == 2'd0) grp_live <= in_td_valid;
      if (in_td_slot == 2'd1) begin
        ram_live <= grp_live;
        lag_read <= grp_live && (tap_ncode != proc_ncode);
        half_ok  <= (fill_q >= {1'b0, lag_tap[ADDR_W:1]});
        full_ok  <= (fill_q >= lag_tap);
        lag_ok   <= (fill_q >= lag_proc);
        hold_ok  <= lag_read ? lag_ok : full_ok;
      end
      if ((in_td_slot == PH_FILL) && ram_live && (fill_q != DEPTH[ADDR_W:0])) fill_q <= fill_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (in_td_slot == 2'd0) grp_addr <= in_td_time[ADDR_W-1:0];
    if (in_td_slot == 2'd1) begin
      addr_half <= grp_addr - lag_tap[ADDR_W:1];
      addr_full <= grp_addr - lag_tap[ADDR_W-1:0];
      addr_lag  <= grp_addr - lag_proc[ADDR_W-1:0];
      addr_wr   <= grp_addr;
    end
  end

  // The next group's first antenna enters the assembly in slot 0, so the
  // word is held for the write in slot 1.
  always @(posedge clk) begin
    if (in_td_slot == PH_FILL) wr_word <= asm_word;
  end

  // ---------------------------------------------------------------------------
  // Delay-line RAM
  // ---------------------------------------------------------------------------
  reg               ram_en;
  reg               ram_we;
  reg  [ADDR_W-1:0] ram_addr;
  wire [WORD_W-1:0] ram_rd_data;

  always @(*) begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = addr_wr;
    case (in_td_slot)
      PH_HALF: begin
        ram_en   = ram_live;
        ram_addr = addr_half;
      end
      PH_FULL: begin
        ram_en   = ram_live;
        ram_addr = addr_full;
      end
      PH_WR: begin
        ram_en = ram_live;
        ram_we = 1'b1;
      end
      PH_LAG: begin
        ram_en   = lag_read;
        ram_addr = addr_lag;
      end
      default: begin
        ram_en = 1'b0;
      end
    endcase
  end

  vz_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (ram_en),
      .wr_en  (ram_we),
      .addr   (ram_addr),
      .wr_data(wr_word),
      .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Read words and frame hold
  // ---------------------------------------------------------------------------
  // The lag word is read straight from the RAM output in the hold slot. When no
  // lag read ran, the output still holds the full word, because neither the
  // idle lag slot nor the write cycle changes it.
  //
  // A tap that reaches further back than the words written since reset reads
  // as zero. The running sums downstream would otherwise take in the RAM's
  // power-up contents, which cancel only when the same word leaves the window.
  reg [WORD_W-1:0] half_word;
  reg [WORD_W-1:0] full_word;
  reg [WORD_W-1:0] hold_half;
  reg [WORD_W-1:0] hold_full;
  reg [WORD_W-1:0] hold_lag;

  always @(posedge clk) begin
    if (in_td_slot == PH_FULL) half_word <= half_ok ? ram_rd_data : {WORD_W{1'b0}};
    if (in_td_slot == PH_LAG) full_word <= full_ok ? ram_rd_data : {WORD_W{1'b0}};
    if (in_td_slot == PH_HOLD) begin
      hold_half <= half_word;
      hold_full <= full_word;
      hold_lag  <= hold_ok ? ram_rd_data : {WORD_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Bus delay
  // ---------------------------------------------------------------------------
  reg  [  BUS_W-1:0] bus_dly   [0:BUS_DLY-1];
  wire [  BUS_W-1:0] bus_in;
  wire               bus_valid;
  wire [ SLOT_W-1:0] bus_slot;
  wire [ TIME_W-1:0] bus_time;
  wire [SAMP2_W-1:0] bus_cur;

  assign bus_in = {in_td_valid, in_td_slot, in_td_time, in_td_q, in_td_i};
  assign {bus_valid, bus_slot, bus_time, bus_cur} = bus_dly[BUS_DLY-1];

  integer d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 0; d < BUS_DLY; d = d + 1) bus_dly[d] <= {BUS_W{1'b0}};
    end else begin
      bus_dly[0] <= bus_in;
      for (d = 1; d < BUS_DLY; d = d + 1) bus_dly[d] <= bus_dly[d-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Tap outputs
  // ---------------------------------------------------------------------------
  reg [SAMP2_W-1:0] sel_half;
  reg [SAMP2_W-1:0] sel_full;
  reg [SAMP2_W-1:0] sel_lag;

  always @(*) begin
    sel_half = {SAMP2_W{1'b0}};
    sel_full = {SAMP2_W{1'b0}};
    sel_lag  = {SAMP2_W{1'b0}};
    for (a = 0; a < NUM_ANT; a = a + 1) begin
      if (bus_slot == a[SLOT_W-1:0]) begin
        sel_half = hold_half[a*SAMP2_W+:SAMP2_W];
        sel_full = hold_full[a*SAMP2_W+:SAMP2_W];
        sel_lag  = hold_lag[a*SAMP2_W+:SAMP2_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbc_tap_valid <= 1'b0;
      sbc_tap_slot  <= {SLOT_W{1'b0}};
      sbc_tap_time  <= {TIME_W{1'b0}};
    end else begin
      sbc_tap_valid <= bus_valid;
      sbc_tap_slot  <= bus_slot;
      sbc_tap_time  <= bus_time;
    end
  end

  always @(posedge clk) begin
    {sbc_tap_cur_q, sbc_tap_cur_i}   <= bus_cur;
    {sbc_tap_half_q, sbc_tap_half_i} <= sel_half;
    {sbc_tap_full_q, sbc_tap_full_i} <= sel_full;
    {dl_lag_q, dl_lag_i}             <= sel_lag;
  end

endmodule
