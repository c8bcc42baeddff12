// =============================================================================
// vz_obuf_sva.sv : bound checks for the output buffer
// =============================================================================

module vz_obuf_sva #(
  parameter WORDS    = 16,
  parameter WCOUNT_W = 5,
  parameter Q_DEPTH  = 4,
  parameter ABORT    = 42
) (
  input wire                clk,
  input wire                rst_n,
  input wire                sb_tvalid,
  input wire                sb_tready,
  input wire [63:0]         sb_tdata,
  input wire [47:0]         sb_tuser,
  input wire                sb_tlast,
  input wire                ob_quiet,
  input wire                ob_drop,
  input wire                reg_srst_req,
  input wire                skip,
  input wire [WCOUNT_W-1:0] used_words,
  input wire [2:0]          q_count,
  input wire                hdr_empty,
  input wire [1:0]          q_push,
  input wire                q_pop,
  input wire                in_valid_a,
  input wire                in_sos_a,
  input wire                keep,
  input wire [11:0]         beat_cnt,
  input wire [11:0]         beat_limit,
  input wire                half_full,
  input wire                wr_en,
  input wire                rd_en
);

  // AXI4-Stream: a presented beat stays, unchanged, until taken
  a_valid_held: assert property (@(posedge clk) disable iff (!rst_n)
    (sb_tvalid && !sb_tready) |=> sb_tvalid);
  a_data_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (sb_tvalid && !sb_tready) |=> ($stable(sb_tdata) && $stable(sb_tuser) && $stable(sb_tlast)));

  // nothing presented in reset or once quiet
  a_reset_silent: assert property (@(posedge clk)
    !rst_n |=> !sb_tvalid);
  a_quiet_silent: assert property (@(posedge clk) disable iff (!rst_n)
    ob_quiet |-> !sb_tvalid);
  a_quiet_holds: assert property (@(posedge clk) disable iff (!rst_n)
    (ob_quiet && reg_srst_req) |=> ob_quiet);
  a_quiet_withdrawn: assert property (@(posedge clk) disable iff (!rst_n)
    (ob_quiet && !reg_srst_req) |=> !ob_quiet);
  a_quiet_requested: assert property (@(posedge clk) disable iff (!rst_n)
    (ob_quiet && !$past(ob_quiet)) |-> $past(reg_srst_req));

  // no symbol beat is started while the request is out
  a_no_start: assert property (@(posedge clk) disable iff (!rst_n)
    (reg_srst_req && (!sb_tvalid || sb_tready)) |=> (!sb_tvalid || sb_tuser[ABORT]));

  // the close-out beat ends its packet
  a_abort_last: assert property (@(posedge clk) disable iff (!rst_n)
    (sb_tvalid && sb_tuser[ABORT]) |-> (sb_tlast && sb_tdata == 64'd0));

  // the rest of a cut symbol is never presented
  a_skip_silent: assert property (@(posedge clk) disable iff (!rst_n)
    skip |-> (!sb_tvalid || sb_tuser[ABORT]));

  // buffer and queue bounds
  a_used_range: assert property (@(posedge clk) disable iff (!rst_n)
    used_words <= WORDS);
  a_queue_range: assert property (@(posedge clk) disable iff (!rst_n)
    ({1'b0, q_count} + {2'b00, q_push} - {3'b000, q_pop}) <= Q_DEPTH);
  a_one_access: assert property (@(posedge clk) disable iff (!rst_n)
    !(wr_en && rd_en));

  // every stored or queued beat belongs to a symbol whose header is held
  a_words_headed: assert property (@(posedge clk) disable iff (!rst_n)
    (used_words != 0 || q_count != 3'd0) |-> !hdr_empty);

  // symbols arrive whole and within their reserved count
  a_within_count: assert property (@(posedge clk) disable iff (!rst_n)
    (in_valid_a && !in_sos_a && keep) |-> (beat_cnt < beat_limit));
  a_sos_closed: assert property (@(posedge clk) disable iff (!rst_n)
    in_sos_a |-> !half_full);

  // a refused symbol takes no word, from its drop pulse to the next SOS
  reg refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      refused <= 1'b0;
    else if (in_sos_a)
      refused <= 1'b0;
    else if (ob_drop)
      refused <= 1'b1;
  end

  a_refused_unstored: assert property (@(posedge clk) disable iff (!rst_n)
    (ob_drop || (refused && !in_sos_a)) |-> !wr_en);

endmodule

bind vz_obuf vz_obuf_sva #(
  .WORDS        (WORDS),
  .WCOUNT_W     (WCOUNT_W),
  .Q_DEPTH      (Q_DEPTH),
  .ABORT        (SBU_ABORT_BIT)
) u_vz_obuf_sva (
  .clk          (clk),
  .rst_n        (rst_n),
  .sb_tvalid    (sb_tvalid),
  .sb_tready    (sb_tready),
  .sb_tdata     (sb_tdata),
  .sb_tuser     (sb_tuser),
  .sb_tlast     (sb_tlast),
  .ob_quiet     (ob_quiet),
  .ob_drop      (ob_drop),
  .reg_srst_req (reg_srst_req),
  .skip         (skip),
  .used_words   (used_words),
  .q_count      (q_count),
  .hdr_empty    (hdr_empty),
  .q_push       (q_push),
  .q_pop        (q_pop),
  .in_valid_a   (in_valid_a),
  .in_sos_a     (in_sos_a),
  .keep         (keep),
  .beat_cnt     (beat_cnt),
  .beat_limit   (beat_limit),
  .half_full    (half_full),
  .wr_en        (wr_en),
  .rd_en        (rd_en)
);
