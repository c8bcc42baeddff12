// =============================================================================
// vz_seq_sva.sv : bound checks for the sequencer
// =============================================================================

module vz_seq_sva #(
  parameter TAG_W   = 4,
  parameter FRAME_W = 16
) (
  input wire               clk,
  input wire               rst_n,
  input wire               reg_pend_valid,
  input wire [TAG_W-1:0]   reg_act_tag,
  input wire               seq_search,
  input wire               seq_search_start,
  input wire               seq_lock,
  input wire               seq_demod,
  input wire               seq_apply,
  input wire               seq_apply_late,
  input wire [TAG_W-1:0]   seq_tag,
  input wire [FRAME_W-1:0] seq_frame,
  input wire               seq_frame_go,
  input wire               seq_lock_acq,
  input wire               seq_lock_lost,
  input wire               seq_frame_skip
);

  // application only of a pending commit, one cycle at a time
  a_apply_pending: assert property (@(posedge clk) disable iff (!rst_n)
    seq_apply |-> reg_pend_valid);
  a_apply_single: assert property (@(posedge clk) disable iff (!rst_n)
    seq_apply |=> !seq_apply);
  a_late_with_apply: assert property (@(posedge clk) disable iff (!rst_n)
    seq_apply_late |-> seq_apply);

  // the issued tag is the next one
  a_tag_next: assert property (@(posedge clk) disable iff (!rst_n)
    seq_apply |-> seq_tag == reg_act_tag + 1'b1);
  a_tag_hold: assert property (@(posedge clk) disable iff (!rst_n)
    !seq_apply |-> seq_tag == reg_act_tag);

  // lock states
  a_state_excl: assert property (@(posedge clk) disable iff (!rst_n)
    !(seq_lock && seq_search));
  a_lock_acq: assert property (@(posedge clk) disable iff (!rst_n)
    seq_lock_acq |-> seq_lock && !$past(seq_lock));
  a_lock_lost: assert property (@(posedge clk) disable iff (!rst_n)
    seq_lock_lost |-> !seq_lock && $past(seq_lock));
  a_demod_locked: assert property (@(posedge clk) disable iff (!rst_n)
    seq_demod |-> seq_lock);
  a_skip_locked: assert property (@(posedge clk) disable iff (!rst_n)
    seq_frame_skip |-> $past(seq_lock));
  a_go_locked: assert property (@(posedge clk) disable iff (!rst_n)
    seq_frame_go |-> $past(seq_lock));
  a_restart_search: assert property (@(posedge clk) disable iff (!rst_n)
    seq_search_start |-> seq_search);

  // the frame count only steps forward by one
  a_frame_step: assert property (@(posedge clk) disable iff (!rst_n)
    seq_frame != $past(seq_frame) |-> seq_frame == $past(seq_frame) + 1'b1);

endmodule

bind vz_seq vz_seq_sva u_vz_seq_sva (
  .clk              (clk),
  .rst_n            (rst_n),
  .reg_pend_valid   (reg_pend_valid),
  .reg_act_tag      (reg_act_tag),
  .seq_search       (seq_search),
  .seq_search_start (seq_search_start),
  .seq_lock         (seq_lock),
  .seq_demod        (seq_demod),
  .seq_apply        (seq_apply),
  .seq_apply_late   (seq_apply_late),
  .seq_tag          (seq_tag),
  .seq_frame        (seq_frame),
  .seq_frame_go     (seq_frame_go),
  .seq_lock_acq     (seq_lock_acq),
  .seq_lock_lost    (seq_lock_lost),
  .seq_frame_skip   (seq_frame_skip)
);
