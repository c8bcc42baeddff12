// =============================================================================
// vz_fft_delay_sp.v : FFT stage delay line in a one-port RAM
// =============================================================================

`include "vz_ports.vh"

module vz_fft_delay_sp #(
  parameter NUM_ANT    = 4,
  parameter LOG2_DELAY = 5,
  parameter DATA_W     = 18
) (
  input  wire              clk,
  input  wire              rst_n,

  // read, one item per token, data on the next cycle
  input  wire              rd_tok,
  input  wire [1:0]        rd_slot,
  output wire              rd_valid,
  output wire              rd_sos,
  output wire [2:0]        rd_ncode,
  output wire              rd_sat,
  output wire [DATA_W-1:0] rd_re,
  output wire [DATA_W-1:0] rd_im,

  // write-back, in token order
  input  wire              wr_en,
  input  wire [1:0]        wr_slot,
  input  wire              wr_valid,
  input  wire              wr_sos,
  input  wire [2:0]        wr_ncode,
  input  wire              wr_sat,
  input  wire [DATA_W-1:0] wr_re,
  input  wire [DATA_W-1:0] wr_im
);

  localparam DEPTH      = 1 << LOG2_DELAY;
  localparam ADDR_W     = LOG2_DELAY;
  localparam IDX_W      = (NUM_ANT > 2) ? 2 : 1;

  // item fields, one item per antenna
  localparam ITEM_IM    = 0;
  localparam ITEM_RE    = ITEM_IM + DATA_W;
  localparam ITEM_SAT   = ITEM_RE + DATA_W;
  localparam ITEM_W     = ITEM_SAT + 1;

  // group fields above the items
  localparam META_NCODE = 0;
  localparam META_SOS   = META_NCODE + 3;
  localparam META_VALID = META_SOS + 1;
  localparam META_W     = META_VALID + 1;

  localparam WORD_W     = META_W + NUM_ANT * ITEM_W;

  reg  [ADDR_W-1:0] rd_ptr;
  reg  [ADDR_W-1:0] wr_ptr;
  reg               filled;
  reg               live_q;
  reg  [1:0]        slot_q;
  reg               wr_pend;
  reg  [ITEM_W-1:0] wr_item [0:NUM_ANT-1];
  reg  [META_W-1:0] wr_meta;
  wire [WORD_W-1:0] wr_word;
  wire [WORD_W-1:0] rd_word;
  wire              rd_group;
  wire [ITEM_W-1:0] rd_item;
  wire [META_W-1:0] rd_meta;

  // One read per group at its first item and one write per group three
  // cycles after its last write-back item. Groups are at least four cycles
  // apart and start on one phase, so the two never meet on the port.
  assign rd_group = rd_tok & (rd_slot == 2'd0);

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr  <= {ADDR_W{1'b0}};
      wr_ptr  <= {ADDR_W{1'b0}};
      filled  <= 1'b0;
      live_q  <= 1'b0;
      slot_q  <= 2'd0;
      wr_pend <= 1'b0;
    end else begin
      if (rd_tok)
        slot_q <= rd_slot;
      if (rd_group) begin
        rd_ptr <= rd_ptr + 1'b1;
        live_q <= filled;
        if (rd_ptr == DEPTH[ADDR_W-1:0] - 1'b1)
          filled <= 1'b1;
      end
      wr_pend <= wr_en & (wr_slot == NUM_ANT[1:0] - 2'd1);
      if (wr_pend)
        wr_ptr <= wr_ptr + 1'b1;
    end
  end

  // write-back assembly
  always @(posedge clk) begin
    if (wr_en) begin
      wr_item[wr_slot[IDX_W-1:0]] <= {wr_sat, wr_re, wr_im};
      if (wr_slot == 2'd0)
        wr_meta <= {wr_valid, wr_sos, wr_ncode};
    end
  end

  genvar a;
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_word
      assign wr_word[a*ITEM_W +: ITEM_W] = wr_item[a];
    end
  endgenerate
  assign wr_word[WORD_W-1 -: META_W] = wr_meta;

  // storage
  vz_ram_sp #(
    .DEPTH   (DEPTH),
    .WIDTH   (WORD_W)
  ) u_ram (
    .clk     (clk),
    .rst_n   (rst_n),
    .en      (rd_group | wr_pend),
    .wr_en   (wr_pend),
    .addr    (wr_pend ? wr_ptr : rd_ptr),
    .wr_data (wr_word),
    .rd_data (rd_word)
  );

  // read fields
  assign rd_item  = rd_word[slot_q[IDX_W-1:0]*ITEM_W +: ITEM_W];
  assign rd_meta  = rd_word[WORD_W-1 -: META_W];
  assign rd_valid = live_q & rd_meta[META_VALID];
  assign rd_sos   = live_q & rd_meta[META_SOS] & (slot_q == 2'd0);
  assign rd_ncode = rd_meta[META_NCODE +: 3];
  assign rd_sat   = rd_item[ITEM_SAT];
  assign rd_re    = rd_item[ITEM_RE +: DATA_W];
  assign rd_im    = rd_item[ITEM_IM +: DATA_W];

endmodule
