// acg_chan_flags: per-channel commit flags of the channel unit (core clock).
// Function: per channel the EP_START mirror (set by a write-back's boundary capture, cleared
//   by a load of the channel), the NCO shadow valid bit (set by an accepted loop engine
//   write-back, cleared by the load of an epoch start, which commits it) and the shadow check
//   flags (written by the initialization sequencer, or updated under a mask by host writes to
//   the shadow bank), whose combination gives shadow_ok_o. A START, STOP or UPDATE
//   initialization (not a COPY) clears EP_START and NCO valid of its channel.
// Latency: flags registered, one cycle after their event; shadow_ok_o combinational from the
//   check flags.
// Handshakes: none (event strobes); a boundary capture or a write-back never falls in the same
//   cycle as a load of its channel.
module acg_chan_flags #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       NCH   = CFG.num_chan,
    localparam int unsigned       NL    = CFG.num_lanes,
    localparam int unsigned       IDXW  = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       CHK_W = acg_chan_pkg::CHK_W
) (
    // Clock and reset
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Loads accepted (loaders)
    input  logic                         [   NL-1:0]           ld_acc_i,
    input  logic                         [   NL-1:0][IDXW-1:0] ld_acc_chan_i,
    // Boundary capture (write-back) and accepted NCO write-back (loop engine)
    input  logic                                               cap_valid_i,
    input  logic                         [ IDXW-1:0]           cap_chan_i,
    input  logic                                               nco_wr_i,
    input  logic                         [ IDXW-1:0]           nco_chan_i,
    // Initialization: restart of a channel and its shadow check flags
    input  logic                                               init_req_i,
    input  acg_chan_pkg::acg_init_kind_e                       init_kind_i,
    input  logic                         [ IDXW-1:0]           init_chan_i,
    input  logic                                               in_chk_wr_i,
    input  logic                         [ IDXW-1:0]           in_chk_chan_i,
    input  logic                         [CHK_W-1:0]           in_chk_i,
    // Host writes to the shadow bank: check flags under a mask
    input  logic                                               h_chk_wr_i,
    input  logic                         [ IDXW-1:0]           h_chk_chan_i,
    input  logic                         [CHK_W-1:0]           h_chk_mask_i,
    input  logic                         [CHK_W-1:0]           h_chk_i,
    // Flags (loaders, ownership arbiter)
    output logic                         [  NCH-1:0]           ep_start_o,
    output logic                         [  NCH-1:0]           nco_vld_o,
    output logic                         [  NCH-1:0]           shadow_ok_o
);

  import acg_pkg::*;
  import acg_chan_pkg::*;

  localparam logic [CHK_W-1:0] CHK_RST = 4'b0011;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_flags: invalid configuration");
  end

  logic [NCH-1:0][CHK_W-1:0] chk_q;

  // ------------------------------------------------------------------------------------------
  // Per-channel flags: EP_START mirror, NCO shadow valid, shadow check flags
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NCH; c++) begin : g_flag
    logic ld_here;
    logic restart;
    always_comb begin
      ld_here = 1'b0;
      for (int unsigned l = 0; l < NL; l++) begin
        ld_here = ld_here || (ld_acc_i[l] && (32'(ld_acc_chan_i[l]) == c));
      end
    end
    assign restart = init_req_i && (init_kind_i != INIT_COPY) && (32'(init_chan_i) == c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ep_start_o[c] <= 1'b0;
        nco_vld_o[c]  <= 1'b0;
        chk_q[c]      <= CHK_RST;
      end else begin
        // The load of an epoch start consumes both; a boundary capture and a new write-back
        // set them (never in the same cycle as a load of the channel).
        if (restart || ld_here) begin
          ep_start_o[c] <= 1'b0;
        end else if (cap_valid_i && (32'(cap_chan_i) == c)) begin
          ep_start_o[c] <= 1'b1;
        end
        if (restart || (ld_here && ep_start_o[c])) begin
          nco_vld_o[c] <= 1'b0;
        end else if (nco_wr_i && (32'(nco_chan_i) == c)) begin
          nco_vld_o[c] <= 1'b1;
        end
        if (in_chk_wr_i && (32'(in_chk_chan_i) == c)) begin
          chk_q[c] <= in_chk_i;
        end else if (h_chk_wr_i && (32'(h_chk_chan_i) == c)) begin
          chk_q[c] <= (chk_q[c] & ~h_chk_mask_i) | (h_chk_i & h_chk_mask_i);
        end
      end
    end
    assign shadow_ok_o[c] = chk_ok(chk_q[c]);
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar l = 0; l < NL; l++) begin : g_ld_chk
    a_no_cap_at_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(ld_acc_i[l] && cap_valid_i && (cap_chan_i == ld_acc_chan_i[l])))
    else $error("acg_chan_flags: boundary capture in the cycle of a load of its channel");
  end
`endif

endmodule
