// =============================================================================
// vz_obuf_formal_sva.sv : symbol order and integrity checks on the output buffer
// =============================================================================

// The checker keeps its own copy of every admitted symbol and beat, so each
// delivered beat is compared with the one that entered. A close-out beat
// retires the symbol it cuts, and checking goes on through a withdrawn
// request.
module vz_obuf_formal_sva #(
  parameter LOG2_NMAX = 12
) (
  input wire         clk,
  input wire         rst_n,
  input wire         dm_valid,
  input wire         dm_sos,
  input wire         dm_eos,
  input wire [12:0]  dm_sc,
  input wire [63:0]  dm_data,
  input wire [7:0]   dm_csi,
  // Only seq, symbol index, tag, N and D are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [91:0]  dm_desc,
  /* verilator lint_on UNUSEDSIGNAL */
  input wire         sb_tvalid,
  input wire         sb_tready,
  input wire [63:0]  sb_tdata,
  input wire [47:0]  sb_tuser,
  input wire         sb_tlast,
  input wire         ob_drop,
  input wire         ob_sym_out,
  input wire         hdr_push,
  input wire         hdr_pop,
  input wire         skip,
  input wire         hdr_full,
  input wire [20:0]  hdr_in,
  input wire [20:0]  hdr_head
);

  `include "vz_defs.vh"
  `include "vz_desc.vh"
  `include "vz_stream.vh"

  localparam CNT_W  = 12;
  localparam SYM_A  = 5;
  localparam SYMS   = 1 << SYM_A;
  localparam BEAT_A = 13;
  localparam BEATS  = 1 << BEAT_A;
  localparam BEAT_W = SB_DATA_W + SC_W + CSI_W;

  // header word: seq from bit 0, tag from bit 16, drop flag in bit 20
  localparam HDR_TAG_LSB  = 16;
  localparam HDR_DROP_BIT = 20;

  // ---------------------------------------------------------------------------
  // Exact beat count
  // ---------------------------------------------------------------------------
  // Illegal codes reserve the largest count.
  function automatic [CNT_W-1:0] beat_count(input [NCODE_W-1:0] ncode,
                                            input [DCODE_W-1:0] dcode,
                                            input [SYMIDX_W-1:0] symidx);
    reg [SYMIDX_W-1:0] phase;
    reg [CNT_W-1:0]    row [0:8];
    begin
      if (dcode > DCODE_24 || symidx == 8'd0)
        ncode = NCODE_4K;
      if (dcode > DCODE_24)
        dcode = DCODE_24;
      if (symidx == 8'd0)
        symidx = 8'd1;
      phase = (symidx - 8'd1) % 8'd3;
      case (ncode)
        NCODE_256: begin
          row[0] = 174;  row[1] = 173;  row[2] = 173;
          row[3] = 192;  row[4] = 190;  row[5] = 190;
          row[6] = 200;  row[7] = 199;  row[8] = 199;
        end
        NCODE_512: begin
          row[0] = 348;  row[1] = 346;  row[2] = 346;
          row[3] = 382;  row[4] = 381;  row[5] = 381;
          row[6] = 400;  row[7] = 398;  row[8] = 398;
        end
        NCODE_1K: begin
          row[0] = 694;  row[1] = 693;  row[2] = 693;
          row[3] = 764;  row[4] = 762;  row[5] = 762;
          row[6] = 798;  row[7] = 797;  row[8] = 797;
        end
        NCODE_2K: begin
          row[0] = 1388; row[1] = 1386; row[2] = 1386;
          row[3] = 1526; row[4] = 1525; row[5] = 1525;
          row[6] = 1596; row[7] = 1594; row[8] = 1594;
        end
        NCODE_4K: begin
          row[0] = 2774; row[1] = 2773; row[2] = 2773;
          row[3] = 3052; row[4] = 3050; row[5] = 3050;
          row[6] = 3190; row[7] = 3189; row[8] = 3189;
        end
        default: begin
          row[0] = 3190; row[1] = 3190; row[2] = 3190;
          row[3] = 3190; row[4] = 3190; row[5] = 3190;
          row[6] = 3190; row[7] = 3190; row[8] = 3190;
        end
      endcase
      beat_count = row[dcode * 3 + phase];
    end
  endfunction

  wire [NCODE_W-1:0]  in_ncode  = dm_desc[DESC_N_LSB +: NCODE_W];
  wire [DCODE_W-1:0]  in_dcode  = dm_desc[DESC_D_LSB +: DCODE_W];
  wire [SYMIDX_W-1:0] in_symidx = dm_desc[DESC_SYM_LSB +: SYMIDX_W];
  wire                in_legal  = {29'd0, in_ncode} <= LOG2_NMAX - LOG2_NMIN &&
                                  in_dcode <= DCODE_24 && in_symidx != 8'd0;

  wire off = !rst_n;

  // ---------------------------------------------------------------------------
  // Admitted symbols and beats
  // ---------------------------------------------------------------------------
  // A symbol enters the queue at its SOS and leaves it again if ob_drop names
  // it. Its drop flag is the fate of the symbol before it.
  reg [SEQ_W-1:0]  sym_seq   [0:SYMS-1];
  reg [TAG_W-1:0]  sym_tag   [0:SYMS-1];
  reg              sym_drop  [0:SYMS-1];
  reg              sym_sized [0:SYMS-1];
  reg [CNT_W-1:0]  sym_count [0:SYMS-1];
  reg [BEAT_W-1:0] beat_mem  [0:BEATS-1];

  reg [SYM_A:0]    sym_wr;
  reg [SYM_A:0]    sym_rd;
  reg [BEAT_A:0]   beat_wr;
  reg [BEAT_A:0]   beat_rd;
  reg [BEAT_A:0]   cur_first;
  reg [CNT_W-1:0]  cur_in;
  reg              cur_open;
  reg              cur_dropped;
  reg              cur_shown;
  reg              sos_seen;
  reg [CNT_W-1:0]  out_index;
  reg              out_open;
  reg              took_last;
  reg              fate_open;
  reg [1:0]        hdr_owed;
  reg [20:0]       hdr_popped;
  reg [SEQ_W-1:0]  sos_seq;
  reg [TAG_W-1:0]  sos_tag;
  reg              sos_drop;
  reg              carry_drop;

  wire [SYM_A-1:0] cur_slot  = sym_wr[SYM_A-1:0] - 1'b1;
  wire [SYM_A-1:0] head      = sym_rd[SYM_A-1:0];
  wire [CNT_W-1:0] in_count_now = beat_count(in_ncode, in_dcode, in_symidx);
  wire             cur_full  = cur_in >= sym_count[cur_slot];
  wire             q_empty   = sym_wr == sym_rd;
  wire             head_cur  = !q_empty && cur_open && !cur_dropped &&
                               head == cur_slot;
  wire [CNT_W-1:0] head_in   = head_cur ? cur_in : sym_count[head];
  wire             drop_now  = ob_drop && sos_seen && !cur_dropped;
  wire [SYM_A:0]   sym_base  = drop_now ? sym_wr - 1'b1 : sym_wr;
  wire [BEAT_A:0]  beat_base = drop_now ? cur_first : beat_wr;
  wire             take      = sb_tvalid && sb_tready;
  wire             load_pop  = hdr_pop && !skip;
  wire [20:0]      hdr_shown = (hdr_owed != 2'd0) ? hdr_popped : hdr_head;
  wire             abort     = sb_tuser[SBU_ABORT_BIT];
  wire             cut       = take && abort;
  wire [BEAT_W-1:0] out_beat = {sb_tdata, sb_tuser[SBU_SC_LSB +: SC_W],
                                sb_tuser[SBU_CSI_LSB +: CSI_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_wr       <= {(SYM_A+1){1'b0}};
      sym_rd       <= {(SYM_A+1){1'b0}};
      beat_wr      <= {(BEAT_A+1){1'b0}};
      beat_rd      <= {(BEAT_A+1){1'b0}};
      cur_first    <= {(BEAT_A+1){1'b0}};
      cur_in       <= {CNT_W{1'b0}};
      cur_open     <= 1'b0;
      cur_dropped  <= 1'b0;
      cur_shown    <= 1'b0;
      sos_seen     <= 1'b0;
      out_index    <= {CNT_W{1'b0}};
      out_open     <= 1'b0;
      took_last    <= 1'b0;
      fate_open    <= 1'b0;
      hdr_owed     <= 2'd0;
      hdr_popped   <= 21'd0;
      sos_seq      <= {SEQ_W{1'b0}};
      sos_tag      <= {TAG_W{1'b0}};
      sos_drop     <= 1'b0;
      carry_drop   <= 1'b0;
    end else begin
      took_last <= take && sb_tlast && !abort;
      if (dm_sos)
        fate_open <= 1'b1;
      else if (hdr_push || ob_drop)
        fate_open <= 1'b0;
      hdr_owed <= hdr_owed + {1'b0, load_pop} - {1'b0, take && sb_tlast && !abort};
      if (load_pop)
        hdr_popped <= hdr_head;
      if (dm_sos) begin
        sos_seq  <= dm_desc[DESC_SEQ_LSB +: SEQ_W];
        sos_tag  <= dm_desc[DESC_TAG_LSB +: TAG_W];
        sos_drop <= sos_seen && (cur_dropped || ob_drop);
      end

      // input side
      if (dm_sos) begin
        sym_seq[sym_base[SYM_A-1:0]]   <= dm_desc[DESC_SEQ_LSB +: SEQ_W];
        sym_tag[sym_base[SYM_A-1:0]]   <= dm_desc[DESC_TAG_LSB +: TAG_W];
        sym_drop[sym_base[SYM_A-1:0]]  <= sos_seen && (cur_dropped || ob_drop);
        sym_sized[sym_base[SYM_A-1:0]] <= in_legal;
        sym_count[sym_base[SYM_A-1:0]] <= in_count_now;
        sym_wr       <= sym_base + 1'b1;
        sos_seen     <= 1'b1;
        cur_dropped  <= 1'b0;
        cur_shown    <= 1'b0;
        cur_first    <= beat_base;
        cur_open     <= 1'b1;
      end else if (drop_now) begin
        cur_dropped <= 1'b1;
        sym_wr      <= sym_base;
      end
      if (dm_valid && (dm_sos || !(cur_dropped || drop_now || cur_full))) begin
        beat_mem[beat_base[BEAT_A-1:0]] <= {dm_data, dm_sc, dm_csi};
        beat_wr <= beat_base + 1'b1;
        cur_in  <= (dm_sos ? {CNT_W{1'b0}} : cur_in) + 1'b1;
      end else begin
        beat_wr <= beat_base;
      end
      if (dm_valid && dm_eos) begin
        cur_open <= 1'b0;
        if (dm_sos ? in_count_now != 12'd1 :
            (!cur_dropped && !drop_now && cur_in + 1'b1 != sym_count[cur_slot]))
          sym_sized[dm_sos ? sym_base[SYM_A-1:0] : cur_slot] <= 1'b0;
      end

      // output side, where a cut symbol leaves with its close-out beat and
      // its drop flag passes to the next symbol delivered
      if (cut) begin
        beat_rd    <= beat_rd + sym_count[head] - out_index;
        out_open   <= 1'b0;
        out_index  <= {CNT_W{1'b0}};
        sym_rd     <= sym_rd + 1'b1;
        carry_drop <= carry_drop || sym_drop[head];
      end else if (take) begin
        beat_rd   <= beat_rd + 1'b1;
        out_open  <= !sb_tlast;
        out_index <= sb_tlast ? {CNT_W{1'b0}} : out_index + 1'b1;
        if (sb_tlast) begin
          sym_rd     <= sym_rd + 1'b1;
          carry_drop <= 1'b0;
        end
        if (head_cur)
          cur_shown <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port rules
  // ---------------------------------------------------------------------------
  // A reset held low from time zero gives no edge, so the check starts one
  // cycle into the reset.
  a_f_reset_silent: assert property (@(posedge clk)
    !rst_n |=> !sb_tvalid);
  a_f_valid_held: assert property (@(posedge clk) disable iff (!rst_n)
    (sb_tvalid && !sb_tready) |=> sb_tvalid);
  a_f_data_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (sb_tvalid && !sb_tready) |=> ($stable(sb_tdata) && $stable(sb_tuser) &&
                                   $stable(sb_tlast)));
  a_f_pad_zero: assert property (@(posedge clk) disable iff (!rst_n)
    sb_tvalid |-> sb_tuser[SB_USER_W-1:SBU_FIRST_BIT+1] == 3'd0);
  a_f_symmode: assert property (@(posedge clk) disable iff (off)
    sb_tvalid |-> sb_tuser[SBU_SYMMODE_BIT] == sb_tdata[SBD_MODE_BIT]);
  a_f_first: assert property (@(posedge clk) disable iff (!rst_n)
    sb_tvalid |-> sb_tuser[SBU_FIRST_BIT] == (!out_open && !abort));

  // ---------------------------------------------------------------------------
  // Drops
  // ---------------------------------------------------------------------------
  a_f_drop_once: assert property (@(posedge clk) disable iff (off)
    ob_drop |-> (sos_seen && !cur_dropped));
  a_f_drop_unseen: assert property (@(posedge clk) disable iff (off)
    ob_drop |-> !cur_shown);

  // ---------------------------------------------------------------------------
  // Header FIFO traffic
  // ---------------------------------------------------------------------------
  a_f_hdr_fate: assert property (@(posedge clk) disable iff (off)
    (hdr_push || ob_drop) |-> (fate_open && !(hdr_push && ob_drop) && !dm_sos));
  a_f_hdr_decided: assert property (@(posedge clk) disable iff (off)
    dm_sos |-> !fate_open);
  a_f_hdr_overflow: assert property (@(posedge clk) disable iff (off)
    !(hdr_push && hdr_full));
  a_f_hdr_owed: assert property (@(posedge clk) disable iff (off)
    hdr_owed == {1'b0, sb_tvalid && sb_tlast && !abort});
  a_f_hdr_in: assert property (@(posedge clk) disable iff (off)
    hdr_push |-> (hdr_in[SEQ_W-1:0] == sos_seq &&
                  hdr_in[HDR_TAG_LSB +: TAG_W] == sos_tag &&
                  hdr_in[HDR_DROP_BIT] == sos_drop));
  a_f_hdr_out: assert property (@(posedge clk) disable iff (off)
    (sb_tvalid && !abort) |->
      (sb_tuser[SBU_SEQ_LSB +: SEQ_W] == hdr_shown[SEQ_W-1:0] &&
       sb_tuser[SBU_TAG_LSB +: TAG_W] == hdr_shown[HDR_TAG_LSB +: TAG_W] &&
       sb_tuser[SBU_DROP_BIT] == (hdr_shown[HDR_DROP_BIT] || carry_drop)));

  // ---------------------------------------------------------------------------
  // Delivered symbols against admitted ones
  // ---------------------------------------------------------------------------
  a_f_abort_open: assert property (@(posedge clk) disable iff (off)
    (sb_tvalid && abort) |-> (out_open && sb_tlast && !sb_tuser[SBU_DROP_BIT]));
  a_f_known: assert property (@(posedge clk) disable iff (off)
    sb_tvalid |-> !q_empty);
  a_f_seq: assert property (@(posedge clk) disable iff (off)
    sb_tvalid |-> sb_tuser[SBU_SEQ_LSB +: SEQ_W] == sym_seq[head]);
  a_f_tag: assert property (@(posedge clk) disable iff (off)
    sb_tvalid |-> sb_tuser[SBU_TAG_LSB +: TAG_W] == sym_tag[head]);
  a_f_drop_flag: assert property (@(posedge clk) disable iff (off)
    (sb_tvalid && !abort) |-> sb_tuser[SBU_DROP_BIT] == (sym_drop[head] || carry_drop));
  a_f_causal: assert property (@(posedge clk) disable iff (off)
    (sb_tvalid && !abort) |-> out_index < head_in);
  a_f_last: assert property (@(posedge clk) disable iff (off)
    (sb_tvalid && !abort && sym_sized[head]) |->
      sb_tlast == (out_index == sym_count[head] - 1'b1));
  a_f_beat: assert property (@(posedge clk) disable iff (off)
    (sb_tvalid && !abort) |-> out_beat == beat_mem[beat_rd[BEAT_A-1:0]]);
  a_f_sym_out: assert property (@(posedge clk) disable iff (off)
    ob_sym_out == took_last);

endmodule

bind vz_obuf vz_obuf_formal_sva #(
  .LOG2_NMAX    (LOG2_NMAX)
) u_vz_obuf_formal_sva (
  .clk          (clk),
  .rst_n        (rst_n),
  .dm_valid     (dm_valid),
  .dm_sos       (dm_sos),
  .dm_eos       (dm_eos),
  .dm_sc        (dm_sc),
  .dm_data      (dm_data),
  .dm_csi       (dm_csi),
  .dm_desc      (dm_desc),
  .sb_tvalid    (sb_tvalid),
  .sb_tready    (sb_tready),
  .sb_tdata     (sb_tdata),
  .sb_tuser     (sb_tuser),
  .sb_tlast     (sb_tlast),
  .ob_drop      (ob_drop),
  .ob_sym_out   (ob_sym_out),
  .hdr_push     (u_hdr.wr_en),
  .hdr_pop      (u_hdr.rd_en),
  .skip         (skip),
  .hdr_full     (u_hdr.full),
  .hdr_in       (u_hdr.wr_data),
  .hdr_head     (u_hdr.rd_data)
);
