// acg_jobq_regs: host access of the acquisition job queue (core domain).
// Function: descriptor windows at BASE_ADDR + 0x40 i + 4 w (i < D, w < 16) and the global
//   registers at BASE_ADDR + 0x7000 (JQ_INFO, JQ_CTRL, JQ_STATUS, JQ_PENDING, JQ_CANCEL,
//   JQ_ABORT, counters, JQ_HO_LAT). Descriptor words 0 .. 14 live in the descriptor RAM
//   (reserved bits stored as 0), read through the RAM read port in the cycles the run
//   sequencer leaves free and written with the byte strobes by read-modify-write (a write
//   with all four strobes writes at once). CTRL.VALID reads as "pending"; word 15 (STATUS)
//   comes from the entry table. A write to a PENDING or RUNNING descriptor is refused
//   (err = 1, nothing written, JQ_REFUSED + 1); a CTRL write with VALID = 1 to an EMPTY or
//   DONE entry submits it. After reset the RAM is cleared (D x 16 cycles, accesses wait).
//   Unmapped offsets and descriptors i >= D answer err = 1.
// Latency: ready 1 cycle after the request for flop registers, word 15, refused writes and
//   full-strobe writes; 3 cycles for RAM word reads and strobed writes, plus at most 15 cycles
//   of waiting for the run sequencer's descriptor read-out.
// Handshakes: acg_pkg register port (request held until ready, ready one cycle).
module acg_jobq_regs #(
    parameter  int unsigned                           D         = 16,
    parameter  type                                   req_t     = acg_pkg::acg_reg_req_t,
    parameter  type                                   rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter  logic        [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h7_8000,
    localparam int unsigned                           IW        = $clog2(D),
    localparam int unsigned                           AW        = IW + acg_jobq_pkg::WORD_IDX_W,
    localparam int unsigned                           PW        = acg_jobq_pkg::PRIO_W
) (
    // Clock and reset
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Register port
    input  req_t                                      reg_req_i,
    output rsp_t                                      reg_rsp_o,
    // Descriptor RAM: write port, and the read port when the run sequencer leaves it
    output logic                                      wr_en_o,
    output logic                        [AW-1:0]      wr_addr_o,
    output logic                        [  31:0]      wr_data_o,
    input  logic                                      run_rd_i,
    output logic                                      rd_en_o,
    output logic                        [AW-1:0]      rd_addr_o,
    input  logic                        [  31:0]      rd_data_i,
    // Entry table
    input  acg_jobq_pkg::acg_jobq_ent_e [ D-1:0]      state_i,
    input  logic                        [ D-1:0][3:0] last_status_i,
    input  logic                        [ D-1:0]      pend_i,
    input  logic                        [  IW:0]      npend_i,
    input  logic                                      full_i,
    output logic                                      submit_o,
    output logic                        [IW-1:0]      submit_idx_o,
    output logic                        [PW-1:0]      submit_prio_o,
    output logic                                      cancel_o,
    output logic                        [IW-1:0]      cancel_idx_o,
    // Run sequencer
    input  logic                                      start_i,
    input  logic                                      done_i,
    input  logic                                      busy_i,
    input  logic                        [IW-1:0]      entry_i,
    input  logic                        [   7:0]      job_id_i,
    input  logic                                      abort_pend_i,
    input  logic                                      ho_wait_i,
    input  logic                                      ho_done_i,
    input  logic                                      ho_ok_i,
    input  logic                        [  15:0]      ho_raise_lat_i,
    input  logic                        [  15:0]      ho_acc_lat_i,
    output logic                                      abort_req_o,
    output logic                        [IW-1:0]      abort_idx_o,
    output logic                                      hold_o,
    // Power control (status only)
    input  logic                                      quiesce_i
);

  import acg_pkg::*;
  import acg_jobq_pkg::*;

  localparam int unsigned RAM_WORDS = D * DESC_WORDS;
  localparam int unsigned EW = WIN_SPAN_W - 6;  // descriptor index bits of the window

  if ((D < 2) || (D > 16) || ((D & (D - 1)) != 0)) begin : g_param_check
    $error("acg_jobq_regs: D must be a power of two from 2 to 16");
  end
  if (BASE_ADDR[WIN_SPAN_W-1:0] != '0) begin : g_base_check
    $error("acg_jobq_regs: BASE_ADDR must be aligned to the 32 KiB window");
  end

  typedef enum logic [2:0] {
    H_INIT = 3'd0,  // RAM clear after reset
    H_IDLE = 3'd1,  // decode a request
    H_RD   = 3'd2,  // RAM read waits for the port
    H_RDW  = 3'd3,  // RAM data: answer a read or merge a write
    H_RSP  = 3'd4   // ready
  } host_st_e;

  host_st_e                  hst_q;
  host_st_e                  hst_d;
  logic     [        AW-1:0] init_addr_q;
  logic     [          31:0] rdata_q;
  logic                      err_q;
  logic                      hold_q;
  logic     [          31:0] cnt_submitted_q;
  logic     [          31:0] cnt_started_q;
  logic     [          31:0] cnt_finished_q;
  logic     [          31:0] cnt_cancelled_q;
  logic     [          31:0] cnt_refused_q;
  logic     [          31:0] cnt_ho_ok_q;
  logic     [          31:0] cnt_ho_fail_q;

  // Decode of the current request
  logic     [WIN_SPAN_W-1:2] ofs;
  logic                      in_win;
  logic                      is_glob;
  logic     [        EW-1:0] d_idx_full;
  logic                      d_ok;
  logic     [        IW-1:0] d_idx;
  logic     [WORD_IDX_W-1:0] d_word;
  logic     [          11:0] g_ofs;
  logic                      d_locked;
  logic     [          31:0] strb_mask;
  logic     [          31:0] wmask;
  logic                      full_strb;
  logic                      g_mapped;
  logic     [          31:0] g_rdata;
  logic                      idle_req;
  logic                      d_wr_now;
  logic                      d_wr_rmw;
  logic     [          31:0] wr_word;
  logic     [          31:0] merged;
  logic                      ctrl_write;
  logic                      submit;
  logic                      cancel;
  logic                      cancel_act;
  logic                      submit_q;
  logic     [        IW-1:0] submit_idx_q;
  logic     [        PW-1:0] submit_prio_q;
  logic                      cancel_q;
  logic     [        IW-1:0] cancel_idx_q;
  logic     [          31:0] st_word;
  logic     [          31:0] status_word;

  // Address bits [1:0] are ignored (register map access rules).
  assign ofs        = reg_req_i.addr[WIN_SPAN_W-1:2];
  assign in_win     = reg_req_i.addr[REG_ADDR_W-1:WIN_SPAN_W] == BASE_ADDR[REG_ADDR_W-1:WIN_SPAN_W];
  assign is_glob    = ofs[WIN_SPAN_W-1:GLOBAL_SPAN_W] == '1;
  assign d_idx_full = ofs[WIN_SPAN_W-1:6];
  assign d_ok       = in_win && !is_glob && (32'(d_idx_full) < D);
  assign d_idx      = ofs[6+:IW];
  assign d_word     = ofs[5:2];
  assign g_ofs      = {ofs[GLOBAL_SPAN_W-1:2], 2'b00};
  assign d_locked   = (state_i[d_idx] == ENT_PENDING) || (state_i[d_idx] == ENT_RUNNING);
  assign wmask      = word_mask(d_word);
  assign full_strb  = reg_req_i.wstrb == '1;

  always_comb begin : p_strb
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      strb_mask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
    end
  end

  assign idle_req = (hst_q == H_IDLE) && reg_req_i.valid;
  // Descriptor writes: all strobes set write at once, others read, merge and write.
  assign d_wr_now = idle_req && reg_req_i.write && d_ok && !d_locked && (d_word != W_STATUS) &&
      full_strb;
  assign d_wr_rmw = (hst_q == H_RDW) && reg_req_i.write;
  assign merged = (rd_data_i & ~strb_mask) | (reg_req_i.wdata & strb_mask);
  assign wr_word = (d_wr_rmw ? merged : reg_req_i.wdata) & wmask;

  // A CTRL write with VALID (strobed) submits the entry.
  assign ctrl_write = (d_wr_now || d_wr_rmw) && (d_word == W_CTRL);
  assign submit = ctrl_write && reg_req_i.wstrb[0] && reg_req_i.wdata[CTRL_VALID];

  // ------------------------------------------------------------------------------------------
  // Global registers
  // ------------------------------------------------------------------------------------------
  always_comb begin : p_status_word
    status_word                 = '0;
    status_word[ST_BUSY]        = busy_i;
    status_word[ST_FULL]        = full_i;
    status_word[ST_QUIESCE]     = quiesce_i;
    status_word[ST_HOLD]        = hold_q;
    status_word[ST_ABORT]       = abort_pend_i;
    status_word[ST_HO_WAIT]     = ho_wait_i;
    status_word[ST_ENTRY+:IW]   = entry_i;
    status_word[ST_JOB_ID+:8]   = job_id_i;
    status_word[ST_NPEND+:IW+1] = npend_i;
  end

  always_comb begin : p_glob_read
    g_mapped = 1'b1;
    g_rdata  = '0;
    case (g_ofs)
      GR_INFO:      g_rdata = 32'(D);
      GR_CTRL:      g_rdata = {31'd0, hold_q};
      GR_STATUS:    g_rdata = status_word;
      GR_PENDING:   g_rdata = 32'(pend_i);
      GR_CANCEL:    g_rdata = '0;
      GR_ABORT:     g_rdata = '0;
      GR_SUBMITTED: g_rdata = cnt_submitted_q;
      GR_STARTED:   g_rdata = cnt_started_q;
      GR_FINISHED:  g_rdata = cnt_finished_q;
      GR_CANCELLED: g_rdata = cnt_cancelled_q;
      GR_REFUSED:   g_rdata = cnt_refused_q;
      GR_HO_OK:     g_rdata = cnt_ho_ok_q;
      GR_HO_FAIL:   g_rdata = cnt_ho_fail_q;
      GR_HO_LAT:    g_rdata = {ho_acc_lat_i, ho_raise_lat_i};
      default:      g_mapped = 1'b0;
    endcase
  end

  // Global writes: JQ_CTRL, JQ_CANCEL ([0] CANCEL, [11:8] ENTRY), JQ_ABORT (same fields).
  logic          g_wr;
  logic [IW-1:0] g_entry;
  assign g_wr        = idle_req && reg_req_i.write && in_win && is_glob;
  assign g_entry     = reg_req_i.wstrb[1] ? reg_req_i.wdata[8+:IW] : '0;

  assign cancel      = g_wr && (g_ofs == GR_CANCEL) && reg_req_i.wstrb[0] && reg_req_i.wdata[0];
  // The entry table applies the registered command; the entry may have started meanwhile.
  assign cancel_act  = cancel_q && pend_i[cancel_idx_q];
  assign abort_req_o = g_wr && (g_ofs == GR_ABORT) && reg_req_i.wstrb[0] && reg_req_i.wdata[0];
  assign abort_idx_o = g_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if (g_wr && (g_ofs == GR_CTRL) && reg_req_i.wstrb[0]) begin
      hold_q <= reg_req_i.wdata[0];
    end
  end

  assign hold_o = hold_q;

  // Counters (wrap)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_submitted_q <= '0;
      cnt_started_q   <= '0;
      cnt_finished_q  <= '0;
      cnt_cancelled_q <= '0;
      cnt_refused_q   <= '0;
      cnt_ho_ok_q     <= '0;
      cnt_ho_fail_q   <= '0;
    end else begin
      cnt_submitted_q <= cnt_submitted_q + 32'(submit_q);
      cnt_started_q   <= cnt_started_q + 32'(start_i);
      cnt_finished_q  <= cnt_finished_q + 32'(done_i);
      cnt_cancelled_q <= cnt_cancelled_q + 32'(cancel_act);
      cnt_refused_q   <= cnt_refused_q + 32'(idle_req && reg_req_i.write && d_ok && d_locked);
      cnt_ho_ok_q     <= cnt_ho_ok_q + 32'(ho_done_i && ho_ok_i);
      cnt_ho_fail_q   <= cnt_ho_fail_q + 32'(ho_done_i && !ho_ok_i);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Host access sequence
  // ------------------------------------------------------------------------------------------
  always_comb begin : p_next
    hst_d = hst_q;
    case (hst_q)
      H_INIT: begin
        if (init_addr_q == AW'(RAM_WORDS - 1)) begin
          hst_d = H_IDLE;
        end
      end
      H_IDLE: begin
        if (reg_req_i.valid) begin
          // Reads of words 0 .. 14 and strobed writes of unlocked words use the RAM.
          if (d_ok && (d_word != W_STATUS) && (!reg_req_i.write || (!d_locked && !full_strb))) begin
            hst_d = H_RD;
          end else begin
            hst_d = H_RSP;
          end
        end
      end
      H_RD: begin
        if (!run_rd_i) begin
          hst_d = H_RDW;
        end
      end
      H_RDW:   hst_d = H_RSP;
      H_RSP:   hst_d = H_IDLE;
      default: hst_d = H_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hst_q       <= H_INIT;
      init_addr_q <= '0;
    end else begin
      hst_q <= hst_d;
      if (hst_q == H_INIT) begin
        init_addr_q <= init_addr_q + AW'(1);
      end
    end
  end

  // Word 15 and the VALID bit of CTRL come from the entry table.
  assign st_word = {24'd0, last_status_i[d_idx], 2'd0, state_i[d_idx]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else if (idle_req) begin
      err_q   <= 1'b0;
      rdata_q <= '0;
      if (!in_win) begin
        err_q <= 1'b1;
      end else if (is_glob) begin
        err_q <= !g_mapped;
        if (!reg_req_i.write) begin
          rdata_q <= g_mapped ? g_rdata : '0;
        end
      end else if (!d_ok) begin
        err_q <= 1'b1;
      end else if (reg_req_i.write) begin
        err_q <= d_locked;
      end else if (d_word == W_STATUS) begin
        rdata_q <= st_word;
      end
    end else if ((hst_q == H_RDW) && !reg_req_i.write) begin
      rdata_q <= rd_data_i & wmask;
      if (d_word == W_CTRL) begin
        rdata_q[CTRL_VALID] <= pend_i[d_idx];
      end
    end
  end

  always_comb begin : p_rsp
    reg_rsp_o       = '0;
    reg_rsp_o.ready = (hst_q == H_RSP);
    reg_rsp_o.err   = err_q;
    reg_rsp_o.rdata = rdata_q;
  end

  // RAM ports
  assign rd_en_o   = (hst_q == H_RD) && !run_rd_i;
  assign rd_addr_o = {d_idx, d_word};

  always_comb begin : p_wr
    wr_en_o   = 1'b0;
    wr_addr_o = {d_idx, d_word};
    wr_data_o = wr_word;
    if (hst_q == H_INIT) begin
      wr_en_o   = 1'b1;
      wr_addr_o = init_addr_q;
      wr_data_o = '0;
    end else if (d_wr_now || d_wr_rmw) begin
      wr_en_o = 1'b1;
    end
  end

  // Submit and cancel reach the entry table one cycle after the decode (the cycle of the
  // answer), which keeps the register decode out of the start decision's path. A submitted
  // entry is EMPTY or DONE until then, so no start can take it early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      submit_q      <= 1'b0;
      submit_idx_q  <= '0;
      submit_prio_q <= '0;
      cancel_q      <= 1'b0;
      cancel_idx_q  <= '0;
    end else begin
      submit_q <= submit;
      cancel_q <= cancel;
      if (submit) begin
        submit_idx_q  <= d_idx;
        submit_prio_q <= wr_word[CTRL_PRIO+:PW];
      end
      if (cancel) begin
        cancel_idx_q <= g_entry;
      end
    end
  end

  assign submit_o      = submit_q;
  assign submit_idx_o  = submit_idx_q;
  assign submit_prio_o = submit_prio_q;
  assign cancel_o      = cancel_q;
  assign cancel_idx_o  = cancel_idx_q;

  // Assertions
`ifndef SYNTHESIS
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_i (reg_rsp_o)
  );

  a_rd_port_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_en_o && run_rd_i))
  else $error("acg_jobq_regs: host read in a cycle of the run sequencer's read-out");

  a_no_locked_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_en_o && (hst_q != H_INIT)) |-> !d_locked)
  else $error("acg_jobq_regs: write to a pending or running descriptor");

  a_rmw_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_wr_rmw |-> (d_ok && !d_locked))
  else $error("acg_jobq_regs: read-modify-write of a locked or unmapped descriptor");

  // Cover points
  cp_jobq_write_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      idle_req && reg_req_i.write && d_ok && (state_i[d_idx] == ENT_RUNNING));

  cp_jobq_cancel_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cancel_act);

  cp_jobq_partial_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) d_wr_rmw);
`endif

endmodule
