// acg_fe_iregs: interference registers of one front-end port (sample domain): notch
//   configuration and per-notch control (dynamic), monitor and jamming configuration
//   (static), interference causes (W1C), mask and status, the notch saturation counter and
//   the read-only monitor, detector and notch status words (front-end chapter, registers).
// Function: decode of offsets 0x054 .. 0x0B4 and 0x180 .. 0x1BF for acg_fe_regs, which owns
//   the access sequencing and the response: given the offset and the byte-merged write value
//   it returns hit, read-only class, read value and range error; it updates its registers on
//   wr_go_i. MON_BIN (third-cycle read) is answered by acg_fe_regs from mon_bin_i.
// Latency: combinational decode; registers written at the edge ending the request cycle.
// Handshakes: none of its own (acg_fe_regs sequences the register port).
module acg_fe_iregs #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       NN  = CFG.fe_notches,
    localparam int unsigned       NM  = (NN > 0) ? NN : 1
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Decode (from acg_fe_regs)
    input logic [acg_fe_pkg::OFF_W-1:0] off_i,
    input logic [acg_pkg::REG_DATA_W-1:0] wr_val_i,
    input logic [acg_pkg::REG_DATA_W-1:0] w1c_i,
    input logic en_i,
    input logic wr_go_i,
    input logic cmd_clr_i,
    output logic hit_o,
    output logic ro_o,
    output logic [acg_pkg::REG_DATA_W-1:0] rd_val_o,
    output logic wr_err_o,
    // Register values
    output acg_fe_pkg::fe_ncfg_t ncfg_o,
    output acg_fe_pkg::fe_nhost_arr_t notch_o,
    output logic mon_en_o,
    output logic [2:0] mon_avg_o,
    output logic [acg_fe_pkg::MON_INT_W-1:0] mon_int_o,
    output logic [acg_fe_pkg::RATIO_W-1:0] det_ratio_o,
    output logic jam_en_o,
    output logic [acg_fe_pkg::JAM_RATIO_W-1:0] jam_ratio_o,
    output logic [acg_fe_pkg::JAM_TC_W-1:0] jam_tc_o,
    output logic [9:0] mon_idx_o,
    // Status inputs
    input logic [NM-1:0] eng_i,
    input logic [NM-1:0][acg_fe_pkg::PHASE_W-1:0] theta_i,
    input logic [NM-1:0][1:0] mode_i,
    input logic [NM-1:0][acg_fe_pkg::NHC_W-1:0] engc_i,
    input logic [NM-1:0][acg_fe_pkg::NHC_W-1:0] relc_i,
    input logic [NM-1:0][9:0] bin_i,
    input logic [acg_fe_pkg::CNT_W-1:0] mon_cnt_i,
    input logic [acg_fe_pkg::CNT_W-1:0] mon_res_cnt_i,
    input logic [28:0] det_floor_i,
    input logic [2:0] det_num_i,
    input logic [2:0] det_ndet_i,
    input logic [3:0][31:0] det_word_i,
    input logic [acg_fe_pkg::JAM_E_W-1:0] jam_e_i,
    input logic [acg_fe_pkg::JAM_E_W-1:0] jam_ref_i,
    input logic jam_now_i,
    input logic dump_busy_i,
    input logic [acg_fe_pkg::CNT_W-1:0] dump_cnt_i,
    // Cause events (one-cycle pulses) and the port's interference event
    input logic [acg_fe_pkg::INTF_W-1:0] cause_evt_i,
    input logic nsat_evt_i,
    output logic intf_evt_o
);

  import acg_fe_pkg::*;

  localparam int unsigned DW = acg_pkg::REG_DATA_W;
  localparam int unsigned N = CFG.fe_mon_points;
  localparam int unsigned L = $clog2(N);
  localparam int unsigned R_MIN = 2 * N * (L + 2) + 512;
  localparam int unsigned R_MAX = (1 << MON_INT_W) - 32;

  typedef logic [DW-1:0] word_t;

  fe_ncfg_t                                     ncfg_q;
  fe_nhost_arr_t                                notch_q;
  logic                                         mon_en_q;
  logic          [            2:0]              mon_avg_q;
  logic          [  MON_INT_W-1:0]              mon_int_q;
  logic          [    RATIO_W-1:0]              det_ratio_q;
  logic                                         jam_en_q;
  logic          [JAM_RATIO_W-1:0]              jam_ratio_q;
  logic          [   JAM_TC_W-1:0]              jam_tc_q;
  logic          [            9:0]              mon_idx_q;
  logic          [     INTF_W-1:0]              cause_q;
  logic          [     INTF_W-1:0]              mask_q;
  logic          [      CNT_W-1:0]              cnt_nsat_q;
  logic                                         is_notch;
  logic          [            1:0]              nj;
  logic          [            1:0]              nreg;
  logic                                         nj_ok;

  // Status of notch j padded to the four notch windows (j >= NN reads 0, answers err).
  logic          [  NOTCH_MAX-1:0]              eng4;
  logic          [  NOTCH_MAX-1:0][PHASE_W-1:0] theta4;
  logic          [  NOTCH_MAX-1:0][        1:0] mode4;
  logic          [  NOTCH_MAX-1:0][  NHC_W-1:0] engc4;
  logic          [  NOTCH_MAX-1:0][  NHC_W-1:0] relc4;
  logic          [  NOTCH_MAX-1:0][        9:0] bin4;

  always_comb begin
    eng4   = '0;
    theta4 = '0;
    mode4  = '0;
    engc4  = '0;
    relc4  = '0;
    bin4   = '0;
    for (int unsigned j = 0; j < NN; j++) begin
      eng4[j]   = eng_i[j];
      theta4[j] = theta_i[j];
      mode4[j]  = mode_i[j];
      engc4[j]  = engc_i[j];
      relc4[j]  = relc_i[j];
      bin4[j]   = bin_i[j];
    end
  end

  assign is_notch = (off_i[OFF_W-1:6] == FE_NOTCH[OFF_W-1:6]);
  assign nj       = off_i[5:4];
  assign nreg     = off_i[3:2];
  assign nj_ok    = (32'(nj) < NN);

  // ------------------------------------------------------------------------------------------
  // Read value, hit and read-only class
  // ------------------------------------------------------------------------------------------
  always_comb begin
    rd_val_o = '0;
    hit_o    = 1'b1;
    ro_o     = 1'b0;
    if (is_notch) begin
      hit_o = nj_ok;
      if (nj_ok) begin
        unique case (nreg)
          2'd0: rd_val_o = word_t'({notch_q[nj].track, notch_q[nj].mode});
          2'd1: rd_val_o = notch_q[nj].freq;
          2'd2: begin
            ro_o = 1'b1;
            rd_val_o = word_t'({
              6'd0, bin4[nj], 4'd0, relc4[nj], engc4[nj], mode4[nj], 1'b0, eng4[nj]
            });
          end
          default: begin
            ro_o     = 1'b1;
            rd_val_o = theta4[nj];
          end
        endcase
      end
    end else begin
      unique case (off_i)
        FE_NOTCH_CFG:  rd_val_o = word_t'({3'd0, ncfg_q.step, 4'd0, ncfg_q.k});
        FE_ENG_RATIO:  rd_val_o = word_t'(ncfg_q.eng_ratio);
        FE_REL_RATIO:  rd_val_o = word_t'(ncfg_q.rel_ratio);
        FE_HYST_CNT:   rd_val_o = word_t'({ncfg_q.rel_cnt, 4'd0, ncfg_q.eng_cnt});
        FE_MON_CTRL:   rd_val_o = word_t'({mon_avg_q, 3'd0, mon_en_q});
        FE_MON_INT:    rd_val_o = word_t'(mon_int_q);
        FE_DET_RATIO:  rd_val_o = word_t'(det_ratio_q);
        FE_MON_CNT: begin
          ro_o     = 1'b1;
          rd_val_o = mon_cnt_i;
        end
        FE_MON_RES_CNT: begin
          ro_o     = 1'b1;
          rd_val_o = mon_res_cnt_i;
        end
        FE_MON_IDX:    rd_val_o = word_t'(mon_idx_q);
        FE_MON_BIN:    ro_o = 1'b1;
        FE_DET_FLOOR: begin
          ro_o     = 1'b1;
          rd_val_o = word_t'(det_floor_i);
        end
        FE_DET_STAT: begin
          ro_o     = 1'b1;
          rd_val_o = word_t'({det_ndet_i, 1'b0, det_num_i});
        end
        FE_DET0, FE_DET0 + 12'h4, FE_DET0 + 12'h8, FE_DET0 + 12'hC: begin
          ro_o     = 1'b1;
          rd_val_o = det_word_i[2'((off_i-FE_DET0)>>2)];
        end
        FE_JAM_CTRL:   rd_val_o = word_t'({jam_tc_q, 4'd0, jam_ratio_q, 3'd0, jam_en_q});
        FE_JAM_E: begin
          ro_o     = 1'b1;
          rd_val_o = word_t'(jam_e_i);
        end
        FE_JAM_REF: begin
          ro_o     = 1'b1;
          rd_val_o = word_t'(jam_ref_i);
        end
        FE_INTF_CAUSE: rd_val_o = word_t'(cause_q);
        FE_INTF_MASK:  rd_val_o = word_t'(mask_q);
        FE_INTF_STAT: begin
          ro_o     = 1'b1;
          rd_val_o = {8'd0, 4'(L), 1'b0, 3'(NN), 6'd0, dump_busy_i, jam_now_i, 4'd0, eng4};
        end
        FE_CNT_NSAT: begin
          ro_o     = 1'b1;
          rd_val_o = cnt_nsat_q;
        end
        FE_DUMP_CNT: begin
          ro_o     = 1'b1;
          rd_val_o = dump_cnt_i;
        end
        default:       hit_o = 1'b0;
      endcase
    end
  end

  // Range errors of the written value; static registers while running.
  always_comb begin
    wr_err_o = 1'b0;
    if (is_notch) begin
      wr_err_o = (nreg == 2'd0) && (wr_val_i[1:0] == 2'd3);
    end else begin
      unique case (off_i)
        FE_NOTCH_CFG: begin
          wr_err_o = (wr_val_i[NK_W-1:0] < NK_W'(NK_MIN)) ||
              (wr_val_i[NK_W-1:0] > NK_W'(NK_MAX)) || (wr_val_i[12:8] > NSTEP_W'(NSTEP_MAX));
        end
        FE_HYST_CNT: begin
          wr_err_o = (wr_val_i[3:0] == '0) || (wr_val_i[11:8] == '0);
        end
        FE_MON_CTRL:               wr_err_o = en_i || (wr_val_i[6:4] > 3'(MON_AVG_MAX));
        FE_MON_INT: begin
          wr_err_o = en_i || (wr_val_i[4:0] != '0) || (32'(wr_val_i[MON_INT_W-1:0]) < R_MIN) ||
              (32'(wr_val_i[MON_INT_W-1:0]) > R_MAX);
        end
        FE_DET_RATIO, FE_JAM_CTRL: wr_err_o = en_i;
        FE_MON_IDX:                wr_err_o = (32'(wr_val_i[9:0]) >= N);
        default:                   wr_err_o = 1'b0;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ncfg_q.k         <= NK_RST;
      ncfg_q.step      <= NSTEP_RST;
      ncfg_q.eng_ratio <= ENG_RATIO_RST;
      ncfg_q.rel_ratio <= REL_RATIO_RST;
      ncfg_q.eng_cnt   <= ENG_CNT_RST;
      ncfg_q.rel_cnt   <= REL_CNT_RST;
      for (int unsigned j = 0; j < NOTCH_MAX; j++) begin
        notch_q[j].mode  <= NMODE_OFF;
        notch_q[j].track <= 1'b1;
        notch_q[j].freq  <= '0;
      end
    end else if (wr_go_i) begin
      if (is_notch && nj_ok && (nreg == 2'd0)) begin
        notch_q[nj].mode  <= wr_val_i[1:0];
        notch_q[nj].track <= wr_val_i[2];
      end
      if (is_notch && nj_ok && (nreg == 2'd1)) notch_q[nj].freq <= wr_val_i;
      if (!is_notch) begin
        if (off_i == FE_NOTCH_CFG) begin
          ncfg_q.k    <= wr_val_i[NK_W-1:0];
          ncfg_q.step <= wr_val_i[8+:NSTEP_W];
        end
        if (off_i == FE_ENG_RATIO) ncfg_q.eng_ratio <= wr_val_i[RATIO_W-1:0];
        if (off_i == FE_REL_RATIO) ncfg_q.rel_ratio <= wr_val_i[RATIO_W-1:0];
        if (off_i == FE_HYST_CNT) begin
          ncfg_q.eng_cnt <= wr_val_i[NHC_W-1:0];
          ncfg_q.rel_cnt <= wr_val_i[8+:NHC_W];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_en_q    <= 1'b0;
      mon_avg_q   <= MON_AVG_RST;
      mon_int_q   <= MON_INT_RST;
      det_ratio_q <= DET_RATIO_RST;
      jam_en_q    <= 1'b0;
      jam_ratio_q <= JAM_RATIO_RST;
      jam_tc_q    <= JAM_TC_RST;
      mon_idx_q   <= '0;
      mask_q      <= INTF_MASK_RST;
    end else if (wr_go_i && !is_notch) begin
      if (off_i == FE_MON_CTRL) begin
        mon_en_q  <= wr_val_i[0];
        mon_avg_q <= wr_val_i[6:4];
      end
      if (off_i == FE_MON_INT) mon_int_q <= wr_val_i[MON_INT_W-1:0];
      if (off_i == FE_DET_RATIO) det_ratio_q <= wr_val_i[RATIO_W-1:0];
      if (off_i == FE_JAM_CTRL) begin
        jam_en_q    <= wr_val_i[0];
        jam_ratio_q <= wr_val_i[4+:JAM_RATIO_W];
        jam_tc_q    <= wr_val_i[16+:JAM_TC_W];
      end
      if (off_i == FE_MON_IDX) mon_idx_q <= wr_val_i[9:0];
      if (off_i == FE_INTF_MASK) mask_q <= wr_val_i[INTF_W-1:0];
    end
  end

  // Causes: set by their events, cleared by writing 1 (an event in the same cycle wins).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
    end else begin
      for (int unsigned b = 0; b < INTF_W; b++) begin
        if (cause_evt_i[b]) begin
          cause_q[b] <= 1'b1;
        end else if (wr_go_i && !is_notch && (off_i == FE_INTF_CAUSE) && w1c_i[b]) begin
          cause_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intf_evt_o <= 1'b0;
    end else begin
      intf_evt_o <= |(cause_evt_i & mask_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_nsat_q <= '0;
    end else if (cmd_clr_i) begin
      cnt_nsat_q <= '0;
    end else if (nsat_evt_i) begin
      cnt_nsat_q <= cnt_nsat_q + CNT_W'(1);
    end
  end

  assign ncfg_o      = ncfg_q;
  assign notch_o     = notch_q;
  assign mon_en_o    = mon_en_q;
  assign mon_avg_o   = mon_avg_q;
  assign mon_int_o   = mon_int_q;
  assign det_ratio_o = det_ratio_q;
  assign jam_en_o    = jam_en_q;
  assign jam_ratio_o = jam_ratio_q;
  assign jam_tc_o    = jam_tc_q;
  assign mon_idx_o   = mon_idx_q;

  // Assertions
`ifndef SYNTHESIS
  a_static_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_go_i && !is_notch && ((off_i == FE_MON_CTRL) || (off_i == FE_MON_INT) ||
       (off_i == FE_DET_RATIO) || (off_i == FE_JAM_CTRL))) |-> !en_i)
  else $error("acg_fe_iregs: static interference register written while running");

  a_mode_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(cause_q))
  else $error("acg_fe_iregs: unknown cause bits");
`endif

endmodule
