// =============================================================================
// vz_chest_engine_sva.sv : bound checks for the transform engine
// =============================================================================

// -----------------------------------------------------------------------------
// Pass handshake, latency, exponent and saturation count
// -----------------------------------------------------------------------------
// Expected res_done cycles are queued at every eng_first from the latency
// table of the specification. An abandon empties the queue.
module vz_chest_engine_sva #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input wire                 clk,
  input wire                 rst_n,
  input wire [1:0]           eng_slot,
  input wire                 eng_valid,
  input wire                 eng_first,
  input wire [3:0]           eng_log2m,
  input wire                 eng_inverse,
  input wire                 eng_fixed,
  input wire                 eng_abandon,
  input wire                 eng_busy,
  input wire                 res_valid,
  input wire                 res_first,
  input wire                 res_last,
  input wire [1:0]           res_ant,
  input wire                 res_sat,
  input wire                 res_done,
  input wire [4:0]           res_exp,
  input wire [LOG2_NMAX+1:0] res_sat_count,
  input wire [LOG2_NMAX-2:0] chain_phase_ok,
  input wire [LOG2_NMAX-2:0] stage_sat
);

  localparam LOG2_MMAX = LOG2_NMAX - 1;
  localparam Q_A       = 3;
  localparam Q_N       = 1 << Q_A;

  // pipeline registers P(m) of the latency table
  function automatic integer pipe_cycles(input integer m);
    if (NUM_ANT == 4)
      case (m)
        5:       pipe_cycles = 35;
        6:       pipe_cycles = 39;
        7:       pipe_cycles = 47;
        8:       pipe_cycles = 51;
        9:       pipe_cycles = 63;
        10:      pipe_cycles = 67;
        default: pipe_cycles = 75;
      endcase
    else
      case (m)
        5:       pipe_cycles = 34;
        6:       pipe_cycles = 36;
        7:       pipe_cycles = 48;
        8:       pipe_cycles = 50;
        9:       pipe_cycles = 62;
        default: pipe_cycles = 64;
      endcase
  endfunction

  // cycles from eng_first to res_done
  function automatic integer done_cycles(input integer m);
    done_cycles = (2 * (1 << m) - 1) * NUM_ANT + pipe_cycles(m);
  endfunction

  wire start = eng_valid && eng_first;

  reg [31:0] cycle;
  reg [31:0] due_q  [0:Q_N-1];
  reg [3:0]  size_q [0:Q_N-1];
  reg [Q_A:0] q_wr;
  reg [Q_A:0] q_rd;
  reg [15:0] in_left;
  reg [3:0]  cfg_log2m;
  reg        cfg_inverse;
  reg        cfg_fixed;
  reg [3:0]  in_flight;
  reg        inverse_flight;
  reg [15:0] out_items;
  reg [15:0] out_sat_items;
  reg        out_open;
  reg        sat_seen;
  reg        sat_told;
  reg        abandon_seen;

  wire [Q_A:0] q_level = q_wr - q_rd;
  wire        q_empty  = q_wr == q_rd;
  wire        due_now  = !q_empty && (due_q[q_rd[Q_A-1:0]] == cycle);
  wire [15:0] pass_len = (16'd1 << size_q[q_rd[Q_A-1:0]]) * NUM_ANT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle          <= 32'd0;
      q_wr           <= {(Q_A+1){1'b0}};
      q_rd           <= {(Q_A+1){1'b0}};
      in_left        <= 16'd0;
      in_flight      <= 4'd0;
      inverse_flight <= 1'b0;
      out_items      <= 16'd0;
      out_sat_items  <= 16'd0;
      out_open       <= 1'b0;
      sat_seen       <= 1'b0;
      sat_told       <= 1'b0;
      abandon_seen   <= 1'b0;
    end else begin
      cycle <= cycle + 32'd1;

      // input windows
      if (eng_abandon)
        in_left <= 16'd0;
      else if (start)
        in_left <= (16'd1 << eng_log2m) * NUM_ANT - 16'd1;
      else if (in_left != 16'd0)
        in_left <= in_left - 16'd1;

      // expected res_done cycles
      if (eng_abandon) begin
        q_rd      <= q_wr;
        in_flight <= 4'd0;
      end else begin
        if (start) begin
          due_q[q_wr[Q_A-1:0]]  <= cycle + done_cycles(eng_log2m);
          size_q[q_wr[Q_A-1:0]] <= eng_log2m;
          q_wr <= q_wr + 1'b1;
        end
        if (due_now)
          q_rd <= q_rd + 1'b1;
        in_flight <= in_flight + {3'd0, start} - {3'd0, due_now};
      end

      if (start) begin
        cfg_log2m   <= eng_log2m;
        cfg_inverse <= eng_inverse;
        cfg_fixed   <= eng_fixed;
      end
      if (eng_abandon || (due_now && in_flight == 4'd1 && !start))
        inverse_flight <= 1'b0;
      else if (start && eng_inverse)
        inverse_flight <= 1'b1;

      // items of the pass on the output
      if (res_valid && res_first) begin
        out_open      <= !res_last;
        out_items     <= 16'd1;
        out_sat_items <= {15'd0, res_sat};
      end else if (res_valid) begin
        out_items     <= out_items + 16'd1;
        out_sat_items <= out_sat_items + {15'd0, res_sat};
        if (res_last)
          out_open <= 1'b0;
      end
      if (eng_abandon)
        out_open <= 1'b0;

      // saturation seen inside against saturation reported, per busy period
      if (!eng_busy && !start) begin
        sat_seen     <= 1'b0;
        sat_told     <= 1'b0;
        abandon_seen <= 1'b0;
      end else begin
        if (|stage_sat)
          sat_seen <= 1'b1;
        if (res_done && res_sat_count != 0)
          sat_told <= 1'b1;
        if (eng_abandon)
          abandon_seen <= 1'b1;
      end
    end
  end

  // input rules
  a_first_slot: assert property (@(posedge clk) disable iff (!rst_n)
    start |-> eng_slot == 2'd0);
  a_size_range: assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (eng_log2m >= 4'd5) && (eng_log2m <= LOG2_MMAX));
  a_input_whole: assert property (@(posedge clk) disable iff (!rst_n)
    (in_left != 16'd0 && !eng_abandon) |-> eng_valid && !eng_first);
  a_input_framed: assert property (@(posedge clk) disable iff (!rst_n)
    eng_valid |-> eng_first || in_left != 16'd0);
  a_start_config: assert property (@(posedge clk) disable iff (!rst_n)
    (start && eng_busy) |->
      eng_log2m == cfg_log2m && eng_inverse == cfg_inverse && eng_fixed == cfg_fixed);
  a_no_start_abandon: assert property (@(posedge clk) disable iff (!rst_n)
    !(start && eng_abandon));

  // every res_done exactly at its latency, and only then
  a_done_on_time: assert property (@(posedge clk) disable iff (!rst_n)
    due_now && !eng_abandon |-> res_done);
  a_done_expected: assert property (@(posedge clk) disable iff (!rst_n)
    res_done |-> due_now);
  a_queue_room: assert property (@(posedge clk) disable iff (!rst_n)
    start |-> q_level < Q_N);
  a_busy: assert property (@(posedge clk) disable iff (!rst_n)
    eng_busy == (in_flight != 4'd0));

  // exponent of the inverse pass known before a forward pass starts
  a_exp_at_done: assert property (@(posedge clk) disable iff (!rst_n)
    (res_exp != $past(res_exp)) |-> res_done);
  a_forward_after_inverse: assert property (@(posedge clk) disable iff (!rst_n)
    (start && !eng_inverse) |-> !inverse_flight);

  // output framing
  a_out_first: assert property (@(posedge clk) disable iff (!rst_n)
    res_first |-> res_valid && res_ant == 2'd0 && !out_open);
  a_out_last: assert property (@(posedge clk) disable iff (!rst_n)
    res_last |-> res_valid && res_ant == NUM_ANT - 1);
  a_out_whole: assert property (@(posedge clk) disable iff (!rst_n)
    (out_open && !eng_abandon && !$past(eng_abandon)) |-> res_valid);
  a_out_outside: assert property (@(posedge clk) disable iff (!rst_n)
    (res_valid && !res_first) |-> out_open);
  a_done_after_last: assert property (@(posedge clk) disable iff (!rst_n)
    res_done |-> $past(res_last));
  a_pass_length: assert property (@(posedge clk) disable iff (!rst_n)
    res_done |-> out_items == pass_len);

  // saturation count
  a_sat_count: assert property (@(posedge clk) disable iff (!rst_n)
    res_done |-> res_sat_count == out_sat_items);
  a_sat_reported: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(eng_busy) |-> !sat_seen || sat_told || abandon_seen);

  // bypass inputs on the slot phase of the chain
  a_chain_phase: assert property (@(posedge clk) disable iff (!rst_n)
    &chain_phase_ok);

endmodule

bind vz_chest_engine vz_chest_engine_sva #(
  .NUM_ANT        (NUM_ANT),
  .LOG2_NMAX      (LOG2_NMAX)
) u_vz_chest_engine_sva (
  .clk            (clk),
  .rst_n          (rst_n),
  .eng_slot       (eng_slot),
  .eng_valid      (eng_valid),
  .eng_first      (eng_first),
  .eng_log2m      (eng_log2m),
  .eng_inverse    (eng_inverse),
  .eng_fixed      (eng_fixed),
  .eng_abandon    (eng_abandon),
  .eng_busy       (eng_busy),
  .res_valid      (res_valid),
  .res_first      (res_first),
  .res_last       (res_last),
  .res_ant        (res_ant),
  .res_sat        (res_sat),
  .res_done       (res_done),
  .res_exp        (res_exp),
  .res_sat_count  (res_sat_count),
  .chain_phase_ok (chain_phase_ok),
  .stage_sat      (stage_sat)
);
