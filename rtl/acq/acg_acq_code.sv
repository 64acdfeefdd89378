// acg_acq_code: code feeders and code holding registers of the group-correlator sections.
// Function: one acg_code_feed per section, each started by init_valid_i with its own init
//   struct (code of the section's group, first replica sample (PHASE_START + W + r N) mod LC);
//   the code holding register of section s holds N replica samples, tap t = bit t. shift_i
//   moves every register by one sample (tap t takes tap t + 1, tap N - 1 takes the feeder's
//   present sample) and advances every feeder, so N shifts after the feeders are ready
//   preload the registers and one shift per computing cycle sweeps the phase. The feeders'
//   memory-code clients share one code-RAM client through a round-robin arbiter; a request
//   that waits for the RAM keeps its selection, so the address stays stable until granted.
// Latency: ready_o when every feeder is ready (acg_code_feed latency); code_o registered.
//   Code RAM: the grant is combinational through the arbiter, read data return in the cycle
//   after the grant and go to the feeder that was granted.
// Handshakes: shift_i only with ready_o (asserted). mem_req_o held until mem_gnt_i, with
//   mem_addr_o stable. mem_busy_o: a feeder requests the RAM; a restart (init_valid_i) is
//   allowed only without it, so no feeder withdraws a request.
module acg_acq_code
  import acg_codegen_pkg::*;
#(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S      = CFG.acq_sections,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       ADDR_W = $clog2(CFG.code_slots * CFG.code_chips / MEM_WORD_W)
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Feeder start, per section
    input  logic                                   init_valid_i,
    input  acg_feed_init_t [         S-1:0]        init_i,
    output logic                                   ready_o,
    // Code holding registers (1 = -1)
    input  logic                                   shift_i,
    output logic           [         S-1:0][N-1:0] code_o,
    // Code RAM client
    output logic                                   mem_busy_o,
    output logic                                   mem_req_o,
    output logic           [    ADDR_W-1:0]        mem_addr_o,
    input  logic                                   mem_gnt_i,
    input  logic                                   mem_rvalid_i,
    input  logic           [MEM_WORD_W-1:0]        mem_rdata_i
);

  if (!acg_pkg::cfg_ok(CFG) || (S > acg_acq_pkg::MAX_SEC)) begin : g_cfg_check
    $error("acg_acq_code: invalid configuration");
  end

  localparam int unsigned IDX_W = (S > 1) ? $clog2(S) : 1;

  logic [S-1:0]             feed_ready;
  logic [S-1:0]             feed_chip;
  logic [S-1:0]             feed_req;
  logic [S-1:0][ADDR_W-1:0] feed_addr;
  logic [S-1:0]             feed_gnt;
  logic [S-1:0]             feed_rvalid;
  logic [S-1:0][     N-1:0] code_q;

  // ------------------------------------------------------------------------------------------
  // Feeders and code holding registers
  // ------------------------------------------------------------------------------------------
  for (genvar s = 0; s < S; s++) begin : g_feed
    acg_code_feed #(
        .CFG(CFG)
    ) u_feed (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .init_valid_i(init_valid_i),
        .init_i      (init_i[s]),
        .ready_o     (feed_ready[s]),
        .adv_i       (shift_i),
        .chip_o      (feed_chip[s]),
        .mem_req_o   (feed_req[s]),
        .mem_addr_o  (feed_addr[s]),
        .mem_gnt_i   (feed_gnt[s]),
        .mem_rvalid_i(feed_rvalid[s]),
        .mem_rdata_i (mem_rdata_i)
    );

    always_ff @(posedge clk_i) begin
      if (shift_i) begin
        code_q[s] <= {feed_chip[s], code_q[s][N-1:1]};
      end
    end
  end

  assign ready_o    = &feed_ready;
  assign code_o     = code_q;
  assign mem_busy_o = |feed_req;

  // ------------------------------------------------------------------------------------------
  // Code RAM arbitration: round robin, selection held while the RAM keeps the request waiting
  // ------------------------------------------------------------------------------------------
  logic [IDX_W-1:0] sel_idx;
  logic [IDX_W-1:0] rv_idx_q;  // feeder granted in the previous cycle

  if (S > 1) begin : g_arb
    logic             hold_q;
    logic [IDX_W-1:0] hold_idx_q;
    logic [    S-1:0] arb_req;
    logic [    S-1:0] arb_gnt;
    logic [IDX_W-1:0] arb_idx;

    // A held selection masks the other requests, so the arbiter grants it and its pointer moves
    // past it when the RAM grants.
    assign arb_req = hold_q ? (feed_req & (S'(1) << hold_idx_q)) : feed_req;

    acg_arb_rr #(
        .N(S)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (arb_req),
        .ack_i    (mem_gnt_i),
        .gnt_o    (arb_gnt),
        .gnt_idx_o(arb_idx)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q     <= 1'b0;
        hold_idx_q <= '0;
      end else begin
        hold_q <= mem_req_o && !mem_gnt_i;
        if (mem_req_o && !mem_gnt_i) begin
          hold_idx_q <= arb_idx;
        end
      end
    end

    assign sel_idx   = arb_idx;
    assign mem_req_o = |arb_req;
    assign feed_gnt  = mem_gnt_i ? arb_gnt : '0;
  end else begin : g_single
    assign sel_idx   = '0;
    assign mem_req_o = feed_req[0];
    assign feed_gnt  = S'(mem_gnt_i);
  end

  assign mem_addr_o = feed_addr[sel_idx];

  always_ff @(posedge clk_i) begin
    if (mem_req_o && mem_gnt_i) begin
      rv_idx_q <= sel_idx;
    end
  end

  always_comb begin
    feed_rvalid           = '0;
    feed_rvalid[rv_idx_q] = mem_rvalid_i;
  end

  // Assertions
`ifndef SYNTHESIS
  a_shift_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_i |-> ready_o)
  else $error("acg_acq_code: code registers shifted before every feeder is ready");

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(feed_gnt))
  else $error("acg_acq_code: code RAM grant not one-hot");

  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (feed_gnt & ~feed_req) == '0)
  else $error("acg_acq_code: code RAM grant to a feeder without a request");

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mem_req_o && !mem_gnt_i) |=> (mem_req_o && $stable(
      mem_addr_o
  )))
  else $error("acg_acq_code: code RAM request withdrawn or changed before the grant");

  a_init_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid_i |-> !mem_busy_o)
  else $error("acg_acq_code: feeders restarted with a code RAM request open");
`endif

endmodule
