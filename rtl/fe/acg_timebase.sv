// acg_timebase: sample time base and time capture (sample domain).
// Function: 64-bit count of sample-clock cycles (0 after reset, +1 every edge) sent to every
//   front-end port; the asynchronous time-capture strobe is synchronized (acg_sync_2ff) and
//   its rising edge latches the count into CAP and increments CAP_CNT. Register range of
//   4 KiB at BASE: TIME_LO, TIME_HI (live halves of the count; reads have no side effects),
//   CAP_LO, CAP_HI, CAP_CNT; other offsets answer err. CAP and a one-cycle event in the cycle
//   after each capture go to snapshot capture (cap_time_o, cap_valid_o).
// Latency: CAP = the count 2 to 3 edges after the strobe rises. A register access is
//   answered (ready) in the cycle after the request is first seen.
// Handshakes: register port (acg_pkg protocol). The strobe must stay high and low for at
//   least 2 sample cycles each.
module acg_timebase #(
    parameter type                            req_t = acg_pkg::acg_reg_req_t,
    parameter type                            rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE  = 20'h1_8000
) (
    // Clock and reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Time-capture strobe (asynchronous)
    input  logic                       tcap_i,
    // Time base to the front-end ports
    output logic [acg_pkg::TIME_W-1:0] time_o,
    // Captured time and its event (cycle after the capture) to snapshot capture
    output logic                       cap_valid_o,
    output logic [acg_pkg::TIME_W-1:0] cap_time_o,
    // Register port
    input  req_t                       reg_req_i,
    output rsp_t                       reg_rsp_o
);

  import acg_fe_pkg::*;

  localparam int unsigned DW = acg_pkg::REG_DATA_W;
  localparam int unsigned TW = acg_pkg::TIME_W;

  if (BASE[OFF_W-1:0] != '0) begin : g_base_check
    $error("acg_timebase: BASE must be aligned to 4 KiB");
  end

  logic [   TW-1:0] time_q;
  logic             tcap_sync;
  logic             tcap_prev_q;
  logic             cap_evt;
  logic [   TW-1:0] cap_q;
  logic             cap_valid_q;
  logic [CNT_W-1:0] cap_cnt_q;
  // Register port
  logic             access;
  logic             in_range;
  logic [OFF_W-1:0] off;
  logic             hit;
  logic [   DW-1:0] rd_val;

  // ------------------------------------------------------------------------------------------
  // Count and capture
  // ------------------------------------------------------------------------------------------
  acg_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_sync_tcap (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tcap_i),
      .q_o   (tcap_sync)
  );

  assign cap_evt = tcap_sync & ~tcap_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q      <= '0;
      tcap_prev_q <= 1'b0;
      cap_q       <= '0;
      cap_cnt_q   <= '0;
      cap_valid_q <= 1'b0;
    end else begin
      time_q      <= time_q + TW'(1);
      tcap_prev_q <= tcap_sync;
      cap_valid_q <= cap_evt;
      if (cap_evt) begin
        cap_q     <= time_q;
        cap_cnt_q <= cap_cnt_q + CNT_W'(1);
      end
    end
  end

  assign time_o = time_q;
  assign cap_valid_o = cap_valid_q;
  assign cap_time_o = cap_q;

  // ------------------------------------------------------------------------------------------
  // Register port
  // ------------------------------------------------------------------------------------------
  assign in_range = (reg_req_i.addr[acg_pkg::REG_ADDR_W-1:OFF_W] ==
                     BASE[acg_pkg::REG_ADDR_W-1:OFF_W]);
  assign off = {reg_req_i.addr[OFF_W-1:2], 2'b00};

  always_comb begin
    hit    = in_range;
    rd_val = '0;
    unique case (off)
      TB_TIME_LO: rd_val = time_q[DW-1:0];
      TB_TIME_HI: rd_val = time_q[TW-1:DW];
      TB_CAP_LO:  rd_val = cap_q[DW-1:0];
      TB_CAP_HI:  rd_val = cap_q[TW-1:DW];
      TB_CAP_CNT: rd_val = cap_cnt_q;
      default:    hit = 1'b0;
    endcase
  end

  // Every register is read-only: a write to one is ignored and answers OKAY. The response
  // stage samples TIME_LO and TIME_HI in the cycle the request is first seen.
  acg_reg_resp #(
      .rsp_t(rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(reg_req_i.valid),
      .req_write_i(reg_req_i.write),
      .reg_rsp_o  (reg_rsp_o),
      .mapped_i   (hit),
      .rd_value_i (rd_val),
      .access_o   (access)
  );

  // Unused request bits: write data (all registers are read-only), the byte offset, and the
  // access strobe (no register is written).
  logic unused_req;
  assign unused_req = ^{reg_req_i.wdata, reg_req_i.wstrb, reg_req_i.addr[1:0], access};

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

  a_tcap_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tcap_sync))
  else $error("acg_timebase: unknown time-capture strobe after the synchronizer");
`endif

endmodule
