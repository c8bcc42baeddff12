// =============================================================================
// vz_regs_sva.sv : APB4 protocol and register invariants
// =============================================================================

`include "vz_ports.vh"

// -----------------------------------------------------------------------------
// APB port and configuration
// -----------------------------------------------------------------------------
module vz_regs_sva #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input wire                          clk,
  input wire                          rst_n,
  input wire                          apb_psel,
  input wire                          apb_penable,
  input wire                          apb_pwrite,
  input wire [`VZ_APB_ADDR_W-1:0]     apb_paddr,
  input wire [`VZ_APB_DATA_W-1:0]     apb_pwdata,
  input wire [`VZ_APB_DATA_W/8-1:0]   apb_pstrb,
  input wire                          apb_pready,
  input wire                          apb_pslverr,
  input wire                          ob_quiet,
  input wire                          rp_quiet,
  input wire                          seq_apply,
  input wire                          commit_ok,
  input wire                          reg_srst_req,
  input wire                          reg_rx_hold,
  input wire [`VZ_CFG_W-1:0]          reg_act_cfg,
  input wire [`VZ_TAG_W-1:0]          reg_act_tag,
  input wire [`VZ_CFG_W-1:0]          reg_pend_cfg,
  input wire                          reg_pend_valid
);

  // Failures are counted so that a test can read them at its end. Checks
  // start with the first reset, because the state before it is arbitrary.
  int unsigned sva_errors;
  bit          sva_disable;
  bit          armed;
  bit          armed_q;

  initial begin
    sva_errors  = 0;
    sva_disable = 1'b0;
    armed       = 1'b0;
  end

  always @(negedge rst_n)
    armed <= 1'b1;

  // true from the second edge out of reset, once the expected values exist
  always @(posedge clk or negedge rst_n)
    if (!rst_n)
      armed_q <= 1'b0;
    else
      armed_q <= armed & ~sva_disable;

  function void fail(input string name);
    sva_errors++;
    $error("%m: %s", name);
  endfunction

`include "vz_defs.vh"

  // Legality written out from the frame-format table, independent of the RTL
  function automatic bit cfg_legal(input [CFG_W-1:0] cfg);
    int n_log2;
    int b_len;
    int l_len;
    n_log2 = cfg[CFG_N_LSB +: NCODE_W] + LOG2_NMIN;
    b_len  = 8 << cfg[CFG_B_LSB +: BCODE_W];
    l_len  = 8 * cfg[CFG_L_LSB +: LCODE_W];
    return (n_log2 <= LOG2_NMAX) &&
           (cfg[CFG_B_LSB +: BCODE_W] <= 2) &&
           (cfg[CFG_D_LSB +: DCODE_W] <= 2) &&
           (cfg[CFG_M_LSB +: MCODE_W] <= 4) &&
           (l_len >= b_len) && (l_len <= ((1 << n_log2) / 4)) &&
           (cfg[CFG_K_LSB +: KDATA_W] != 0);
  endfunction

  wire apb_setup  = apb_psel & ~apb_penable;
  wire apb_access = apb_psel & apb_penable;

  // Combinational strobes are registered here and used in place of $past,
  // so that every simulator samples them before the edge
  bit commit_ok_q;

  always @(posedge clk)
    commit_ok_q <= commit_ok;

  // ---------------------------------------------------------------------------
  // Requester side of APB4
  // ---------------------------------------------------------------------------
  a_enable_with_sel: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    apb_penable |-> apb_psel)
    else fail("a_enable_with_sel");

  a_setup_then_access: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    apb_setup |=> apb_access)
    else fail("a_setup_then_access");

  a_setup_stable: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    apb_setup |=> $stable(apb_paddr) && $stable(apb_pwrite) &&
                  $stable(apb_pwdata) && $stable(apb_pstrb))
    else fail("a_setup_stable");

  a_wait_stable: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    apb_access && !apb_pready |=> apb_access && $stable(apb_paddr) &&
                                  $stable(apb_pwrite) && $stable(apb_pwdata) &&
                                  $stable(apb_pstrb))
    else fail("a_wait_stable");

  a_access_ends: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    apb_access && apb_pready |=> !apb_penable)
    else fail("a_access_ends");

  a_read_no_strobe: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    apb_psel && !apb_pwrite |-> apb_pstrb == '0)
    else fail("a_read_no_strobe");

  // ---------------------------------------------------------------------------
  // Completer side of APB4
  // ---------------------------------------------------------------------------
  a_no_ready_in_reset: assert property (@(posedge clk) disable iff (!armed)
    !rst_n |-> !apb_pready && !apb_pslverr)
    else fail("a_no_ready_in_reset");

  a_ready_in_access: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    apb_pready |-> apb_access)
    else fail("a_ready_in_access");

  a_error_with_ready: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    apb_pslverr |-> apb_pready)
    else fail("a_error_with_ready");

  a_zero_wait: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    apb_setup |=> apb_pready)
    else fail("a_zero_wait");

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  a_act_legal: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    cfg_legal(reg_act_cfg))
    else fail("a_act_legal");

  a_pend_legal: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    reg_pend_valid |-> cfg_legal(reg_pend_cfg))
    else fail("a_pend_legal");

  a_pend_set_by_commit: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    !reg_pend_valid ##1 reg_pend_valid |-> commit_ok_q)
    else fail("a_pend_set_by_commit");

  a_apply_takes_pend: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    seq_apply && reg_pend_valid |=> reg_act_cfg == $past(reg_pend_cfg) &&
                                    reg_act_tag == $past(reg_act_tag) + 1'b1 &&
                                    reg_pend_valid == commit_ok_q)
    else fail("a_apply_takes_pend");

  a_act_moves_on_apply: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    !(seq_apply && reg_pend_valid) |=> $stable(reg_act_cfg) && $stable(reg_act_tag))
    else fail("a_act_moves_on_apply");

  // ---------------------------------------------------------------------------
  // Soft reset
  // ---------------------------------------------------------------------------
  a_hold_needs_request: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    reg_rx_hold |-> reg_srst_req)
    else fail("a_hold_needs_request");

  a_hold_after_quiet: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    !reg_rx_hold ##1 reg_rx_hold |-> $past(ob_quiet && rp_quiet && reg_srst_req))
    else fail("a_hold_after_quiet");

endmodule

// -----------------------------------------------------------------------------
// Interrupt
// -----------------------------------------------------------------------------
module vz_irq_sva (
  input wire        clk,
  input wire        rst_n,
  input wire [15:0] ev_vec,
  input wire [15:0] irq_enable,
  input wire [15:0] irq_w1c,
  input wire [15:0] irq_status,
  input wire        irq
);

  // Failures are counted so that a test can read them at its end. Checks
  // start with the first reset, because the state before it is arbitrary.
  int unsigned sva_errors;
  bit          sva_disable;
  bit          armed;
  bit          armed_q;

  initial begin
    sva_errors  = 0;
    sva_disable = 1'b0;
    armed       = 1'b0;
  end

  always @(negedge rst_n)
    armed <= 1'b1;

  // true from the second edge out of reset, once the expected values exist
  always @(posedge clk or negedge rst_n)
    if (!rst_n)
      armed_q <= 1'b0;
    else
      armed_q <= armed & ~sva_disable;

  function void fail(input string name);
    sva_errors++;
    $error("%m: %s", name);
  endfunction

  // next status and line from the values before each edge
  logic [15:0] status_expect_q;
  logic [15:0] set_q;
  logic        irq_expect_q;

  always @(posedge clk) begin
    status_expect_q <= (irq_status & ~irq_w1c) | ev_vec;
    set_q           <= ev_vec;
    irq_expect_q    <= |(irq_status & irq_enable);
  end

  a_status_update: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    armed_q |-> irq_status == status_expect_q)
    else fail("a_status_update");

  a_set_wins: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    armed_q |-> (irq_status & set_q) == set_q)
    else fail("a_set_wins");

  a_irq_level: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
    armed_q |-> irq == irq_expect_q)
    else fail("a_irq_level");

endmodule

// -----------------------------------------------------------------------------
// Statistics
// -----------------------------------------------------------------------------
module vz_stats_sva #(
  parameter NUM_CNT = 24,
  parameter CNT_W   = 32
) (
  input wire                clk,
  input wire                rst_n,
  input wire                st_clear,
  input wire [NUM_CNT-1:0]  hit,
  input wire [CNT_W-1:0]    count_q [0:NUM_CNT-1]
);

  // Failures are counted so that a test can read them at its end. Checks
  // start with the first reset, because the state before it is arbitrary.
  int unsigned sva_errors;
  bit          sva_disable;
  bit          armed;
  bit          armed_q;

  initial begin
    sva_errors  = 0;
    sva_disable = 1'b0;
    armed       = 1'b0;
  end

  always @(negedge rst_n)
    armed <= 1'b1;

  // true from the second edge out of reset, once the expected values exist
  always @(posedge clk or negedge rst_n)
    if (!rst_n)
      armed_q <= 1'b0;
    else
      armed_q <= armed & ~sva_disable;

  function void fail(input string name);
    sva_errors++;
    $error("%m: %s", name);
  endfunction

  genvar i;
  generate
    for (i = 0; i < NUM_CNT; i = i + 1) begin : g_cnt
      wire [CNT_W-1:0] count = count_q[i];
      logic [CNT_W-1:0] expect_q;

      // next count from the values before each edge
      always @(posedge clk) begin
        if (st_clear)
          expect_q <= CNT_W'(hit[i]);
        else if (hit[i] && !(&count))
          expect_q <= count + 1'b1;
        else
          expect_q <= count;
      end

      a_count: assert property (@(posedge clk) disable iff (!rst_n || !armed || sva_disable)
        armed_q |-> count == expect_q)
        else fail("a_count");
    end
  endgenerate

endmodule

// -----------------------------------------------------------------------------
// Binds
// -----------------------------------------------------------------------------
bind vz_regs vz_regs_sva #(
  .NUM_ANT        (NUM_ANT),
  .LOG2_NMAX      (LOG2_NMAX)
) u_vz_regs_sva (
  .clk            (clk),
  .rst_n          (rst_n),
  .apb_psel       (apb_psel),
  .apb_penable    (apb_penable),
  .apb_pwrite     (apb_pwrite),
  .apb_paddr      (apb_paddr),
  .apb_pwdata     (apb_pwdata),
  .apb_pstrb      (apb_pstrb),
  .apb_pready     (apb_pready),
  .apb_pslverr    (apb_pslverr),
  .ob_quiet       (ob_quiet),
  .rp_quiet       (rp_quiet),
  .seq_apply      (seq_apply),
  .commit_ok      (u_cfg.commit_ok),
  .reg_srst_req   (reg_srst_req),
  .reg_rx_hold    (reg_rx_hold),
  .reg_act_cfg    (reg_act_cfg),
  .reg_act_tag    (reg_act_tag),
  .reg_pend_cfg   (reg_pend_cfg),
  .reg_pend_valid (reg_pend_valid)
);

bind vz_irq vz_irq_sva u_vz_irq_sva (
  .clk            (clk),
  .rst_n          (rst_n),
  .ev_vec         (ev_vec),
  .irq_enable     (irq_enable),
  .irq_w1c        (irq_w1c),
  .irq_status     (irq_status),
  .irq            (irq)
);

bind vz_stats vz_stats_sva #(
  .NUM_CNT        (NUM_CNT),
  .CNT_W          (CNT_W)
) u_vz_stats_sva (
  .clk            (clk),
  .rst_n          (rst_n),
  .st_clear       (st_clear),
  .hit            (hit),
  .count_q        (count_q)
);
