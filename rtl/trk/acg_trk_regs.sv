// acg_trk_regs: register block of the tracking-loop engine (core domain).
// Function: decodes BASE_ADDR .. BASE_ADDR + 0x7FFF: loop profiles p < NPROF at 0x100 p
//   (acg_trk_prof), the global block at 0x1000 (TRK_INFO, TRK_STATUS, CLOSE_CNT, REC_CNT,
//   LAT_LAST, LAT_MAX, GAP_MIN, STALL_CNT, CNT_CLR) and the per-channel loop state readback
//   at 0x2000 + 0x20 c (A_LO .. PREV_Q, through the state RAM read port when the fetch does
//   not use it). Unmapped offsets answer err = 1 and change nothing; RO writes are ignored,
//   WO reads return 0. Keeps the counters of the global block.
// Latency: response registered, one cycle after valid; a state readback waits for the
//   read port, then answers one cycle after the read.
// Handshakes: acg_pkg register port; the requester holds the request until ready.
module acg_trk_regs #(
    parameter  acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type                                         req_t     = acg_pkg::acg_reg_req_t,
    parameter  type                                         rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter  logic              [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h9_0000,
    parameter  int unsigned                                 NPROF     = 8,
    // TRK_INFO figures of the datapath form: initiation interval, issue to write-back
    parameter  int unsigned                                 INFO_II   = acg_trk_pkg::TRK_II,
    parameter  int unsigned                                 INFO_WB   = acg_trk_pkg::K_WB,
    localparam int unsigned                                 NL        = CFG.num_lanes,
    localparam int unsigned                                 CH_W      = $clog2(CFG.num_chan),
    localparam int unsigned                                 PIDX_W    = $clog2(NPROF)
) (
    // Clock and reset
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Register port
    input  req_t                                     reg_req_i,
    output rsp_t                                     reg_rsp_o,
    // Active profile: prof_sel_i read in one cycle, prof_o in the next (acg_trk_prof)
    input  logic                        [PIDX_W-1:0] prof_sel_i,
    output acg_trk_pkg::acg_trk_prof_t               prof_o,
    // Loop state readback through the state RAM read port
    output logic                                     st_rd_req_o,
    output logic                        [  CH_W-1:0] st_rd_addr_o,
    input  logic                                     st_rd_gnt_i,
    input  acg_trk_pkg::acg_trk_state_t              st_rd_data_i,
    // Status and events
    input  logic                                     busy_i,
    input  logic                        [    NL-1:0] fifo_nempty_i,
    input  logic                        [    NL-1:0] accept_i,
    input  logic                                     stall_i,
    input  logic                                     issue_i,
    input  logic                                     lat_valid_i,
    input  logic                        [      31:0] lat_i,
    input  logic                                     rec_done_i
);

  import acg_pkg::*;
  import acg_trk_pkg::*;

  localparam int unsigned SPAN_W = 15;  // 0x8000 bytes
  localparam logic [2:0] BLK_PROF = 3'd0;
  localparam logic [2:0] BLK_GLOBAL = 3'd1;
  localparam logic [2:0] BLK_STATE = 3'd2;
  localparam logic [7:0] G_TRK_INFO = 8'h00;
  localparam logic [7:0] G_TRK_STATUS = 8'h04;
  localparam logic [7:0] G_CLOSE_CNT = 8'h08;
  localparam logic [7:0] G_REC_CNT = 8'h0C;
  localparam logic [7:0] G_LAT_LAST = 8'h10;
  localparam logic [7:0] G_LAT_MAX = 8'h14;
  localparam logic [7:0] G_GAP_MIN = 8'h18;
  localparam logic [7:0] G_STALL_CNT = 8'h1C;
  localparam logic [7:0] G_CNT_CLR = 8'h20;
  localparam logic [31:0] TRK_INFO_VAL = {8'(LOCK_LAT), 12'(INFO_WB), 8'(INFO_II), 4'(NPROF)};

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_trk_regs: invalid configuration");
  end
  if (BASE_ADDR[SPAN_W-1:0] != '0) begin : g_base_check
    $error("acg_trk_regs: BASE_ADDR must be aligned to the 32 KiB range");
  end

  logic              access;
  logic              in_range;
  logic [SPAN_W-1:0] offset;
  logic [       2:0] blk;
  logic [      31:0] wmask;
  logic              prof_in;
  logic              prof_hit;
  logic [      31:0] prof_rdata;
  logic              glob_hit;
  logic [      31:0] glob_rdata;
  logic              st_addr_ok;
  logic              is_rb;
  logic              hit;
  logic              do_clr;
  logic              rb_pend_q;
  logic [       2:0] rb_word_q;
  logic              rb_start;
  logic              resp_valid;
  logic              resp_mapped;
  logic [      31:0] resp_value;
  logic              resp_access;
  logic [      31:0] close_cnt_q;
  logic [      31:0] rec_cnt_q;
  logic [      31:0] lat_last_q;
  logic [      31:0] lat_max_q;
  logic [      31:0] gap_min_q;
  logic [      31:0] gap_cnt_q;
  logic              gap_armed_q;
  logic [      31:0] stall_cnt_q;
  logic [      31:0] accept_n;

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  assign access   = reg_req_i.valid & ~reg_rsp_o.ready & ~rb_pend_q;
  assign in_range = (reg_req_i.addr[REG_ADDR_W-1:SPAN_W] == BASE_ADDR[REG_ADDR_W-1:SPAN_W]);
  assign offset   = {reg_req_i.addr[SPAN_W-1:2], 2'b00};
  assign blk      = offset[14:12];

  for (genvar i = 0; i < 4; i++) begin : g_wmask
    assign wmask[8*i+:8] = {8{reg_req_i.wstrb[i]}};
  end

  assign prof_in = in_range && (blk == BLK_PROF) && (32'(offset[11:8]) < NPROF);

  acg_trk_prof #(
      .NPROF(NPROF)
  ) u_prof (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_access_i(access & prof_in),
      .reg_write_i (reg_req_i.write),
      .reg_prof_i  (PIDX_W'(offset[11:8])),
      .reg_offset_i(offset[7:0]),
      .reg_wdata_i (reg_req_i.wdata),
      .reg_wmask_i (wmask),
      .reg_hit_o   (prof_hit),
      .reg_rdata_o (prof_rdata),
      .act_sel_i   (prof_sel_i),
      .act_o       (prof_o)
  );

  // Global block.
  always_comb begin
    glob_hit   = in_range && (blk == BLK_GLOBAL) && (offset[11:8] == '0);
    glob_rdata = '0;
    do_clr     = 1'b0;
    unique case (offset[7:0])
      G_TRK_INFO: glob_rdata = TRK_INFO_VAL;
      G_TRK_STATUS: glob_rdata = {29'd0, 2'(fifo_nempty_i), busy_i};
      G_CLOSE_CNT: glob_rdata = close_cnt_q;
      G_REC_CNT: glob_rdata = rec_cnt_q;
      G_LAT_LAST: glob_rdata = lat_last_q;
      G_LAT_MAX: glob_rdata = lat_max_q;
      G_GAP_MIN: glob_rdata = gap_min_q;
      G_STALL_CNT: glob_rdata = stall_cnt_q;
      G_CNT_CLR:
      do_clr = glob_hit && access && reg_req_i.write && reg_req_i.wstrb[0] && reg_req_i.wdata[0];
      default: glob_hit = 1'b0;
    endcase
  end

  // Loop state readback: channel c at 0x20 c, eight words; reads only, writes ignored.
  assign st_addr_ok   = in_range && (blk == BLK_STATE) && (32'(offset[11:5]) < CFG.num_chan);
  assign is_rb        = st_addr_ok && !reg_req_i.write;
  assign st_rd_req_o  = access && is_rb;
  assign st_rd_addr_o = CH_W'(offset[11:5]);
  assign hit          = (prof_in && prof_hit) || glob_hit || st_addr_ok;

  // ------------------------------------------------------------------------------------------
  // Response. A loop state readback takes two cycles: the access that wins the state RAM
  // read port (st_rd_gnt_i) sets rb_pend_q and is not answered; the responder answers in the
  // next cycle with the RAM word. An access that does not win the port is retried in the
  // next cycle. Every other access is answered in the cycle after it.
  // ------------------------------------------------------------------------------------------
  assign rb_start     = access && is_rb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_pend_q <= 1'b0;
    end else begin
      rb_pend_q <= rb_start && st_rd_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rb_start) begin
      rb_word_q <= offset[4:2];
    end
  end

  assign resp_valid = rb_pend_q || (reg_req_i.valid && !rb_start);

  always_comb begin
    if (rb_pend_q) begin
      resp_mapped = 1'b1;
      resp_value  = st_rd_data_i[32*rb_word_q+:32];
    end else begin
      resp_mapped = hit;
      resp_value  = prof_in ? prof_rdata : glob_rdata;
    end
  end

  acg_reg_resp #(
      .rsp_t(rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(resp_valid),
      .req_write_i(reg_req_i.write),
      .reg_rsp_o  (reg_rsp_o),
      .mapped_i   (resp_mapped),
      .rd_value_i (resp_value),
      .access_o   (resp_access)
  );

  // ------------------------------------------------------------------------------------------
  // Counters
  // ------------------------------------------------------------------------------------------
  always_comb begin
    accept_n = '0;
    for (int l = 0; l < NL; l++) begin
      accept_n = accept_n + 32'(accept_i[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_cnt_q <= '0;
      rec_cnt_q   <= '0;
      lat_last_q  <= '0;
    end else begin
      close_cnt_q <= close_cnt_q + accept_n;
      rec_cnt_q   <= rec_cnt_q + 32'(rec_done_i);
      if (lat_valid_i) begin
        lat_last_q <= lat_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_max_q <= '0;
    end else if (do_clr) begin
      lat_max_q <= '0;
    end else if (lat_valid_i && (lat_i > lat_max_q)) begin
      lat_max_q <= lat_i;
    end
  end

  // Gap between issues: gap_cnt_q holds the cycles since the previous issue (saturating).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_cnt_q   <= '0;
      gap_armed_q <= 1'b0;
    end else if (issue_i) begin
      gap_cnt_q   <= 32'd1;
      gap_armed_q <= 1'b1;
    end else if (gap_cnt_q != '1) begin
      gap_cnt_q <= gap_cnt_q + 32'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_min_q <= '1;
    end else if (do_clr) begin
      gap_min_q <= '1;
    end else if (issue_i && gap_armed_q && (gap_cnt_q < gap_min_q)) begin
      gap_min_q <= gap_cnt_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_cnt_q <= '0;
    end else if (do_clr) begin
      stall_cnt_q <= '0;
    end else if (stall_i && (stall_cnt_q != '1)) begin
      stall_cnt_q <= stall_cnt_q + 32'd1;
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

  a_resp_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (access && !is_rb) == (resp_access && !rb_pend_q))
  else $error("acg_trk_regs: decode and responder disagree on the access cycle");

  a_rb_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_pend_q |-> !access)
  else $error("acg_trk_regs: new access while a readback is pending");

  a_gap_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_i && gap_armed_q) |-> (gap_cnt_q >= 32'(TRK_II)))
  else $error("acg_trk_regs: issues closer than the initiation interval");

  // Cover points
  cp_profile_commit_midrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      access && prof_in && reg_req_i.write && (offset[7:0] == 8'hFC) && reg_req_i.wstrb[0] &&
      reg_req_i.wdata[0] && busy_i);
`endif

endmodule
