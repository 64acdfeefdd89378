// acg_sbuf_snap_tmap: time mapping of snapshot capture (sample-buffer chapter, snapshot).
// Function: from one band's segment base (index SEG_SIDX, time SEG_TIME) and TMAP (DECIM,
//   GDELAY; DECIM = 0 acts as 1): with map_i, the start index
//   S = SEG_SIDX + ceil(D / DECIM) for D = T + GDELAY - SEG_TIME > 0, else S = SEG_SIDX;
//   without map_i, S = sidx_i. Then the start time
//   TTAG = SEG_TIME + (S - SEG_SIDX) * DECIM - GDELAY and TTAG_VALID = 1 if S >= SEG_SIDX,
//   else TTAG = 0 and TTAG_VALID = 0. One wide add a cycle: a restoring division with one
//   quotient bit a cycle (17-bit compare) and a shift-and-add product with one multiplier bit
//   a cycle (16-bit add).
// Latency: start_i in cycle t -> done_o (results valid) in t + 122 with map_i (t + 55 when
//   D <= 0), t + 52 without. A start_i while busy restarts with the new operands.
// Handshakes: start_i, done_o one-cycle pulses; the operands are taken with start_i.
module acg_sbuf_snap_tmap (
    // Clock and reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Operands, taken with start_i
    input  logic                                          start_i,
    input  logic                                          map_i,
    input  logic                    [acg_pkg::TIME_W-1:0] time_i,
    input  logic                    [acg_pkg::SIDX_W-1:0] sidx_i,
    input  acg_sbuf_pkg::sbuf_seg_t                       seg_i,
    // Result
    output logic                                          done_o,
    output logic                    [acg_pkg::SIDX_W-1:0] sidx_o,
    output logic                    [acg_pkg::TIME_W-1:0] ttag_o,
    output logic                                          ttag_valid_o
);

  import acg_pkg::*;

  localparam int unsigned DW = 66;  // signed D and the rounded-up dividend
  localparam int unsigned DEC_W = 16;
  localparam int unsigned CNT_W = 7;
  localparam logic [CNT_W-1:0] DIV_STEPS = CNT_W'(DW);
  localparam logic [CNT_W-1:0] MUL_STEPS = CNT_W'(SIDX_W);

  typedef enum logic [3:0] {
    TM_IDLE   = 4'd0,
    TM_ADD_GD = 4'd1,  // X = T + GDELAY
    TM_SUB_ST = 4'd2,  // D = X - SEG_TIME
    TM_ROUND  = 4'd3,  // dividend = D + DECIM - 1 (or S = SEG_SIDX for D <= 0)
    TM_DIV    = 4'd4,  // one quotient bit a cycle
    TM_ADD_Q  = 4'd5,  // S = SEG_SIDX + quotient
    TM_DIFF   = 4'd6,  // S - SEG_SIDX and the segment check
    TM_MUL    = 4'd7,  // one multiplier bit a cycle
    TM_ADD_PT = 4'd8,  // SEG_TIME + product
    TM_SUB_GD = 4'd9,  // - GDELAY
    TM_DONE   = 4'd10
  } tm_state_e;

  tm_state_e              state_q;
  logic      [ CNT_W-1:0] step_q;
  logic      [TIME_W-1:0] time_q;
  logic      [SIDX_W-1:0] sidx_q;
  logic      [SIDX_W-1:0] seg_sidx_q;
  logic      [TIME_W-1:0] seg_time_q;
  logic      [ DEC_W-1:0] decim_q;
  logic      [ DEC_W-1:0] gdelay_q;
  // Wide working register: X, D, dividend (shifted out MSB first), then product.
  logic      [    DW-1:0] acc_q;
  logic      [   DEC_W:0] rem_q;
  logic      [SIDX_W-1:0] quo_q;
  logic                   ttag_valid_q;
  logic      [TIME_W-1:0] ttag_q;

  logic      [   DEC_W:0] rem_shift;
  logic                   rem_ge;
  logic      [   DEC_W:0] mul_hi;
  logic                   done;

  // Restoring division step: shift in the dividend's next bit, subtract DECIM if it fits.
  assign rem_shift = {rem_q[DEC_W-1:0], acc_q[DW-1]};
  assign rem_ge    = (rem_shift >= {1'b0, decim_q});
  // Shift-and-add step: acc_q[63:48] accumulates, acc_q[47:0] holds the multiplier bits.
  assign mul_hi    = {1'b0, acc_q[TIME_W-1:SIDX_W]} + {1'b0, (acc_q[0] ? decim_q : DEC_W'(0))};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TM_IDLE;
      step_q  <= '0;
    end else if (start_i) begin
      state_q <= map_i ? TM_ADD_GD : TM_DIFF;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        TM_IDLE:   state_q <= TM_IDLE;
        TM_ADD_GD: state_q <= TM_SUB_ST;
        TM_SUB_ST: state_q <= TM_ROUND;
        TM_ROUND: begin
          // D <= 0: the start is the segment base.
          state_q <= (acc_q[DW-1] || (acc_q == '0)) ? TM_DIFF : TM_DIV;
          step_q  <= '0;
        end
        TM_DIV: begin
          step_q <= step_q + CNT_W'(1);
          if (step_q == DIV_STEPS - CNT_W'(1)) begin
            state_q <= TM_ADD_Q;
          end
        end
        TM_ADD_Q:  state_q <= TM_DIFF;
        TM_DIFF: begin
          state_q <= TM_MUL;
          step_q  <= '0;
        end
        TM_MUL: begin
          step_q <= step_q + CNT_W'(1);
          if (step_q == MUL_STEPS - CNT_W'(1)) begin
            state_q <= TM_ADD_PT;
          end
        end
        TM_ADD_PT: state_q <= TM_SUB_GD;
        TM_SUB_GD: state_q <= TM_DONE;
        TM_DONE:   state_q <= TM_IDLE;
        default:   state_q <= TM_IDLE;
      endcase
    end
  end

  // Operands
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      time_q     <= time_i;
      seg_sidx_q <= seg_i.seg_sidx;
      seg_time_q <= seg_i.seg_time;
      decim_q    <= (seg_i.decim == '0) ? DEC_W'(1) : seg_i.decim;
      gdelay_q   <= seg_i.gdelay;
    end
  end

  // Datapath: one wide add a cycle.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      sidx_q <= sidx_i;
    end else begin
      unique case (state_q)
        TM_ADD_GD: acc_q <= {2'b00, time_q} + DW'(gdelay_q);
        TM_SUB_ST: acc_q <= acc_q - {2'b00, seg_time_q};
        TM_ROUND: begin
          acc_q  <= acc_q + DW'(decim_q) - DW'(1);
          rem_q  <= '0;
          quo_q  <= '0;
          sidx_q <= seg_sidx_q;
        end
        TM_DIV: begin
          acc_q <= {acc_q[DW-2:0], 1'b0};
          rem_q <= rem_ge ? (rem_shift - {1'b0, decim_q}) : rem_shift;
          quo_q <= {quo_q[SIDX_W-2:0], rem_ge};
        end
        TM_ADD_Q:  sidx_q <= seg_sidx_q + quo_q;
        TM_DIFF: begin
          ttag_valid_q <= (sidx_q >= seg_sidx_q);
          acc_q        <= {2'b00, DEC_W'(0), sidx_q - seg_sidx_q};
        end
        TM_MUL:    acc_q <= {2'b00, mul_hi, acc_q[SIDX_W-1:1]};
        TM_ADD_PT: ttag_q <= seg_time_q + acc_q[TIME_W-1:0];
        TM_SUB_GD: ttag_q <= ttag_valid_q ? (ttag_q - TIME_W'(gdelay_q)) : '0;
        default:   ;
      endcase
    end
  end

  assign done         = (state_q == TM_DONE);
  assign done_o       = done;
  assign sidx_o       = sidx_q;
  assign ttag_o       = ttag_q;
  assign ttag_valid_o = ttag_valid_q;

  // Assertions
`ifndef SYNTHESIS
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o)
  else $error("acg_sbuf_snap_tmap: done is not a pulse");

  a_rem_below_decim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == TM_DIV) |-> (rem_q < {1'b0, decim_q}))
  else $error("acg_sbuf_snap_tmap: division remainder not below the divisor");
`endif

endmodule
