// acg_cov_chan_own: cover points of the channel ownership arbiter (test plan, channel state
//   chapter), bound into acg_chan_own by the bind statement below; coverage builds only.
// Function: cp_handover_vs_release counts a host RELEASE offered in the cycle of a handover
//   request or in the cycle before or after one (the two are applied one a cycle, the host
//   first); cp_handover_vs_claim a host CLAIM of the lowest free channel offered in the
//   cycle of a handover request; cp_release_running a RELEASE applied to a channel in RUN
//   whose slot is open (scheduler not idle on it); cp_start_refused a START refused for an
//   invalid configuration; cp_shadow_same_cycle_boundary a CMD.UPDATE answered in the cycle
//   of that channel's boundary capture, cp_shadow_one_cycle_before one answered in the cycle
//   before it; cp_shadow_write_refused a shadow write refused (UPD_PENDING).
// Latency: none (observer).
// Handshakes: none.
module acg_cov_chan_own (
    // Core clock and reset
    input logic                          clk_i,
    input logic                          rst_ni,
    // Host command and handover of this cycle
    input logic                          release_i,
    input logic                          claim_low_i,
    input logic                          ho_i,
    input logic                          release_run_i,
    input logic                          start_bad_i,
    // CMD.UPDATE answered, boundary capture, refused shadow write
    input logic                          update_i,
    input logic [acg_pkg::CHAN_ID_W-1:0] op_chan_i,
    input logic                          cap_i,
    input logic [acg_pkg::CHAN_ID_W-1:0] cap_chan_i,
    input logic                          shadow_err_i
);

  logic                          release_q;
  logic                          ho_q;
  logic                          update_q;
  logic [acg_pkg::CHAN_ID_W-1:0] update_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
      ho_q      <= 1'b0;
    end else begin
      release_q <= release_i;
      ho_q      <= ho_i;
      update_q  <= update_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_i) begin
      update_chan_q <= op_chan_i;
    end
  end

  cp_handover_vs_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (release_i && (ho_i || ho_q)) || (release_q && ho_i));

  cp_handover_vs_claim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) claim_low_i && ho_i);

  cp_release_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_run_i);

  cp_start_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_bad_i);

  cp_shadow_same_cycle_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      update_i && cap_i && (cap_chan_i == op_chan_i));

  cp_shadow_one_cycle_before :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      update_q && cap_i && (cap_chan_i == update_chan_q));

  cp_shadow_write_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shadow_err_i);

endmodule

bind acg_chan_own acg_cov_chan_own u_cov_chan_own (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .release_i(op_valid_i && (op_cmd_i == acg_chan_pkg::CMD_RELEASE)),
    .claim_low_i  (op_valid_i && (op_cmd_i == acg_chan_pkg::CMD_CLAIM) && (free != '0) &&
                   (op_chan_i == free_idx)),
    .ho_i(ho_valid_i),
    .release_run_i((op_sel == OP_HOST) && (op_cmd_i == acg_chan_pkg::CMD_RELEASE) &&
                   (op_st == CH_RUN) && !sched_idle_i[op_chan_i]),
    .start_bad_i((op_sel == OP_HOST) && (op_cmd_i == acg_chan_pkg::CMD_START) && host_err),
    .update_i(op_done_o && !op_err_o && (op_cmd_i == acg_chan_pkg::CMD_UPDATE)),
    .op_chan_i(acg_pkg::CHAN_ID_W'(op_chan_i)),
    .cap_i(cap_valid_i),
    .cap_chan_i(acg_pkg::CHAN_ID_W'(cap_chan_i)),
    .shadow_err_i(shadow_err_i)
);
