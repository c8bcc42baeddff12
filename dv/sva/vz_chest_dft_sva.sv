// =============================================================================
// vz_chest_dft_sva.sv : bound checks for the DFT estimate sets
// =============================================================================

module vz_chest_dft_sva #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input wire       clk,
  input wire       rst_n,
  input wire       sym_sos,
  input wire       sym_snap,
  input wire       sym_pre,
  input wire       kill_set,
  input wire [1:0] state,
  input wire [3:0] set_log2m,
  input wire [1:0] set_log2g,
  input wire       front_half,
  input wire [3:0] dft_event,
  input wire [1:0] half_wr,
  input wire       rd_en,
  input wire       rd_half,
  input wire       cap_write,
  input wire       fill_ram_rd,
  input wire       turn_ram_en,
  input wire       set_write,
  input wire [1:0] eng_slot,
  input wire       eng_valid,
  input wire       eng_first,
  input wire       eng_abandon,
  input wire       eng_busy,
  input wire       res_done
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_FILL = 2'd1;
  localparam [1:0] ST_TURN = 2'd2;

  wire in_progress = (state == ST_FILL) || (state == ST_TURN);

  // -----------------------------------------------------------------------------
  // Input passes of the set
  // -----------------------------------------------------------------------------
  reg [15:0] in_left;
  reg [3:0]  fwd_passes;
  reg [3:0]  fwd_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_left    <= 16'd0;
      fwd_passes <= 4'd0;
      fwd_done   <= 4'd0;
    end else begin
      if (eng_abandon)
        in_left <= 16'd0;
      else if (eng_valid && eng_first)
        in_left <= (16'd1 << set_log2m) * NUM_ANT - 16'd1;
      else if (in_left != 16'd0)
        in_left <= in_left - 16'd1;

      if (state != ST_TURN) begin
        fwd_passes <= 4'd0;
        fwd_done   <= 4'd0;
      end else begin
        if (eng_valid && eng_first) fwd_passes <= fwd_passes + 4'd1;
        if (res_done) fwd_done <= fwd_done + 4'd1;
      end
    end
  end

  // engine handshake as used
  a_first_slot: assert property (@(posedge clk) disable iff (!rst_n)
    (eng_valid && eng_first) |-> eng_slot == 2'd0);
  a_pass_whole: assert property (@(posedge clk) disable iff (!rst_n)
    (in_left != 16'd0 && !eng_abandon) |-> eng_valid && !eng_first);
  a_pass_framed: assert property (@(posedge clk) disable iff (!rst_n)
    eng_valid |-> eng_first || in_left != 16'd0);
  a_inverse_idle: assert property (@(posedge clk) disable iff (!rst_n)
    (eng_first && state == ST_FILL) |-> !eng_busy);
  a_forward_after_inverse: assert property (@(posedge clk) disable iff (!rst_n)
    (eng_first && state == ST_TURN && fwd_passes == 4'd0) |-> !eng_busy);
  a_forward_back_to_back: assert property (@(posedge clk) disable iff (!rst_n)
    (state == ST_TURN && in_left == 16'd1 && fwd_passes < (4'd1 << set_log2g) && !eng_abandon)
      |=> (eng_first || eng_abandon || state != ST_TURN));
  a_forward_count: assert property (@(posedge clk) disable iff (!rst_n)
    (eng_first && state == ST_TURN) |-> fwd_passes < (4'd1 << set_log2g));
  a_feed_in_set: assert property (@(posedge clk) disable iff (!rst_n)
    eng_valid |-> in_progress);
  a_no_feed_after_abandon: assert property (@(posedge clk) disable iff (!rst_n)
    eng_abandon |=> !eng_valid);

  // -----------------------------------------------------------------------------
  // Swap and storage
  // -----------------------------------------------------------------------------
  a_swap_at_sos: assert property (@(posedge clk) disable iff (!rst_n)
    $changed(front_half) |-> $past(sym_sos));
  a_publish_is_swap: assert property (@(posedge clk) disable iff (!rst_n)
    dft_event[0] == $changed(front_half));
  a_no_front_write: assert property (@(posedge clk) disable iff (!rst_n)
    !half_wr[front_half]);
  a_write_in_turn: assert property (@(posedge clk) disable iff (!rst_n)
    set_write |-> state == ST_TURN);
  a_no_half_collision: assert property (@(posedge clk) disable iff (!rst_n)
    !(set_write && rd_en && rd_half != front_half));
  a_capture_port: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({cap_write, fill_ram_rd, turn_ram_en}));

  // -----------------------------------------------------------------------------
  // Snapshots
  // -----------------------------------------------------------------------------
  a_data_snap_free: assert property (@(posedge clk) disable iff (!rst_n)
    (sym_sos && sym_snap && !sym_pre) |-> !in_progress || kill_set);
  a_skip_only_busy: assert property (@(posedge clk) disable iff (!rst_n)
    dft_event[2] |-> $past(sym_sos && sym_snap && in_progress));

endmodule

bind vz_chest_dft vz_chest_dft_sva #(
  .NUM_ANT     (NUM_ANT),
  .LOG2_NMAX   (LOG2_NMAX)
) u_vz_chest_dft_sva (
  .clk         (clk),
  .rst_n       (rst_n),
  .sym_sos     (sym_sos),
  .sym_snap    (sym_snap),
  .sym_pre     (sym_pre),
  .kill_set    (kill_set),
  .state       (state),
  .set_log2m   (set_log2m),
  .set_log2g   (set_log2g),
  .front_half  (front_half),
  .dft_event   (dft_event),
  .half_wr     ({g_half[1].half_wr, g_half[0].half_wr}),
  .rd_en       (rd_en),
  .rd_half     (rd_half),
  .cap_write   (cap_write),
  .fill_ram_rd (fill_ram_rd),
  .turn_ram_en (turn_ram_en),
  .set_write   (set_write),
  .eng_slot    (eng_slot),
  .eng_valid   (eng_valid),
  .eng_first   (eng_first),
  .eng_abandon (eng_abandon),
  .eng_busy    (eng_busy),
  .res_done    (res_done)
);
