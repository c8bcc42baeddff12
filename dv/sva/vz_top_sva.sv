// =============================================================================
// vz_top_sva.sv : tag and symbol-order checks across the receiver buses
// =============================================================================

`include "vz_ports.vh"

module vz_top_sva #(
  parameter LOG2_DEPTH = 6
) (
  input wire                      clk,
  input wire                      rst_n,
  input wire                      rx_rst_n,

  input wire                      apb_write,
  input wire [`VZ_APB_ADDR_W-1:0] apb_addr,
  input wire [`VZ_APB_DATA_W-1:0] apb_data,

  input wire                      rgn_valid,
  // only the seq, tag, configuration and flag fields are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`VZ_DESC_W-1:0]     rgn_desc,
  /* verilator lint_on UNUSEDSIGNAL */
  input wire                      win_sos,
  input wire [`VZ_DESC_W-1:0]     win_desc,
  input wire                      fft_sos,
  input wire [`VZ_DESC_W-1:0]     fft_desc,
  input wire                      ce_sos,
  input wire [`VZ_DESC_W-1:0]     ce_desc,
  input wire                      mrc_sos,
  input wire [`VZ_DESC_W-1:0]     mrc_desc,
  input wire                      dm_sos,
  input wire [`VZ_DESC_W-1:0]     dm_desc
);

  // The shared include files define far more than the checker reads.
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  `include "vz_desc.vh"
  `include "vz_events.vh"
  `include "vz_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 1 << LOG2_DEPTH;
  localparam BUSES = 5;
  localparam WIN   = 0;
  localparam FFT   = 1;
  localparam CE    = 2;
  localparam MRC   = 3;
  localparam DM    = 4;

  // ---------------------------------------------------------------------------
  // Bus events
  // ---------------------------------------------------------------------------
  wire [BUSES-1:0]          hit;
  wire [`VZ_DESC_W-1:0]     desc [0:BUSES-1];
  wire [SEQ_W-1:0]          seq  [0:BUSES-1];
  wire [TAG_W-1:0]          tag  [0:BUSES-1];
  wire [BUSES-1:0]          data_symbol;
  wire                      fft_train = fft_desc[DESC_FLAG_LSB + FLAG_TRAIN];

  assign hit       = {dm_sos, mrc_sos, ce_sos, fft_sos, win_sos};
  assign desc[WIN] = win_desc;
  assign desc[FFT] = fft_desc;
  assign desc[CE]  = ce_desc;
  assign desc[MRC] = mrc_desc;
  assign desc[DM]  = dm_desc;

  genvar bus;
  generate
    for (bus = 0; bus < BUSES; bus = bus + 1) begin : g_field
      assign seq[bus]         = desc[bus][DESC_SEQ_LSB +: SEQ_W];
      assign tag[bus]         = desc[bus][DESC_TAG_LSB +: TAG_W];
      assign data_symbol[bus] = (desc[bus][DESC_SYM_LSB +: SYMIDX_W] != {SYMIDX_W{1'b0}});
    end
  endgenerate

  wire soft_reset_write = apb_write && (apb_addr == RA_CTRL)
                          && apb_data[RF_CTRL_SOFT_RESET_LSB];

  function automatic seq_after(input [SEQ_W-1:0] a, input [SEQ_W-1:0] b);
    reg [SEQ_W-1:0] diff;
    begin
      diff      = a - b;
      seq_after = (diff != {SEQ_W{1'b0}}) && !diff[SEQ_W-1];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Region stream and epochs
  // ---------------------------------------------------------------------------
  // Seqs restart after a soft reset. The first region after a reset of the
  // receive path that does not follow the previous one opens a new epoch, and
  // every bus restarts its order checks at its first symbol of the new epoch.
  // The epoch follows the reset itself, not the CTRL write, because regions
  // issued between the write and the close-out still belong to the old one.
  wire [SEQ_W-1:0] rgn_seq = rgn_desc[DESC_SEQ_LSB +: SEQ_W];
  reg  [SEQ_W-1:0] last_rgn;
  reg              have_rgn;
  reg              srst_seen;
  reg  [3:0]       epoch;

  wire rgn_restart = srst_seen && (!have_rgn || !seq_after(rgn_seq, last_rgn));
  wire [3:0] rgn_epoch = rgn_restart ? epoch + 4'd1 : epoch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_rgn  <= 1'b0;
      srst_seen <= 1'b0;
      epoch     <= 4'd0;
    end else begin
      if (rgn_valid) begin
        last_rgn <= rgn_seq;
        have_rgn <= 1'b1;
        epoch    <= rgn_epoch;
        if (rgn_restart) begin
          srst_seen <= 1'b0;
        end
      end
      if (!rx_rst_n) begin
        srst_seen <= 1'b1;
      end
    end
  end

  a_rgn_order: assert property (@(posedge clk) disable iff (!rst_n)
    rgn_valid && have_rgn && !srst_seen |-> seq_after(rgn_seq, last_rgn))
    else $error("region seq %0d is not after %0d", rgn_seq, last_rgn);

  // ---------------------------------------------------------------------------
  // Tag issued for each seq
  // ---------------------------------------------------------------------------
  reg [TAG_W-1:0] issued_tag   [0:DEPTH-1];
  reg [SEQ_W-1:0] issued_seq   [0:DEPTH-1];
  reg [3:0]       issued_epoch [0:DEPTH-1];
  reg [DEPTH-1:0] issued_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid <= {DEPTH{1'b0}};
    end else if (rgn_valid) begin
      issued_valid[rgn_seq[LOG2_DEPTH-1:0]] <= 1'b1;
      issued_seq[rgn_seq[LOG2_DEPTH-1:0]]   <= rgn_seq;
      issued_tag[rgn_seq[LOG2_DEPTH-1:0]]   <= rgn_desc[DESC_TAG_LSB +: TAG_W];
      issued_epoch[rgn_seq[LOG2_DEPTH-1:0]] <= rgn_epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Successor of each seq on every bus
  // ---------------------------------------------------------------------------
  // next_seq[bus][s] is the seq that followed s on that bus, so a later bus
  // can check that it skipped nothing its producer passed on. The combiner
  // and demapper carry data symbols only, so the channel estimator also keeps
  // the successor among data symbols.
  reg  [SEQ_W-1:0]      next_seq  [0:BUSES-1][0:DEPTH-1];
  reg  [SEQ_W-1:0]      next_data [0:DEPTH-1];
  reg  [SEQ_W-1:0]      next_kept [0:DEPTH-1];
  reg  [LOG2_DEPTH-1:0] last_kept;
  reg                   have_kept;
  reg  [SEQ_W-1:0]      last_seq  [0:BUSES-1];
  reg  [3:0]            bus_epoch [0:BUSES-1];
  reg  [BUSES-1:0]      have_last;
  reg  [LOG2_DEPTH-1:0] last_data;
  reg                   have_data;
  wire [BUSES-1:0]      fresh;

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last <= {BUSES{1'b0}};
      have_data <= 1'b0;
      have_kept <= 1'b0;
    end else begin
      for (i = 0; i < BUSES; i = i + 1) begin
        if (hit[i]) begin
          if (have_last[i]) begin
            next_seq[i][last_seq[i][LOG2_DEPTH-1:0]] <= seq[i];
          end
          last_seq[i]  <= seq[i];
          bus_epoch[i] <= issued_epoch[seq[i][LOG2_DEPTH-1:0]];
          have_last[i] <= 1'b1;
        end
      end
      // the channel estimator keeps no tracking-only symbol
      if (hit[FFT] && !fft_train) begin
        if (have_kept) begin
          next_kept[last_kept] <= seq[FFT];
        end
        last_kept <= seq[FFT][LOG2_DEPTH-1:0];
        have_kept <= 1'b1;
      end
      if (hit[CE] && data_symbol[CE]) begin
        if (have_data) begin
          next_data[last_data] <= seq[CE];
        end
        last_data <= seq[CE][LOG2_DEPTH-1:0];
        have_data <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks at every bus SOS
  // ---------------------------------------------------------------------------
  wire [BUSES-1:0] tag_ok;
  wire [BUSES-1:0] order_ok;
  wire [BUSES-1:0] follow_ok;
  wire [BUSES-1:0] data_ok;

  generate
    for (bus = 0; bus < BUSES; bus = bus + 1) begin : g_check
      wire [LOG2_DEPTH-1:0] slot = seq[bus][LOG2_DEPTH-1:0];
      // first symbol of a bus, or first of a new epoch
      assign fresh[bus]    = !have_last[bus] || (bus_epoch[bus] != issued_epoch[slot]);
      assign tag_ok[bus]   = issued_valid[slot] && (issued_seq[slot] == seq[bus])
                             && (issued_tag[slot] == tag[bus]);
      assign order_ok[bus] = fresh[bus] || seq_after(seq[bus], last_seq[bus]);
      assign data_ok[bus]  = (bus < MRC) || data_symbol[bus];
    end
  endgenerate

  // The window bus may skip tracked symbols that are not demodulated, and a
  // bus whose producer has not yet entered the epoch has nothing to follow.
  assign follow_ok[WIN] = 1'b1;
  assign follow_ok[FFT] = fresh[FFT] || !have_last[WIN]
                          || (next_seq[WIN][last_seq[FFT][LOG2_DEPTH-1:0]] == seq[FFT]);
  assign follow_ok[CE]  = fresh[CE] || !have_kept
                          || (next_kept[last_seq[CE][LOG2_DEPTH-1:0]] == seq[CE]);
  assign follow_ok[MRC] = fresh[MRC] || !have_data
                          || (next_data[last_seq[MRC][LOG2_DEPTH-1:0]] == seq[MRC]);
  assign follow_ok[DM]  = fresh[DM] || !have_last[MRC]
                          || (next_seq[MRC][last_seq[DM][LOG2_DEPTH-1:0]] == seq[DM]);

  generate
    for (bus = 0; bus < BUSES; bus = bus + 1) begin : g_assert
      a_tag: assert property (@(posedge clk) disable iff (!rst_n)
        hit[bus] |-> tag_ok[bus])
        else $error("tag of seq %0d on bus %0d differs from the tag issued", seq[bus], bus);
      a_order: assert property (@(posedge clk) disable iff (!rst_n)
        hit[bus] |-> order_ok[bus])
        else $error("seq %0d on bus %0d is not after %0d", seq[bus], bus, last_seq[bus]);
      a_follow: assert property (@(posedge clk) disable iff (!rst_n)
        hit[bus] |-> follow_ok[bus])
        else $error("seq %0d on bus %0d skips a symbol its producer passed", seq[bus], bus);
      a_data: assert property (@(posedge clk) disable iff (!rst_n)
        hit[bus] |-> data_ok[bus])
        else $error("preamble seq %0d on bus %0d", seq[bus], bus);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  wire [DESC_FLAG_W-1:0] rgn_flags = rgn_desc[DESC_FLAG_LSB +: DESC_FLAG_W];
  wire [DESC_FLAG_W-1:0] win_flags = win_desc[DESC_FLAG_LSB +: DESC_FLAG_W];
  wire [DESC_FLAG_W-1:0] fft_flags = fft_desc[DESC_FLAG_LSB +: DESC_FLAG_W];
  wire [DESC_MOVE_W-1:0] win_move  = win_desc[DESC_MOVE_LSB +: DESC_MOVE_W];
  wire [CFG_W-1:0]       rgn_cfg   = rgn_desc[DESC_N_LSB +: CFG_W];
  reg  [CFG_W-1:0]       last_cfg;

  localparam [CFG_W-1:0] L_MASK = {{(CFG_W - LCODE_W){1'b0}}, {LCODE_W{1'b1}}} << CFG_L_LSB;

  always @(posedge clk) begin
    if (rgn_valid) begin
      last_cfg <= rgn_cfg;
    end
  end

  wire rgn_n_change = rgn_valid && have_rgn
                      && (rgn_cfg[CFG_N_LSB +: NCODE_W] != last_cfg[CFG_N_LSB +: NCODE_W]);
  wire rgn_l_only   = rgn_valid && have_rgn
                      && (rgn_cfg[CFG_L_LSB +: LCODE_W] != last_cfg[CFG_L_LSB +: LCODE_W])
                      && ((rgn_cfg & ~L_MASK) == (last_cfg & ~L_MASK));

  c_cfg_new:    cover property (@(posedge clk) rgn_valid && rgn_flags[FLAG_CFG_NEW]);
  c_cfg_late:   cover property (@(posedge clk) rgn_valid && rgn_flags[FLAG_LATE]);
  c_n_change:   cover property (@(posedge clk) rgn_n_change);
  c_l_only:     cover property (@(posedge clk) rgn_l_only);
  c_move_up:    cover property (@(posedge clk) win_sos && !win_move[DESC_MOVE_W-1] && (win_move != 0));
  c_move_down:  cover property (@(posedge clk) win_sos && win_move[DESC_MOVE_W-1]);
  c_noisi:      cover property (@(posedge clk) win_sos && win_flags[FLAG_NOISI]);
  c_fft_sat:    cover property (@(posedge clk) fft_sos && fft_flags[FLAG_FFT_SAT]);
  c_soft_reset: cover property (@(posedge clk) soft_reset_write);

endmodule

bind vz_ofdmrx vz_top_sva u_vz_top_sva (
  .clk       (clk),
  .rst_n     (rst_n),
  .rx_rst_n  (rx_rst_n),
  .apb_write (apb_psel && apb_penable && apb_pready && apb_pwrite),
  .apb_addr  (apb_paddr),
  .apb_data  (apb_pwdata),
  .rgn_valid (win_rgn_valid),
  .rgn_desc  (win_rgn_desc),
  .win_sos   (win_push && win_valid && win_sos),
  .win_desc  (win_desc),
  .fft_sos   (fft_valid && fft_sos),
  .fft_desc  (fft_desc),
  .ce_sos    (ce_valid && ce_sos),
  .ce_desc   (ce_desc),
  .mrc_sos   (mrc_valid && mrc_sos),
  .mrc_desc  (mrc_desc),
  .dm_sos    (dm_valid && dm_sos),
  .dm_desc   (dm_desc)
);
