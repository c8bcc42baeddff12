// =============================================================================
// vz_fifo_formal.sv : proof harness for the show-ahead FIFO
// =============================================================================

module vz_fifo_formal #(
  parameter DEPTH   = 4,
  parameter WIDTH   = 8,
  parameter LATENCY = 0
) (
  input wire             clk,
  input wire             rst_n,
  input wire             wr_en,
  input wire [WIDTH-1:0] wr_data,
  input wire             rd_en,
  input wire             pick
);

  localparam ADDR_W = $clog2(DEPTH);

  wire             full;
  wire             empty;
  wire [WIDTH-1:0] rd_data;
  wire [ADDR_W:0]  count;

  vz_fifo #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH)
  ) u_dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (wr_en),
    .wr_data (wr_data),
    .full    (full),
    .rd_en   (rd_en),
    .rd_data (rd_data),
    .empty   (empty),
    .count   (count)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  reg boot = 1'b1;

  always @(posedge clk) begin
    boot <= 1'b0;
  end

  always @* begin
    if (boot) begin
      assume (!rst_n);
    end
    assume (!(wr_en && full));
    assume (!(rd_en && empty));
  end

  // ---------------------------------------------------------------------------
  // Occupancy and one watched entry
  // ---------------------------------------------------------------------------
  // The watched entry is the first write with pick high. Its position is the
  // number of entries ahead of it, so it must be at the head when that
  // reaches zero and leave with the read that follows.
  wire push = wr_en;
  wire pop  = rd_en;

  reg [ADDR_W:0]  level;
  reg             w_armed;
  reg             w_done;
  reg [WIDTH-1:0] w_data;
  reg [ADDR_W:0]  w_pos;

  wire w_now = push && pick && !w_armed && !w_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level   <= {(ADDR_W+1){1'b0}};
      w_armed <= 1'b0;
      w_done  <= 1'b0;
      w_data  <= {WIDTH{1'b0}};
      w_pos   <= {(ADDR_W+1){1'b0}};
    end else begin
      level <= level + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
      if (w_now) begin
        w_armed <= 1'b1;
        w_data  <= wr_data;
        w_pos   <= level - {{ADDR_W{1'b0}}, pop};
      end else if (w_armed && pop) begin
        if (w_pos == {(ADDR_W+1){1'b0}}) begin
          w_armed <= 1'b0;
          w_done  <= 1'b1;
        end else begin
          w_pos <= w_pos - 1'b1;
        end
      end
    end
  end

`ifdef VZ_FORMAL_COLOUR
  // Only the watched entry has bit 0 set and the other bits are zero, so a
  // wide FIFO keeps one stored bit per entry in the proof.
  always @* begin
    if (wr_en) begin
      assume (wr_data == {{(WIDTH-1){1'b0}}, w_now});
    end
  end
`endif

  // cycles in a row with entries stored but none shown
  reg [1:0] hidden;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      hidden <= 2'd0;
    else if (empty && level != 0)
      hidden <= (hidden == 2'd3) ? hidden : hidden + 2'd1;
    else
      hidden <= 2'd0;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      a_count: assert (count == level);
      a_full: assert (full == (level == DEPTH));
      a_no_phantom: assert (empty || level != 0);
`ifdef VZ_FORMAL_LATENCY
      a_hidden: assert (hidden <= LATENCY);
`else
      a_empty: assert (empty == (level == 0));
`endif
      if (w_armed) begin
        a_w_inside: assert (w_pos < level);
      end
`ifdef VZ_FORMAL_COLOUR
      if (!empty) begin
        a_w_head: assert (rd_data[0] == (w_armed && w_pos == 0));
      end
`else
      if (w_armed && w_pos == 0) begin
        a_w_head: assert (empty || rd_data == w_data);
      end
`endif
    end
  end

endmodule
