// =============================================================================
// vz_ram_sp.v : one-port RAM wrapper with macro tiling
// =============================================================================

module vz_ram_sp #(
  parameter DEPTH  = 1024,
  parameter WIDTH  = 32,
  parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  wire              clk,
  // the flip-flop form holds no control state
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire              rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire              en,
  input  wire              wr_en,
  input  wire [ADDR_W-1:0] addr,
  input  wire [WIDTH-1:0]  wr_data,
  output wire [WIDTH-1:0]  rd_data
);

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  // Arrays above 4,096 bits are tiled from one-port macros, smaller ones are
  // flip-flops. rd_data holds the last word read in both forms, because the
  // macros give no hold guarantee and a register keeps it instead.
  localparam BITS     = DEPTH * WIDTH;
  localparam USE_MACRO = (BITS > 4096) ? 1 : 0;
  localparam TILE_D   = (DEPTH > 256) ? 2048 : ((DEPTH > 64) ? 256 : 64);
  localparam TILE_W   = (DEPTH > 256) ? 39   : ((DEPTH > 64) ? 32  : 256);
  localparam TILE_A   = (DEPTH > 256) ? 11   : ((DEPTH > 64) ? 8   : 6);
  localparam COLS     = (WIDTH + TILE_W - 1) / TILE_W;
  localparam ROWS     = (DEPTH + TILE_D - 1) / TILE_D;
  localparam ROW_W    = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam EXT_W    = TILE_A + ROW_W;
  localparam WIDE_W   = COLS * TILE_W;
  localparam SEL_ROWS  = 1 << ROW_W;

  generate
    if (USE_MACRO == 0) begin : g_flops

      reg [WIDTH-1:0] mem [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (en) begin
          if (wr_en)
            mem[addr] <= wr_data;
          else
            rd_data_q <= mem[addr];
        end
      end

      assign rd_data = rd_data_q;

    end else begin : g_macro

      wire [EXT_W-1:0]        addr_ext;
      wire [WIDE_W-1:0]       wr_wide;
      wire [ROW_W-1:0]        row;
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
        assign addr_ext = {{(EXT_W - ADDR_W){1'b0}}, addr};
      end else begin : g_addr_full
        assign addr_ext = addr;
      end

      if (WIDE_W > WIDTH) begin : g_data_pad
        assign wr_wide = {{(WIDE_W - WIDTH){1'b0}}, wr_data};
      end else begin : g_data_full
        assign wr_wide = wr_data;
      end

      assign row = addr_ext[EXT_W-1:TILE_A];

      // tiles
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_en = en & (row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (TILE_D == 2048) begin : g_2048x39
            fakeram7_2048x39 u_tile (
              .clk     (clk),
              .ce_in   (row_en),
              .we_in   (wr_en),
              .addr_in (addr_ext[TILE_A-1:0]),
              .wd_in   (wr_wide[c*TILE_W +: TILE_W]),
              .rd_out  (tile_rd[r*WIDE_W + c*TILE_W +: TILE_W])
            );
          end else if (TILE_D == 256) begin : g_256x32
            fakeram7_256x32 u_tile (
              .clk     (clk),
              .ce_in   (row_en),
              .we_in   (wr_en),
              .addr_in (addr_ext[TILE_A-1:0]),
              .wd_in   (wr_wide[c*TILE_W +: TILE_W]),
              .rd_out  (tile_rd[r*WIDE_W + c*TILE_W +: TILE_W])
            );
          end else begin : g_64x256
            fakeram7_64x256 u_tile (
              .clk     (clk),
              .ce_in   (row_en),
              .we_in   (wr_en),
              .addr_in (addr_ext[TILE_A-1:0]),
              .wd_in   (wr_wide[c*TILE_W +: TILE_W]),
              .rd_out  (tile_rd[r*WIDE_W + c*TILE_W +: TILE_W])
            );
          end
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
          read_q <= en & ~wr_en;
          if (en & ~wr_en)
            row_q <= row;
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
