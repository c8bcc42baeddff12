// =============================================================================
// vz_obuf.v : symbol-granular soft-bit buffer and AXI4-Stream port
// =============================================================================

`include "vz_ports.vh"

module vz_obuf #(
  parameter LOG2_NMAX = 12,
  // Buffer size in words where nonzero, for proofs of the buffer logic
  parameter BUF_WORDS = 0
) (
  input  wire                      clk,
  input  wire                      rst_n,

  input  wire                      reg_srst_req,
  // The mode of each beat travels in TDATA bit 63 from the demapper, which
  // takes it at its own SOS, so this copy of the register is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                      reg_out_mode,
  /* verilator lint_on UNUSEDSIGNAL */

  input  wire                      dm_valid,
  input  wire                      dm_sos,
  input  wire                      dm_eos,
  input  wire [`VZ_SC_W-1:0]       dm_sc,
  input  wire [`VZ_SB_DATA_W-1:0]  dm_data,
  input  wire [`VZ_CSI_W-1:0]      dm_csi,
  // Only seq, symbol index, tag, N and D are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [`VZ_DESC_W-1:0]     dm_desc,
  /* verilator lint_on UNUSEDSIGNAL */

  output reg                       sb_tvalid,
  input  wire                      sb_tready,
  output reg  [`VZ_SB_DATA_W-1:0]  sb_tdata,
  output reg  [`VZ_SB_USER_W-1:0]  sb_tuser,
  output reg                       sb_tlast,

  output reg                       ob_drop,
  output reg                       ob_sym_out,
  output wire                      ob_quiet
);

`include "vz_defs.vh"
`include "vz_desc.vh"
`include "vz_stream.vh"

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Largest symbol of the build, in beats
  localparam SYM_MAX   = (LOG2_NMAX >= 12) ? 3190 :
                         (LOG2_NMAX == 11) ? 1596 :
                         (LOG2_NMAX == 10) ? 798  :
                         (LOG2_NMAX == 9)  ? 400  : 200;
  // Largest symbol plus 512 beats, in two-beat words, with a few words for the
  // padding of odd-length symbols inside the slack
  localparam WORDS     = (BUF_WORDS != 0) ? BUF_WORDS : (SYM_MAX + 1) / 2 + 256 + 8;
  localparam WADDR_W   = $clog2(WORDS);
  localparam WCOUNT_W  = $clog2(WORDS + 1);
  localparam SYM_MIN   = 173;
  localparam HDR_DEPTH = (2 * WORDS) / SYM_MIN + 2;
  localparam HDR_AW    = $clog2(HDR_DEPTH);

  localparam BEAT_W    = SB_DATA_W + SC_W + CSI_W + 2;
  localparam WORD_W    = 2 * BEAT_W;
  localparam HDR_W     = SEQ_W + TAG_W + 1;
  localparam Q_DEPTH   = 4;

  // beat fields
  localparam BT_DATA   = 0;
  localparam BT_SC     = SB_DATA_W;
  localparam BT_CSI    = BT_SC + SC_W;
  localparam BT_FIRST  = BT_CSI + CSI_W;
  localparam BT_LAST   = BT_FIRST + 1;

  // close-out states
  localparam [1:0] ST_RUN   = 2'd0;
  localparam [1:0] ST_DRAIN = 2'd1;
  localparam [1:0] ST_CLOSE = 2'd2;
  localparam [1:0] ST_QUIET = 2'd3;

  reg  [1:0] state;

  assign ob_quiet = (state == ST_QUIET);

  // ===========================================================================
  // Input stage A: capture and beat count
  // ===========================================================================
  wire [11:0]        sym_beats;
  reg                in_valid_a;
  reg                in_sos_a;
  reg                in_eos_a;
  reg [BEAT_W-1:0]   in_beat_a;
  reg [11:0]         need_beats_a;
  reg [SEQ_W-1:0]    in_seq_a;
  reg [TAG_W-1:0]    in_tag_a;

  vz_obuf_beats u_beats (
    .ncode (dm_desc[DESC_N_LSB +: NCODE_W]),
    .dcode (dm_desc[DESC_D_LSB +: DCODE_W]),
    .sym   (dm_desc[DESC_SYM_LSB +: SYMIDX_W]),
    .beats (sym_beats)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_a   <= 1'b0;
      in_sos_a     <= 1'b0;
      in_eos_a     <= 1'b0;
      need_beats_a <= 12'd0;
      in_seq_a     <= {SEQ_W{1'b0}};
      in_tag_a     <= {TAG_W{1'b0}};
    end else begin
      in_valid_a <= dm_valid;
      in_sos_a   <= dm_valid & dm_sos;
      in_eos_a   <= dm_valid & dm_eos;
      if (dm_valid & dm_sos) begin
        need_beats_a <= sym_beats;
        in_seq_a     <= dm_desc[DESC_SEQ_LSB +: SEQ_W];
        in_tag_a     <= dm_desc[DESC_TAG_LSB +: TAG_W];
      end
    end
  end

  always @(posedge clk) begin
    in_beat_a <= {dm_eos, dm_sos, dm_csi, dm_sc, dm_data};
  end

  // ===========================================================================
  // Input stage B: admission and word assembly
  // ===========================================================================
  reg  [WCOUNT_W-1:0] used_words;
  reg  [WADDR_W-1:0]  wr_ptr;
  reg  [WADDR_W-1:0]  rd_ptr;
  reg                 keep;
  reg                 drop_pend;
  reg  [11:0]         beat_cnt;
  reg  [11:0]         beat_limit;
  reg                 half_full;
  reg  [BEAT_W-1:0]   half_beat;

  wire [11:0]         need_words;
  wire                hdr_full;
  wire                fits;
  wire                admit;
  wire                refuse;
  wire                take;
  wire                wr_en;
  wire [WORD_W-1:0]   wr_word;
  wire                rd_en;

  assign need_words = (need_beats_a + 12'd1) >> 1;
  assign fits       = ({{(12-WCOUNT_W){1'b0}}, used_words} + need_words
                       <= WORDS[11:0]) & ~hdr_full;
  assign admit      = in_sos_a & fits;
  assign refuse     = in_sos_a & ~fits;

  // beats of an admitted symbol within its reserved count
  assign take       = in_valid_a & (in_sos_a ? fits : keep)
                    & (in_sos_a | (beat_cnt < beat_limit));

  assign wr_en      = take & (half_full | in_eos_a);
  assign wr_word    = half_full ? {in_beat_a, half_beat}
                                : {{BEAT_W{1'b0}}, in_beat_a};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep       <= 1'b0;
      drop_pend  <= 1'b0;
      beat_cnt   <= 12'd0;
      beat_limit <= 12'd0;
      half_full  <= 1'b0;
      ob_drop    <= 1'b0;
    end else begin
      ob_drop <= refuse;
      if (in_sos_a) begin
        keep       <= fits;
        beat_limit <= need_beats_a;
      end
      if (in_sos_a)
        drop_pend <= ~fits;
      if (take) begin
        beat_cnt  <= in_sos_a ? 12'd1 : beat_cnt + 12'd1;
        half_full <= ~half_full & ~in_eos_a;
      end else if (in_sos_a) begin
        half_full <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take & ~half_full)
      half_beat <= in_beat_a;
  end

  // ===========================================================================
  // Symbol headers
  // ===========================================================================
  wire [HDR_W-1:0]  hdr_head;
  // Empty flag and count kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire              hdr_empty;
  wire [HDR_AW:0]   hdr_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              hdr_pop;

  vz_fifo #(
    .DEPTH   (HDR_DEPTH),
    .WIDTH   (HDR_W)
  ) u_hdr (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (admit),
    .wr_data ({drop_pend, in_tag_a, in_seq_a}),
    .full    (hdr_full),
    .rd_en   (hdr_pop),
    .rd_data (hdr_head),
    .empty   (hdr_empty),
    .count   (hdr_count)
  );

  // ===========================================================================
  // Buffer RAM, one access per cycle, writes first
  // ===========================================================================
  wire [WORD_W-1:0] rd_word;

  vz_ram_sp #(
    .DEPTH   (WORDS),
    .WIDTH   (WORD_W)
  ) u_ram (
    .clk     (clk),
    .rst_n   (rst_n),
    .en      (wr_en | rd_en),
    .wr_en   (wr_en),
    .addr    (wr_en ? wr_ptr : rd_ptr),
    .wr_data (wr_word),
    .rd_data (rd_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= {WADDR_W{1'b0}};
      rd_ptr     <= {WADDR_W{1'b0}};
      used_words <= {WCOUNT_W{1'b0}};
    end else begin
      if (wr_en)
        wr_ptr <= (wr_ptr == WORDS[WADDR_W-1:0] - 1'b1) ? {WADDR_W{1'b0}} : wr_ptr + 1'b1;
      if (rd_en)
        rd_ptr <= (rd_ptr == WORDS[WADDR_W-1:0] - 1'b1) ? {WADDR_W{1'b0}} : rd_ptr + 1'b1;
      used_words <= used_words + {{(WCOUNT_W-1){1'b0}}, wr_en} - {{(WCOUNT_W-1){1'b0}}, rd_en};
    end
  end

  // ===========================================================================
  // Beat queue between the RAM and the port
  // ===========================================================================
  reg  [BEAT_W-1:0] queue [0:Q_DEPTH-1];
  reg  [1:0]        q_wr;
  reg  [1:0]        q_rd;
  reg  [2:0]        q_count;
  reg               rd_flight;
  wire              q_pop;
  wire [1:0]        q_push;
  wire [BEAT_W-1:0] rd_low;
  wire [BEAT_W-1:0] rd_high;
  wire [BEAT_W-1:0] q_head;

  assign rd_low  = rd_word[BEAT_W-1:0];
  assign rd_high = rd_word[WORD_W-1:BEAT_W];
  assign q_head  = queue[q_rd];

  // A word gives two beats unless its low beat ends the symbol
  assign q_push  = ~rd_flight ? 2'd0 : (rd_low[BT_LAST] ? 2'd1 : 2'd2);
  assign rd_en   = ~wr_en & (used_words != {WCOUNT_W{1'b0}})
                 & (({1'b0, q_count} + (rd_flight ? 4'd2 : 4'd0)) <= Q_DEPTH - 2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wr      <= 2'd0;
      q_rd      <= 2'd0;
      q_count   <= 3'd0;
      rd_flight <= 1'b0;
    end else begin
      rd_flight <= rd_en;
      q_wr      <= q_wr + q_push;
      q_rd      <= q_rd + {1'b0, q_pop};
      q_count   <= q_count + {1'b0, q_push} - {2'b00, q_pop};
    end
  end

  always @(posedge clk) begin
    if (q_push != 2'd0)
      queue[q_wr] <= rd_low;
    if (q_push == 2'd2)
      queue[q_wr + 2'd1] <= rd_high;
  end

  // ===========================================================================
  // Output register and soft-reset close-out
  // ===========================================================================
  wire              out_free;
  wire              xfer;
  wire              load;
  wire              close;
  wire              skip_pop;
  reg               pkt_open;
  reg               skip;
  reg               drop_carry;
  reg [SEQ_W-1:0]   last_seq;
  reg [TAG_W-1:0]   last_tag;

  assign xfer     = sb_tvalid & sb_tready;
  assign out_free = ~sb_tvalid | sb_tready;
  assign load     = out_free & (q_count != 3'd0) & (state == ST_RUN) & ~reg_srst_req & ~skip;
  assign close    = (state == ST_DRAIN) & ~sb_tvalid & pkt_open;
  assign skip_pop = skip & (q_count != 3'd0);
  assign q_pop    = load | skip_pop;
  assign hdr_pop  = q_pop & q_head[BT_LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_RUN;
      sb_tvalid  <= 1'b0;
      sb_tlast   <= 1'b0;
      pkt_open   <= 1'b0;
      skip       <= 1'b0;
      drop_carry <= 1'b0;
      ob_sym_out <= 1'b0;
    end else begin
      ob_sym_out <= xfer & sb_tlast & ~sb_tuser[SBU_ABORT_BIT];
      if (xfer)
        pkt_open <= ~sb_tlast;

      // A request withdrawn during the close-out still completes it
      case (state)
        ST_RUN: begin
          if (reg_srst_req)
            state <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (~sb_tvalid)
            state <= pkt_open ? ST_CLOSE : (reg_srst_req ? ST_QUIET : ST_RUN);
        end
        ST_CLOSE: begin
          if (xfer)
            state <= reg_srst_req ? ST_QUIET : ST_RUN;
        end
        default: begin
          if (~reg_srst_req)
            state <= ST_RUN;
        end
      endcase

      // The rest of the cut symbol is popped from the queue without being
      // presented, up to its last beat. A drop flag that the cut symbol
      // carried moves on to the next symbol delivered.
      if (close)
        skip <= 1'b1;
      else if (skip_pop & q_head[BT_LAST])
        skip <= 1'b0;

      if (close | (load & q_head[BT_LAST]))
        drop_carry <= close & (drop_carry | hdr_head[HDR_W-1]);

      if (load | close) begin
        sb_tvalid <= 1'b1;
        sb_tlast  <= close | q_head[BT_LAST];
      end else if (xfer) begin
        sb_tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load | close) begin
      sb_tdata                         <= close ? {SB_DATA_W{1'b0}} : q_head[BT_DATA +: SB_DATA_W];
      sb_tuser                         <= {SB_USER_W{1'b0}};
      sb_tuser[SBU_SEQ_LSB +: SEQ_W]   <= close ? last_seq : hdr_head[0 +: SEQ_W];
      sb_tuser[SBU_TAG_LSB +: TAG_W]   <= close ? last_tag : hdr_head[SEQ_W +: TAG_W];
      sb_tuser[SBU_SC_LSB +: SC_W]     <= close ? {SC_W{1'b0}} : q_head[BT_SC +: SC_W];
      sb_tuser[SBU_CSI_LSB +: CSI_W]   <= close ? {CSI_W{1'b0}} : q_head[BT_CSI +: CSI_W];
      sb_tuser[SBU_DROP_BIT]           <= ~close & (hdr_head[HDR_W-1] | drop_carry);
      sb_tuser[SBU_SYMMODE_BIT]        <= ~close & q_head[BT_DATA + SBD_MODE_BIT];
      sb_tuser[SBU_FIRST_BIT]          <= ~close & q_head[BT_FIRST];
      sb_tuser[SBU_ABORT_BIT]          <= close;
    end
    if (load) begin
      last_seq <= hdr_head[0 +: SEQ_W];
      last_tag <= hdr_head[SEQ_W +: TAG_W];
    end
  end

endmodule
