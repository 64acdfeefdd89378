// acg_chan_cfg_rd: the loop engine's configuration read sequencer of the channel unit (core
//   clock).
// Function: per accepted request reads the channel's active configuration words 0, 1, 5 and 6
//   (bank 0) through the configuration RAM read port, in that order, and returns them as
//   context beats 8, 9, 13 and 14 (last on beat 14). The port arbitration serves these reads
//   only when no loader asks for the configuration read port.
// Latency: each beat two cycles after its read's grant; a request takes at least four cycles
//   of reads and cfg_rd_ready_o is low until its last read is granted.
// Handshakes: cfg_rd valid/ready (one request in flight); rd_req_o/rd_gnt_i request/grant
//   (address held until granted); cfg_rd_beat_o valid only.
module acg_chan_cfg_rd #(
    parameter  acg_pkg::acg_cfg_t CFG          = acg_pkg::ACG_CFG_MAIN,
    parameter  type               cfg_rd_req_t = acg_pkg::acg_cfg_rd_req_t,
    parameter  type               ctx_beat_t   = acg_pkg::acg_ctx_beat_t,
    localparam int unsigned       NCH          = CFG.num_chan,
    localparam int unsigned       IDXW         = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       BW           = acg_pkg::CTX_BEAT_W,
    localparam int unsigned       CAW          = IDXW + 4
) (
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Loop engine
    input  logic                  cfg_rd_valid_i,
    output logic                  cfg_rd_ready_o,
    input  cfg_rd_req_t           cfg_rd_i,
    output ctx_beat_t             cfg_rd_beat_o,
    // Configuration RAM read port (data one cycle after the grant)
    output logic                  rd_req_o,
    output logic        [CAW-1:0] rd_addr_o,
    input  logic                  rd_gnt_i,
    input  logic        [ BW-1:0] rd_data_i
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_cfg_rd: invalid configuration");
  end

  logic                 er_busy_q;
  logic      [IDXW-1:0] er_chan_q;
  logic      [     1:0] er_step_q;
  logic                 er_rd_q;
  logic      [     1:0] er_rd_step_q;
  ctx_beat_t            er_beat_q;

  // ------------------------------------------------------------------------------------------
  // Active words 0, 1, 5, 6 as beats 8, 9, 13, 14
  // ------------------------------------------------------------------------------------------
  assign rd_req_o       = er_busy_q;
  assign rd_addr_o      = {1'b0, er_chan_q, (er_step_q[1] ? 3'd5 : 3'd0) + 3'(er_step_q[0])};
  assign cfg_rd_ready_o = !er_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      er_busy_q    <= 1'b0;
      er_chan_q    <= '0;
      er_step_q    <= '0;
      er_rd_q      <= 1'b0;
      er_rd_step_q <= '0;
      er_beat_q    <= '0;
    end else begin
      er_rd_q      <= rd_gnt_i;
      er_rd_step_q <= er_step_q;
      if (cfg_rd_valid_i && !er_busy_q) begin
        er_busy_q <= 1'b1;
        er_chan_q <= IDXW'(cfg_rd_i.chan);
        er_step_q <= '0;
      end else if (rd_gnt_i) begin
        er_step_q <= er_step_q + 2'd1;
        if (er_step_q == 2'd3) begin
          er_busy_q <= 1'b0;
        end
      end
      er_beat_q       <= '0;
      er_beat_q.valid <= er_rd_q;
      er_beat_q.last  <= er_rd_q && (er_rd_step_q == 2'd3);
      er_beat_q.idx   <= CTX_IDX_W'((er_rd_step_q[1] ? 13 : 8) + 32'(er_rd_step_q[0]));
      er_beat_q.data  <= rd_data_i;
    end
  end

  assign cfg_rd_beat_o = er_beat_q;

  // Assertions
`ifndef SYNTHESIS
  a_gnt_with_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_gnt_i |-> rd_req_o)
  else $error("acg_chan_cfg_rd: read granted without a request");

  a_req_chan_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cfg_rd_valid_i && cfg_rd_ready_o) |-> (32'(cfg_rd_i.chan) < NCH))
  else $error("acg_chan_cfg_rd: configuration read of a channel beyond CFG.num_chan");
`endif

endmodule
