// acg_reg_cg_guard: answers register accesses to clock-gated units, bus domain.
// Function: range i (BASES[i] .. LASTS[i], inclusive) belongs to the unit whose clock-gate
//   enable is cg_en_i[CG_BIT[i]]. A new request whose address lies in a range with its
//   enable low (and test_mode_i low) is answered here, one cycle after valid, with err = 1
//   and rdata = 0, and never passed on; any other request passes to req_o in the same cycle,
//   and rsp_i passes back unchanged. The decision is registered for the rest of the access.
// Latency: 0 cycles for a passed access; a blocked access is answered 1 cycle after valid.
// Handshakes: the acg_pkg register-port protocol on both sides (request held until the
//   one-cycle ready; a new request is taken in the cycle after ready or later).
module acg_reg_cg_guard #(
    parameter int unsigned                                  N         = 1,
    parameter logic        [N-1:0][acg_pkg::REG_ADDR_W-1:0] BASES     = '0,
    parameter logic        [N-1:0][acg_pkg::REG_ADDR_W-1:0] LASTS     = '1,
    parameter int unsigned                                  CG_W      = 1,
    // Enable bit of each range (index into cg_en_i), 8 bits per range
    parameter logic        [N-1:0][                    7:0] CG_BIT    = '0,
    parameter type                                          reg_req_t = acg_pkg::acg_reg_req_t,
    parameter type                                          reg_rsp_t = acg_pkg::acg_reg_rsp_t
) (
    // Clock and reset (bus domain)
    input  logic                clk_i,
    input  logic                rst_ni,
    // Clock-gate enables (bus-domain register values) and test mode
    input  logic     [CG_W-1:0] cg_en_i,
    input  logic                test_mode_i,
    // Upstream register port (from the requester)
    input  reg_req_t            req_i,
    output reg_rsp_t            rsp_o,
    // Downstream register port (to the decoders)
    output reg_req_t            req_o,
    input  reg_rsp_t            rsp_i
);

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  for (genvar gi = 0; gi < N; gi++) begin : g_check
    if (BASES[gi] > LASTS[gi]) begin : g_order
      $error("acg_reg_cg_guard: range %0d ends before it starts", gi);
    end
    if (int'(CG_BIT[gi]) >= CG_W) begin : g_bit
      $error("acg_reg_cg_guard: range %0d names an enable bit outside cg_en_i", gi);
    end
  end

  logic [N-1:0] gated;
  logic         blocked;
  logic         start;
  logic         pass_q;
  logic         err_q;

  // ------------------------------------------------------------------------------------------
  // Decision at the first cycle of a request: no access open and no answer on the port (in
  // the cycle of an answer the requester still drives the old request).
  // ------------------------------------------------------------------------------------------
  for (genvar gi = 0; gi < N; gi++) begin : g_range
    localparam int unsigned BIT = int'(CG_BIT[gi]);

    assign gated[gi] = (req_i.addr >= BASES[gi]) && (req_i.addr <= LASTS[gi]) && !cg_en_i[BIT];
  end

  assign blocked = (gated != '0) && !test_mode_i;
  assign start   = req_i.valid && !pass_q && !err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
    end else if (start && !blocked && !rsp_i.ready) begin
      pass_q <= 1'b1;
    end else if (rsp_i.ready) begin
      pass_q <= 1'b0;
    end
  end

  // The answer of a blocked access: ready with err for one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else begin
      err_q <= start && blocked;
    end
  end

  always_comb begin
    req_o       = req_i;
    req_o.valid = req_i.valid && (pass_q || (start && !blocked));
  end

  always_comb begin
    rsp_o = rsp_i;
    if (err_q) begin
      rsp_o       = '0;
      rsp_o.ready = 1'b1;
      rsp_o.err   = 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Upstream and downstream ports keep the register-port protocol.
  acg_reg_port_chk #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_up_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_i),
      .rsp_i (rsp_o)
  );

  acg_reg_port_chk #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_down_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_o),
      .rsp_i (rsp_i)
  );

  // A blocked access never reaches the decoders, and no downstream answer overlaps the
  // guard's own.
  a_blocked_not_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_q |-> !req_o.valid && !rsp_i.ready)
  else $error("acg_reg_cg_guard: blocked access passed downstream");

  a_err_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_q |=> !err_q)
  else $error("acg_reg_cg_guard: answer longer than one cycle");

  a_pass_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_q |-> req_i.valid)
  else $error("acg_reg_cg_guard: request dropped during a passed access");

  a_ready_only_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_i.ready |-> (pass_q || start))
  else $error("acg_reg_cg_guard: downstream answer without a passed access");
`endif

endmodule
