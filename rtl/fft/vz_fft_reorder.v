// =============================================================================
// vz_fft_reorder.v : natural-order reorder and block floating point
// =============================================================================

`include "vz_ports.vh"

module vz_fft_reorder #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12,
  parameter DATA_W    = 18
) (
  input  wire                       clk,
  input  wire                       rst_n,

  // pipeline output in bit-reversed order
  input  wire                       in_tok,
  input  wire [1:0]                 in_slot,
  input  wire                       in_valid,
  input  wire                       in_sos,
  input  wire [2:0]                 in_ncode,
  input  wire                       in_sat,
  input  wire [DATA_W-1:0]          in_re,
  input  wire [DATA_W-1:0]          in_im,

  // descriptor FIFO head
  input  wire [`VZ_DESC_W-1:0]      desc_head,
  output wire                       desc_pop,

  // items in natural order, before normalization
  output reg                        out_valid,
  output reg                        out_sos,
  output reg                        out_eos,
  output reg  [1:0]                 out_ant,
  output reg  [`VZ_SC_W-1:0]        out_sc,
  output reg  [4:0]                 out_shift,
  output reg  [DATA_W-1:0]          out_re,
  output reg  [DATA_W-1:0]          out_im,
  output reg  [`VZ_DESC_W-1:0]      out_desc,
  output reg                        out_sat
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam NMAX      = 1 << LOG2_NMAX;
  localparam ADDR_W    = LOG2_NMAX + 1;
  localparam MAG_W     = DATA_W - 1;
  localparam BLEN_W    = 5;
  localparam ITEM_W    = 2 * DATA_W;
  localparam WORD_W    = NUM_ANT * ITEM_W;
  localparam RQ_W      = ADDR_W + NCODE_W + MAG_W + 1;
  localparam RQ_DEPTH  = (NMAX + 262) / 263 + 1;
  localparam RD_DELAY  = 2;
  localparam GRP_DELAY = 5;
  localparam OUT_DELAY = 6;
  localparam SHIFT_W   = 5;
  localparam IDX_W     = (NUM_ANT > 2) ? 2 : 1;
  localparam RQ_CNT_W  = $clog2(RQ_DEPTH) + 1;

  // ===========================================================================
  // Write side
  // ===========================================================================
  wire              grp_tok;
  reg  [ADDR_W-1:0] wr_count;
  reg  [ADDR_W-1:0] grp_addr;
  reg               grp_valid;
  reg               grp_eos;
  reg  [LOG2_NMAX-1:0] wpos_q;
  wire [LOG2_NMAX-1:0] wpos_now;
  reg  [LOG2_NMAX-1:0] last_pos;
  reg  [ITEM_W-1:0] wr_item [0:NUM_ANT-1];
  wire [WORD_W-1:0] wr_word;
  wire              wr_next;
  reg               wr_pend;
  reg               rq_push;

  assign grp_tok  = in_tok & (in_slot == 2'd0);
  assign wpos_now = in_sos ? {LOG2_NMAX{1'b0}} : wpos_q + 1'b1;

  // last position of the symbol by N code
  always @(*) begin
    case (in_ncode)
      NCODE_256: last_pos = 255;
      NCODE_512: last_pos = 511;
      NCODE_1K:  last_pos = 1023;
      NCODE_2K:  last_pos = 2047;
      default:   last_pos = NMAX[LOG2_NMAX-1:0] - 1'b1;
    endcase
  end

  // group address and position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count  <= {ADDR_W{1'b0}};
      grp_addr  <= {ADDR_W{1'b0}};
      grp_valid <= 1'b0;
      grp_eos   <= 1'b0;
      wpos_q    <= {LOG2_NMAX{1'b0}};
      wr_pend   <= 1'b0;
      rq_push   <= 1'b0;
    end else begin
      if (grp_tok) begin
        wr_count  <= wr_count + 1'b1;
        grp_addr  <= wr_count;
        grp_valid <= in_valid;
        grp_eos   <= in_valid & (wpos_now == last_pos);
        if (in_valid)
          wpos_q <= wpos_now;
      end
      wr_pend <= wr_next;
      rq_push <= in_tok & (in_slot == NUM_ANT[1:0] - 2'd1) & grp_valid & grp_eos;
    end
  end

  always @(posedge clk) begin
    if (in_tok)
      wr_item[in_slot[IDX_W-1:0]] <= {in_re, in_im};
  end

  genvar a;
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_word
      assign wr_word[a*ITEM_W +: ITEM_W] = wr_item[a];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Symbol peak and saturation
  // ---------------------------------------------------------------------------
  // The OR of one's-complement magnitudes has the bit length of the peak.
  wire [MAG_W-1:0]  mag_re;
  wire [MAG_W-1:0]  mag_im;
  wire [MAG_W-1:0]  mag_item;
  wire              item_first;
  reg  [MAG_W-1:0]  sym_or;
  reg               sym_sat;
  reg  [ADDR_W-1:0] sym_first;
  reg  [NCODE_W-1:0] sym_ncode;
  reg               sym_open;

  assign mag_re     = in_re[DATA_W-1] ? ~in_re[MAG_W-1:0] : in_re[MAG_W-1:0];
  assign mag_im     = in_im[DATA_W-1] ? ~in_im[MAG_W-1:0] : in_im[MAG_W-1:0];
  assign mag_item   = mag_re | mag_im;
  assign item_first = in_tok & in_valid & in_sos & (in_slot == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_or    <= {MAG_W{1'b0}};
      sym_sat   <= 1'b0;
      sym_first <= {ADDR_W{1'b0}};
      sym_ncode <= NCODE_256;
      sym_open  <= 1'b0;
    end else begin
      // A symbol is queued only after its first item was seen, so a window
      // cut by a reset never reaches the read side.
      if (item_first)
        sym_open <= 1'b1;
      else if (rq_push)
        sym_open <= 1'b0;
      if (item_first) begin
        sym_or    <= mag_item;
        sym_sat   <= in_sat;
        sym_first <= wr_count;
        sym_ncode <= in_ncode;
      end else if (in_tok & in_valid) begin
        sym_or    <= sym_or | mag_item;
        sym_sat   <= sym_sat | in_sat;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read queue, one entry per symbol written
  // ---------------------------------------------------------------------------
  wire [RQ_W-1:0]   rq_wr_data;
  wire              rq_wr_en;
  wire [RQ_W-1:0]   rq_head;
  wire              rq_empty;
  wire              rq_pop;
  // Level and full flag are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire              rq_full;
  wire [RQ_CNT_W-1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] head_first;
  wire [NCODE_W-1:0] head_ncode;
  wire [MAG_W-1:0]  head_or;
  wire              head_sat;

  assign rq_wr_data = {sym_first, sym_ncode, sym_or, sym_sat};
  assign rq_wr_en   = rq_push & sym_open;

  vz_fifo #(
    .DEPTH   (RQ_DEPTH),
    .WIDTH   (RQ_W)
  ) u_rq (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (rq_wr_en),
    .wr_data (rq_wr_data),
    .full    (rq_full),
    .rd_en   (rq_pop),
    .rd_data (rq_head),
    .empty   (rq_empty),
    .count   (rq_count)
  );

  assign head_first = rq_head[RQ_W-1 -: ADDR_W];
  assign head_ncode = rq_head[RQ_W-ADDR_W-1 -: NCODE_W];
  assign head_or    = rq_head[MAG_W:1];
  assign head_sat   = rq_head[0];

  // ===========================================================================
  // Read side
  // ===========================================================================
  // Reads follow the pushes two cycles late, so the entry of a symbol that
  // ended on the previous push is in the queue when its read is due.
  reg  [GRP_DELAY-1:0] gtok_d;
  wire                 rtok;
  reg  [ADDR_W-1:0]    rd_count;
  reg                  rd_act;
  reg  [LOG2_NMAX-1:0] rd_j;
  reg  [NCODE_W-1:0]   rd_ncode;
  reg  [ADDR_W-1:0]    rd_first;
  wire                 start;
  wire                 req_now;
  wire [LOG2_NMAX-1:0] j_now;
  wire [NCODE_W-1:0]   ncode_now;
  reg  [LOG2_NMAX-1:0] last_j;
  wire                 last_now;

  assign rtok  = gtok_d[RD_DELAY-1];
  assign start = rtok & ~rq_empty &
                 (head_first == {~rd_count[ADDR_W-1], rd_count[ADDR_W-2:0]});
  assign req_now   = start | (rtok & rd_act);
  assign j_now     = start ? {LOG2_NMAX{1'b0}} : rd_j;
  assign ncode_now = start ? head_ncode : rd_ncode;
  assign last_now  = req_now & (j_now == last_j);
  assign rq_pop    = start;
  assign desc_pop  = start;

  always @(*) begin
    case (ncode_now)
      NCODE_256: last_j = 255;
      NCODE_512: last_j = 511;
      NCODE_1K:  last_j = 1023;
      NCODE_2K:  last_j = 2047;
      default:   last_j = NMAX[LOG2_NMAX-1:0] - 1'b1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gtok_d   <= {GRP_DELAY{1'b0}};
      rd_count <= {ADDR_W{1'b0}};
      rd_act   <= 1'b0;
      rd_j     <= {LOG2_NMAX{1'b0}};
      rd_ncode <= NCODE_256;
      rd_first <= {ADDR_W{1'b0}};
    end else begin
      gtok_d <= {gtok_d[GRP_DELAY-2:0], grp_tok};
      if (rtok)
        rd_count <= rd_count + 1'b1;
      if (req_now) begin
        rd_act <= ~last_now;
        rd_j   <= j_now + 1'b1;
      end
      if (start) begin
        rd_ncode <= head_ncode;
        rd_first <= head_first;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // r1: request
  // ---------------------------------------------------------------------------
  reg                  req_r1;
  reg                  sos_r1;
  reg                  eos_r1;
  reg  [LOG2_NMAX-1:0] j_r1;
  reg  [NCODE_W-1:0]   ncode_r1;
  reg  [ADDR_W-1:0]    first_r1;
  reg  [MAG_W-1:0]     or_r1;
  reg                  sat_r1;
  reg  [DESC_W-1:0]    desc_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_r1 <= 1'b0;
      sos_r1 <= 1'b0;
      eos_r1 <= 1'b0;
    end else begin
      req_r1 <= req_now;
      sos_r1 <= start;
      eos_r1 <= last_now;
    end
  end

  always @(posedge clk) begin
    j_r1     <= j_now;
    ncode_r1 <= ncode_now;
    first_r1 <= start ? head_first : rd_first;
    if (start) begin
      or_r1   <= head_or;
      sat_r1  <= head_sat;
      desc_r1 <= desc_head;
    end
  end

  // ---------------------------------------------------------------------------
  // r2: bit-reversed offset, subcarrier and exponent
  // ---------------------------------------------------------------------------
  // Output j carries bin j + N/2 modulo N, written at bitrev(j) XOR 1.
  wire [LOG2_NMAX-1:0] rev_full;
  reg  [LOG2_NMAX-1:0] rev_n;
  reg  [LOG2_NMAX-1:0] half_n;
  reg  [BLEN_W-1:0]    blen;
  wire [BLEN_W-1:0]    blen_r1;
  reg  [BLEN_W-1:0]    sym_blen;

  genvar b;
  generate
    for (b = 0; b < LOG2_NMAX; b = b + 1) begin : g_rev
      assign rev_full[b] = j_r1[LOG2_NMAX-1-b];
    end
  endgenerate

  always @(*) begin
    case (ncode_r1)
      NCODE_256: begin
        rev_n  = rev_full >> (LOG2_NMAX - 8);
        half_n = 128;
      end
      NCODE_512: begin
        rev_n  = rev_full >> (LOG2_NMAX - 9);
        half_n = 256;
      end
      NCODE_1K: begin
        rev_n  = rev_full >> (LOG2_NMAX - 10);
        half_n = 512;
      end
      NCODE_2K: begin
        rev_n  = rev_full >> (LOG2_NMAX - 11);
        half_n = 1024;
      end
      default: begin
        rev_n  = rev_full;
        half_n = NMAX[LOG2_NMAX:1];
      end
    endcase
  end

  // bit length of the symbol peak
  integer i;
  always @(*) begin
    blen = {BLEN_W{1'b0}};
    for (i = 0; i < MAG_W; i = i + 1)
      if (or_r1[i])
        blen = i[BLEN_W-1:0] + 1'b1;
  end

  assign blen_r1 = sos_r1 ? blen : sym_blen;

  reg                  req_r2;
  reg                  sos_r2;
  reg                  eos_r2;
  reg  [ADDR_W-1:0]    off_r2;
  reg  [ADDR_W-1:0]    first_r2;
  reg  [SC_W-1:0]      sc_r2;
  reg  [SHIFT_W-1:0]   shift_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_r2   <= 1'b0;
      sos_r2   <= 1'b0;
      eos_r2   <= 1'b0;
      sym_blen <= {BLEN_W{1'b0}};
    end else begin
      req_r2 <= req_r1;
      sos_r2 <= sos_r1;
      eos_r2 <= eos_r1;
      if (sos_r1)
        sym_blen <= blen;
    end
  end

  always @(posedge clk) begin
    off_r2   <= {1'b0, rev_n ^ {{(LOG2_NMAX-1){1'b0}}, 1'b1}};
    first_r2 <= first_r1;
    sc_r2    <= {{(SC_W-LOG2_NMAX){1'b0}}, j_r1} - {{(SC_W-LOG2_NMAX){1'b0}}, half_n};
    shift_r2 <= MAG_W[SHIFT_W-1:0] - blen_r1;
  end

  // symbol descriptor with exponent and saturation flag
  // The N code is log2(N) - LOG2_NMIN, so bexp = log2(N) + b - MAG_W.
  localparam BEXP_BIAS = MAG_W - LOG2_NMIN;

  wire [DESC_BEXP_W-1:0] bexp_r1;

  assign bexp_r1 = {{(DESC_BEXP_W-NCODE_W){1'b0}}, ncode_r1} +
                   {{(DESC_BEXP_W-BLEN_W){1'b0}}, blen} - BEXP_BIAS[DESC_BEXP_W-1:0];

  always @(posedge clk) begin
    if (sos_r1) begin
      out_desc <= desc_r1;
      out_desc[DESC_BEXP_LSB +: DESC_BEXP_W] <= bexp_r1;
      out_desc[DESC_FLAG_LSB + FLAG_FFT_SAT] <= desc_r1[DESC_FLAG_LSB + FLAG_FFT_SAT] | sat_r1;
      out_sat  <= sat_r1;
    end
  end

  // ---------------------------------------------------------------------------
  // r3: read address
  // ---------------------------------------------------------------------------
  reg                req_r3;
  reg                sos_r3;
  reg                eos_r3;
  reg  [ADDR_W-1:0]  addr_r3;
  reg  [SC_W-1:0]    sc_r3;
  reg  [SHIFT_W-1:0] shift_r3;

  // The write of a group and a read never fall on one cycle, so one address
  // register serves both and drives the macro pins straight from a flop.
  assign wr_next = in_tok & (in_slot == NUM_ANT[1:0] - 2'd1) & grp_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_r3 <= 1'b0;
      sos_r3 <= 1'b0;
      eos_r3 <= 1'b0;
    end else begin
      req_r3 <= req_r2;
      sos_r3 <= sos_r2;
      eos_r3 <= eos_r2;
    end
  end

  always @(posedge clk) begin
    addr_r3  <= wr_next ? grp_addr : first_r2 + off_r2;
    sc_r3    <= sc_r2;
    shift_r3 <= shift_r2;
  end

  // ---------------------------------------------------------------------------
  // Reorder RAM
  // ---------------------------------------------------------------------------
  // Writes land on the cycle after the last item of a group and reads five
  // cycles after its first, so the one port is never asked twice.
  wire [WORD_W-1:0] rd_word;

  vz_ram_sp #(
    .DEPTH   (2 * NMAX),
    .WIDTH   (WORD_W)
  ) u_ram (
    .clk     (clk),
    .rst_n   (rst_n),
    .en      (wr_pend | req_r3),
    .wr_en   (wr_pend),
    .addr    (addr_r3),
    .wr_data (wr_word),
    .rd_data (rd_word)
  );

  // group held for its items
  reg                og_req;
  reg                og_sos;
  reg                og_eos;
  reg  [SC_W-1:0]    og_sc;
  reg  [SHIFT_W-1:0] og_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      og_req <= 1'b0;
      og_sos <= 1'b0;
      og_eos <= 1'b0;
    end else if (gtok_d[GRP_DELAY-1]) begin
      og_req <= req_r3;
      og_sos <= sos_r3;
      og_eos <= eos_r3;
    end
  end

  always @(posedge clk) begin
    if (req_r3) begin
      og_sc    <= sc_r3;
      og_shift <= shift_r3;
    end
  end

  // ===========================================================================
  // Items out
  // ===========================================================================
  reg  [OUT_DELAY-1:0] itok_d;
  reg  [1:0]           islot_d [0:OUT_DELAY-1];
  wire                 item_now;
  wire [1:0]           item_slot;
  wire [ITEM_W-1:0]    item_word;

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itok_d <= {OUT_DELAY{1'b0}};
      for (k = 0; k < OUT_DELAY; k = k + 1)
        islot_d[k] <= 2'd0;
    end else begin
      itok_d     <= {itok_d[OUT_DELAY-2:0], in_tok};
      islot_d[0] <= in_slot;
      for (k = 1; k < OUT_DELAY; k = k + 1)
        islot_d[k] <= islot_d[k-1];
    end
  end

  assign item_slot = islot_d[OUT_DELAY-1];
  assign item_now  = itok_d[OUT_DELAY-1] & og_req;
  assign item_word = rd_word[item_slot[IDX_W-1:0]*ITEM_W +: ITEM_W];

  // ---------------------------------------------------------------------------
  // o1: item select
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sos   <= 1'b0;
      out_eos   <= 1'b0;
    end else begin
      out_valid <= item_now;
      out_sos   <= item_now & og_sos & (item_slot == 2'd0);
      out_eos   <= item_now & og_eos & (item_slot == NUM_ANT[1:0] - 2'd1);
    end
  end

  always @(posedge clk) begin
    out_ant   <= item_slot;
    out_sc    <= og_sc;
    out_shift <= og_shift;
    out_re    <= item_word[ITEM_W-1 -: DATA_W];
    out_im    <= item_word[DATA_W-1:0];
  end

endmodule
