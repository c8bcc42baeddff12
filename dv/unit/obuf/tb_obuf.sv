// =============================================================================
// tb_obuf.sv : file-driven player and capture for the output buffer
// =============================================================================

module tb_obuf #(
  parameter LOG2_NMAX = 12,
  parameter DEPTH     = 262144
) (
  input  wire        clk,
  input  wire        go,
  input  wire [31:0] cycles,
  output reg         done
);

`include "vz_defs.vh"
`include "vz_desc.vh"
`include "vz_stream.vh"

  // stimulus word: {valid, sos, eos, sc, csi, seq, tag, ncode, dcode, sym, data}
  localparam STIM_W = 128;
  // control word: {rst_n, srst, tready}
  localparam CTRL_W = 4;

  reg [STIM_W-1:0] stim [0:DEPTH-1];
  reg [CTRL_W-1:0] ctrl [0:DEPTH-1];

  reg                 rst_n;
  reg                 reg_srst_req;
  reg                 sb_tready;
  reg                 dm_valid;
  reg                 dm_sos;
  reg                 dm_eos;
  reg [SC_W-1:0]      dm_sc;
  reg [SB_DATA_W-1:0] dm_data;
  reg [CSI_W-1:0]     dm_csi;
  reg [DESC_W-1:0]    dm_desc;

  wire                sb_tvalid;
  wire [SB_DATA_W-1:0] sb_tdata;
  wire [SB_USER_W-1:0] sb_tuser;
  wire                sb_tlast;
  wire                ob_drop;
  wire                ob_sym_out;
  wire                ob_quiet;

  vz_obuf #(
    .LOG2_NMAX    (LOG2_NMAX)
  ) u_obuf (
    .clk          (clk),
    .rst_n        (rst_n),
    .reg_srst_req (reg_srst_req),
    .reg_out_mode (1'b0),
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
    .ob_quiet     (ob_quiet)
  );

  integer          fd;
  integer          cycle;
  reg              running;
  reg [STIM_W-1:0] word;
  reg [CTRL_W-1:0] control;

  initial begin
    done         = 1'b0;
    running      = 1'b0;
    cycle        = 0;
    rst_n        = 1'b0;
    reg_srst_req = 1'b0;
    sb_tready    = 1'b0;
    dm_valid     = 1'b0;
    dm_sos       = 1'b0;
    dm_eos       = 1'b0;
    dm_sc        = {SC_W{1'b0}};
    dm_data      = {SB_DATA_W{1'b0}};
    dm_csi       = {CSI_W{1'b0}};
    dm_desc      = {DESC_W{1'b0}};
  end

  always @(posedge go) begin
    $readmemh("obuf_stim.hex", stim);
    $readmemh("obuf_ctrl.hex", ctrl);
    fd      = $fopen("obuf_out.txt", "w");
    cycle   = 0;
    done    = 1'b0;
    running = 1'b1;
  end

  // drive the next cycle's values and record this cycle's events
  always @(posedge clk) begin
    if (running) begin
      if (sb_tvalid && sb_tready)
        $fwrite(fd, "B %0d %h %h %0d\n", cycle, sb_tdata, sb_tuser, sb_tlast);
      if (ob_drop)
        $fwrite(fd, "D %0d\n", cycle);
      if (ob_sym_out)
        $fwrite(fd, "S %0d\n", cycle);
      if (ob_quiet)
        $fwrite(fd, "Q %0d\n", cycle);
      if (sb_tvalid)
        $fwrite(fd, "V %0d\n", cycle);
      if (cycle >= cycles) begin
        running <= 1'b0;
        done    <= 1'b1;
        $fclose(fd);
      end else begin
        word    = stim[cycle];
        control = ctrl[cycle];
        rst_n        <= control[2];
        reg_srst_req <= control[1];
        sb_tready    <= control[0];
        dm_valid     <= word[127];
        dm_sos       <= word[126];
        dm_eos       <= word[125];
        dm_sc        <= word[124 -: SC_W];
        dm_csi       <= word[111 -: CSI_W];
        dm_data      <= word[SB_DATA_W-1:0];
        dm_desc      <= {DESC_W{1'b0}};
        dm_desc[DESC_SEQ_LSB +: SEQ_W]    <= word[103 -: SEQ_W];
        dm_desc[DESC_TAG_LSB +: TAG_W]    <= word[87 -: TAG_W];
        dm_desc[DESC_N_LSB +: NCODE_W]    <= word[83 -: NCODE_W];
        dm_desc[DESC_D_LSB +: DCODE_W]    <= word[80 -: DCODE_W];
        dm_desc[DESC_SYM_LSB +: SYMIDX_W] <= word[78 -: SYMIDX_W];
        cycle = cycle + 1;
      end
    end
  end

endmodule
