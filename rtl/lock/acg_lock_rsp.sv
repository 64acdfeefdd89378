// acg_lock_rsp: state write-back and response assembly of the lock unit (doc/units/lock.rst).
// Function: at C_ASM assembles the channel's new main state word and lock flags from the
//   merged early results, bit synchronization and symbols (a bit synchronization discards the
//   open C/N0 block), the lock-change flag (flags differ from those read, or a false lock) and
//   the response fields; registers the state write (main word, flags, change) for C_WR, when
//   the request updates (not OVERRUN) or is FIRST; carries the response fields and CN0
//   through 8-cycle hop registers to the response register.
// Latency: state write and chg_valid_o one cycle after hop_v_i[0] (C_ASM); lock_rsp_o one
//   cycle after out_v_i (LOCK_LAT - 1).
// Handshakes: valid only; hop_v_i[h] is the request valid at C_ASM + 8 h, cn0_hop_v_i[h] at
//   C_CN0 + CN0_LAT + 7 + 8 h; every input is held for the 8 cycles after its load cycle.
module acg_lock_rsp #(
    parameter  acg_pkg::acg_cfg_t CFG        = acg_pkg::ACG_CFG_MAIN,
    parameter  type               lock_rsp_t = acg_pkg::acg_lock_rsp_t,
    localparam int unsigned       NCH        = CFG.num_chan,
    localparam int unsigned       CH_W       = $clog2(NCH),
    localparam int unsigned       RSP_HOPS   = acg_lock_pkg::RSP_HOPS,
    localparam int unsigned       CN0_HOPS   = acg_lock_pkg::CN0_HOPS
) (
    // Clock and reset
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Schedule: request valid at the assembly, hop and response-register load cycles
    input  logic                           [      RSP_HOPS-1:0] hop_v_i,
    input  logic                           [      CN0_HOPS-1:0] cn0_hop_v_i,
    input  logic                                                out_v_i,
    // Request fields (third copy) and the flags read with the state
    input  logic                           [          CH_W-1:0] chan_i,
    input  logic                           [acg_pkg::GEN_W-1:0] gen_i,
    input  logic                                                first_i,
    input  logic                                                update_i,
    input  acg_lock_pkg::acg_lock_lflags_t                      flg_i,
    // Merged early results (phase lock, false lock, secondary code, C/N0 block)
    input  acg_lock_pkg::acg_lock_mrg_t                         mrg_i,
    // Bit synchronization results
    input  logic                                                bit_sync_i,
    input  logic                                                bs_fail_i,
    input  logic                           [               4:0] bit_pos_i,
    input  logic                                                bs_new_i,
    // Symbol extraction results
    input  acg_lock_pkg::acg_lock_sym_st_t                      sym_st_i,
    input  logic                                                sym_valid_i,
    input  logic                                                sym_bit_i,
    input  logic                           [              15:0] sym_soft_i,
    // C/N0 result (average word write cycle, held 8 cycles)
    input  logic                                                cn0_valid_i,
    input  logic                           [              15:0] cn0_i,
    // State write (acg_lock_state) and lock-change event (acg_lock_regs)
    output logic                                                wr_en_o,
    output logic                           [          CH_W-1:0] wr_chan_o,
    output acg_lock_pkg::acg_lock_st_t                          wr_data_o,
    output acg_lock_pkg::acg_lock_lflags_t                      wr_flg_o,
    output logic                                                chg_valid_o,
    // Response (loop engine)
    output lock_rsp_t                                           lock_rsp_o
);

  import acg_pkg::*;
  import acg_lock_pkg::*;

  localparam int unsigned CN0_OUT = C_CN0 + CN0_LAT;  // CN0 and the average word written

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lock_rsp: invalid configuration");
  end
  // The last hops of the response fields and of CN0 hold the cycle before the response.
  if ((C_WR != C_ASM + 1) || (C_ASM + 8 * (RSP_HOPS - 1) + 1 > LOCK_LAT - 1) ||
      (C_ASM + 8 * (RSP_HOPS - 1) + 8 < LOCK_LAT - 1) ||
      (CN0_OUT + 7 + 8 * (CN0_HOPS - 1) + 1 > LOCK_LAT - 1) ||
      (CN0_OUT + 7 + 8 * (CN0_HOPS - 1) + 8 < LOCK_LAT - 1)) begin : g_sched_check
    $error("acg_lock_rsp: response hops outside the schedule of acg_lock_pkg");
  end

  typedef logic [CH_W-1:0] ch_t;

  typedef struct packed {
    ch_t              chan;
    logic [GEN_W-1:0] gen;
    logic             opt;
    logic             pess;
    logic             false_lock;
    logic [31:0]      fl_corr;
    logic             bit_sync;
    logic [4:0]       bit_pos;
    logic             sec_sync;
    logic             sec_new;
    logic             sec_neg;
    logic             sym_valid;
    logic             sym_bit;
    logic [15:0]      sym_soft;
  } rsp_f_t;

  // ------------------------------------------------------------------------------------------
  // C_ASM: state word, flags, change, response fields; C_WR: write.
  // ------------------------------------------------------------------------------------------
  acg_lock_st_t     st_new;
  acg_lock_lflags_t flg_new;
  logic             wr_en;
  logic             changed;
  rsp_f_t           rsp_in;
  rsp_f_t           rsp_q   [RSP_HOPS];

  always_comb begin
    st_new         = '0;
    st_new.pll     = mrg_i.pll;
    st_new.cn0     = mrg_i.cn0;
    st_new.fl      = mrg_i.fl;
    st_new.bit_pos = bit_pos_i;
    st_new.ss      = mrg_i.ss;
    st_new.sym     = sym_st_i;
    // Bit synchronization discards the open C/N0 block; the next one starts at bit position 0.
    if (bs_new_i) begin
      st_new.cn0.pos = CN0_POS_WAIT;
      st_new.cn0.si  = '0;
      st_new.cn0.sq  = '0;
      st_new.cn0.wb  = '0;
    end
  end

  assign flg_new.opt       = mrg_i.opt;
  assign flg_new.pess      = mrg_i.pess;
  assign flg_new.bit_sync  = bit_sync_i;
  assign flg_new.bs_fail   = bs_fail_i;
  assign flg_new.sec_sync  = mrg_i.sec_sync;

  // A FIRST request compares with the reset state (flg is 0 then). CN0_VALID, taken with the
  // request, goes with the C/N0 result and is not a lock change.
  assign wr_en             = update_i || first_i;
  assign changed           = (flg_new != flg_i) || mrg_i.false_lock;

  assign rsp_in.chan       = chan_i;
  assign rsp_in.gen        = gen_i;
  assign rsp_in.opt        = mrg_i.opt;
  assign rsp_in.pess       = mrg_i.pess;
  assign rsp_in.false_lock = mrg_i.false_lock;
  assign rsp_in.fl_corr    = mrg_i.fl_corr;
  assign rsp_in.bit_sync   = bit_sync_i;
  assign rsp_in.bit_pos    = bit_pos_i;
  assign rsp_in.sec_sync   = mrg_i.sec_sync;
  assign rsp_in.sec_new    = mrg_i.sec_new;
  assign rsp_in.sec_neg    = mrg_i.sec_neg;
  assign rsp_in.sym_valid  = sym_valid_i;
  assign rsp_in.sym_bit    = sym_bit_i;
  assign rsp_in.sym_soft   = sym_soft_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_o     <= 1'b0;
      chg_valid_o <= 1'b0;
    end else begin
      wr_en_o     <= hop_v_i[0] && wr_en;
      chg_valid_o <= hop_v_i[0] && wr_en && changed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hop_v_i[0]) begin
      wr_chan_o <= chan_i;
      wr_data_o <= st_new;
      wr_flg_o  <= flg_new;
      rsp_q[0]  <= rsp_in;
    end
  end

  for (genvar h = 1; h < RSP_HOPS; h++) begin : g_rsp_hop
    always_ff @(posedge clk_i) begin
      if (hop_v_i[h]) begin
        rsp_q[h] <= rsp_q[h-1];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Response: C/N0 hops and the response register (valid at LOCK_LAT).
  // ------------------------------------------------------------------------------------------
  logic      [16:0] cn0_hop_q   [CN0_HOPS];
  logic             rsp_valid_q;
  lock_rsp_t        rsp_data_q;
  rsp_f_t           rsp_last;

  always_ff @(posedge clk_i) begin
    if (cn0_hop_v_i[0]) begin
      cn0_hop_q[0] <= {cn0_valid_i, cn0_i};
    end
  end

  for (genvar h = 1; h < CN0_HOPS; h++) begin : g_cn0_hop
    always_ff @(posedge clk_i) begin
      if (cn0_hop_v_i[h]) begin
        cn0_hop_q[h] <= cn0_hop_q[h-1];
      end
    end
  end

  assign rsp_last = rsp_q[RSP_HOPS-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= out_v_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_v_i) begin
      rsp_data_q            <= '0;
      rsp_data_q.chan       <= CHAN_ID_W'(rsp_last.chan);
      rsp_data_q.gen        <= rsp_last.gen;
      rsp_data_q.opt_lock   <= rsp_last.opt;
      rsp_data_q.pess_lock  <= rsp_last.pess;
      rsp_data_q.false_lock <= rsp_last.false_lock;
      rsp_data_q.fl_corr    <= rsp_last.fl_corr;
      rsp_data_q.bit_sync   <= rsp_last.bit_sync;
      rsp_data_q.bit_pos    <= rsp_last.bit_pos;
      rsp_data_q.sec_sync   <= rsp_last.sec_sync;
      rsp_data_q.sec_new    <= rsp_last.sec_new;
      rsp_data_q.sec_neg    <= rsp_last.sec_neg;
      rsp_data_q.cn0_valid  <= cn0_hop_q[CN0_HOPS-1][16];
      rsp_data_q.cn0        <= cn0_hop_q[CN0_HOPS-1][15:0];
      rsp_data_q.sym_valid  <= rsp_last.sym_valid;
      rsp_data_q.sym_bit    <= rsp_last.sym_bit;
      rsp_data_q.sym_soft   <= rsp_last.sym_soft;
    end
  end

  always_comb begin
    lock_rsp_o       = rsp_data_q;
    lock_rsp_o.valid = rsp_valid_q;
  end

  // Assertions
`ifndef SYNTHESIS
  // Cover points
  cp_opt_lock_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      hop_v_i[0] && wr_en && flg_new.opt && !flg_i.opt);

  cp_opt_lock_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      hop_v_i[0] && wr_en && !flg_new.opt && flg_i.opt);

  cp_pess_lock_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      hop_v_i[0] && wr_en && flg_new.pess && !flg_i.pess);

  cp_pess_lock_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      hop_v_i[0] && wr_en && !flg_new.pess && flg_i.pess);

  cp_false_lock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hop_v_i[0] && mrg_i.false_lock);
`endif

endmodule
