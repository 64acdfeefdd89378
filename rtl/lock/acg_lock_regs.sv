// acg_lock_regs: register block of the lock unit (core domain) and the lock-change event.
// Function: decodes BASE_ADDR .. BASE_ADDR + 0x7FFF: LOCK_INFO (0x000), CHG_MASK0..3
//   (0x010 .. 0x01C, write 1 to clear), BS_BUSY (0x020) and per channel c < NCH at
//   0x100 + 0x10 c: CH_LOCK, CH_CN0, CH_FL, CH_FLCNT, read through the lock state RAMs
//   (main word, or the C/N0 average word for CH_CN0) when the unit's pipeline does not use
//   the read port, with the lock flags and the search-context owner compare sampled with the
//   read. Unlisted offsets answer err = 1; writes to read-only registers are ignored.
//   Keeps CHG_MASK (set by chg_valid_i for chg_chan_i; a set wins over a clear in the same
//   cycle) and pulses lock_evt_o one cycle after each set.
// Latency: response registered one cycle after valid; a per-channel read waits for the read
//   port (rb_gnt_i), then answers two cycles after the grant.
// Handshakes: acg_pkg register port (request held until ready); rb_req_o is held until
//   rb_gnt_i; rb_*_i are valid the cycle after the grant.
module acg_lock_regs #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    parameter type req_t = acg_pkg::acg_reg_req_t,
    parameter type rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h9_8000,
    localparam int unsigned NCH = CFG.num_chan,
    localparam int unsigned CH_W = $clog2(NCH),
    localparam int unsigned NCTX = acg_lock_pkg::bs_ctx(CFG.num_chan)
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Register port
    input  req_t                                   reg_req_i,
    output rsp_t                                   reg_rsp_o,
    // Lock-change events of the pipeline and the interrupt event
    input  logic                                   chg_valid_i,
    input  logic                        [CH_W-1:0] chg_chan_i,
    output logic                                   lock_evt_o,
    // Search contexts in use
    input  logic                        [NCTX-1:0] bs_busy_i,
    // Per-channel readback through the state RAM read ports
    output logic                                   rb_req_o,
    output logic                                   rb_avg_o,     // 1: C/N0 average word
    output logic                        [CH_W-1:0] rb_chan_o,
    input  logic                                   rb_gnt_i,
    input  acg_lock_pkg::acg_lock_st_t             rb_st_i,
    input  acg_lock_pkg::acg_lock_avg_t            rb_avg_i,
    // {state written, CN0_VALID, SEC_SYNC, BS_SEARCH, BS_FAIL, BIT_SYNC, PESS_LOCK, OPT_LOCK}
    input  logic                        [     7:0] rb_flags_i
);

  import acg_pkg::*;
  import acg_lock_pkg::*;

  localparam int unsigned SPAN_W = 15;  // 0x8000 bytes
  localparam logic [7:0] G_LOCK_INFO = 8'h00;
  localparam logic [7:0] G_CHG_MASK0 = 8'h10;
  localparam logic [7:0] G_CHG_MASK1 = 8'h14;
  localparam logic [7:0] G_CHG_MASK2 = 8'h18;
  localparam logic [7:0] G_CHG_MASK3 = 8'h1C;
  localparam logic [7:0] G_BS_BUSY = 8'h20;
  localparam logic [10:0] CH_BASE = 11'h010;  // 0x100 >> 4
  localparam int unsigned MASK_W = 128;
  localparam logic [31:0] LOCK_INFO_VAL = {16'd0, 8'(LOCK_LAT), 4'd0, 4'(NCTX)};

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lock_regs: invalid configuration");
  end
  if (BASE_ADDR[SPAN_W-1:0] != '0) begin : g_base_check
    $error("acg_lock_regs: BASE_ADDR must be aligned to the 32 KiB range");
  end
  if ((NCTX > 16) || (NCH > MASK_W)) begin : g_size_check
    $error("acg_lock_regs: at most 16 search contexts and 128 channels");
  end

  logic              access;
  logic              in_range;
  logic [SPAN_W-1:0] offset;
  logic [      31:0] wmask;
  logic              glob_hit;
  logic [      31:0] glob_rdata;
  logic              clr_en;
  logic [       1:0] clr_word;
  logic [      10:0] ch_ofs;
  logic              ch_hit;
  logic              is_rb;
  logic              hit;
  logic              rb_pend_q;
  logic [       1:0] rb_word_q;
  logic              rsp_ready_q;
  logic [      31:0] rsp_rdata_q;
  logic              rsp_err_q;
  logic [MASK_W-1:0] mask_q;
  logic [MASK_W-1:0] mask_clr;
  logic [MASK_W-1:0] mask_set;
  logic              evt_q;

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  assign access   = reg_req_i.valid & ~rsp_ready_q & ~rb_pend_q;
  assign in_range = (reg_req_i.addr[REG_ADDR_W-1:SPAN_W] == BASE_ADDR[REG_ADDR_W-1:SPAN_W]);
  assign offset   = {reg_req_i.addr[SPAN_W-1:2], 2'b00};

  for (genvar i = 0; i < 4; i++) begin : g_wmask
    assign wmask[8*i+:8] = {8{reg_req_i.wstrb[i]}};
  end

  always_comb begin
    glob_hit   = in_range && (offset[SPAN_W-1:8] == '0);
    glob_rdata = '0;
    clr_en     = 1'b0;
    clr_word   = offset[3:2];
    unique case (offset[7:0])
      G_LOCK_INFO: glob_rdata = LOCK_INFO_VAL;
      G_CHG_MASK0, G_CHG_MASK1, G_CHG_MASK2, G_CHG_MASK3: begin
        glob_rdata = mask_q[32*offset[3:2]+:32];
        clr_en     = glob_hit && access && reg_req_i.write;
      end
      G_BS_BUSY:   glob_rdata = 32'(bs_busy_i);
      default:     glob_hit = 1'b0;
    endcase
  end

  // Per-channel block: channel c at 0x100 + 0x10 c, words CH_LOCK, CH_CN0, CH_FL, CH_FLCNT.
  assign ch_ofs    = offset[SPAN_W-1:4] - CH_BASE;
  assign ch_hit    = in_range && (offset[SPAN_W-1:4] >= CH_BASE) && (32'(ch_ofs) < NCH);
  assign is_rb     = ch_hit && !reg_req_i.write;
  assign rb_req_o  = access && is_rb;
  assign rb_avg_o  = (offset[3:2] == 2'd1);
  assign rb_chan_o = CH_W'(ch_ofs);
  assign hit       = glob_hit || ch_hit;

  // ------------------------------------------------------------------------------------------
  // Per-channel read values (the cycle after the grant)
  // ------------------------------------------------------------------------------------------
  logic         [31:0] rb_value;
  logic         [31:0] ch_lock;
  logic         [ 7:0] c_opt;
  logic         [ 7:0] c_pess;
  logic                unused_rb;
  logic                st_ok;
  acg_lock_st_t        rb_st;

  // The other state fields have no register.
  assign unused_rb = ^{rb_st.pll.li, rb_st.pll.lq, rb_st.cn0, rb_st.fl.acc, rb_st.fl.cnt,
                       rb_st.ss.sh, rb_st.ss.age, rb_st.ss.cnt, rb_st.sym, rb_avg_i.mu_sum,
                       rb_avg_i.blk};
  // A channel whose state was never written reads its reset state (0); CN0 is 0 until the
  // first average (CN0_VALID), as after FIRST.
  assign st_ok = rb_flags_i[7];
  assign rb_st = st_ok ? rb_st_i : '0;
  assign c_opt = rb_st.pll.run_good ? '0 : rb_st.pll.run;
  assign c_pess = rb_st.pll.run_good ? rb_st.pll.run : '0;

  always_comb begin
    ch_lock        = '0;
    ch_lock[0]     = rb_flags_i[0];  // OPT_LOCK
    ch_lock[1]     = rb_flags_i[1];  // PESS_LOCK
    ch_lock[2]     = rb_flags_i[2];  // BIT_SYNC
    ch_lock[3]     = rb_flags_i[3];  // BS_FAIL
    ch_lock[4]     = rb_flags_i[4];  // BS_SEARCH
    ch_lock[5]     = rb_flags_i[5];  // SEC_SYNC
    ch_lock[6]     = rb_flags_i[5] && rb_st.ss.pol;  // SEC_NEG
    ch_lock[7]     = rb_flags_i[6];  // CN0_VALID
    ch_lock[12:8]  = rb_st.bit_pos;
    ch_lock[23:16] = c_opt;
    ch_lock[31:24] = c_pess;
  end

  always_comb begin
    unique case (rb_word_q)
      2'd0:    rb_value = ch_lock;
      2'd1:    rb_value = rb_flags_i[6] ? 32'(rb_avg_i.cn0) : '0;
      2'd2:    rb_value = rb_st.fl.f_err;
      default: rb_value = 32'(rb_st.fl.fl_cnt);
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Response
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_pend_q   <= 1'b0;
      rb_word_q   <= '0;
      rsp_ready_q <= 1'b0;
      rsp_rdata_q <= '0;
      rsp_err_q   <= 1'b0;
    end else begin
      rsp_ready_q <= 1'b0;
      rb_pend_q   <= 1'b0;
      if (rb_pend_q) begin
        rsp_ready_q <= 1'b1;
        rsp_rdata_q <= rb_value;
        rsp_err_q   <= 1'b0;
      end else if (access && is_rb) begin
        rb_pend_q <= rb_gnt_i;
        rb_word_q <= offset[3:2];
      end else if (access) begin
        rsp_ready_q <= 1'b1;
        rsp_rdata_q <= (!reg_req_i.write && glob_hit) ? glob_rdata : '0;
        rsp_err_q   <= ~hit;
      end
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.ready = rsp_ready_q;
    reg_rsp_o.rdata = rsp_rdata_q;
    reg_rsp_o.err   = rsp_err_q;
  end

  // ------------------------------------------------------------------------------------------
  // CHG_MASK and the lock-change event
  // ------------------------------------------------------------------------------------------
  always_comb begin
    mask_clr = '0;
    if (clr_en) begin
      mask_clr[32*clr_word+:32] = reg_req_i.wdata & wmask;
    end
    mask_set = '0;
    if (chg_valid_i) begin
      mask_set[7'(chg_chan_i)] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
      evt_q  <= 1'b0;
    end else begin
      mask_q <= ((mask_q & ~mask_clr) | mask_set) & MASK_W'({NCH{1'b1}});
      evt_q  <= chg_valid_i;
    end
  end

  assign lock_evt_o = evt_q;

  // Assertions
`ifndef SYNTHESIS
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_reg_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_i (reg_rsp_o)
  );

  a_rb_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_pend_q |-> !access)
  else $error("acg_lock_regs: new access while a readback is pending");

  a_evt_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_q |=> !evt_q)
  else $error("acg_lock_regs: lock-change events in consecutive cycles");
`endif

endmodule
