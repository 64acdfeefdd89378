// acg_fe_requant: requantization stages (RQ1, RQ2) of the front-end conditioner.
// Function: t = (Y * G) >>> SH per component (40-bit product, flooring shift); sign = t < 0,
//   magnitude = min(t < 0 ? ~t : t, MAXM) with MAXM = 7 (4-bit stored code) or 1 (2-bit
//   stored code, written as {m, 2'b00}); saturation flags for I and Q.
// Latency: two cycles (FO to RQ1 product, RQ1 to RQ2 code).
// Handshakes: none (valid-tagged, no stall). sat_i_evt_o / sat_q_evt_o pulse with the
//   saturated output; apply_done_o pulses when the output that first uses an update leaves.
// Dynamic G/SH: the working copy follows the host copy while disabled and loads the update
//   snapshot at the output that carries the update flag (the first output whose block holds
//   the update sample).
module acg_fe_requant #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN
) (
    // Clock and reset
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Control
    input  logic                                             run_i,
    input  logic                   [ acg_fe_pkg::GAIN_W-1:0] gain_host_i,
    input  logic                   [acg_fe_pkg::SHIFT_W-1:0] shift_host_i,
    input  logic                   [ acg_fe_pkg::GAIN_W-1:0] gain_snap_i,
    input  logic                   [acg_fe_pkg::SHIFT_W-1:0] shift_snap_i,
    // Filter output
    input  logic                                             fo_valid_i,
    input  logic signed            [  acg_fe_pkg::ACC_W-1:0] fo_y_i_i,
    input  logic signed            [  acg_fe_pkg::ACC_W-1:0] fo_y_q_i,
    input  logic                                             fo_apply_i,
    // RQ2 output
    output logic                                             rq_valid_o,
    output acg_pkg::acg_smp_code_t                           rq_code_i_o,
    output acg_pkg::acg_smp_code_t                           rq_code_q_o,
    // Events
    output logic                                             sat_i_evt_o,
    output logic                                             sat_q_evt_o,
    output logic                                             apply_done_o
);

  import acg_fe_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_fe_requant: invalid configuration");
  end

  localparam bit CODE2 = (CFG.smp_bits == 2);
  localparam int unsigned MAXM = CODE2 ? 1 : 7;

  typedef logic signed [RQ_W-1:0] rq_t;

  // Quantizer result of one component.
  typedef struct packed {
    logic                   sat;
    acg_pkg::acg_smp_code_t code;
  } qres_t;

  logic                                 step;
  logic                   [ GAIN_W-1:0] gain_q;
  logic                   [SHIFT_W-1:0] shift_q;
  logic                   [ GAIN_W-1:0] gain_use;
  logic                   [SHIFT_W-1:0] shift_use;
  // RQ1 register
  logic                                 rq1_valid_q;
  logic                                 rq1_apply_q;
  logic                   [SHIFT_W-1:0] rq1_shift_q;
  rq_t                                  rq1_prod_i_q;
  rq_t                                  rq1_prod_q_q;
  // RQ2 register
  qres_t                                res_i;
  qres_t                                res_q;
  logic                                 rq_valid_q;
  acg_pkg::acg_smp_code_t               rq_code_i_q;
  acg_pkg::acg_smp_code_t               rq_code_q_q;
  logic                                 sat_i_evt_q;
  logic                                 sat_q_evt_q;
  logic                                 apply_done_q;

  assign step      = fo_valid_i & run_i;

  // ------------------------------------------------------------------------------------------
  // RQ1: gain product with the gain in effect for this output
  // ------------------------------------------------------------------------------------------
  assign gain_use  = fo_apply_i ? gain_snap_i : gain_q;
  assign shift_use = fo_apply_i ? shift_snap_i : shift_q;

  always_ff @(posedge clk_i) begin
    if (!run_i) begin
      gain_q  <= gain_host_i;
      shift_q <= shift_host_i;
    end else if (step && fo_apply_i) begin
      gain_q  <= gain_snap_i;
      shift_q <= shift_snap_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      rq1_prod_i_q <= rq_t'(fo_y_i_i) * rq_t'($signed({1'b0, gain_use}));
      rq1_prod_q_q <= rq_t'(fo_y_q_i) * rq_t'($signed({1'b0, gain_use}));
      rq1_shift_q  <= shift_use;
    end
  end

  // ------------------------------------------------------------------------------------------
  // RQ2: flooring shift, mid-rise sign/magnitude code, saturation
  // ------------------------------------------------------------------------------------------
  function automatic qres_t quantize(rq_t prod, logic [SHIFT_W-1:0] sh);
    rq_t               t;
    logic  [ RQ_W-1:0] mr;
    logic  [MAG_W-1:0] mag;
    qres_t             r;
    t           = prod >>> sh;
    // For t < 0 the magnitude is -t - 1, the bitwise complement of t.
    mr          = t[RQ_W-1] ? ~t : t;
    r.sat       = mr > RQ_W'(MAXM);
    mag         = r.sat ? MAG_W'(MAXM) : mr[MAG_W-1:0];
    r.code.sign = t[RQ_W-1];
    r.code.mag  = CODE2 ? {mag[0], 2'b00} : mag;
    return r;
  endfunction

  assign res_i = quantize(rq1_prod_i_q, rq1_shift_q);
  assign res_q = quantize(rq1_prod_q_q, rq1_shift_q);

  always_ff @(posedge clk_i) begin
    if (rq1_valid_q) begin
      rq_code_i_q <= res_i.code;
      rq_code_q_q <= res_q.code;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq1_valid_q  <= 1'b0;
      rq1_apply_q  <= 1'b0;
      rq_valid_q   <= 1'b0;
      sat_i_evt_q  <= 1'b0;
      sat_q_evt_q  <= 1'b0;
      apply_done_q <= 1'b0;
    end else begin
      rq1_valid_q  <= step;
      rq1_apply_q  <= step & fo_apply_i;
      rq_valid_q   <= rq1_valid_q & run_i;
      sat_i_evt_q  <= rq1_valid_q & run_i & res_i.sat;
      sat_q_evt_q  <= rq1_valid_q & run_i & res_q.sat;
      apply_done_q <= rq1_valid_q & run_i & rq1_apply_q;
    end
  end

  assign rq_valid_o   = rq_valid_q;
  assign rq_code_i_o  = rq_code_i_q;
  assign rq_code_q_o  = rq_code_q_q;
  assign sat_i_evt_o  = sat_i_evt_q;
  assign sat_q_evt_o  = sat_q_evt_q;
  assign apply_done_o = apply_done_q;

  // Assertions
`ifndef SYNTHESIS
  // |Y| < 2**29 and G < 2**8, so the 40-bit product cannot overflow.
  a_fo_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step |-> ((fo_y_i_i < (1 <<< 29)) && (fo_y_i_i > -(1 <<< 29)) &&
                (fo_y_q_i < (1 <<< 29)) && (fo_y_q_i > -(1 <<< 29))))
  else $error("acg_fe_requant: filter output beyond its bound");

  a_code2_low_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rq_valid_q && CODE2) |->
      ((rq_code_i_q.mag[1:0] == 2'b00) && (rq_code_q_q.mag[1:0] == 2'b00)))
  else $error("acg_fe_requant: 2-bit code with lower magnitude bits set");
`endif

endmodule
