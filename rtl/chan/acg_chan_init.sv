// acg_chan_init: initialization sequencer of the channel unit.
// Function: after reset writes the reset values into both configuration banks and zeros into
//   the state of every channel (16 NCH cycles). Then, one job at a time:
//   START  - copies the shadow bank to the active bank and rewrites the state: beat 0 keeps
//            NEXT_SIDX, CAR_PHASE and CAR_FW and gets the new GEN, FIRST = 1,
//            INIT_PENDING = 1, EP_START = 0; beat 1 is kept; beats 2 .. 6 (accumulators,
//            EPOCH_CNT, code generator state) are zero. Reports the start event.
//   COPY   - copies the shadow bank to the active bank (UPDATE outside RUN).
//   HO     - writes the template, with the request's band and code fields, into both banks
//            and the state from the handover request. Reports the start event and the new
//            shadow check flags.
// Latency: START and COPY 8 steps, HO 14 steps, one step in each cycle in which every RAM
//   port the step needs is granted: the state write port always, the read ports when no
//   load reads them, the configuration write port when no commit copy writes it (the loads
//   go first, so INIT is longer by the cycles they take; channel chapter).
// Handshakes: req_i accepted when busy_o is low; done_o held until done_ack_i.
module acg_chan_init #(
    parameter  acg_pkg::acg_cfg_t CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type               chan_ev_t = acg_pkg::acg_chan_ev_t,
    parameter  type               ho_req_t  = acg_pkg::acg_ho_req_t,
    localparam int unsigned       NCH       = CFG.num_chan,
    localparam int unsigned       IDXW      = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       GW        = acg_pkg::GEN_W,
    localparam int unsigned       BW        = acg_pkg::CTX_BEAT_W,
    localparam int unsigned       SAW       = IDXW + 3,
    localparam int unsigned       CAW       = IDXW + 4
) (
    // Clock and reset
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Job
    input  logic                                                    req_i,
    input  acg_chan_pkg::acg_init_kind_e                            kind_i,
    input  logic                         [                IDXW-1:0] chan_i,
    input  logic                         [                  GW-1:0] gen_i,
    input  ho_req_t                                                 ho_i,
    input  logic                         [acg_chan_pkg::BANK_W-1:0] tpl_i,
    output logic                                                    busy_o,
    output logic                                                    rst_busy_o,
    output logic                                                    done_o,
    output chan_ev_t                                                done_ev_o,
    input  logic                                                    done_ack_i,
    // Shadow check flags of a handover's new shadow bank
    output logic                                                    chk_wr_o,
    output logic                         [                IDXW-1:0] chk_chan_o,
    output logic                         [ acg_chan_pkg::CHK_W-1:0] chk_o,
    // State RAM ports (granted with priority)
    output logic                                                    st_rd_req_o,
    output logic                         [                 SAW-1:0] st_rd_addr_o,
    input  logic                                                    st_rd_gnt_i,
    output logic                                                    st_wr_req_o,
    output logic                         [                 SAW-1:0] st_wr_addr_o,
    output logic                         [                  BW-1:0] st_wr_data_o,
    input  logic                                                    st_wr_gnt_i,
    input  logic                         [                  BW-1:0] st_rd_data_i,
    // Configuration RAM ports
    output logic                                                    cf_rd_req_o,
    output logic                         [                 CAW-1:0] cf_rd_addr_o,
    input  logic                                                    cf_rd_gnt_i,
    output logic                                                    cf_wr_req_o,
    output logic                         [                 CAW-1:0] cf_wr_addr_o,
    output logic                         [                  BW-1:0] cf_wr_data_o,
    input  logic                                                    cf_wr_gnt_i,
    input  logic                         [                  BW-1:0] cf_rd_data_i
);

  import acg_pkg::*;
  import acg_chan_pkg::*;

  localparam int unsigned STATE_W = $bits(acg_lane_state_t);
  localparam int unsigned RST_STEPS = 16 * NCH;
  localparam int unsigned RSTW = $clog2(RST_STEPS) + 1;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_init: invalid configuration");
  end

  logic                          rst_busy_q;
  logic            [   RSTW-1:0] rst_cnt_q;
  logic                          busy_q;
  logic                          done_q;
  acg_init_kind_e                kind_q;
  logic            [   IDXW-1:0] chan_q;
  logic            [     GW-1:0] gen_q;
  logic            [        3:0] step_q;
  logic                          st_rd_gnt_q;
  logic                          cf_rd_gnt_q;
  logic            [     BW-1:0] st_beat_q;
  logic            [     BW-1:0] cf_beat_q;
  logic            [ BANK_W-1:0] hbank_q;
  ho_req_t                       ho_q;
  chan_ev_t                      ev_q;
  logic            [  CHK_W-1:0] chk_q;
  // Step control
  logic                          need_st_rd;
  logic                          need_st_wr;
  logic                          need_cf_rd;
  logic                          need_cf_wr;
  logic                          step_go;
  logic            [        3:0] last_step;
  logic            [        2:0] st_rd_word;
  logic            [        2:0] st_wr_word;
  logic            [        2:0] cf_rd_word;
  logic            [        2:0] cf_wr_word;
  logic                          cf_wr_shadow;
  logic            [     BW-1:0] st_wdata;
  logic            [     BW-1:0] cf_wdata;
  logic            [ BANK_W-1:0] hbank;
  acg_lane_state_t               hstate;
  logic            [STATE_W-1:0] hstate_bits;

  // ------------------------------------------------------------------------------------------
  // Reset fill: both banks get the reset values, the state RAM zeros.
  // ------------------------------------------------------------------------------------------
  localparam logic [BANK_W-1:0] BANK_RST = bank_reset();

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_busy_q <= 1'b1;
      rst_cnt_q  <= '0;
    end else if (rst_busy_q && cf_wr_gnt_i) begin
      rst_cnt_q  <= rst_cnt_q + RSTW'(1);
      rst_busy_q <= (32'(rst_cnt_q) != RST_STEPS - 1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Handover bank and state (computed from the registered request)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    hbank = hbank_q;
    hbank[P_BAND+:2] = ho_q.band;
    hbank[P_CODE_SRC] = ho_q.code_src;
    hbank[P_CODE_SRC+1] = ho_q.boc_en;
    hbank[P_MEM_SLOT+:6] = ho_q.mem_slot;
    hbank[P_CODE_LEN+:CODE_IDX_W] = ho_q.code_len;
    hbank[P_L1_FB+:112] = {
      ho_q.l2_short,
      ho_q.l2_init,
      ho_q.l2_out,
      ho_q.l2_fb,
      ho_q.l1_short,
      ho_q.l1_init,
      ho_q.l1_out,
      ho_q.l1_fb
    };
  end

  always_comb begin
    hstate              = '0;
    hstate.next_sidx    = ho_q.start;
    hstate.car_fw       = ho_q.car_fw;
    hstate.gen          = gen_q;
    hstate.first        = 1'b1;
    hstate.init_pending = 1'b1;
    hstate.cp_frac      = ho_q.cp_frac;
    hstate.code_step    = ho_q.code_step;
  end

  assign hstate_bits = hstate;

  // The job id and template index are used by the ownership arbiter and the template select.
  logic unused_ho_fields;
  assign unused_ho_fields = ^{ho_q.job_id, ho_q.tpl};

  // Data read in the previous step: straight from the RAM in the cycle after the read, from
  // the capture register if the step had to wait.
  logic [BW-1:0] st_cur;
  logic [BW-1:0] cf_cur;
  assign st_cur = st_rd_gnt_q ? st_rd_data_i : st_beat_q;
  assign cf_cur = cf_rd_gnt_q ? cf_rd_data_i : cf_beat_q;

  // ------------------------------------------------------------------------------------------
  // Steps. START/COPY: step s reads shadow word s (s <= 6) and writes active word s - 1
  // (s >= 1); START also reads state word 0 in step 0, writes it back in step 1 and writes
  // zeros to state words 2 .. 6 in steps 2 .. 6. HO: steps 0 .. 6 write active word s and
  // state word s, steps 7 .. 13 write shadow word s - 7.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    need_st_rd   = 1'b0;
    need_st_wr   = 1'b0;
    need_cf_rd   = 1'b0;
    need_cf_wr   = 1'b0;
    st_rd_word   = 3'd0;
    st_wr_word   = 3'(step_q);
    cf_rd_word   = 3'(step_q);
    cf_wr_word   = 3'(step_q - 4'd1);
    cf_wr_shadow = 1'b0;
    st_wdata     = '0;
    cf_wdata     = cf_cur;
    last_step    = 4'd7;
    case (kind_q)
      INIT_START, INIT_COPY: begin
        need_cf_rd = (step_q <= 4'd6);
        need_cf_wr = (step_q >= 4'd1);
        if (kind_q == INIT_START) begin
          need_st_rd = (step_q == 4'd0);
          need_st_wr = (step_q >= 4'd1) && (step_q <= 4'd6);
          if (step_q == 4'd1) begin
            st_wr_word        = 3'd0;
            st_wdata          = st_cur;
            // acg_lane_state_t beat 0: gen [115:112], ep_start [116], init_pending [117],
            // first [118], cfg_err [119], resume [120] (cleared), reserved [127:121].
            st_wdata[127:112] = {8'd0, 1'b0, 1'b1, 1'b1, 1'b0, gen_q};
          end
        end
      end
      default: begin
        last_step    = 4'd13;
        need_cf_wr   = 1'b1;
        need_st_wr   = (step_q <= 4'd6);
        cf_wr_word   = (step_q <= 4'd6) ? 3'(step_q) : 3'(step_q - 4'd7);
        cf_wr_shadow = (step_q > 4'd6);
        cf_wdata     = hbank[BW*32'(cf_wr_word)+:BW];
        st_wdata     = hstate_bits[BW*32'(st_wr_word)+:BW];
      end
    endcase
  end

  assign step_go = busy_q && !done_q && (!need_st_rd || st_rd_gnt_i) &&
      (!need_st_wr || st_wr_gnt_i) && (!need_cf_rd || cf_rd_gnt_i) &&
      (!need_cf_wr || cf_wr_gnt_i);

  // RAM requests; the reset fill writes word rst_cnt of the configuration RAM and word
  // rst_cnt mod 8 NCH of the state RAM.
  always_comb begin
    st_rd_req_o  = busy_q && !done_q && need_st_rd;
    st_rd_addr_o = {chan_q, st_rd_word};
    cf_rd_req_o  = busy_q && !done_q && need_cf_rd;
    cf_rd_addr_o = {1'b1, chan_q, cf_rd_word};
    if (rst_busy_q) begin
      st_wr_req_o  = 1'b1;
      st_wr_addr_o = SAW'(rst_cnt_q);
      st_wr_data_o = '0;
      cf_wr_req_o  = 1'b1;
      cf_wr_addr_o = CAW'(rst_cnt_q);
      cf_wr_data_o = (rst_cnt_q[2:0] == 3'd7) ? '0 : BANK_RST[BW*32'(rst_cnt_q[2:0])+:BW];
    end else begin
      st_wr_req_o  = busy_q && !done_q && need_st_wr;
      st_wr_addr_o = {chan_q, st_wr_word};
      st_wr_data_o = st_wdata;
      cf_wr_req_o  = busy_q && !done_q && need_cf_wr;
      cf_wr_addr_o = {cf_wr_shadow, chan_q, cf_wr_word};
      cf_wr_data_o = cf_wdata;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Job registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      kind_q      <= INIT_START;
      chan_q      <= '0;
      gen_q       <= '0;
      step_q      <= '0;
      st_rd_gnt_q <= 1'b0;
      cf_rd_gnt_q <= 1'b0;
    end else begin
      st_rd_gnt_q <= need_st_rd && step_go;
      cf_rd_gnt_q <= need_cf_rd && step_go;
      if (req_i && !busy_q) begin
        busy_q <= 1'b1;
        kind_q <= kind_i;
        chan_q <= chan_i;
        gen_q  <= gen_i;
        step_q <= '0;
      end else if (step_go) begin
        step_q <= step_q + 4'd1;
        if (step_q == last_step) begin
          done_q <= 1'b1;
        end
      end else if (done_q && done_ack_i) begin
        done_q <= 1'b0;
        busy_q <= 1'b0;
      end
    end
  end

  // Read data is captured the cycle after a step that read: the RAM output may change
  // afterwards. A read granted in a step that did not go (another port was busy) is repeated.
  always_ff @(posedge clk_i) begin
    if (st_rd_gnt_q) begin
      st_beat_q <= st_rd_data_i;
    end
    if (cf_rd_gnt_q) begin
      cf_beat_q <= cf_rd_data_i;
    end
    if (req_i && !busy_q) begin
      ho_q    <= ho_i;
      hbank_q <= tpl_i;
    end
  end

  // Start event: band and EPOCH_SAMPLES from the new bank's beat 0, start from the state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else if (req_i && !busy_q) begin
      ev_q       <= '0;
      ev_q.valid <= (kind_i != INIT_COPY);
      ev_q.kind  <= CHEV_START;
      ev_q.chan  <= CHAN_ID_W'(chan_i);
      ev_q.gen   <= gen_i;
    end else if (busy_q && (kind_q == INIT_HO) && (step_q == 4'd0)) begin
      ev_q.band          <= ho_q.band;
      ev_q.start         <= ho_q.start;
      ev_q.epoch_samples <= hbank_q[P_EPOCH_SAMPLES+:EPSMP_W];
    end else if (cf_rd_gnt_q && (step_q == 4'd1)) begin
      // Shadow word 0 arrives in step 1, state word 0 with it.
      ev_q.band          <= cf_rd_data_i[P_BAND+:PORT_ID_W];
      ev_q.epoch_samples <= cf_rd_data_i[P_EPOCH_SAMPLES+:EPSMP_W];
      ev_q.start         <= st_rd_data_i[SIDX_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_q <= '0;
    end else begin
      chk_q <= chk_beat0(hbank[P_EPOCH_SAMPLES-1:0], CFG.code_chips, CFG.code_slots, CFG.num_ports)
          | chk_beat5({hbank[P_LOOP+26:P_LOOP+18]}, hbank[P_LOOP+11], CFG.num_fingers) |
          chk_beat6(hbank[P_LOOP+224+:32]);
    end
  end

  assign busy_o     = busy_q || rst_busy_q;
  assign rst_busy_o = rst_busy_q;
  assign done_o     = done_q;
  assign done_ev_o  = ev_q;
  assign chk_wr_o   = done_q && done_ack_i && (kind_q == INIT_HO);
  assign chk_chan_o = chan_q;
  assign chk_o      = chk_q;

  // Assertions
`ifndef SYNTHESIS
  // The INIT length, with the cycles the loads take from it, is asserted in acg_chan.
  a_req_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !busy_o)
  else $error("acg_chan_init: job requested while busy");

  a_rst_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_busy_q |-> !busy_q)
  else $error("acg_chan_init: job during the reset fill");
`endif

endmodule
