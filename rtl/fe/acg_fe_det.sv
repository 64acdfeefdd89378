// acg_fe_det: detector of the spectrum monitor of one front-end port (front-end chapter,
//   section Detector).
// Function: on the power stream P[0 .. N-1] of a completed group, finds the local maxima
//   (P[k] > P[k-1], P[k] >= P[k+1], circular), keeps the four largest (equal P: lower bin
//   first), sums all bins; then FLOOR = (sum - sum of the kept peaks) >> L and each entry's
//   RATIO = min(floor(16 P / FLOOR), 65535) by a serial restoring division (65535 when
//   FLOOR = 0), DETECTED = RATIO >= DET_RATIO. The results are published together (group
//   count, registers, DETECT event) and handed to the notch control at the next interval
//   start (dec_trig_o, a block boundary).
// Latency: the results 4 + 18 * NUM cycles after the last bin; the decision at the first
//   sample of the next capture interval (always later, asserted).
// Handshakes: valid only.
module acg_fe_det #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       N   = CFG.fe_mon_points,
    localparam int unsigned       L   = $clog2(N)
) (
    // Clock and reset
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Configuration
    input  logic                                                    run_i,
    input  logic [acg_fe_pkg::RATIO_W-1:0]                          det_ratio_i,
    // Power stream from the monitor
    input  logic                                                    pw_valid_i,
    input  logic [                  L-1:0]                          pw_k_i,
    input  logic [                   28:0]                          pw_p_i,
    input  logic                                                    res_wr_i,
    input  logic                                                    int_start_i,
    // Decision to the notch control
    output logic                                                    dec_trig_o,
    output logic [                    2:0]                          dec_num_o,
    output logic [                    3:0][                    9:0] dec_bin_o,
    output logic [                    3:0][acg_fe_pkg::RATIO_W-1:0] dec_ratio_o,
    // Registers
    output logic [  acg_fe_pkg::CNT_W-1:0]                          mon_cnt_o,
    output logic [  acg_fe_pkg::CNT_W-1:0]                          mon_res_cnt_o,
    output logic [                   28:0]                          floor_o,
    output logic [                    2:0]                          ndet_o,
    output logic [                    3:0][                   31:0] det_word_o,
    output logic                                                    detect_evt_o,
    // Publication pulse (the registers above hold the new group) and whether its spectrum
    // was stored in the result RAM
    output logic                                                    pub_o,
    output logic                                                    pub_stored_o
);

  import acg_fe_pkg::*;

  localparam int unsigned NENT = 4;
  // P of a bin is below 2**PW (chapter bound of the monitor: 2**(2L+9) for 4-bit input
  // levels, 2**(2L+5) for 2-bit levels); the stream carries it in 29 bits.
  localparam int unsigned PW = 2 * (L + ((CFG.smp_bits == 4) ? 5 : 3)) - 1;
  localparam int unsigned SUM_W = PW + L;  // sum of N bins
  localparam int unsigned QB = 17;  // quotient bits before saturation
  localparam int unsigned NUM_W = PW + 4;  // 16 * P
  localparam int unsigned DIV_W = NUM_W + QB;

  if (PW > 29) begin : g_width_check
    $error("acg_fe_det: bin power beyond 29 bits");
  end

  typedef enum logic [2:0] {
    DS_STREAM,  // taking bins (or idle)
    DS_WRAP1,   // bin N-1 against P[N-2] and P[0]
    DS_WRAP0,   // bin 0 against P[N-1] and P[1]
    DS_FLOOR,   // floor
    DS_DIV,     // divisions, one quotient bit a cycle
    DS_PUB      // publish
  } ds_state_e;

  typedef struct packed {
    logic [9:0]    bin;
    logic [PW-1:0] p;
  } ent_t;

  ds_state_e                          state_q;
  logic                               start;
  logic      [   PW-1:0]              pw_p;
  logic                               run_q;
  logic      [   PW-1:0]              pm1_q;
  logic      [   PW-1:0]              pm2_q;
  logic      [   PW-1:0]              p0_q;
  logic      [   PW-1:0]              p1_q;
  logic      [SUM_W-1:0]              sum_q;
  ent_t      [ NENT-1:0]              ent_q;
  logic      [      2:0]              num_q;
  logic                               ins_en;
  ent_t                               ins;
  logic      [   PW-1:0]              ins_l;
  logic      [   PW-1:0]              ins_r;
  logic      [   PW-1:0]              floor_q;
  logic      [      1:0]              di_q;
  logic      [      4:0]              db_q;
  logic      [DIV_W-1:0]              rem_q;
  logic      [   QB-1:0]              quo_q;
  logic      [ NENT-1:0][RATIO_W-1:0] ratio_q;
  logic                               res_seen_q;
  logic                               dec_pend_q;
  // Published
  logic      [      2:0]              pub_num_q;
  logic      [ NENT-1:0][        9:0] pub_bin_q;
  logic      [ NENT-1:0][RATIO_W-1:0] pub_ratio_q;
  logic      [ NENT-1:0]              pub_det_q;
  logic      [CNT_W-1:0]              mon_cnt_q;
  logic      [CNT_W-1:0]              mon_res_cnt_q;
  logic      [   PW-1:0]              pub_floor_q;
  logic                               detect_evt_q;
  logic                               pub_q;
  logic                               pub_stored_q;

  assign start = run_i & ~run_q;
  assign pw_p  = pw_p_i[PW-1:0];

  // The stream's upper power bits are 0 (the monitor's bound, asserted there and below).
  if (PW < 29) begin : g_p_msb
    logic unused_p_msb;
    assign unused_p_msb = ^pw_p_i[28:PW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Local maxima and the four largest: bin k-1 is tested when bin k arrives; the two wrapped
  // bins after the stream.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    ins_en = 1'b0;
    ins    = '0;
    ins_l  = '0;
    ins_r  = '0;
    unique case (state_q)
      DS_STREAM: begin
        ins_en  = pw_valid_i && (pw_k_i >= L'(2));
        ins.bin = 10'(pw_k_i - L'(1));
        ins.p   = pm1_q;
        ins_l   = pm2_q;
        ins_r   = pw_p;
      end
      DS_WRAP1: begin
        ins_en  = 1'b1;
        ins.bin = 10'(N - 1);
        ins.p   = pm1_q;
        ins_l   = pm2_q;
        ins_r   = p0_q;
      end
      DS_WRAP0: begin
        ins_en  = 1'b1;
        ins.bin = '0;
        ins.p   = p0_q;
        ins_l   = pm1_q;
        ins_r   = p1_q;
      end
      default: ;
    endcase
    ins_en = ins_en && (ins.p > ins_l) && (ins.p >= ins_r);
  end

  // Entry e ranks before the new one if its P is larger, or equal with a lower bin.
  function automatic logic ahead(ent_t e, ent_t n);
    return (e.p > n.p) || ((e.p == n.p) && (e.bin < n.bin));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_q <= '0;
      num_q <= '0;
    end else if (!run_i || ((state_q == DS_STREAM) && pw_valid_i && (pw_k_i == '0))) begin
      ent_q <= '0;
      num_q <= '0;
    end else if (ins_en) begin
      for (int unsigned e = 0; e < NENT; e++) begin
        if ((3'(e) < num_q) && ahead(ent_q[e], ins)) begin
          ent_q[e] <= ent_q[e];
        end else if ((e == 0) || (3'(e - 1) < num_q) && ahead(ent_q[(e>0)?e-1 : 0], ins)) begin
          ent_q[e] <= ins;
        end else if (e > 0) begin
          ent_q[e] <= ent_q[(e>0)?e-1 : 0];
        end
      end
      if (num_q < 3'(NENT)) num_q <= num_q + 3'd1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stream history, sum, floor, divisions
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= DS_STREAM;
      di_q       <= '0;
      db_q       <= '0;
      res_seen_q <= 1'b0;
    end else if (!run_i) begin
      state_q    <= DS_STREAM;
      res_seen_q <= 1'b0;
    end else begin
      if (pw_valid_i && res_wr_i) res_seen_q <= 1'b1;
      unique case (state_q)
        DS_STREAM: if (pw_valid_i && (pw_k_i == L'(N - 1))) state_q <= DS_WRAP1;
        DS_WRAP1:  state_q <= DS_WRAP0;
        DS_WRAP0:  state_q <= DS_FLOOR;
        DS_FLOOR: begin
          di_q    <= '0;
          db_q    <= 5'(QB - 1);
          state_q <= (num_q == '0) ? DS_PUB : DS_DIV;
        end
        DS_DIV: begin
          if (db_q == '0) begin
            di_q <= di_q + 2'd1;
            db_q <= 5'(QB - 1);
            if (3'(di_q) == num_q - 3'd1) state_q <= DS_PUB;
          end else begin
            db_q <= db_q - 5'd1;
          end
        end
        default: begin
          state_q    <= DS_STREAM;
          res_seen_q <= 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == DS_STREAM) && pw_valid_i) begin
      pm1_q <= pw_p;
      pm2_q <= pm1_q;
      sum_q <= ((pw_k_i == '0) ? '0 : sum_q) + SUM_W'(pw_p);
      if (pw_k_i == '0) p0_q <= pw_p;
      if (pw_k_i == L'(1)) p1_q <= pw_p;
    end
    if (state_q == DS_FLOOR) begin
      logic [SUM_W-1:0] top;
      top = '0;
      for (int unsigned e = 0; e < NENT; e++) begin
        if (3'(e) < num_q) top = top + SUM_W'(ent_q[e].p);
      end
      floor_q <= PW'((sum_q - top) >> L);
    end
  end

  // Serial restoring division of 16 P by FLOOR: quotient bit db_q of entry di_q a cycle.
  always_ff @(posedge clk_i) begin
    logic [DIV_W-1:0] num;
    logic [DIV_W-1:0] dsh;
    num = DIV_W'(ent_q[di_q].p) << 4;
    dsh = DIV_W'(floor_q) << db_q;
    if (state_q == DS_DIV) begin
      if (db_q == 5'(QB - 1)) begin
        // First bit of an entry: start from 16 P.
        if (num >= dsh) begin
          rem_q <= num - dsh;
          quo_q <= QB'(1) << db_q;
        end else begin
          rem_q <= num;
          quo_q <= '0;
        end
      end else if (rem_q >= dsh) begin
        rem_q <= rem_q - dsh;
        quo_q <= quo_q | (QB'(1) << db_q);
      end
    end
  end

  // Ratio of an entry once its last bit is known: saturated at 65535, 65535 for FLOOR = 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [QB-1:0] q;
    logic          sat;
    if (!rst_ni) begin
      ratio_q <= '0;
    end else if ((state_q == DS_DIV) && (db_q == '0)) begin
      q = quo_q | ((rem_q >= DIV_W'(floor_q)) ? QB'(1) : QB'(0));
      sat = (floor_q == '0) || ((DIV_W'(ent_q[di_q].p) << 4) >= (DIV_W'(floor_q) << QB)) ||
          (q > QB'(16'hFFFF));
      ratio_q[di_q] <= sat ? 16'hFFFF : q[RATIO_W-1:0];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Publication and decision hand-over
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pub_num_q     <= '0;
      pub_bin_q     <= '0;
      pub_ratio_q   <= '0;
      pub_det_q     <= '0;
      pub_floor_q   <= '0;
      mon_cnt_q     <= '0;
      mon_res_cnt_q <= '0;
      detect_evt_q  <= 1'b0;
      dec_pend_q    <= 1'b0;
      pub_q         <= 1'b0;
      pub_stored_q  <= 1'b0;
    end else if (start) begin
      pub_num_q     <= '0;
      pub_bin_q     <= '0;
      pub_ratio_q   <= '0;
      pub_det_q     <= '0;
      pub_floor_q   <= '0;
      mon_cnt_q     <= '0;
      mon_res_cnt_q <= '0;
      detect_evt_q  <= 1'b0;
      dec_pend_q    <= 1'b0;
      pub_q         <= 1'b0;
    end else begin
      detect_evt_q <= 1'b0;
      pub_q        <= 1'b0;
      if (int_start_i) dec_pend_q <= 1'b0;
      if (run_i && (state_q == DS_PUB)) begin
        logic [NENT-1:0] det;
        for (int unsigned e = 0; e < NENT; e++) begin
          det[e] = (3'(e) < num_q) && (ratio_q[e] >= det_ratio_i);
          pub_bin_q[e]   <= (3'(e) < num_q) ? ent_q[e].bin : '0;
          pub_ratio_q[e] <= (3'(e) < num_q) ? ratio_q[e] : '0;
        end
        pub_det_q    <= det;
        pub_num_q    <= num_q;
        pub_floor_q  <= floor_q;
        mon_cnt_q    <= mon_cnt_q + CNT_W'(1);
        detect_evt_q <= |det;
        dec_pend_q   <= 1'b1;
        pub_q        <= 1'b1;
        pub_stored_q <= res_seen_q;
        if (res_seen_q) mon_res_cnt_q <= mon_cnt_q + CNT_W'(1);
      end
    end
  end

  assign dec_trig_o    = int_start_i & dec_pend_q;
  assign dec_num_o     = pub_num_q;
  assign dec_bin_o     = pub_bin_q;
  assign dec_ratio_o   = pub_ratio_q;
  assign mon_cnt_o     = mon_cnt_q;
  assign mon_res_cnt_o = mon_res_cnt_q;
  assign floor_o       = 29'(pub_floor_q);
  assign detect_evt_o  = detect_evt_q;
  assign pub_o         = pub_q;
  assign pub_stored_o  = pub_stored_q;

  always_comb begin
    ndet_o = '0;
    for (int unsigned e = 0; e < NENT; e++) begin
      ndet_o        = ndet_o + 3'(pub_det_q[e]);
      det_word_o[e] = {pub_ratio_q[e], pub_det_q[e], (3'(e) < pub_num_q), 4'd0, pub_bin_q[e]};
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_done_before_interval :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int_start_i |-> ((state_q == DS_STREAM) || !run_i))
  else $error("acg_fe_det: detector still busy at the next capture interval");

  a_entries_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (num_q >= 3'd2) |-> !ahead(
      ent_q[1], ent_q[0]
  ))
  else $error("acg_fe_det: entries out of order");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q))
  else $error("acg_fe_det: unknown state");

  a_power_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pw_valid_i |-> ((32'(pw_p_i) >> PW) == 0))
  else $error("acg_fe_det: bin power beyond its bound");
`endif

endmodule
