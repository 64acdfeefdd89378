// acg_fml_chan_own: formal harness of acg_chan_own (dv/formal/chan_own.sby), smallest
//   configuration (8 channels, one lane).
// Function: the host command port keeps its rule (valid held with the same channel and
//   command until op_done_o); a model of the initialization sequencer is busy from each
//   init_req_o until its done is acknowledged and reports done (held until acknowledged)
//   for the requested channel only; every other input (handover requests and enable,
//   scheduler idle flags, event ready, shadow check, captures, overruns, commits, status
//   writes, the done event's kind and fields) is free. Reset in the first step, free after.
//   The properties are the assertions of acg_chan_own: one owner per channel (none exactly
//   when FREE, an owner change only through FREE), one ownership operation a cycle (a
//   handover and a host release never both win), a handover only of the lowest FREE channel
//   with the next generation, no host operation on a channel in INIT, and the flag rules.
// Latency: none (harness).
// Handshakes: as acg_chan_own's ports, above.
module acg_fml_chan_own
  import acg_pkg::*;
  import acg_chan_pkg::*;
#(
    parameter  acg_cfg_t    CFG  = ACG_CFG_SMALL,
    localparam int unsigned NCH  = CFG.num_chan,
    localparam int unsigned NL   = CFG.num_lanes,
    localparam int unsigned IDXW = (NCH > 1) ? $clog2(NCH) : 1
) (
    // Clock and reset
    input logic                               clk_i,
    input logic                               rst_ni,
    // Host command port
    input logic                               op_valid_i,
    input logic          [IDXW-1:0]           op_chan_i,
    input acg_chan_cmd_e                      op_cmd_i,
    // Handover
    input logic                               ho_valid_i,
    input logic          [     7:0]           ho_job_i,
    input logic                               ho_en_i,
    input logic                               ho_block_i,
    // Initialization sequencer: done, the done event
    input logic                               init_done_i,
    input acg_chan_ev_t                       init_ev_i,
    // Scheduler and lanes
    input logic          [ NCH-1:0]           sched_idle_i,
    input logic                               ev_ready_i,
    input logic          [ NCH-1:0]           shadow_ok_i,
    input logic                               cap_valid_i,
    input logic          [IDXW-1:0]           cap_chan_i,
    input logic                               ovr_valid_i,
    input logic          [IDXW-1:0]           ovr_chan_i,
    input logic          [  NL-1:0]           apply_clr_i,
    input logic          [  NL-1:0][IDXW-1:0] apply_chan_i,
    input logic          [  NL-1:0]           apply_err_i,
    input logic                               shadow_err_i,
    input logic          [IDXW-1:0]           shadow_err_chan_i,
    input logic                               w1c_valid_i,
    input logic          [IDXW-1:0]           w1c_chan_i,
    input logic          [     3:0]           w1c_mask_i
);

  logic            op_done;
  logic            init_req;
  logic [IDXW-1:0] init_chan;
  logic            init_done_ack;

  // The first step is in reset.
  acg_fml_reset_first u_reset_first (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Host command port: the command is held until it is answered.
  logic                     op_wait_q;
  logic          [IDXW-1:0] op_chan_q;
  acg_chan_cmd_e            op_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_wait_q <= 1'b0;
    end else begin
      op_wait_q <= op_valid_i & ~op_done;
    end
  end

  always_ff @(posedge clk_i) begin
    op_chan_q <= op_chan_i;
    op_cmd_q  <= op_cmd_i;
  end

  always_comb begin
    if (rst_ni && op_wait_q) begin
      m_op_hold : assume (op_valid_i && (op_chan_i == op_chan_q) && (op_cmd_i == op_cmd_q));
    end
  end

  // Initialization sequencer model: one initialization at a time, done for its channel.
  logic            init_busy_q;
  logic [IDXW-1:0] init_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b0;
      init_chan_q <= '0;
    end else if (init_req) begin
      init_busy_q <= 1'b1;
      init_chan_q <= init_chan;
    end else if (init_done_ack) begin
      init_busy_q <= 1'b0;
    end
  end

  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i & ~init_done_ack;
    end
  end

  always_comb begin
    if (rst_ni) begin
      m_done_busy : assume (!init_done_i || init_busy_q);
      m_done_chan : assume (!init_done_i || (init_ev_i.chan == CHAN_ID_W'(init_chan_q)));
      m_done_hold : assume (!init_done_q || init_done_i);
    end
  end

  acg_chan_own #(
      .CFG(CFG)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .op_valid_i       (op_valid_i),
      .op_chan_i        (op_chan_i),
      .op_cmd_i         (op_cmd_i),
      .op_done_o        (op_done),
      .op_err_o         (),
      .ho_valid_i       (ho_valid_i),
      .ho_ready_o       (),
      .ho_job_i         (ho_job_i),
      .ho_en_i          (ho_en_i),
      .ho_block_i       (ho_block_i),
      .ho_rsp_o         (),
      .init_busy_i      (init_busy_q),
      .init_req_o       (init_req),
      .init_kind_o      (),
      .init_chan_o      (init_chan),
      .init_gen_o       (),
      .init_done_i      (init_done_i),
      .init_ev_i        (init_ev_i),
      .init_done_ack_o  (init_done_ack),
      .sched_idle_i     (sched_idle_i),
      .ev_valid_o       (),
      .ev_o             (),
      .ev_ready_i       (ev_ready_i),
      .shadow_ok_i      (shadow_ok_i),
      .cap_valid_i      (cap_valid_i),
      .cap_chan_i       (cap_chan_i),
      .ovr_valid_i      (ovr_valid_i),
      .ovr_chan_i       (ovr_chan_i),
      .apply_clr_i      (apply_clr_i),
      .apply_chan_i     (apply_chan_i),
      .apply_err_i      (apply_err_i),
      .shadow_err_i     (shadow_err_i),
      .shadow_err_chan_i(shadow_err_chan_i),
      .w1c_valid_i      (w1c_valid_i),
      .w1c_chan_i       (w1c_chan_i),
      .w1c_mask_i       (w1c_mask_i),
      .st_o             (),
      .owner_o          (),
      .gen_o            (),
      .upd_pending_o    (),
      .apply_o          (),
      .sticky_o         (),
      .free_o           (),
      .run_o            (),
      .ho_count_o       (),
      .ho_fail_o        ()
  );

endmodule
