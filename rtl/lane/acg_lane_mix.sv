// acg_lane_mix: carrier NCO of the active slot, sin/cos table and lane stage 4 (mixing).
// Function: holds the active slot's carrier phase and word. For each word entering stage 1
//   (C0) it forms the word's centre phase PC = (2 CAR_PHASE + (L - 1) CAR_FW) mod 2^33, the
//   table index k = PC[32:27], and advances CAR_PHASE by L CAR_FW. k travels with the word;
//   the 64-entry COS/SIN table is read in the stage-3 cycle and registered, and stage 4
//   forms MI = SI COS + SQ SIN + 64 and MQ = SQ COS - SI SIN + 64 per finger (the rounding
//   constant of rhu(M, 7) is added here; stage 5 takes M >>> 7).
// Latency: k registered at the end of C0; table value at the end of entry + 4; M registered
//   at the end of entry + 5, one cycle after the stage-3 sums. No stall.
// Handshakes: load_i (slot start) loads the next slot's phase and word (nxt_fw_i, held
//   stable before the slot start) in the cycle of its first adv_i; the table pipeline
//   follows adv_i, stage 4 follows sum_valid_i. The table and stage-4 registers are on
//   clk_dp_i, the lane's gated datapath clock.
module acg_lane_mix #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       L   = CFG.lane_smp,
    localparam int unsigned       F   = CFG.num_fingers,
    localparam int unsigned       S_W = ((CFG.smp_bits == 4) ? 8 : 6) + $clog2(CFG.lane_smp),
    localparam int unsigned       M_W = S_W + 8
) (
    // Clock and reset: clk_i for the NCO and the index pipeline (stage 1 .. 3), clk_dp_i
    // (the lane's gated datapath clock) for the table registers and stage 4
    input  logic                                           clk_i,
    input  logic                                           clk_dp_i,
    input  logic                                           rst_ni,
    // Carrier NCO load (slot start) and advance (a word enters stage 1)
    input  logic                                           load_i,
    input  logic        [acg_pkg::NCO_W-1:0]               load_phase_i,
    input  logic        [acg_pkg::NCO_W-1:0]               load_fw_i,
    input  logic        [acg_pkg::NCO_W-1:0]               nxt_fw_i,
    input  logic                                           adv_i,
    // Carrier phase at the next sample of the active slot
    output logic        [acg_pkg::NCO_W-1:0]               car_phase_o,
    // Stage 4 input: stage-3 sums, [f][0] I, [f][1] Q
    input  logic                                           sum_valid_i,
    input  logic signed [             F-1:0][1:0][S_W-1:0] sum_i,
    // Stage 4 output: rounded-up mixed values M + 64
    output logic                                           mix_valid_o,
    output logic signed [             F-1:0][1:0][M_W-1:0] mix_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lane_mix: invalid configuration");
  end

  localparam int unsigned LOG2L = $clog2(L);
  localparam int unsigned K_W = 6;  // table index
  localparam int unsigned TAB_W = 8;  // table value
  localparam int unsigned PC_W = NCO_W + 1;  // centre phase, unit 2^-33 turn
  localparam logic signed [M_W-1:0] RHU7 = M_W'(64);  // rounding constant of rhu(M, 7)

  // ------------------------------------------------------------------------------------------
  // Carrier NCO (C0)
  // ------------------------------------------------------------------------------------------
  logic [NCO_W-1:0] phase_q;
  logic [NCO_W-1:0] fw_q;
  logic [ PC_W-1:0] fw_centre_q;  // (L - 1) CAR_FW mod 2^33 of the active slot
  logic [ PC_W-1:0] nxt_fw_centre_q;  // the same for the next slot's word
  logic [NCO_W-1:0] sel_phase;
  logic [NCO_W-1:0] sel_fw;
  logic [ PC_W-1:0] sel_centre;
  logic [NCO_W-1:0] phase_d;
  logic [  K_W-1:0] k_entry;

  // The centre multiple of the next slot's word, L CAR_FW - CAR_FW sign-extended to 33 bits
  // (the word is signed, turns per sample). The next context is held stable for many cycles
  // before its slot starts, so this register is settled long before load_i.
  always_ff @(posedge clk_i) begin
    nxt_fw_centre_q <= ({nxt_fw_i[NCO_W-1], nxt_fw_i} << LOG2L) - {nxt_fw_i[NCO_W-1], nxt_fw_i};
  end

  // At the slot start the first word uses the loaded phase and word.
  always_comb begin
    sel_phase  = load_i ? load_phase_i : phase_q;
    sel_fw     = load_i ? load_fw_i : fw_q;
    sel_centre = load_i ? nxt_fw_centre_q : fw_centre_q;
  end

  // Centre phase of the word entering now and its table index.
  always_comb begin
    k_entry = K_W'(({sel_phase, 1'b0} + sel_centre) >> (PC_W - K_W));
  end

  // Phase advance by L samples (a boundary word's exact end phase is formed outside).
  always_comb begin
    phase_d = adv_i ? sel_phase + (sel_fw << LOG2L) : sel_phase;
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      fw_q        <= load_fw_i;
      fw_centre_q <= nxt_fw_centre_q;
    end
    if (load_i || adv_i) begin
      phase_q <= phase_d;
    end
  end

  assign car_phase_o = phase_q;

  // ------------------------------------------------------------------------------------------
  // Table index pipeline: C0 -> C1 -> C2 -> stage 2 -> stage 3 (table read)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned KP = 4;  // index registers before the table read
  logic [KP-1:0]          kv_q;
  logic [KP-1:0][K_W-1:0] k_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kv_q <= '0;
    end else begin
      kv_q <= {kv_q[KP-2:0], adv_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      k_q[0] <= k_entry;
    end
    for (int i = 1; i < KP; i++) begin
      if (kv_q[i-1]) begin
        k_q[i] <= k_q[i-1];
      end
    end
  end

  // COS[k] and SIN[k] = COS[(k + 48) mod 64] from the shared table (acg_pkg::cos_tab64).
  logic signed [TAB_W-1:0] cos_q;
  logic signed [TAB_W-1:0] sin_q;

  always_ff @(posedge clk_dp_i) begin
    if (kv_q[KP-1]) begin
      cos_q <= cos_tab64(k_q[KP-1]);
      sin_q <= cos_tab64(k_q[KP-1] + K_W'(48));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 4: carrier mixing, multiplication by exp(-j 2 pi phase)
  // ------------------------------------------------------------------------------------------
  logic signed [F-1:0][1:0][M_W-1:0] mix_d;
  logic signed [F-1:0][1:0][M_W-1:0] mix_q;
  logic                              mix_valid_q;

  always_comb begin
    logic signed [M_W-1:0] si;
    logic signed [M_W-1:0] sq;
    for (int f = 0; f < F; f++) begin
      si          = M_W'($signed(sum_i[f][0]));
      sq          = M_W'($signed(sum_i[f][1]));
      mix_d[f][0] = si * M_W'(cos_q) + sq * M_W'(sin_q) + RHU7;
      mix_d[f][1] = sq * M_W'(cos_q) - si * M_W'(sin_q) + RHU7;
    end
  end

  always_ff @(posedge clk_dp_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_valid_q <= 1'b0;
    end else begin
      mix_valid_q <= sum_valid_i;
    end
  end

  always_ff @(posedge clk_dp_i) begin
    if (sum_valid_i) begin
      mix_q <= mix_d;
    end
  end

  assign mix_valid_o = mix_valid_q;
  assign mix_o       = mix_q;

  // Assertions
`ifndef SYNTHESIS
  // The table read and the stage-3 sums of a word meet in the same cycle.
  a_table_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid_i == $past(kv_q[KP-1]))
  else $error("acg_lane_mix: table value and stage-3 sums out of step");
`endif

endmodule
