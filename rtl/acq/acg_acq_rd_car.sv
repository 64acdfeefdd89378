// acg_acq_rd_car: coarse carrier removal of the acquisition input reader (acg_acq_rd),
//   stages 0 to 2 of its datapath.
// Function: per word of 8 input samples (formats chapter, section Acquisition engine): the
//   levels of the stored sign/magnitude codes, the carrier phase psi[n] = n FW of each sample
//   (FW the pass's carrier word), the table index k = psi >> 26 into the shared 64-entry
//   COS/SIN table, and the mixed sample y = x e^(-j psi) ([0] I, [1] Q) of each sample.
// Latency: a word taken in cycle T is in stage 0 from T + 1; y_o comes from the stage 2
//   registers (combinational products), the word's stage 1 and 2 registers loaded as the
//   pipeline moves (v0_i, v1_i: stage 0 and 1 valid, from acg_acq_rd_nco). start_i resets
//   the carrier phase and loads the multiples of FW.
// Handshakes: none; adv_i (the pipeline moves) enables the stage registers.
module acg_acq_rd_car #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       W   = acg_pkg::SMP_PER_WORD,
    localparam int unsigned       Y_W = acg_acq_pkg::Y_W
) (
    // Clock
    input  logic                                                    clk_i,
    // Pass start and carrier word (stable from start_i to the end of the pass)
    input  logic                                                    start_i,
    input  logic                 [acg_pkg::NCO_W-1:0]               fw_i,
    // Word taken from the read port (acg_acq_rd_cmd)
    input  logic                                                    word_valid_i,
    input  acg_pkg::acg_smp_iq_t [             W-1:0]               word_i,
    // Pipeline (stage valids from acg_acq_rd_nco)
    input  logic                                                    adv_i,
    input  logic                                                    v0_i,
    input  logic                                                    v1_i,
    // Mixed samples of the word in stage 2
    output logic signed          [             W-1:0][1:0][Y_W-1:0] y_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_rd_car: invalid configuration");
  end

  localparam int unsigned LV_W = 5;  // sample level, -15 .. +15
  localparam int unsigned K_W = 6;  // table index
  localparam int unsigned TAB_W = 8;  // table value
  localparam int unsigned T_W = NCO_W + 3;  // width of the multiples' products

  typedef logic signed [LV_W-1:0] lv_t;
  typedef logic signed [TAB_W-1:0] tab_t;
  typedef logic signed [Y_W-1:0] y_t;

  // Level of a stored component code (formats chapter, section Sample levels).
  function automatic lv_t level(acg_smp_code_t c);
    logic [LV_W-1:0] mag;
    if (CFG.smp_bits == 4) begin
      mag = {1'b0, c.mag, 1'b1};
    end else begin
      mag = {3'b000, c.mag[2], 1'b1};
    end
    return c.sign ? -$signed(mag) : $signed(mag);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Pass constants: multiples of the carrier word
  // ------------------------------------------------------------------------------------------
  logic [W-1:0][NCO_W-1:0] fw_mul_q;  // i FW, i = 0 .. 7

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int i = 0; i < W; i++) begin
        fw_mul_q[i] <= NCO_W'(acg_acq_pkg::rd_mul_small(T_W'(fw_i), i));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 0: word register; levels and carrier table indices
  // ------------------------------------------------------------------------------------------
  acg_smp_iq_t [    W-1:0]          smp0_q;
  logic        [NCO_W-1:0]          ph_q;  // n FW at the word's first sample
  lv_t         [    W-1:0][    1:0] lv0;
  logic        [    W-1:0][K_W-1:0] k0;

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      smp0_q <= word_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ph_q <= '0;
    end else if (adv_i && v0_i) begin
      ph_q <= ph_q + (fw_i << 3);
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      lv0[i][0] = level(smp0_q[i].i);
      lv0[i][1] = level(smp0_q[i].q);
      k0[i]     = K_W'((ph_q + fw_mul_q[i]) >> (NCO_W - K_W));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 1: levels and table indices held
  // ------------------------------------------------------------------------------------------
  lv_t  [W-1:0][    1:0] lv1_q;
  logic [W-1:0][K_W-1:0] k1_q;

  always_ff @(posedge clk_i) begin
    if (adv_i && v0_i) begin
      lv1_q <= lv0;
      k1_q  <= k0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 2: table values and carrier removal
  // ------------------------------------------------------------------------------------------
  lv_t  [W-1:0][1:0] lv2_q;
  tab_t [W-1:0][1:0] cs2_q;  // [i][0] COS, [i][1] SIN
  y_t   [W-1:0][1:0] y2;

  always_ff @(posedge clk_i) begin
    if (adv_i && v1_i) begin
      lv2_q <= lv1_q;
      for (int i = 0; i < W; i++) begin
        cs2_q[i][0] <= cos_tab64(k1_q[i]);
        cs2_q[i][1] <= cos_tab64(k1_q[i] + K_W'(48));
      end
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      y2[i][0] = y_t'($signed(lv2_q[i][0])) * y_t'($signed(cs2_q[i][0])) +
          y_t'($signed(lv2_q[i][1])) * y_t'($signed(cs2_q[i][1]));
      y2[i][1] = y_t'($signed(lv2_q[i][1])) * y_t'($signed(cs2_q[i][0])) -
          y_t'($signed(lv2_q[i][0])) * y_t'($signed(cs2_q[i][1]));
    end
  end

  assign y_o = y2;

endmodule
