// =============================================================================
// vz_input_align.v : per-antenna alignment FIFOs and group release
// =============================================================================

`include "vz_ports.vh"

module vz_input_align #(
    parameter NUM_ANT = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [             NUM_ANT-1:0] adc_valid,
    input wire [NUM_ANT*`VZ_SAMPLE_W-1:0] adc_i,
    input wire [NUM_ANT*`VZ_SAMPLE_W-1:0] adc_q,

    input wire [        1:0] slot,
    input wire               en_load,
    input wire [NUM_ANT-1:0] en_now,
    input wire [NUM_ANT-1:0] ant_en,

    output wire                              release_grp,
    output wire [NUM_ANT*2*`VZ_SAMPLE_W-1:0] head,
    output wire [               NUM_ANT-1:0] ovf
);

  localparam SAMPLE_W = `VZ_SAMPLE_W;
  localparam FIFO_DEPTH = 4;
  localparam PTR_W = 2;
  localparam CNT_W = 3;
  localparam PAIR_W = 2 * SAMPLE_W;

  wire [NUM_ANT-1:0] ovf_now;
  reg  [NUM_ANT-1:0] ovf_q;
  wire [NUM_ANT-1:0] fifo_push;
  wire [NUM_ANT-1:0] fifo_full;
  wire [NUM_ANT-1:0] fifo_ready;

  genvar g;
  generate
    for (g = 0; g < NUM_ANT; g = g + 1) begin : g_fifo
      reg  [PAIR_W-1:0] mem    [0:FIFO_DEPTH-1];
      reg  [ PTR_W-1:0] wr_ptr;
      reg  [ PTR_W-1:0] rd_ptr;
      reg  [ CNT_W-1:0] count;
      wire              arrive;
      wire              pop;

      assign arrive                 = adc_valid[g] & en_now[g];
      assign fifo_full[g]           = (count == FIFO_DEPTH[CNT_W-1:0]) & ~en_load;
      assign fifo_push[g]           = arrive & ~fifo_full[g];
      assign ovf_now[g]             = arrive & fifo_full[g];
      assign fifo_ready[g]          = ~ant_en[g] | (count != {CNT_W{1'b0}});
      assign head[g*PAIR_W+:PAIR_W] = mem[rd_ptr];
      assign pop                    = release_grp & ant_en[g];

      always @(posedge clk) begin
        if (fifo_push[g]) mem[wr_ptr] <= {adc_q[g*SAMPLE_W+:SAMPLE_W], adc_i[g*SAMPLE_W+:SAMPLE_W]};
      end

      // search start discards the contents but keeps a sample of that cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr <= {PTR_W{1'b0}};
          rd_ptr <= {PTR_W{1'b0}};
          count  <= {CNT_W{1'b0}};
        end else begin
          if (fifo_push[g]) wr_ptr <= wr_ptr + 1'b1;
          if (en_load) begin
            rd_ptr <= wr_ptr;
            count  <= {{(CNT_W - 1) {1'b0}}, fifo_push[g]};
          end else begin
            if (pop) rd_ptr <= rd_ptr + 1'b1;
            count <= count + {{(CNT_W - 1) {1'b0}}, fifo_push[g]} - {{(CNT_W - 1) {1'b0}}, pop};
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ovf_q <= {NUM_ANT{1'b0}};
    else ovf_q <= ovf_now;
  end

  assign release_grp = (slot == 2'd3) & ~en_load & (|ant_en) & (&fifo_ready);
  assign ovf         = ovf_q;

endmodule
