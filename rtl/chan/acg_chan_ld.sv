// acg_chan_ld: context loader of one lane.
// Function: for each load request streams the channel's 7 state beats (index 0 .. 6) and 5
//   lane-configuration beats (index 8 .. 12, last on 12) to the lane. At an epoch start
//   (EP_START mirror set) it first reads loop-configuration words 5 and 6 and the NCO shadow,
//   and, with APPLY set and a valid shadow, takes all 7 configuration words from the shadow
//   bank and copies them into the active bank (the host commit). It then applies the NCO
//   write-back to state beats 0 and 1: CAR_FW = OVR_CARR ? CARR_FW_HOST : wb.car_fw,
//   CODE_STEP = OVR_CODE ? CODE_STEP_HOST : wb.code_step, CAR_PHASE + 2^31 on a flip,
//   SEC_IDX = 0 on a secondary reset, EP_START = 0. The state RAM is updated by the lane's
//   write-back at the end of the slot. A commit reports CHEV_EPS to the scheduler.
// Latency: one RAM read a cycle while granted; a beat leaves two cycles after its read is
//   granted; 12 reads, 14 at an epoch start.
// Handshakes: ctx_req_valid_i / ctx_req_ready_o; beats valid only; RAM reads request/grant;
//   the copy write is always granted (it has priority); ev_valid_o / ev_ready_i.
module acg_chan_ld #(
    parameter  acg_pkg::acg_cfg_t CFG        = acg_pkg::ACG_CFG_MAIN,
    parameter  type               ctx_req_t  = acg_pkg::acg_ctx_req_t,
    parameter  type               ctx_beat_t = acg_pkg::acg_ctx_beat_t,
    parameter  type               chan_ev_t  = acg_pkg::acg_chan_ev_t,
    localparam int unsigned       NCH        = CFG.num_chan,
    localparam int unsigned       IDXW       = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       BW         = acg_pkg::CTX_BEAT_W,
    localparam int unsigned       SAW        = IDXW + 3,
    localparam int unsigned       CAW        = IDXW + 4,
    localparam int unsigned       NCOW       = 2 * acg_pkg::NCO_W + 2
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Lane context port
    input  logic                 ctx_req_valid_i,
    output logic                 ctx_req_ready_o,
    input  ctx_req_t             ctx_req_i,
    output ctx_beat_t            ctx_beat_o,
    // Per-channel flags
    input  logic      [ NCH-1:0] ep_start_i,
    input  logic      [ NCH-1:0] apply_i,
    input  logic      [ NCH-1:0] shadow_ok_i,
    input  logic      [ NCH-1:0] nco_valid_i,
    // Load accepted: the EP_START mirror and the NCO shadow valid bit are consumed
    output logic                 acc_o,
    output logic      [IDXW-1:0] acc_chan_o,
    // Commit result
    output logic                 apply_clr_o,
    output logic      [IDXW-1:0] apply_chan_o,
    output logic                 apply_err_o,
    // CHEV_EPS event
    output logic                 ev_valid_o,
    output chan_ev_t             ev_o,
    input  logic                 ev_ready_i,
    // State RAM read
    output logic                 st_rd_req_o,
    output logic      [ SAW-1:0] st_rd_addr_o,
    input  logic                 st_rd_gnt_i,
    input  logic      [  BW-1:0] st_rd_data_i,
    // Configuration RAM read (with the NCO shadow read in the word-5 step) and copy write
    output logic                 cf_rd_req_o,
    output logic      [ CAW-1:0] cf_rd_addr_o,
    output logic                 cf_rd_nco_o,
    input  logic                 cf_rd_gnt_i,
    input  logic      [  BW-1:0] cf_rd_data_i,
    input  logic      [NCOW-1:0] nco_rd_data_i,
    output logic                 cf_wr_req_o,
    output logic      [ CAW-1:0] cf_wr_addr_o,
    output logic      [  BW-1:0] cf_wr_data_o
);

  import acg_pkg::*;
  import acg_chan_pkg::*;

  // Steps: 0, 1 configuration words 5, 6 (epoch start only); 2 .. 8 state words 0 .. 6;
  // 9 .. 13 configuration words 0 .. 4.
  localparam logic [3:0] ST_C5 = 4'd0;
  localparam logic [3:0] ST_S0 = 4'd2;
  localparam logic [3:0] ST_L0 = 4'd9;
  localparam logic [3:0] ST_LAST = 4'd13;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_ld: invalid configuration");
  end

  logic                  busy_q;
  logic      [ IDXW-1:0] chan_q;
  logic      [GEN_W-1:0] gen_q;
  logic                  ep_q;
  logic                  ap_q;
  logic                  apok_q;
  logic                  nco_ok_q;
  logic      [      3:0] step_q;
  logic                  rd_vld_q;
  logic      [      3:0] rd_step_q;
  logic                  fin_q;
  logic                  ovr_carr_q;
  logic                  ovr_code_q;
  logic      [NCO_W-1:0] carr_host_q;
  logic      [NCO_W-1:0] code_host_q;
  logic      [ NCOW-1:0] nco_q;
  ctx_beat_t             beat_q;
  logic                  ev_full_q;
  chan_ev_t              ev_q;
  logic                  step_is_st;
  logic                  step_gnt;
  logic                  accept;
  logic      [      2:0] word;
  logic      [      2:0] rd_word;
  ctx_beat_t             beat_d;
  logic      [NCO_W-1:0] nco_car_fw;
  logic      [NCO_W-1:0] nco_code_step;
  logic                  nco_flip;
  logic                  nco_sec_reset;

  // ------------------------------------------------------------------------------------------
  // Acceptance and step requests
  // ------------------------------------------------------------------------------------------
  assign ctx_req_ready_o = !busy_q && !ev_full_q;
  assign accept = ctx_req_valid_i && ctx_req_ready_o;
  assign acc_o = accept;
  assign acc_chan_o = IDXW'(ctx_req_i.chan);

  assign step_is_st = (step_q >= ST_S0) && (step_q < ST_L0);
  assign word            = step_is_st ? 3'(step_q - ST_S0) :
      (step_q < ST_S0) ? 3'(step_q + 4'd5) : 3'(step_q - ST_L0);

  always_comb begin
    st_rd_req_o  = busy_q && !fin_q && step_is_st;
    st_rd_addr_o = {chan_q, word};
    // Commit reads do not wait for an INIT: the port arbitration puts the loads and their
    // commit copies ahead of the initialization sequencer.
    cf_rd_req_o  = busy_q && !fin_q && !step_is_st;
    cf_rd_addr_o = {apok_q, chan_q, word};
    cf_rd_nco_o  = (step_q == ST_C5);
  end

  assign step_gnt = (st_rd_req_o && st_rd_gnt_i) || (cf_rd_req_o && cf_rd_gnt_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      step_q    <= '0;
      rd_vld_q  <= 1'b0;
      rd_step_q <= '0;
      fin_q     <= 1'b0;
    end else begin
      rd_vld_q  <= step_gnt;
      rd_step_q <= step_q;
      if (accept) begin
        busy_q <= 1'b1;
        fin_q  <= 1'b0;
        step_q <= ep_start_i[IDXW'(ctx_req_i.chan)] ? ST_C5 : ST_S0;
      end else if (step_gnt) begin
        if (step_q == ST_LAST) begin
          fin_q <= 1'b1;
        end else begin
          step_q <= step_q + 4'd1;
        end
      end else if (fin_q && !rd_vld_q) begin
        busy_q <= 1'b0;
        fin_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_q   <= '0;
      gen_q    <= '0;
      ep_q     <= 1'b0;
      ap_q     <= 1'b0;
      apok_q   <= 1'b0;
      nco_ok_q <= 1'b0;
    end else if (accept) begin
      chan_q <= IDXW'(ctx_req_i.chan);
      gen_q <= ctx_req_i.gen;
      ep_q <= ep_start_i[IDXW'(ctx_req_i.chan)];
      ap_q <= ep_start_i[IDXW'(ctx_req_i.chan)] && apply_i[IDXW'(ctx_req_i.chan)];
      apok_q   <= ep_start_i[IDXW'(ctx_req_i.chan)] && apply_i[IDXW'(ctx_req_i.chan)] &&
          shadow_ok_i[IDXW'(ctx_req_i.chan)];
      nco_ok_q <= nco_valid_i[IDXW'(ctx_req_i.chan)];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read data, the cycle after the grant
  // ------------------------------------------------------------------------------------------
  assign rd_word       = (rd_step_q >= ST_S0) && (rd_step_q < ST_L0) ? 3'(rd_step_q - ST_S0) :
      (rd_step_q < ST_S0) ? 3'(rd_step_q + 4'd5) : 3'(rd_step_q - ST_L0);
  assign nco_car_fw = nco_q[NCOW-1-:NCO_W];
  assign nco_code_step = nco_q[2+:NCO_W];
  assign nco_flip = nco_q[1];
  assign nco_sec_reset = nco_q[0];

  // Loop configuration words 5 and 6 and the NCO shadow
  always_ff @(posedge clk_i) begin
    if (rd_vld_q && (rd_step_q == ST_C5)) begin
      ovr_carr_q <= cf_rd_data_i[10];
      ovr_code_q <= cf_rd_data_i[11];
      nco_q      <= nco_rd_data_i;
    end
    if (rd_vld_q && (rd_step_q == ST_C5 + 4'd1)) begin
      carr_host_q <= cf_rd_data_i[64+:NCO_W];
      code_host_q <= cf_rd_data_i[96+:NCO_W];
    end
  end

  // Beats to the lane. acg_lane_state_t beat 0: next_sidx [47:0], car_phase [79:48],
  // car_fw [111:80], ep_start [116]; beat 1: code_step [63:32], sec_idx [84:78].
  always_comb begin
    beat_d       = '0;
    beat_d.valid = rd_vld_q && (rd_step_q >= ST_S0);
    beat_d.last  = (rd_step_q == ST_LAST);
    beat_d.idx   = (rd_step_q < ST_L0) ? CTX_IDX_W'(rd_word) : CTX_IDX_W'(8 + 32'(rd_word));
    beat_d.data  = (rd_step_q < ST_L0) ? st_rd_data_i : cf_rd_data_i;
    if (ep_q && nco_ok_q && (rd_step_q == ST_S0)) begin
      beat_d.data[80+:NCO_W] = ovr_carr_q ? carr_host_q : nco_car_fw;
      beat_d.data[79]        = st_rd_data_i[79] ^ nco_flip;
    end
    if (ep_q && (rd_step_q == ST_S0)) begin
      beat_d.data[116] = 1'b0;
    end
    if (ep_q && nco_ok_q && (rd_step_q == ST_S0 + 4'd1)) begin
      beat_d.data[32+:NCO_W] = ovr_code_q ? code_host_q : nco_code_step;
      if (nco_sec_reset) begin
        beat_d.data[78+:SEC_IDX_W] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_d;
    end
  end

  assign ctx_beat_o = beat_q;

  // Commit copy: the shadow word read in the previous cycle is written into the active bank.
  always_comb begin
    cf_wr_req_o  = rd_vld_q && apok_q && !((rd_step_q >= ST_S0) && (rd_step_q < ST_L0));
    cf_wr_addr_o = {1'b0, chan_q, rd_word};
    cf_wr_data_o = cf_rd_data_i;
  end

  // ------------------------------------------------------------------------------------------
  // Commit result and the EPOCH_SAMPLES / BAND event
  // ------------------------------------------------------------------------------------------
  assign apply_clr_o  = busy_q && fin_q && !rd_vld_q && ap_q;
  assign apply_chan_o = chan_q;
  assign apply_err_o  = !apok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_full_q <= 1'b0;
      ev_q      <= '0;
    end else begin
      if (rd_vld_q && apok_q && (rd_step_q == ST_L0)) begin
        ev_q.valid         <= 1'b1;
        ev_q.kind          <= CHEV_EPS;
        ev_q.chan          <= CHAN_ID_W'(chan_q);
        ev_q.gen           <= gen_q;
        ev_q.band          <= cf_rd_data_i[P_BAND+:PORT_ID_W];
        ev_q.start         <= '0;
        ev_q.epoch_samples <= cf_rd_data_i[P_EPOCH_SAMPLES+:EPSMP_W];
      end
      if (apply_clr_o && apok_q) begin
        ev_full_q <= 1'b1;
      end else if (ev_ready_i) begin
        ev_full_q <= 1'b0;
      end
    end
  end

  assign ev_valid_o = ev_full_q;
  assign ev_o       = ev_q;

  // Assertions
`ifndef SYNTHESIS
  a_beat_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_q.valid |-> $past(busy_q))
  else $error("acg_chan_ld: context beat without an accepted request");

  a_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(st_rd_req_o && cf_rd_req_o))
  else $error("acg_chan_ld: two RAM reads requested in one step");

  a_nco_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_q && ep_q) |-> nco_ok_q)
  else $error("acg_chan_ld: epoch start without the loop engine's write-back");

  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_q.valid && !beat_q.last) |=> (!beat_q.valid || !$past(
      busy_q
  ) || (beat_q.idx == (($past(
      beat_q.idx
  ) == 4'd6) ? 4'd8 : $past(
      beat_q.idx
  ) + 4'd1))))
  else $error("acg_chan_ld: context beats out of order");
`endif

endmodule
