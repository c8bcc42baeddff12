// =============================================================================
// vz_chest_engine.v : transform engine of the DFT interpolation
// =============================================================================

`include "vz_ports.vh"

module vz_chest_engine #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                     clk,
  input  wire                     rst_n,

  // input stream
  output wire [1:0]               eng_slot,
  input  wire                     eng_valid,
  input  wire                     eng_first,
  input  wire [3:0]               eng_log2m,
  input  wire                     eng_inverse,
  input  wire                     eng_fixed,
  input  wire [`VZ_SAMPLE_W-1:0]  eng_i,
  input  wire [`VZ_SAMPLE_W-1:0]  eng_q,
  input  wire                     eng_abandon,
  output wire                     eng_busy,

  // output stream
  output reg                      res_valid,
  output reg                      res_first,
  output reg                      res_last,
  output reg  [1:0]               res_ant,
  output reg  [17:0]              res_i,
  output reg  [17:0]              res_q,
  output reg                      res_sat,
  output reg                      res_done,
  output reg  [4:0]               res_exp,
  output reg  [LOG2_NMAX+1:0]     res_sat_count
);

  localparam SAMPLE_W    = `VZ_SAMPLE_W;
  localparam DATA_W      = 18;
  localparam IN_SHIFT    = DATA_W - SAMPLE_W;
  localparam LOG2_MMAX   = LOG2_NMAX - 1;
  localparam STAGES      = LOG2_MMAX;
  localparam D_TOP       = LOG2_MMAX - 1;
  localparam LOG2M_MIN   = 5;
  localparam STAGE_LAT   = 3;
  localparam TWIDDLE_LAT = 8;
  localparam WAIT_W      = LOG2_NMAX + 4;
  localparam COUNT_W     = LOG2_NMAX + 2;
  localparam MAG_W       = DATA_W - 1;

  // cycles from the input register to the input of stage j
  function integer chain_lat;
    input integer j;
    input integer d_top;
    integer i;
    integer d;
    begin
      chain_lat = 0;
      for (i = 0; i < j; i = i + 1) begin
        d = d_top - i;
        chain_lat = chain_lat + STAGE_LAT +
                    (((d % 2 == 0) && (d >= 2)) ? TWIDDLE_LAT : 0);
      end
    end
  endfunction

  // cycles from the first input item to the first output item
  function integer first_out;
    input integer m;
    input integer d_top;
    input integer num_ant;
    begin
      first_out = ((1 << m) - 1) * num_ant + 2 +
                  (chain_lat(d_top + 1 - m, d_top) % num_ant) +
                  STAGE_LAT * m + TWIDDLE_LAT * ((m - 1) / 2);
    end
  endfunction

  // bit length of a one's complement magnitude
  function [4:0] bit_length;
    input [MAG_W-1:0] mag;
    integer b;
    begin
      bit_length = 5'd0;
      for (b = 0; b < MAG_W; b = b + 1)
        if (mag[b])
          bit_length = b[4:0] + 5'd1;
    end
  endfunction

  // ===========================================================================
  // Slot phase and pass configuration
  // ===========================================================================
  reg  [1:0]           slot_q;
  reg                  cfg_inverse;
  reg  [2:0]           cfg_code;
  reg  [LOG2_MMAX-1:0] cfg_last_pos;
  reg  [STAGES-1:0]    cfg_sel;
  wire                 start;
  wire                 inverse_now;
  wire [2:0]           code_new;
  wire [2:0]           code_now;

  assign eng_slot    = slot_q;
  assign start       = eng_valid & eng_first;
  assign inverse_now = start ? eng_inverse : cfg_inverse;
  assign code_new    = eng_fixed ? eng_log2m[3:1] : 3'd0;
  assign code_now    = start ? code_new : cfg_code;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      slot_q <= 2'd0;
    else if (slot_q == NUM_ANT[1:0] - 2'd1)
      slot_q <= 2'd0;
    else
      slot_q <= slot_q + 2'd1;
  end

  // The fixed schedule keeps the stages d < floor(m/2), so the keep count
  // rides in the N code field of every item.
  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_inverse  <= 1'b0;
      cfg_code     <= 3'd0;
      cfg_last_pos <= {LOG2_MMAX{1'b0}};
      cfg_sel      <= {STAGES{1'b0}};
    end else if (start) begin
      cfg_inverse  <= eng_inverse;
      cfg_code     <= code_new;
      cfg_last_pos <= {LOG2_MMAX{1'b1}} >> (LOG2_MMAX[3:0] - eng_log2m);
      for (s = 0; s < STAGES; s = s + 1)
        cfg_sel[s] <= (eng_log2m == LOG2_MMAX[3:0] - s[3:0]);
    end
  end

  // ===========================================================================
  // Input register and bypass delays
  // ===========================================================================
  // The bypass into stage j is delayed by its chain latency modulo NUM_ANT,
  // so both inputs of a stage see the same slot phase.
  reg               tok_e   [0:NUM_ANT-1];
  reg  [1:0]        slot_e  [0:NUM_ANT-1];
  reg               valid_e [0:NUM_ANT-1];
  reg               sos_e   [0:NUM_ANT-1];
  reg  [2:0]        code_e  [0:NUM_ANT-1];
  reg  [DATA_W-1:0] re_e    [0:NUM_ANT-1];
  reg  [DATA_W-1:0] im_e    [0:NUM_ANT-1];

  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < NUM_ANT; e = e + 1) begin
        tok_e[e]   <= 1'b0;
        slot_e[e]  <= 2'd0;
        valid_e[e] <= 1'b0;
        sos_e[e]   <= 1'b0;
      end
    end else begin
      tok_e[0]   <= 1'b1;
      slot_e[0]  <= slot_q;
      valid_e[0] <= eng_valid;
      sos_e[0]   <= start;
      for (e = 1; e < NUM_ANT; e = e + 1) begin
        tok_e[e]   <= tok_e[e-1];
        slot_e[e]  <= slot_e[e-1];
        valid_e[e] <= valid_e[e-1];
        sos_e[e]   <= sos_e[e-1];
      end
    end
  end

  // inverse passes exchange I and Q
  always @(posedge clk) begin
    code_e[0] <= code_now;
    re_e[0]   <= {(inverse_now ? eng_q : eng_i), {IN_SHIFT{1'b0}}};
    im_e[0]   <= {(inverse_now ? eng_i : eng_q), {IN_SHIFT{1'b0}}};
    for (e = 1; e < NUM_ANT; e = e + 1) begin
      code_e[e] <= code_e[e-1];
      re_e[e]   <= re_e[e-1];
      im_e[e]   <= im_e[e-1];
    end
  end

  // ===========================================================================
  // Stages, largest delay first
  // ===========================================================================
  wire              link_tok   [0:STAGES];
  wire [1:0]        link_slot  [0:STAGES];
  wire              link_valid [0:STAGES];
  wire              link_sos   [0:STAGES];
  wire [2:0]        link_code  [0:STAGES];
  wire              link_sat   [0:STAGES];
  wire [DATA_W-1:0] link_re    [0:STAGES];
  wire [DATA_W-1:0] link_im    [0:STAGES];

  wire              mid_tok    [0:STAGES-1];
  wire [1:0]        mid_slot   [0:STAGES-1];
  wire              mid_valid  [0:STAGES-1];
  wire              mid_sos    [0:STAGES-1];
  wire [2:0]        mid_code   [0:STAGES-1];
  wire              mid_sat    [0:STAGES-1];
  wire [DATA_W-1:0] mid_re     [0:STAGES-1];
  wire [DATA_W-1:0] mid_im     [0:STAGES-1];

  // Phase and saturation taps are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STAGES-1:0] chain_phase_ok;
  wire [STAGES-1:0] stage_sat;
  /* verilator lint_on UNUSEDSIGNAL */

  // the top stage has no chain above it
  assign link_tok[0]   = 1'b0;
  assign link_slot[0]  = 2'd0;
  assign link_valid[0] = 1'b0;
  assign link_sos[0]   = 1'b0;
  assign link_code[0]  = 3'd0;
  assign link_sat[0]   = 1'b0;
  assign link_re[0]    = {DATA_W{1'b0}};
  assign link_im[0]    = {DATA_W{1'b0}};

  genvar j;
  generate
    for (j = 0; j < STAGES; j = j + 1) begin : g_stage
      localparam D     = D_TOP - j;
      localparam DELTA = chain_lat(j, D_TOP) % NUM_ANT;

      // stage input, bypass or chain
      wire              st_tok;
      wire [1:0]        st_slot;
      wire              st_valid;
      wire              st_sos;
      wire [2:0]        st_code;
      wire              st_sat;
      wire [DATA_W-1:0] st_re;
      wire [DATA_W-1:0] st_im;

      assign st_tok   = tok_e[DELTA];
      assign st_slot  = slot_e[DELTA];
      assign st_valid = cfg_sel[j] ? valid_e[DELTA] : link_valid[j];
      assign st_sos   = cfg_sel[j] ? sos_e[DELTA]   : link_sos[j];
      assign st_code  = cfg_sel[j] ? code_e[DELTA]  : link_code[j];
      assign st_sat   = cfg_sel[j] ? 1'b0           : link_sat[j];
      assign st_re    = cfg_sel[j] ? re_e[DELTA]    : link_re[j];
      assign st_im    = cfg_sel[j] ? im_e[DELTA]    : link_im[j];

      assign chain_phase_ok[j] = !link_tok[j] || (link_slot[j] == st_slot);
      assign stage_sat[j]      = mid_valid[j] & mid_sat[j];

      // A one-group line of two antennas is shorter than the stage's
      // three-cycle feedback, so that stage is held in registers.
      if ((D == 0) && (NUM_ANT < 4)) begin : g_pair
        vz_chest_engine_pair #(
          .NUM_ANT    (NUM_ANT),
          .DATA_W     (DATA_W)
        ) u_stage (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_tok     (st_tok),
          .in_slot    (st_slot),
          .in_valid   (st_valid),
          .in_sos     (st_sos),
          .in_ncode   (st_code),
          .in_sat     (st_sat),
          .in_re      (st_re),
          .in_im      (st_im),
          .out_tok    (mid_tok[j]),
          .out_slot   (mid_slot[j]),
          .out_valid  (mid_valid[j]),
          .out_sos    (mid_sos[j]),
          .out_ncode  (mid_code[j]),
          .out_sat    (mid_sat[j]),
          .out_re     (mid_re[j]),
          .out_im     (mid_im[j])
        );
      end else begin : g_sdf
        vz_fft_stage #(
          .NUM_ANT    (NUM_ANT),
          .LOG2_DELAY (D),
          .DATA_W     (DATA_W),
          .KEEP_CODE  (1)
        ) u_stage (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_tok     (st_tok),
          .in_slot    (st_slot),
          .in_valid   (st_valid),
          .in_sos     (st_sos),
          .in_ncode   (st_code),
          .in_sat     (st_sat),
          .in_re      (st_re),
          .in_im      (st_im),
          .out_tok    (mid_tok[j]),
          .out_slot   (mid_slot[j]),
          .out_valid  (mid_valid[j]),
          .out_sos    (mid_sos[j]),
          .out_ncode  (mid_code[j]),
          .out_sat    (mid_sat[j]),
          .out_re     (mid_re[j]),
          .out_im     (mid_im[j])
        );
      end

      // twiddles after the stages of delay 4^k
      if ((D % 2 == 0) && (D >= 2)) begin : g_twiddle
        vz_fft_twiddle #(
          .LOG2_DELAY (D),
          .DATA_W     (DATA_W)
        ) u_twiddle (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_tok     (mid_tok[j]),
          .in_slot    (mid_slot[j]),
          .in_valid   (mid_valid[j]),
          .in_sos     (mid_sos[j]),
          .in_ncode   (mid_code[j]),
          .in_sat     (mid_sat[j]),
          .in_re      (mid_re[j]),
          .in_im      (mid_im[j]),
          .out_tok    (link_tok[j+1]),
          .out_slot   (link_slot[j+1]),
          .out_valid  (link_valid[j+1]),
          .out_sos    (link_sos[j+1]),
          .out_ncode  (link_code[j+1]),
          .out_sat    (link_sat[j+1]),
          .out_re     (link_re[j+1]),
          .out_im     (link_im[j+1])
        );
      end else begin : g_direct
        assign link_tok[j+1]   = mid_tok[j];
        assign link_slot[j+1]  = mid_slot[j];
        assign link_valid[j+1] = mid_valid[j];
        assign link_sos[j+1]   = mid_sos[j];
        assign link_code[j+1]  = mid_code[j];
        assign link_sat[j+1]   = mid_sat[j];
        assign link_re[j+1]    = mid_re[j];
        assign link_im[j+1]    = mid_im[j];
      end
    end
  endgenerate

  // ===========================================================================
  // Abandoned passes
  // ===========================================================================
  // Items of an abandoned pass leave ahead of the next pass, so the output
  // stays closed until the first item of the first pass started after it.
  wire [WAIT_W-1:0] first_rom [0:15];
  reg               drop_q;
  reg               armed_q;
  reg  [WAIT_W-1:0] wait_q;

  genvar r;
  generate
    for (r = 0; r < 16; r = r + 1) begin : g_first_rom
      if ((r >= LOG2M_MIN) && (r <= LOG2_MMAX)) begin : g_size
        localparam integer WAIT = first_out(r, D_TOP, NUM_ANT) - 3;

        assign first_rom[r] = WAIT[WAIT_W-1:0];
      end else begin : g_none
        assign first_rom[r] = {WAIT_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q  <= 1'b0;
      armed_q <= 1'b0;
      wait_q  <= {WAIT_W{1'b0}};
    end else if (eng_abandon) begin
      drop_q  <= 1'b1;
      armed_q <= 1'b0;
    end else if (drop_q & !armed_q & start) begin
      armed_q <= 1'b1;
      wait_q  <= first_rom[eng_log2m];
    end else if (armed_q) begin
      if (wait_q == {WAIT_W{1'b0}}) begin
        drop_q  <= 1'b0;
        armed_q <= 1'b0;
      end else begin
        wait_q <= wait_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output, peak and saturation count
  // ===========================================================================
  wire                 fin_valid;
  wire                 fin_sos;
  wire [1:0]           fin_slot;
  wire                 fin_sat;
  wire [DATA_W-1:0]    fin_re;
  wire [DATA_W-1:0]    fin_im;
  wire                 fin_open;
  wire                 fin_last;
  wire [MAG_W-1:0]     fin_mag;
  reg  [LOG2_MMAX-1:0] pos_q;
  reg  [MAG_W-1:0]     peak_q;
  reg  [COUNT_W-1:0]   sat_count_q;

  assign fin_valid = link_valid[STAGES];
  assign fin_sos   = link_sos[STAGES];
  assign fin_slot  = link_slot[STAGES];
  assign fin_sat   = link_sat[STAGES];
  assign fin_re    = link_re[STAGES];
  assign fin_im    = link_im[STAGES];
  assign fin_open  = fin_valid & !drop_q & !eng_abandon;
  assign fin_last  = fin_open & (fin_slot == NUM_ANT[1:0] - 2'd1) &
                     (pos_q == cfg_last_pos);
  assign fin_mag   = (fin_re[DATA_W-1] ? ~fin_re[MAG_W-1:0] : fin_re[MAG_W-1:0]) |
                     (fin_im[DATA_W-1] ? ~fin_im[MAG_W-1:0] : fin_im[MAG_W-1:0]);

  // output position in groups
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      pos_q <= {LOG2_MMAX{1'b0}};
    else if (fin_valid & (fin_slot == 2'd0))
      pos_q <= fin_sos ? {LOG2_MMAX{1'b0}} : pos_q + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q      <= {MAG_W{1'b0}};
      sat_count_q <= {COUNT_W{1'b0}};
    end else if (fin_valid & fin_sos) begin
      peak_q      <= fin_mag;
      sat_count_q <= {{(COUNT_W-1){1'b0}}, fin_sat};
    end else if (fin_valid) begin
      peak_q      <= peak_q | fin_mag;
      sat_count_q <= sat_count_q + {{(COUNT_W-1){1'b0}}, fin_sat};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res_first <= 1'b0;
      res_last  <= 1'b0;
      res_done  <= 1'b0;
    end else begin
      res_valid <= fin_open;
      res_first <= fin_open & fin_sos;
      res_last  <= fin_last;
      res_done  <= res_last & !eng_abandon;
    end
  end

  always @(posedge clk) begin
    res_ant <= fin_slot;
    res_sat <= fin_sat;
    res_i   <= cfg_inverse ? fin_im : fin_re;
    res_q   <= cfg_inverse ? fin_re : fin_im;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_exp       <= 5'd0;
      res_sat_count <= {COUNT_W{1'b0}};
    end else if (res_last & !eng_abandon) begin
      res_exp       <= bit_length(peak_q);
      res_sat_count <= sat_count_q;
    end
  end

  // ===========================================================================
  // Passes in flight
  // ===========================================================================
  reg [2:0] flight_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      flight_q <= 3'd0;
    else if (eng_abandon)
      flight_q <= 3'd0;
    else
      flight_q <= flight_q + {2'd0, start} - {2'd0, res_done};
  end

  assign eng_busy = flight_q != 3'd0;

endmodule
