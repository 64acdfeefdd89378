// acg_lock_state: per-channel lock state store of the lock unit (doc/units/lock.rst).
// Function: the main state RAM and the C/N0 average RAM, the lock flags and the "state written"
//   bit per channel (flops), and the sharing of the RAM read ports between the pipeline and
//   the register read-back: a register read takes a read port in a cycle without a pipeline
//   read or write of that RAM, and samples the channel's flags and search-context owner
//   compare with it. Until a channel's first state write its flags read 0 and st_ok_o is 0.
// Latency: RAM read data one cycle after the read (rd_data_o, avg_rd_data_o); flags and
//   st_ok_o combinational for flg_chan_i; writes take effect at the clock edge; rb_flags_o
//   one cycle after rb_gnt_o.
// Handshakes: rb_req_i is held until rb_gnt_o; every other port is a plain enable. The
//   pipeline never reads the main word of the channel it writes in the same cycle (asserted).
module acg_lock_state #(
    parameter  acg_pkg::acg_cfg_t CFG  = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       NCH  = CFG.num_chan,
    localparam int unsigned       CH_W = $clog2(NCH)
) (
    // Clock and reset
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Pipeline main-word read (c0: the request) and the request's flags (c1)
    input  logic                                      rd_en_i,
    input  logic                           [CH_W-1:0] rd_chan_i,
    output acg_lock_pkg::acg_lock_st_t                rd_data_o,
    input  logic                           [CH_W-1:0] flg_chan_i,
    output acg_lock_pkg::acg_lock_flags_t             flg_o,
    output logic                                      st_ok_o,        // state written once
    // Pipeline main-word and lock-flag write (C_WR)
    input  logic                                      wr_en_i,
    input  logic                           [CH_W-1:0] wr_chan_i,
    input  acg_lock_pkg::acg_lock_st_t                wr_data_i,
    input  acg_lock_pkg::acg_lock_lflags_t            wr_flg_i,
    // C/N0 average word (acg_lock_cn0); CN0_VALID is written with it
    input  logic                                      avg_rd_en_i,
    input  logic                           [CH_W-1:0] avg_rd_addr_i,
    output acg_lock_pkg::acg_lock_avg_t               avg_rd_data_o,
    input  logic                                      avg_wr_en_i,
    input  logic                           [CH_W-1:0] avg_wr_addr_i,
    input  acg_lock_pkg::acg_lock_avg_t               avg_wr_data_i,
    input  logic                                      avg_wr_cn0v_i,
    // Register read-back (acg_lock_regs); the search-context compare of acg_lock_bsync
    input  logic                                      rb_req_i,
    input  logic                                      rb_avg_i,       // 1: C/N0 average word
    input  logic                           [CH_W-1:0] rb_chan_i,
    input  logic                                      rb_search_i,
    output logic                                      rb_gnt_o,
    // {state written, CN0_VALID, SEC_SYNC, BS_SEARCH, BS_FAIL, BIT_SYNC, PESS_LOCK, OPT_LOCK}
    output logic                           [     7:0] rb_flags_o,
    // Pessimistic lock per channel (loop engine bank selection)
    output logic                           [ NCH-1:0] pess_lock_o
);

  import acg_pkg::*;
  import acg_lock_pkg::*;

  // State RAM depths: NCH words are used; an array smaller than a RAM macro is padded in depth
  // so that it maps onto one (acg_lock_pkg::ram_words).
  localparam int unsigned ST_WORDS = ram_words(NCH, ST_W);
  localparam int unsigned ST_AW = $clog2(ST_WORDS);
  localparam int unsigned AVG_WORDS = ram_words(NCH, AVG_W);
  localparam int unsigned AVG_AW = $clog2(AVG_WORDS);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lock_state: invalid configuration");
  end

  typedef logic [CH_W-1:0] ch_t;

  logic           st_rd_en;
  ch_t            st_rd_addr;
  logic           avg_rd_en;
  ch_t            avg_rd_addr;
  logic           avg_ram_rd_en;
  logic           avg_ram_wr_en;
  logic [NCH-1:0] opt_q;
  logic [NCH-1:0] pess_q;
  logic [NCH-1:0] bsync_q;
  logic [NCH-1:0] bfail_q;
  logic [NCH-1:0] ssync_q;
  logic [NCH-1:0] cn0v_q;
  // The state RAMs hold no value until a channel's first write: until then its state reads as
  // the reset state (registers read 0, a request starts as after FIRST).
  logic [NCH-1:0] st_ok_q;

  // ------------------------------------------------------------------------------------------
  // RAMs and their read ports
  // ------------------------------------------------------------------------------------------
  // Register reads use a read port in a cycle without a pipeline read or write of that RAM
  // (a read of the address being written is not allowed).
  assign rb_gnt_o = rb_req_i && (rb_avg_i ? (!avg_rd_en_i && !avg_wr_en_i) :
                                            (!rd_en_i && !wr_en_i));

  assign st_rd_en = rd_en_i || (rb_gnt_o && !rb_avg_i);
  assign st_rd_addr = rd_en_i ? rd_chan_i : rb_chan_i;
  assign avg_rd_en = avg_rd_en_i || (rb_gnt_o && rb_avg_i);
  assign avg_rd_addr = avg_rd_en_i ? avg_rd_addr_i : rb_chan_i;

  // The average RAM's enables are held inactive while the reset is asserted, whatever the
  // state of the flops that drive them: in simulation a reset that is low from the start,
  // without an edge, reaches those flops only at their first clock edge, and the RAM (which
  // has no reset) would see their initial values at that edge.
  assign avg_ram_rd_en = avg_rd_en && rst_ni;
  assign avg_ram_wr_en = avg_wr_en_i && rst_ni;

  acg_ram_1r1w #(
      .WORDS(ST_WORDS),
      .WIDTH(ST_W)
  ) u_st_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(ST_AW'(wr_chan_i)),
      .wr_data_i(wr_data_i),
      .rd_en_i  (st_rd_en),
      .rd_addr_i(ST_AW'(st_rd_addr)),
      .rd_data_o(rd_data_o)
  );

  acg_ram_1r1w #(
      .WORDS(AVG_WORDS),
      .WIDTH(AVG_W)
  ) u_avg_ram (
      .clk_i    (clk_i),
      .wr_en_i  (avg_ram_wr_en),
      .wr_addr_i(AVG_AW'(avg_wr_addr_i)),
      .wr_data_i(avg_wr_data_i),
      .rd_en_i  (avg_ram_rd_en),
      .rd_addr_i(AVG_AW'(avg_rd_addr)),
      .rd_data_o(avg_rd_data_o)
  );

  // ------------------------------------------------------------------------------------------
  // Lock flags: written at C_WR with the main word (CN0_VALID with the average word)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opt_q   <= '0;
      pess_q  <= '0;
      bsync_q <= '0;
      bfail_q <= '0;
      ssync_q <= '0;
    end else if (wr_en_i) begin
      opt_q[wr_chan_i]   <= wr_flg_i.opt;
      pess_q[wr_chan_i]  <= wr_flg_i.pess;
      bsync_q[wr_chan_i] <= wr_flg_i.bit_sync;
      bfail_q[wr_chan_i] <= wr_flg_i.bs_fail;
      ssync_q[wr_chan_i] <= wr_flg_i.sec_sync;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_ok_q <= '0;
    end else if (wr_en_i) begin
      st_ok_q[wr_chan_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn0v_q <= '0;
    end else if (avg_wr_en_i) begin
      cn0v_q[avg_wr_addr_i] <= avg_wr_cn0v_i;
    end
  end

  assign st_ok_o          = st_ok_q[flg_chan_i];
  assign flg_o.l.opt      = opt_q[flg_chan_i];
  assign flg_o.l.pess     = pess_q[flg_chan_i];
  assign flg_o.l.bit_sync = bsync_q[flg_chan_i];
  assign flg_o.l.bs_fail  = bfail_q[flg_chan_i];
  assign flg_o.l.sec_sync = ssync_q[flg_chan_i];
  assign flg_o.cn0_valid  = cn0v_q[flg_chan_i];
  assign pess_lock_o      = pess_q;

  // ------------------------------------------------------------------------------------------
  // Register read-back flags, sampled with the granted read
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rb_gnt_o) begin
      rb_flags_o <= {
        st_ok_q[rb_chan_i],
        cn0v_q[rb_chan_i],
        ssync_q[rb_chan_i],
        rb_search_i,
        bfail_q[rb_chan_i],
        bsync_q[rb_chan_i],
        pess_q[rb_chan_i],
        opt_q[rb_chan_i]
      };
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_rd_wr_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rd_en_i && wr_en_i && (rd_chan_i == wr_chan_i)))
  else $error("acg_lock_state: state read of the channel being written");

  // A register read waits for its grant with its channel and word unchanged.
  a_rb_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rb_req_i && !rb_gnt_o |=> rb_req_i && $stable(
      rb_chan_i
  ) && $stable(
      rb_avg_i
  ))
  else $error("acg_lock_state: read-back request changed before its grant");
`endif

endmodule
