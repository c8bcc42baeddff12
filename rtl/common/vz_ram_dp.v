// =============================================================================
// vz_ram_dp.v : one-read one-write register-file wrapper
// =============================================================================

module vz_ram_dp #(
  parameter DEPTH  = 16,
  parameter WIDTH  = 32,
  parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  wire              clk,
  // the flip-flop form holds no control state
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire              rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire              wr_en,
  input  wire [ADDR_W-1:0] wr_addr,
  input  wire [WIDTH-1:0]  wr_data,
  input  wire              rd_en,
  input  wire [ADDR_W-1:0] rd_addr,
  output wire [WIDTH-1:0]  rd_data
);

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  // Arrays above 4,096 bits are tiled from 128 x 64 register-file macros,
  // smaller ones are flip-flops. A read and a write of one address in one
  // cycle return the old word. rd_data holds the last word read.
  localparam BITS      = DEPTH * WIDTH;
  localparam USE_MACRO = (BITS > 4096) ? 1 : 0;
  localparam TILE_D    = 128;
  localparam TILE_W    = 64;
  localparam TILE_A    = 7;
  localparam COLS      = (WIDTH + TILE_W - 1) / TILE_W;
  localparam ROWS      = (DEPTH + TILE_D - 1) / TILE_D;
  localparam ROW_W     = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam EXT_W     = TILE_A + ROW_W;
  localparam WIDE_W    = COLS * TILE_W;
  localparam SEL_ROWS  = 1 << ROW_W;

  generate
    if (USE_MACRO == 0) begin : g_flops

      reg [WIDTH-1:0] mem [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en)
          mem[wr_addr] <= wr_data;
      end

      always @(posedge clk) begin
        if (rd_en)
          rd_data_q <= mem[rd_addr];
      end

      assign rd_data = rd_data_q;

    end else begin : g_macro

      wire [EXT_W-1:0]        wr_ext;
      wire [EXT_W-1:0]        rd_ext;
      wire [WIDE_W-1:0]       wr_wide;
      wire [SEL_ROWS*WIDE_W-1:0] tile_rd;
      // Padding bits of the last tile column are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDE_W-1:0]       row_rd;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [ROW_W-1:0]        row_q;
      reg                     read_q;
      reg  [WIDTH-1:0]        hold_q;
      genvar                  r;
      genvar                  c;

      // address and data padding
      if (EXT_W > ADDR_W) begin : g_addr_pad
        assign wr_ext = {{(EXT_W - ADDR_W){1'b0}}, wr_addr};
        assign rd_ext = {{(EXT_W - ADDR_W){1'b0}}, rd_addr};
      end else begin : g_addr_full
        assign wr_ext = wr_addr;
        assign rd_ext = rd_addr;
      end

      if (WIDE_W > WIDTH) begin : g_data_pad
        assign wr_wide = {{(WIDE_W - WIDTH){1'b0}}, wr_data};
      end else begin : g_data_full
        assign wr_wide = wr_data;
      end

      // tiles
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_wr = wr_en & (wr_ext[EXT_W-1:TILE_A] == r);
        wire row_rd_en = rd_en & (rd_ext[EXT_W-1:TILE_A] == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          fakeregfile_128x64 u_tile (
            .rclk      (clk),
            .wclk      (clk),
            .ren_in    (row_rd_en),
            .wen_in    (row_wr),
            .raddr_in  (rd_ext[TILE_A-1:0]),
            .waddr_in  (wr_ext[TILE_A-1:0]),
            .wdata_in  (wr_wide[c*TILE_W +: TILE_W]),
            .wmask_in  ({TILE_W{1'b1}}),
            .rdata_out (tile_rd[r*WIDE_W + c*TILE_W +: TILE_W])
          );
        end
      end

      // Rows past the last tile read as zero, so the row select stays in range
      if (SEL_ROWS > ROWS) begin : g_row_pad
        assign tile_rd[SEL_ROWS*WIDE_W-1:ROWS*WIDE_W] = {((SEL_ROWS - ROWS)*WIDE_W){1'b0}};
      end

      // read select and hold
      assign row_rd = tile_rd[row_q*WIDE_W +: WIDE_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_q <= 1'b0;
          row_q  <= {ROW_W{1'b0}};
        end else begin
          read_q <= rd_en;
          if (rd_en)
            row_q <= rd_ext[EXT_W-1:TILE_A];
        end
      end

      always @(posedge clk) begin
        if (read_q)
          hold_q <= row_rd[WIDTH-1:0];
      end

      assign rd_data = read_q ? row_rd[WIDTH-1:0] : hold_q;

    end
  endgenerate

endmodule
