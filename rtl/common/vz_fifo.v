// =============================================================================
// vz_fifo.v : synchronous show-ahead FIFO
// =============================================================================

module vz_fifo #(
  parameter DEPTH  = 16,
  parameter WIDTH  = 32,
  parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  wire              clk,
  input  wire              rst_n,
  input  wire              wr_en,
  input  wire [WIDTH-1:0]  wr_data,
  output wire              full,
  input  wire              rd_en,
  output wire [WIDTH-1:0]  rd_data,
  output wire              empty,
  output reg  [ADDR_W:0]   count
);

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  // Up to 4,096 bits the entries are flip-flops read combinationally. Larger
  // FIFOs keep their entries in the register-file wrapper behind a two-entry
  // output queue, so rd_data still shows the head and a pop in every cycle is
  // sustained. In that form empty can stay high for one cycle while count is
  // not zero, because a RAM read is in flight, so readers pop on empty.
  localparam USE_RAM = (DEPTH * WIDTH > 4096) ? 1 : 0;

  wire push;
  wire pop;

  assign full  = (count == DEPTH[ADDR_W:0]);
  assign push  = wr_en & ~full;
  assign pop   = rd_en & ~empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      count <= {(ADDR_W+1){1'b0}};
    else
      count <= count + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
  end

  generate
    if (USE_RAM == 0) begin : g_flops

      reg  [WIDTH-1:0]  mem [0:DEPTH-1];
      wire [WIDTH-1:0]  rd_sel [0:(1<<ADDR_W)-1];
      reg  [ADDR_W-1:0] wr_ptr;
      reg  [ADDR_W-1:0] rd_ptr;
      genvar            e;

      assign empty   = (count == {(ADDR_W+1){1'b0}});

      // The read select covers every pointer value so that it never reads
      // past the array; entries beyond DEPTH are never addressed
      for (e = 0; e < (1 << ADDR_W); e = e + 1) begin : g_sel
        if (e < DEPTH) begin : g_entry
          assign rd_sel[e] = mem[e];
        end else begin : g_pad
          assign rd_sel[e] = {WIDTH{1'b0}};
        end
      end

      assign rd_data = rd_sel[rd_ptr];

      // storage
      always @(posedge clk) begin
        if (push)
          mem[wr_ptr] <= wr_data;
      end

      // pointers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr <= {ADDR_W{1'b0}};
          rd_ptr <= {ADDR_W{1'b0}};
        end else begin
          if (push)
            wr_ptr <= (wr_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr + 1'b1;
          if (pop)
            rd_ptr <= (rd_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr + 1'b1;
        end
      end

    end else begin : g_ram

      reg  [ADDR_W-1:0] wr_ptr;
      reg  [ADDR_W-1:0] rd_ptr;
      reg  [ADDR_W:0]   ram_count;
      reg               rd_pend;
      reg  [1:0]        q_count;
      reg  [WIDTH-1:0]  q_head;
      reg  [WIDTH-1:0]  q_next;
      wire [WIDTH-1:0]  ram_rd_data;
      wire [1:0]        q_keep;
      wire              bypass;
      wire              ram_wr;
      wire              fill;
      wire [WIDTH-1:0]  fill_data;
      wire [1:0]        q_after;
      wire              rd_issue;

      assign empty   = (q_count == 2'd0);
      assign rd_data = q_head;

      // A push goes straight to the output queue only when nothing older is
      // in the RAM or in flight, which keeps the order
      assign q_keep    = q_count - {1'b0, pop};
      assign bypass    = push & (ram_count == {(ADDR_W+1){1'b0}}) & ~rd_pend & (q_keep != 2'd2);
      assign ram_wr    = push & ~bypass;
      assign fill      = rd_pend | bypass;
      assign fill_data = rd_pend ? ram_rd_data : wr_data;
      assign q_after   = q_keep + {1'b0, fill};

      // A read lands one cycle later, so it is issued only when the queue can
      // still take it then
      assign rd_issue  = (ram_count != {(ADDR_W+1){1'b0}}) & (q_after != 2'd2);

      vz_ram_dp #(
        .DEPTH   (DEPTH),
        .WIDTH   (WIDTH)
      ) u_ram (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_en   (ram_wr),
        .wr_addr (wr_ptr),
        .wr_data (wr_data),
        .rd_en   (rd_issue),
        .rd_addr (rd_ptr),
        .rd_data (ram_rd_data)
      );

      // RAM pointers and occupancy
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr    <= {ADDR_W{1'b0}};
          rd_ptr    <= {ADDR_W{1'b0}};
          ram_count <= {(ADDR_W+1){1'b0}};
          rd_pend   <= 1'b0;
          q_count   <= 2'd0;
        end else begin
          if (ram_wr)
            wr_ptr <= (wr_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr + 1'b1;
          if (rd_issue)
            rd_ptr <= (rd_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr + 1'b1;
          ram_count <= ram_count + {{ADDR_W{1'b0}}, ram_wr} - {{ADDR_W{1'b0}}, rd_issue};
          rd_pend   <= rd_issue;
          q_count   <= q_after;
        end
      end

      // output queue
      always @(posedge clk) begin
        if (pop) begin
          q_head <= (q_keep == 2'd0) ? fill_data : q_next;
          if (q_keep == 2'd1)
            q_next <= fill_data;
        end else begin
          if (q_count == 2'd0)
            q_head <= fill_data;
          else if (q_count == 2'd1)
            q_next <= fill_data;
        end
      end

    end
  endgenerate

endmodule
