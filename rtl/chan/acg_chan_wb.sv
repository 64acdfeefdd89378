// acg_chan_wb: write-back acceptance of the channel unit.
// Function: takes the lanes' write-back beats (round robin between lanes) into the state RAM.
//   A beat of a stale generation, or of a channel not in RUN, STOPPING or OVERRUN, is taken
//   and dropped. The first beat of a write-back with closed = 1 is the channel's boundary
//   capture (cap_o: APPLY = UPD_PENDING, EP_START mirror set); its next_sidx is the epoch's
//   time tag, written to the channel's state word 7 (LAST_TAG) in the cycle after the last
//   beat's write. A beat with overrun = 1 marks the channel's pending overrun.
// Latency: an accepted live beat is held in a write register and requests the state write
//   port from the next cycle, so no input port reaches the RAM port arbitration in the same
//   cycle; the tag is written in the cycle after the last beat's write (no beat is accepted
//   from the last beat's acceptance until the tag is written). A held beat whose channel's
//   generation has changed meanwhile (START, handover) is dropped, never written (wr_drop_o).
// Handshakes: wb_valid_i / wb_ready_o per lane; the state write port is request/grant.
module acg_chan_wb #(
    parameter  acg_pkg::acg_cfg_t CFG      = acg_pkg::ACG_CFG_MAIN,
    parameter  type               ctx_wb_t = acg_pkg::acg_ctx_wb_t,
    localparam int unsigned       NCH      = CFG.num_chan,
    localparam int unsigned       NL       = CFG.num_lanes,
    localparam int unsigned       IDXW     = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       BW       = acg_pkg::CTX_BEAT_W,
    localparam int unsigned       SAW      = IDXW + 3
) (
    // Clock and reset
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Lane write-back beats
    input  logic                       [  NL-1:0]                     wb_valid_i,
    output logic                       [  NL-1:0]                     wb_ready_o,
    input  ctx_wb_t                    [  NL-1:0]                     wb_i,
    // Channel state and generation
    input  acg_chan_pkg::acg_chan_st_e [ NCH-1:0]                     st_i,
    input  logic                       [ NCH-1:0][acg_pkg::GEN_W-1:0] gen_i,
    // Boundary capture and pending overrun
    output logic                                                      cap_o,
    output logic                       [IDXW-1:0]                     cap_chan_o,
    output logic                                                      ovr_o,
    output logic                       [IDXW-1:0]                     ovr_chan_o,
    // State RAM write port
    output logic                                                      wr_req_o,
    output logic                       [ SAW-1:0]                     wr_addr_o,
    output logic                       [  BW-1:0]                     wr_data_o,
    output logic                                                      wr_drop_o,
    input  logic                                                      wr_gnt_i
);

  import acg_pkg::*;
  import acg_chan_pkg::*;

  localparam int unsigned LW = (NL > 1) ? $clog2(NL) : 1;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_wb: invalid configuration");
  end

  logic    [    NL-1:0]             sel;
  logic    [    LW-1:0]             sel_idx;
  ctx_wb_t                          beat;
  logic    [  IDXW-1:0]             chan;
  logic                             live;
  logic                             take;
  logic    [    NL-1:0][SIDX_W-1:0] tag_q;
  logic                             tag_pend_q;
  logic    [  IDXW-1:0]             tag_chan_q;
  logic    [SIDX_W-1:0]             tag_val_q;
  logic                             hold_vld_q;
  logic    [  IDXW-1:0]             hold_chan_q;
  logic    [ GEN_W-1:0]             hold_gen_q;
  logic    [   SAW-1:0]             hold_addr_q;
  logic    [    BW-1:0]             hold_data_q;
  logic                             hold_free;

  // ------------------------------------------------------------------------------------------
  // Lane selection
  // ------------------------------------------------------------------------------------------
  if (NL > 1) begin : g_rr
    acg_arb_rr #(
        .N(NL)
    ) u_rr (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (wb_valid_i),
        .ack_i    (take),
        .gnt_o    (sel),
        .gnt_idx_o(sel_idx)
    );
  end else begin : g_one
    assign sel     = wb_valid_i;
    assign sel_idx = '0;
  end

  assign beat = wb_i[sel_idx];
  assign chan = IDXW'(beat.chan);
  assign live = (beat.gen == gen_i[chan]) &&
      ((st_i[chan] == CH_RUN) || (st_i[chan] == CH_STOPPING) || (st_i[chan] == CH_OVERRUN));

  // A live beat needs the write register (free, or written in this cycle); a dropped beat is
  // taken at once. The pending tag write goes first.
  assign hold_free = !hold_vld_q || wr_gnt_i;
  assign take = (|wb_valid_i) && !tag_pend_q && (!live || hold_free);

  always_comb begin
    wb_ready_o = '0;
    if (take) begin
      wb_ready_o = sel;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write register. The write port is requested only from registers: the held beat first, then
  // the pending tag. The generation is checked again when the held beat is written: a START or
  // handover of its channel in between has begun INIT, whose state a stale beat must not
  // overwrite (the write is then dropped; the request is still granted and ends the hold).
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_vld_q <= 1'b0;
    end else if (take && live) begin
      hold_vld_q <= 1'b1;
    end else if (wr_gnt_i && hold_vld_q) begin
      hold_vld_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && live) begin
      hold_chan_q <= chan;
      hold_gen_q  <= beat.gen;
      hold_addr_q <= {chan, beat.idx};
      hold_data_q <= beat.data;
    end
  end

  assign wr_drop_o = hold_vld_q && (hold_gen_q != gen_i[hold_chan_q]);

  always_comb begin
    if (hold_vld_q) begin
      wr_req_o  = 1'b1;
      wr_addr_o = hold_addr_q;
      wr_data_o = hold_data_q;
    end else begin
      wr_req_o  = tag_pend_q;
      wr_addr_o = {tag_chan_q, 3'd7};
      wr_data_o = BW'(tag_val_q);
    end
  end

  assign cap_o      = take && live && beat.closed && (beat.idx == '0);
  assign cap_chan_o = chan;
  assign ovr_o      = take && live && beat.overrun && (beat.idx == '0);
  assign ovr_chan_o = chan;

  // ------------------------------------------------------------------------------------------
  // Time tag of the closed epoch
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NL; l++) begin
      if (take && sel[l] && (beat.idx == '0)) begin
        tag_q[l] <= beat.data[SIDX_W-1:0];
      end
    end
    if (take && live && beat.last && beat.closed) begin
      tag_chan_q <= chan;
      tag_val_q  <= tag_q[sel_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_pend_q <= 1'b0;
    end else if (take && live && beat.last && beat.closed) begin
      tag_pend_q <= 1'b1;
    end else if (tag_pend_q && !hold_vld_q && wr_gnt_i) begin
      tag_pend_q <= 1'b0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wb_ready_o))
  else $error("acg_chan_wb: more than one lane's beat taken");

  a_idx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|wb_valid_i) |-> (32'(beat.idx) < STATE_BEATS))
  else $error("acg_chan_wb: write-back beat index out of range");

  a_last_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|wb_valid_i) |-> (beat.last == (32'(beat.idx) == STATE_BEATS - 1)))
  else $error("acg_chan_wb: last flag not on beat 6");

  // A live beat is held for its write at most while INIT and a forced host access hold the
  // state write port.
  logic [5:0] hold_cnt_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cnt_q <= '0;
    end else if (hold_vld_q && !wr_gnt_i) begin
      hold_cnt_q <= hold_cnt_q + 6'd1;
    end else begin
      hold_cnt_q <= '0;
    end
  end

  a_hold_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_cnt_q < 6'd40)
  else $error("acg_chan_wb: write-back beat held 40 cycles");

  a_tag_after_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tag_pend_q && wr_gnt_i && !hold_vld_q) |-> !take)
  else $error("acg_chan_wb: beat taken while the tag is written");

  for (genvar l = 0; l < NL; l++) begin : g_hold_chk
    a_valid_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (wb_valid_i[l] && !wb_ready_o[l]) |=> wb_valid_i[l])
    else $error("acg_chan_wb: write-back beat withdrawn");
  end
`endif

endmodule
