// acg_acq_regs: registers of the acquisition engine (core domain, acquisition chapter).
// Function: decodes BASE_ADDR .. BASE_ADDR + 0x7FFF: ACQ_INFO, ACQ_STATUS, ACQ_CAR_AID (RW,
//   reset 174309), ACQ_JOBS, ACQ_CYC_BUSY, ACQ_CYC_JOB, ACQ_CYC_WAIT, ACQ_MAP_DONE (pass dumps
//   completed, JOB_ID and PASS of the last one) and ACQ_GRP_L2 g at
//   0x100 + 4 g for 1 <= g < S (RW), ACQ_SEC_CODE g w at 0x200 + 16 g + 4 w for 0 <= g < S,
//   w = 0 .. 3 (RW, secondary-code bits 32 w .. 32 w + 31 of code group g; 0x040 + 4 w is
//   the same storage as group 0), ACQ_SEC_CFG g at 0x300 + 4 g for 1 <= g < S (RW, SEC_LEN
//   and SEC_START of group g), ACQ_SRCH_STALL, ACQ_PEAK_CFG (RW, reset 0x102) and
//   ACQ_PEAK_FLOOR (RW, reset 0). Any other offset answers err = 1 and changes nothing; a
//   write to an RO register is ignored and answers OKAY; wstrb acts per byte. Keeps the job
//   counter and the cycle counters of the last job (loaded when a result is issued).
// Latency: response registered (acg_reg_resp), one cycle after valid; a write acts at the
//   access edge.
// Handshakes: acg_pkg register port; the requester holds the request until ready.
module acg_acq_regs #(
    parameter  acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type                                         req_t     = acg_pkg::acg_reg_req_t,
    parameter  type                                         rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter  logic              [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h7_0000,
    localparam int unsigned                                 S         = CFG.acq_sections
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Register port
    input  req_t                reg_req_i,
    output rsp_t                reg_rsp_o,
    // Settings
    output logic [ 23:0]        car_aid_o,
    output logic [S-1:0][ 13:0] grp_l2_init_o,  // [0] unused (0): group 0 uses the descriptor
    output logic [S-1:0][ 13:0] grp_l2_out_o,
    output logic [S-1:0][127:0] sec_code_o,     // per code group
    output logic [S-1:0][  6:0] sec_len_o,      // [0] unused (0): group 0 uses the descriptor
    output logic [S-1:0][  6:0] sec_start_o,
    output logic [  2:0]        peak_zc_o,      // ACQ_PEAK_CFG ZC
    output logic [  1:0]        peak_zb_o,      // ACQ_PEAK_CFG ZB
    output logic [ 31:0]        peak_floor_o,   // ACQ_PEAK_FLOOR
    // Status
    input  logic                busy_i,
    input  logic                wait_i,
    input  logic                search_i,
    input  logic                verify_i,
    input  logic [  7:0]        pass_i,
    input  logic [  7:0]        job_id_i,
    // Map dump: running, and the completion of a pass's dump
    input  logic                dump_busy_i,
    input  logic                dump_done_i,
    input  logic [  7:0]        dump_job_i,
    input  logic [  7:0]        dump_pass_i,
    // Result issued, with the job's cycle counters
    input  logic                done_i,
    input  logic [ 31:0]        cyc_busy_i,
    input  logic [ 31:0]        cyc_job_i,
    input  logic [ 31:0]        cyc_wait_i,
    input  logic [ 31:0]        srch_stall_i
);

  import acg_pkg::*;

  localparam int unsigned SPAN_W = 15;  // 0x8000 bytes
  localparam logic [SPAN_W-1:0] R_INFO = 15'h000;
  localparam logic [SPAN_W-1:0] R_STATUS = 15'h004;
  localparam logic [SPAN_W-1:0] R_CAR_AID = 15'h008;
  localparam logic [SPAN_W-1:0] R_JOBS = 15'h010;
  localparam logic [SPAN_W-1:0] R_CYC_BUSY = 15'h014;
  localparam logic [SPAN_W-1:0] R_CYC_JOB = 15'h018;
  localparam logic [SPAN_W-1:0] R_CYC_WAIT = 15'h01C;
  localparam logic [SPAN_W-1:0] R_MAP_DONE = 15'h024;
  localparam logic [SPAN_W-1:0] R_SRCH_STALL = 15'h020;
  localparam logic [SPAN_W-1:0] R_PEAK_CFG = 15'h028;
  localparam logic [SPAN_W-1:0] R_PEAK_FLOOR = 15'h02C;
  localparam logic [2:0] PEAK_ZC_RESET = 3'd2;
  localparam logic [1:0] PEAK_ZB_RESET = 2'd1;
  localparam logic [SPAN_W-1:0] R_GRP_L2 = 15'h100;
  localparam logic [SPAN_W-1:0] R_SEC_CODE = 15'h040;
  localparam logic [SPAN_W-1:0] R_SEC_CODE_G = 15'h200;
  localparam logic [SPAN_W-1:0] R_SEC_CFG = 15'h300;
  localparam int unsigned SEC_WORDS = 4;
  localparam logic [23:0] CAR_AID_RESET = 24'd174309;
  localparam logic [31:0] INFO_VAL = {
    12'd0, 4'(CFG.acq_bins - 1), 8'($clog2(CFG.acq_taps)), 3'd0, 5'(S - 1)
  };

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_regs: invalid configuration");
  end
  if (BASE_ADDR[SPAN_W-1:0] != '0) begin : g_base_check
    $error("acg_acq_regs: BASE_ADDR must be aligned to the 32 KiB range");
  end
  if ((S < 1) || (S > 16)) begin : g_sec_check
    $error("acg_acq_regs: 1 .. 16 sections");
  end

  logic                                   access;
  logic                                   in_range;
  logic [SPAN_W-1:0]                      offset;
  logic                                   mapped;
  logic [      31:0]                      rd_value;
  logic                                   wr_car_aid;
  logic [     S-1:0]                      wr_grp;
  logic [     S-1:0][SEC_WORDS-1:0]       wr_sec;
  logic [     S-1:0][SEC_WORDS-1:0][31:0] sec_code_q;
  logic [     S-1:0]                      wr_sec_cfg;
  logic [     S-1:0][          6:0]       sec_len_q;
  logic [     S-1:0][          6:0]       sec_start_q;
  logic [      31:0]                      status_val;
  logic [      23:0]                      car_aid_q;
  logic                                   wr_peak_cfg;
  logic                                   wr_peak_floor;
  logic [       2:0]                      peak_zc_q;
  logic [       1:0]                      peak_zb_q;
  logic [      31:0]                      peak_floor_q;
  logic [      31:0]                      srch_stall_q;
  logic [     S-1:0][         13:0]       l2_init_q;
  logic [     S-1:0][         13:0]       l2_out_q;
  logic [      31:0]                      jobs_q;
  logic [      31:0]                      cyc_busy_q;
  logic [      31:0]                      cyc_job_q;
  logic [      31:0]                      cyc_wait_q;
  logic                                   unused_wdata;
  logic [      15:0]                      map_cnt_q;
  logic [       7:0]                      map_job_q;
  logic [       7:0]                      map_pass_q;

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  assign in_range = (reg_req_i.addr[REG_ADDR_W-1:SPAN_W] == BASE_ADDR[REG_ADDR_W-1:SPAN_W]);
  assign offset = {reg_req_i.addr[SPAN_W-1:2], 2'b00};
  assign status_val = {
    8'd0, job_id_i, pass_i, 3'd0, dump_busy_i, verify_i, search_i, wait_i, busy_i
  };

  always_comb begin
    mapped        = 1'b0;
    rd_value      = '0;
    wr_car_aid    = 1'b0;
    wr_grp        = '0;
    wr_sec        = '0;
    wr_sec_cfg    = '0;
    wr_peak_cfg   = 1'b0;
    wr_peak_floor = 1'b0;
    if (in_range) begin
      unique case (offset)
        R_INFO: begin
          mapped   = 1'b1;
          rd_value = INFO_VAL;
        end
        R_STATUS: begin
          mapped   = 1'b1;
          rd_value = status_val;
        end
        R_CAR_AID: begin
          mapped     = 1'b1;
          rd_value   = 32'(car_aid_q);
          wr_car_aid = reg_req_i.write;
        end
        R_JOBS: begin
          mapped   = 1'b1;
          rd_value = jobs_q;
        end
        R_CYC_BUSY: begin
          mapped   = 1'b1;
          rd_value = cyc_busy_q;
        end
        R_CYC_JOB: begin
          mapped   = 1'b1;
          rd_value = cyc_job_q;
        end
        R_CYC_WAIT: begin
          mapped   = 1'b1;
          rd_value = cyc_wait_q;
        end
        R_MAP_DONE: begin
          mapped   = 1'b1;
          rd_value = {map_pass_q, map_job_q, map_cnt_q};
        end
        R_SRCH_STALL: begin
          mapped   = 1'b1;
          rd_value = srch_stall_q;
        end
        R_PEAK_CFG: begin
          mapped      = 1'b1;
          rd_value    = {22'd0, peak_zb_q, 5'd0, peak_zc_q};
          wr_peak_cfg = reg_req_i.write;
        end
        R_PEAK_FLOOR: begin
          mapped        = 1'b1;
          rd_value      = peak_floor_q;
          wr_peak_floor = reg_req_i.write;
        end
        default: ;
      endcase
      for (int unsigned g = 1; g < S; g++) begin
        if (offset == SPAN_W'(R_GRP_L2 + 4 * g)) begin
          mapped    = 1'b1;
          rd_value  = {2'd0, l2_out_q[g], 2'd0, l2_init_q[g]};
          wr_grp[g] = reg_req_i.write;
        end
      end
      // Group 0 at 0x040 + 4 w and at 0x200 + 4 w; group g at 0x200 + 16 g + 4 w.
      for (int unsigned w = 0; w < SEC_WORDS; w++) begin
        if (offset == SPAN_W'(R_SEC_CODE + 4 * w)) begin
          mapped       = 1'b1;
          rd_value     = sec_code_q[0][w];
          wr_sec[0][w] = reg_req_i.write;
        end
      end
      for (int unsigned g = 0; g < S; g++) begin
        for (int unsigned w = 0; w < SEC_WORDS; w++) begin
          if (offset == SPAN_W'(32'(R_SEC_CODE_G) + 16 * g + 4 * w)) begin
            mapped       = 1'b1;
            rd_value     = sec_code_q[g][w];
            wr_sec[g][w] = reg_req_i.write;
          end
        end
      end
      for (int unsigned g = 1; g < S; g++) begin
        if (offset == SPAN_W'(R_SEC_CFG + 4 * g)) begin
          mapped        = 1'b1;
          rd_value      = {17'd0, sec_start_q[g], 1'b0, sec_len_q[g]};
          wr_sec_cfg[g] = reg_req_i.write;
        end
      end
    end
  end

  acg_reg_resp #(
      .rsp_t(rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(reg_req_i.valid),
      .req_write_i(reg_req_i.write),
      .reg_rsp_o  (reg_rsp_o),
      .mapped_i   (mapped),
      .rd_value_i (rd_value),
      .access_o   (access)
  );

  // ------------------------------------------------------------------------------------------
  // Settings (per byte)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      car_aid_q <= CAR_AID_RESET;
    end else if (access && wr_car_aid) begin
      for (int i = 0; i < 3; i++) begin
        if (reg_req_i.wstrb[i]) begin
          car_aid_q[8*i+:8] <= reg_req_i.wdata[8*i+:8];
        end
      end
    end
  end

  assign l2_init_q[0] = '0;
  assign l2_out_q[0]  = '0;

  for (genvar g = 1; g < S; g++) begin : g_grp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        l2_init_q[g] <= '0;
        l2_out_q[g]  <= '0;
      end else if (access && wr_grp[g]) begin
        if (reg_req_i.wstrb[0]) begin
          l2_init_q[g][7:0] <= reg_req_i.wdata[7:0];
        end
        if (reg_req_i.wstrb[1]) begin
          l2_init_q[g][13:8] <= reg_req_i.wdata[13:8];
        end
        if (reg_req_i.wstrb[2]) begin
          l2_out_q[g][7:0] <= reg_req_i.wdata[23:16];
        end
        if (reg_req_i.wstrb[3]) begin
          l2_out_q[g][13:8] <= reg_req_i.wdata[29:24];
        end
      end
    end
  end

  for (genvar g = 0; g < S; g++) begin : g_sec
    for (genvar w = 0; w < SEC_WORDS; w++) begin : g_word
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sec_code_q[g][w] <= '0;
        end else if (access && wr_sec[g][w]) begin
          for (int i = 0; i < 4; i++) begin
            if (reg_req_i.wstrb[i]) begin
              sec_code_q[g][w][8*i+:8] <= reg_req_i.wdata[8*i+:8];
            end
          end
        end
      end
    end
    assign sec_code_o[g] = sec_code_q[g];
  end

  assign sec_len_q[0]   = '0;
  assign sec_start_q[0] = '0;

  for (genvar g = 1; g < S; g++) begin : g_sec_cfg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sec_len_q[g]   <= '0;
        sec_start_q[g] <= '0;
      end else if (access && wr_sec_cfg[g]) begin
        if (reg_req_i.wstrb[0]) begin
          sec_len_q[g] <= reg_req_i.wdata[6:0];
        end
        if (reg_req_i.wstrb[1]) begin
          sec_start_q[g] <= reg_req_i.wdata[14:8];
        end
      end
    end
  end

  assign sec_len_o   = sec_len_q;
  assign sec_start_o = sec_start_q;

  // Peak list settings: ACQ_PEAK_CFG ZC [2:0], ZB [9:8]; ACQ_PEAK_FLOOR.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_zc_q <= PEAK_ZC_RESET;
      peak_zb_q <= PEAK_ZB_RESET;
    end else if (access && wr_peak_cfg) begin
      if (reg_req_i.wstrb[0]) begin
        peak_zc_q <= reg_req_i.wdata[2:0];
      end
      if (reg_req_i.wstrb[1]) begin
        peak_zb_q <= reg_req_i.wdata[9:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_floor_q <= '0;
    end else if (access && wr_peak_floor) begin
      for (int i = 0; i < 4; i++) begin
        if (reg_req_i.wstrb[i]) begin
          peak_floor_q[8*i+:8] <= reg_req_i.wdata[8*i+:8];
        end
      end
    end
  end

  assign peak_zc_o    = peak_zc_q;
  assign peak_zb_o    = peak_zb_q;
  assign peak_floor_o = peak_floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srch_stall_q <= '0;
    end else if (done_i) begin
      srch_stall_q <= srch_stall_i;
    end
  end

  // Reserved fields: ACQ_GRP_L2 [15:14] and [31:30], ACQ_CAR_AID [31:24], ACQ_SEC_CFG [7],
  // [31:15].
  assign unused_wdata  = ^{reg_req_i.wdata[31:30], reg_req_i.wdata[15:14], reg_req_i.wdata[7]};
  assign car_aid_o     = car_aid_q;
  assign grp_l2_init_o = l2_init_q;
  assign grp_l2_out_o  = l2_out_q;

  // ------------------------------------------------------------------------------------------
  // Counters of the last job
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q     <= '0;
      cyc_busy_q <= '0;
      cyc_job_q  <= '0;
      cyc_wait_q <= '0;
    end else if (done_i) begin
      jobs_q     <= jobs_q + 32'd1;
      cyc_busy_q <= cyc_busy_i;
      cyc_job_q  <= cyc_job_i;
      cyc_wait_q <= cyc_wait_i;
    end
  end

  // Map dumps completed (wraps), with the JOB_ID and PASS of the last one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_cnt_q  <= '0;
      map_job_q  <= '0;
      map_pass_q <= '0;
    end else if (dump_done_i) begin
      map_cnt_q  <= map_cnt_q + 16'd1;
      map_job_q  <= dump_job_i;
      map_pass_q <= dump_pass_i;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Register port protocol (request held until ready, ready a one-cycle pulse)
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_reg_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_i (reg_rsp_o)
  );

  a_grp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_grp))
  else $error("acg_acq_regs: more than one group register selected");

  a_sec_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({wr_sec, wr_sec_cfg}))
  else $error("acg_acq_regs: more than one secondary-code register selected");
`endif

endmodule
