// acg_reg_bridge: one register access between two asynchronous clock domains.
// Function: four-phase request/acknowledge. The source holds the access in req_hold_q and
//   raises req_lvl_q; the destination sees it through acg_sync_2ff, only then captures the
//   payload (stable while req_lvl_q is high), runs the access on dst_req_o, holds the
//   response in hold registers and raises ack_lvl_q; the source sees it, copies the response
//   and lowers req_lvl_q; the destination lowers ack_lvl_q. No multi-bit value is sampled
//   while it changes; payload and response registers are not reset for that reason.
// Latency: about 1 + 3 dst + (dst access) + 1 dst + 3 src + 1 src cycles to src_rsp_o.ready;
//   the next access starts after ack_lvl_q has returned low (about 3 dst + 3 src more).
// Handshakes: acg_pkg register port on both sides (valid held until the one-cycle ready).
// Clocks: asynchronous; proved for at most two destination edges between two source edges.
// Destination in reset: an alive level, low in reset and for ALIVE_CYCLES after it, crosses
//   to the source; while it is low the source answers err = 1, rdata = 0 in 1 cycle, also
//   for an access waiting for its acknowledge. Accesses wait 3 cycles after a source reset.
// Resets in a transfer: after its own reset or a destination reset the source runs a
//   resynchronization handshake (sync_req_lvl_q / sync_ack_lvl_q), answered by the
//   destination only when idle with the request level low; after its reset the destination
//   ignores a request level until it has seen it low. So no acknowledge of an old access is
//   taken for a new one, and neither side waits forever. An access cut by a source reset may
//   still be performed (answer dropped); one cut by a destination reset is answered err.
module acg_reg_bridge #(
    parameter type         req_t        = acg_pkg::acg_reg_req_t,
    parameter type         rsp_t        = acg_pkg::acg_reg_rsp_t,
    // Destination cycles from reset release to the alive level, so that the source sees the
    // level low after any destination reset: 4 holds for at most two destination edges
    // between two source edges (a destination clock up to twice the source's).
    parameter int unsigned ALIVE_CYCLES = 4
) (
    // Source domain: register port from the requester
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  req_t src_req_i,
    output rsp_t src_rsp_o,
    // Destination domain: register port to the responder
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output req_t dst_req_o,
    input  rsp_t dst_rsp_i
);

  localparam int unsigned ALIVE_CNT_W = $clog2(ALIVE_CYCLES + 1);

  if (ALIVE_CYCLES < 2) begin : g_param_check
    $error("acg_reg_bridge: ALIVE_CYCLES must be at least 2");
  end

  // Source cycles after a source reset before the synchronized alive level is meaningful
  // (the synchronizer flops start from their reset value).
  localparam int unsigned START_CYCLES = 3;

  typedef enum logic [2:0] {
    S_START    = 3'd6,  // after a source reset: wait START_CYCLES, requests wait
    S_DEAD     = 3'd0,  // destination in reset: answer err
    S_SYNC_REQ = 3'd1,  // resynchronization: sync request high, wait for its acknowledge
    S_SYNC_REL = 3'd2,  // resynchronization: sync request low, wait for both acks low
    S_IDLE     = 3'd3,  // ready for an access
    S_WAIT_ACK = 3'd4,  // request level high, wait for the acknowledge
    S_WAIT_REL = 3'd5   // request level low, wait for the acknowledge to return low
  } src_state_e;

  typedef enum logic [2:0] {
    D_WAIT_LOW = 3'd5,  // after a destination reset: ignore a request level still high
    D_IDLE     = 3'd0,  // wait for a sync request or an access request
    D_ACCESS   = 3'd1,  // access on dst_req_o until dst_rsp_i.ready
    D_ACK      = 3'd2,  // acknowledge high until the request level is low
    D_SYNC_LOW = 3'd3,  // resynchronization: wait for the request level low
    D_SYNC_ACK = 3'd4   // resynchronization: sync acknowledge high until sync request low
  } dst_state_e;

  // ------------------------------------------------------------------------------------------
  // Source domain
  // ------------------------------------------------------------------------------------------
  src_state_e                           src_state_q;
  src_state_e                           src_state_d;
  logic                                 req_lvl_q;
  logic                                 req_lvl_d;
  logic                                 sync_req_lvl_q;
  logic                                 sync_req_lvl_d;
  req_t                                 req_hold_q;
  logic                                 src_ready_q;
  logic       [acg_pkg::REG_DATA_W-1:0] src_rdata_q;
  logic                                 src_err_q;
  logic       [acg_pkg::REG_DATA_W-1:0] rsp_rdata_hold_q;
  logic                                 rsp_err_hold_q;
  logic       [                    1:0] start_cnt_q;
  logic                                 start_done;
  logic                                 src_accept;
  logic                                 src_answer_dst;
  logic                                 src_answer_err;
  logic                                 alive_src;
  logic                                 ack_src;
  logic                                 sync_ack_src;
  // Destination domain
  dst_state_e                           dst_state_q;
  dst_state_e                           dst_state_d;
  logic       [        ALIVE_CNT_W-1:0] alive_cnt_q;
  logic                                 alive_done;
  logic                                 alive_q;
  logic                                 ack_lvl_q;
  logic                                 ack_lvl_d;
  logic                                 sync_ack_lvl_q;
  logic                                 sync_ack_lvl_d;
  logic                                 req_dst;
  logic                                 sync_req_dst;
  logic                                 dst_capture;
  logic                                 dst_done;
  req_t                                 dst_req_q;

  // A request is taken only when no answer is on the port: the requester still holds valid
  // in the cycle it sees ready.
  assign src_accept = src_req_i.valid & ~src_ready_q;

  always_comb begin
    src_state_d    = src_state_q;
    src_answer_dst = 1'b0;
    src_answer_err = 1'b0;
    unique case (src_state_q)
      // A sync request is raised only with the sync acknowledge seen low: an acknowledge
      // still high from a handshake cut by a reset or a dead destination would otherwise
      // end the new handshake before the destination has seen it.
      S_START: begin
        if (start_done && !alive_src) begin
          src_state_d = S_DEAD;
        end else if (start_done && !sync_ack_src) begin
          src_state_d = S_SYNC_REQ;
        end
      end
      S_DEAD: begin
        src_answer_err = src_accept;
        if (alive_src) begin
          src_answer_err = 1'b0;
          if (!sync_ack_src) begin
            src_state_d = S_SYNC_REQ;
          end
        end
      end
      S_SYNC_REQ: begin
        if (!alive_src) begin
          src_state_d = S_DEAD;
        end else if (sync_ack_src) begin
          src_state_d = S_SYNC_REL;
        end
      end
      S_SYNC_REL: begin
        if (!alive_src) begin
          src_state_d = S_DEAD;
        end else if (!sync_ack_src && !ack_src) begin
          src_state_d = S_IDLE;
        end
      end
      S_IDLE: begin
        if (!alive_src) begin
          src_state_d    = S_DEAD;
          src_answer_err = src_accept;
        end else if (src_accept) begin
          src_state_d = S_WAIT_ACK;
        end
      end
      S_WAIT_ACK: begin
        if (ack_src) begin
          src_state_d    = S_WAIT_REL;
          src_answer_dst = 1'b1;
        end else if (!alive_src) begin
          src_state_d    = S_DEAD;
          src_answer_err = 1'b1;
        end
      end
      S_WAIT_REL: begin
        if (!ack_src) begin
          src_state_d = S_IDLE;
        end
      end
      default: begin
        src_state_d = S_DEAD;
      end
    endcase
  end

  // The crossing levels are flops of their own (never a decode of the state register), so
  // the remote synchronizer never samples a glitch.
  always_comb begin
    req_lvl_d      = (src_state_d == S_WAIT_ACK);
    sync_req_lvl_d = (src_state_d == S_SYNC_REQ);
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_state_q    <= S_START;
      req_lvl_q      <= 1'b0;
      sync_req_lvl_q <= 1'b0;
    end else begin
      src_state_q    <= src_state_d;
      req_lvl_q      <= req_lvl_d;
      sync_req_lvl_q <= sync_req_lvl_d;
    end
  end

  assign start_done = (start_cnt_q == 2'(START_CYCLES - 1));

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      start_cnt_q <= '0;
    end else if ((src_state_q == S_START) && !start_done) begin
      start_cnt_q <= start_cnt_q + 2'd1;
    end
  end

  // Request payload: loaded only in S_IDLE, so it is stable from the rise of req_lvl_q until
  // the source has seen the acknowledge. Not reset: a reset must not change it while the
  // destination may be capturing it.
  always_ff @(posedge src_clk_i) begin
    if ((src_state_q == S_IDLE) && src_accept) begin
      req_hold_q <= src_req_i;
    end
  end

  // Response to the requester: a one-cycle ready with rdata and err.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_ready_q <= 1'b0;
    end else begin
      src_ready_q <= src_answer_dst | src_answer_err;
    end
  end

  // The response hold registers are stable while ack_lvl_q is high, which covers every
  // cycle in which src_answer_dst can be set.
  always_ff @(posedge src_clk_i) begin
    if (src_answer_dst) begin
      src_rdata_q <= rsp_rdata_hold_q;
      src_err_q   <= rsp_err_hold_q;
    end else if (src_answer_err) begin
      src_rdata_q <= '0;
      src_err_q   <= 1'b1;
    end
  end

  always_comb begin
    src_rsp_o       = '0;
    src_rsp_o.ready = src_ready_q;
    src_rsp_o.rdata = src_rdata_q;
    src_rsp_o.err   = src_err_q;
  end

  acg_sync_2ff #(
      .WIDTH    (3),
      .RESET_VAL(3'b000)
  ) u_sync_to_src (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   ({alive_q, ack_lvl_q, sync_ack_lvl_q}),
      .q_o   ({alive_src, ack_src, sync_ack_src})
  );

  // ------------------------------------------------------------------------------------------
  // Destination domain
  // ------------------------------------------------------------------------------------------

  acg_sync_2ff #(
      .WIDTH    (2),
      .RESET_VAL(2'b00)
  ) u_sync_to_dst (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   ({req_lvl_q, sync_req_lvl_q}),
      .q_o   ({req_dst, sync_req_dst})
  );

  assign dst_done = (dst_state_q == D_ACCESS) & dst_rsp_i.ready;

  // A sync request wins over an access request: the source raises it only with its request
  // level low, so an access request seen with it is an old one.
  always_comb begin
    dst_state_d = dst_state_q;
    dst_capture = 1'b0;
    unique case (dst_state_q)
      // The synchronizer leaves reset low: req_dst shows the source's level only from the
      // second edge after the reset release, and alive_q rises later still.
      D_WAIT_LOW: begin
        if (alive_q && !req_dst) begin
          dst_state_d = D_IDLE;
        end
      end
      D_IDLE: begin
        if (sync_req_dst) begin
          dst_state_d = D_SYNC_LOW;
        end else if (req_dst) begin
          dst_state_d = D_ACCESS;
          dst_capture = 1'b1;
        end
      end
      D_ACCESS: begin
        if (dst_rsp_i.ready) begin
          dst_state_d = D_ACK;
        end
      end
      D_ACK: begin
        if (!req_dst) begin
          dst_state_d = D_IDLE;
        end
      end
      D_SYNC_LOW: begin
        if (!req_dst) begin
          dst_state_d = D_SYNC_ACK;
        end
      end
      D_SYNC_ACK: begin
        if (!sync_req_dst) begin
          dst_state_d = D_IDLE;
        end
      end
      default: begin
        dst_state_d = D_IDLE;
      end
    endcase
  end

  always_comb begin
    ack_lvl_d      = (dst_state_d == D_ACK);
    sync_ack_lvl_d = (dst_state_d == D_SYNC_ACK);
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_state_q    <= D_WAIT_LOW;
      ack_lvl_q      <= 1'b0;
      sync_ack_lvl_q <= 1'b0;
    end else begin
      dst_state_q    <= dst_state_d;
      ack_lvl_q      <= ack_lvl_d;
      sync_ack_lvl_q <= sync_ack_lvl_d;
    end
  end

  // The alive level rises ALIVE_CYCLES destination cycles after the reset release, so every
  // destination reset, however short, gives a low level long enough for the source to see.
  assign alive_done = (alive_cnt_q == ALIVE_CNT_W'(ALIVE_CYCLES - 1));

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      alive_cnt_q <= '0;
      alive_q     <= 1'b0;
    end else begin
      if (!alive_done) begin
        alive_cnt_q <= alive_cnt_q + ALIVE_CNT_W'(1);
      end
      alive_q <= alive_q | alive_done;
    end
  end

  // req_hold_q has been stable for at least two dst_clk_i edges when req_dst rises.
  always_ff @(posedge dst_clk_i) begin
    if (dst_capture) begin
      dst_req_q <= req_hold_q;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_done) begin
      rsp_rdata_hold_q <= dst_rsp_i.rdata;
      rsp_err_hold_q   <= dst_rsp_i.err;
    end
  end

  always_comb begin
    dst_req_o       = dst_req_q;
    dst_req_o.valid = (dst_state_q == D_ACCESS);
  end

  // Assertions
  // Each property is one expression, so that the same text runs in simulation and in the
  // formal proof (dv/formal/reg_bridge.sby: two free clocks with at most two destination
  // edges between two source edges, free resets). Checks that read the other domain's
  // registers are assertion logic only; they compare values, never synchronize.
`ifndef SYNTHESIS
`ifndef FORMAL
  // Both register ports keep the acg_pkg protocol on their own clocks (the checker's
  // implications are outside the proof's property form; the proof checks the bridge's side
  // of both ports below).
  // Source port: requester holds the access until ready; ready one cycle
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_src_port_chk (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .req_i (src_req_i),
      .rsp_i (src_rsp_o)
  );

  // Destination port: the bridge holds the access until the responder's ready
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_dst_port_chk (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .req_i (dst_req_o),
      .rsp_i (dst_rsp_i)
  );
`endif

  // Previous-cycle copies, so that the order and hold checks are one expression.
  logic req_lvl_prev_q;
  logic src_ready_prev_q;
  logic src_from_dst_q;
  logic dst_stall_q;
  req_t dst_req_prev_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      req_lvl_prev_q   <= 1'b0;
      src_ready_prev_q <= 1'b0;
      src_from_dst_q   <= 1'b0;
    end else begin
      req_lvl_prev_q   <= req_lvl_q;
      src_ready_prev_q <= src_ready_q;
      src_from_dst_q   <= src_answer_dst;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_stall_q <= 1'b0;
    end else begin
      dst_stall_q <= dst_req_o.valid & ~dst_rsp_i.ready;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    dst_req_prev_q <= dst_req_o;
  end

  // Four-phase order: the request level rises only after the acknowledge has returned low.
  a_src_req_rise_order :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
      !(req_lvl_q && !req_lvl_prev_q && ack_src))
  else $error("acg_reg_bridge: request raised while the acknowledge is high");

  a_src_levels_exclusive :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) !(req_lvl_q && sync_req_lvl_q))
  else $error("acg_reg_bridge: access and sync requests together");

  a_dst_levels_exclusive :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) !(ack_lvl_q && sync_ack_lvl_q))
  else $error("acg_reg_bridge: access and sync acknowledges together");

  // Source port: ready for one cycle, only to a waiting request; an error answer (destination
  // in reset) carries err = 1 and rdata = 0.
  a_src_ready_one_cycle :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
      !(src_ready_q && src_ready_prev_q))
  else $error("acg_reg_bridge: source ready high for more than one cycle");

  a_src_ready_with_valid :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
      !(src_rsp_o.ready && !src_req_i.valid))
  else $error("acg_reg_bridge: source ready without a request");

  a_src_err_answer :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
      !(src_ready_q && !src_from_dst_q) || (src_err_q && (src_rdata_q == '0)))
  else $error("acg_reg_bridge: error answer with data or without err");

  // Destination port: the access is held until the responder's ready.
  a_dst_req_hold :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
      !dst_stall_q || (dst_req_o == dst_req_prev_q))
  else $error("acg_reg_bridge: destination access withdrawn or changed before ready");

  // Access scoreboard. Counters (modulo 4) of the accesses the source sends, the destination
  // captures and completes, and the source answers from the destination. They start from
  // zero at a point where both sides are idle with every level low, after every reset (an
  // access cut by a reset is answered err or dropped, as the header says, and not counted).
  // From there: at most one access in flight; each capture takes a new access, each answer a
  // new completion; the answer carries the response of the access made with the payload the
  // requester still presents.
  logic                           sb_rst_n;
  logic                           sb_quiet;
  logic                           sb_armed_q;
  logic                           sb_count;
  logic                           src_send;
  logic [                    1:0] sb_send_cnt_q;
  logic [                    1:0] sb_ans_cnt_q;
  logic [                    1:0] sb_cap_cnt_q;
  logic [                    1:0] sb_done_cnt_q;
  req_t                           sb_req_q;
  logic [acg_pkg::REG_DATA_W-1:0] sb_rdata_q;
  logic                           sb_err_q;

  assign sb_rst_n = src_rst_ni & dst_rst_ni;
  assign src_send = (src_state_q == S_IDLE) & alive_src & src_accept;
  assign sb_quiet = (src_state_q == S_IDLE) && (dst_state_q == D_IDLE) && !req_lvl_q &&
      !sync_req_lvl_q && !ack_lvl_q && !sync_ack_lvl_q && !req_dst && !sync_req_dst &&
      !ack_src && !sync_ack_src;
  // The source counters also count in the cycle that arms the scoreboard.
  assign sb_count = sb_armed_q | sb_quiet;

  always_ff @(posedge src_clk_i or negedge sb_rst_n) begin
    if (!sb_rst_n) begin
      sb_armed_q    <= 1'b0;
      sb_send_cnt_q <= '0;
      sb_ans_cnt_q  <= '0;
    end else begin
      sb_armed_q <= sb_count;
      if (!sb_count) begin
        sb_send_cnt_q <= '0;
        sb_ans_cnt_q  <= '0;
      end else begin
        sb_send_cnt_q <= sb_send_cnt_q + 2'(src_send);
        sb_ans_cnt_q  <= sb_ans_cnt_q + 2'(src_answer_dst);
      end
    end
  end

  always_ff @(posedge dst_clk_i or negedge sb_rst_n) begin
    if (!sb_rst_n) begin
      sb_cap_cnt_q  <= '0;
      sb_done_cnt_q <= '0;
    end else if (!sb_armed_q) begin
      sb_cap_cnt_q  <= '0;
      sb_done_cnt_q <= '0;
    end else begin
      sb_cap_cnt_q  <= sb_cap_cnt_q + 2'(dst_capture);
      sb_done_cnt_q <= sb_done_cnt_q + 2'(dst_done);
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_done) begin
      sb_req_q   <= dst_req_q;
      sb_rdata_q <= dst_rsp_i.rdata;
      sb_err_q   <= dst_rsp_i.err;
    end
  end

  a_one_in_flight :
  assert property (@(posedge dst_clk_i) disable iff (!sb_rst_n)
      !sb_armed_q || ((sb_send_cnt_q - sb_cap_cnt_q) <= 2'd1))
  else $error("acg_reg_bridge: more than one access in flight");

  a_capture_new :
  assert property (@(posedge dst_clk_i) disable iff (!sb_rst_n)
      !(sb_armed_q && dst_capture && ((sb_send_cnt_q - sb_cap_cnt_q) != 2'd1)))
  else $error("acg_reg_bridge: access performed twice or without a request");

  a_answer_once :
  assert property (@(posedge src_clk_i) disable iff (!sb_rst_n)
      !sb_armed_q || ((sb_done_cnt_q - sb_ans_cnt_q) <= 2'd1))
  else $error("acg_reg_bridge: completed access not answered");

  a_answer_new :
  assert property (@(posedge src_clk_i) disable iff (!sb_rst_n)
      !(sb_armed_q && src_answer_dst && ((sb_done_cnt_q - sb_ans_cnt_q) != 2'd1)))
  else $error("acg_reg_bridge: answer without a completed access, or answered twice");

  a_answer_match :
  assert property (@(posedge src_clk_i) disable iff (!sb_rst_n)
      !(sb_armed_q && src_ready_q && src_from_dst_q) ||
      ((src_req_i == sb_req_q) && (src_rdata_q == sb_rdata_q) && (src_err_q == sb_err_q)))
  else $error("acg_reg_bridge: answer does not match its request");
`endif

endmodule
