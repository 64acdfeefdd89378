// acg_acq_code: code feeders and code holding registers of the group-correlator sections.
// Function: one acg_code_feed per section, each started by init_valid_i with its own init
//   struct (code of the section's group, first replica sample (PHASE_START + W + r N) mod LC);
//   the code holding register of section s holds N replica samples, tap t = bit t. shift_i
//   moves every register by one sample (tap t takes tap t + 1, tap N - 1 takes the feeder's
//   present sample) and advances every feeder, so N shifts after the feeders are ready
//   preload the registers and one shift per computing cycle sweeps the phase. The feeders
//   share one code-RAM client through a round-robin arbiter that keeps a waiting selection.
//   Secondary code (sec_i per group; SL and first index taken with init_valid_i): per section
//   the feeder's position, its secondary index and the chips of the present and next index;
//   the present chip wipes the feeder's sample before the register, and at the shift from the
//   period's last sample to code index 0 the index steps (mod SL) and the next chip becomes
//   present. One shared lookup reads both chips of one section a cycle, round robin: an index
//   changes at most once in LC >= 32 shifts, so both are renewed (S <= 16) before the next.
// Latency: ready_o when every feeder is ready and, with SEC_EN, the lookup has visited every
//   section since init_valid_i (at most S cycles); code_o registered; code RAM data in the
//   cycle after the (combinational) grant, to the feeder granted.
// Handshakes: shift_i only with ready_o (asserted); mem_req_o held with mem_addr_o until
//   mem_gnt_i; init_valid_i only without mem_busy_o (no feeder withdraws a request).
module acg_acq_code
  import acg_codegen_pkg::*;
#(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S      = CFG.acq_sections,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       ADDR_W = $clog2(CFG.code_slots * CFG.code_chips / MEM_WORD_W)
) (
    // Clock and reset
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Feeder start, per section
    input  logic                                              init_valid_i,
    input  acg_feed_init_t            [         S-1:0]        init_i,
    input  acg_acq_pkg::acg_acq_sec_t                         sec_i,
    output logic                                              ready_o,
    // Code holding registers (1 = -1)
    input  logic                                              shift_i,
    output logic                      [         S-1:0][N-1:0] code_o,
    // Code RAM client
    output logic                                              mem_busy_o,
    output logic                                              mem_req_o,
    output logic                      [    ADDR_W-1:0]        mem_addr_o,
    input  logic                                              mem_gnt_i,
    input  logic                                              mem_rvalid_i,
    input  logic                      [MEM_WORD_W-1:0]        mem_rdata_i
);

  if (!acg_pkg::cfg_ok(CFG) || (S > acg_acq_pkg::MAX_SEC)) begin : g_cfg_check
    $error("acg_acq_code: invalid configuration");
  end

  localparam int unsigned IDX_W = (S > 1) ? $clog2(S) : 1;

  logic [S-1:0]             feed_ready;
  logic [S-1:0]             feed_chip;
  logic [S-1:0]             feed_req;
  logic [S-1:0][ADDR_W-1:0] feed_addr;
  logic [S-1:0]             feed_gnt;
  logic [S-1:0]             feed_rvalid;
  logic [S-1:0][     N-1:0] code_q;
  logic [S-1:0]             sec_chip;

  // Secondary code of the pass
  localparam int unsigned SIW = acg_pkg::SEC_IDX_W;
  localparam int unsigned SLW = acg_acq_pkg::SL_W;
  localparam int unsigned SCW = acg_acq_pkg::SEC_CODE_W;
  logic                        sec_en_q;
  logic [    S-1:0][IDX_W-1:0] sec_grp_q;  // code group of each section
  logic [    S-1:0][  SLW-1:0] sec_len_q;  // SL of each section's group
  logic [    S-1:0][  SIW-1:0] sec_idx;  // present secondary index of each section
  logic [    S-1:0]            sec_wrap;  // the shift moves the section's position to index 0
  logic [    S-1:0]            sec_cur_q;  // chip of the present index
  logic [    S-1:0]            sec_nxt_q;  // chip of the next index
  logic [    S-1:0]            sec_cvld_q;  // sec_cur_q is that of the present index
  logic [    S-1:0]            sec_nvld_q;  // sec_nxt_q is that of the next index
  logic [IDX_W-1:0]            lk_sec_q;  // section the lookup reads in this cycle
  logic [  SCW-1:0]            lk_row;
  logic [  SIW-1:0]            lk_idx;
  logic [  SIW-1:0]            lk_idx1;
  logic                        lk_cur;
  logic                        lk_nxt;
  logic                        sec_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_en_q <= 1'b0;
      lk_sec_q <= '0;
    end else begin
      if (init_valid_i) begin
        sec_en_q <= sec_i.en;
      end
      lk_sec_q <= (32'(lk_sec_q) == S - 1) ? '0 : lk_sec_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_valid_i) begin
      for (int unsigned s = 0; s < S; s++) begin
        sec_grp_q[s] <= IDX_W'(sec_i.grp[s]);
        sec_len_q[s] <= sec_i.len[s];
      end
    end
  end

  // Shared lookup: one section's group row (an S:1 multiplexer of SEC_CODE_W bits, off the
  // feeder path), then the chips of its present and next index.
  assign lk_row  = sec_i.code[sec_grp_q[lk_sec_q]];
  assign lk_idx  = sec_idx[lk_sec_q];
  assign lk_idx1 = (8'(lk_idx) + 8'd1 == 8'(sec_len_q[lk_sec_q])) ? '0 : lk_idx + 1'b1;
  assign lk_cur  = lk_row[lk_idx];
  assign lk_nxt  = lk_row[lk_idx1];

  // A lookup result is written only when the section's index does not change in that cycle;
  // a wrap takes the next chip as the present one and leaves the next one to the lookup's
  // following visit.
  for (genvar s = 0; s < S; s++) begin : g_sec_chip
    logic lk_wr;

    assign lk_wr = (32'(lk_sec_q) == s) && !sec_wrap[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sec_cvld_q[s] <= 1'b0;
        sec_nvld_q[s] <= 1'b0;
      end else if (init_valid_i) begin
        sec_cvld_q[s] <= 1'b0;
        sec_nvld_q[s] <= 1'b0;
      end else if (sec_wrap[s]) begin
        sec_cvld_q[s] <= sec_nvld_q[s];
        sec_nvld_q[s] <= 1'b0;
      end else if (lk_wr) begin
        sec_cvld_q[s] <= 1'b1;
        sec_nvld_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!init_valid_i && sec_wrap[s]) begin
        sec_cur_q[s] <= sec_nxt_q[s];
      end else if (!init_valid_i && lk_wr) begin
        sec_cur_q[s] <= lk_cur;
        sec_nxt_q[s] <= lk_nxt;
      end
    end
  end

  // Filled: the lookup has visited every section since the start (both chips valid). The next
  // chips are renewed later at every visit; a wrap meanwhile uses the one read before it.
  logic sec_fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_fill_q <= 1'b0;
    end else if (init_valid_i) begin
      sec_fill_q <= 1'b0;
    end else if ((&sec_cvld_q) && (&sec_nvld_q)) begin
      sec_fill_q <= 1'b1;
    end
  end

  assign sec_ready = !sec_en_q || sec_fill_q;

  // ------------------------------------------------------------------------------------------
  // Feeders and code holding registers
  // ------------------------------------------------------------------------------------------
  for (genvar s = 0; s < S; s++) begin : g_feed
    acg_code_feed #(
        .CFG(CFG)
    ) u_feed (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .init_valid_i(init_valid_i),
        .init_i      (init_i[s]),
        .ready_o     (feed_ready[s]),
        .adv_i       (shift_i),
        .chip_o      (feed_chip[s]),
        .mem_req_o   (feed_req[s]),
        .mem_addr_o  (feed_addr[s]),
        .mem_gnt_i   (feed_gnt[s]),
        .mem_rvalid_i(feed_rvalid[s]),
        .mem_rdata_i (mem_rdata_i)
    );

    // Position of the feeder's present sample and its secondary index. The feeder holds the
    // same position (it starts at start_idx, start_sub and moves with every shift), so the
    // copy needs no handshake with it.
    logic [acg_pkg::CODE_IDX_W-1:0] cidx_q;
    logic [              SUB_W-1:0] sub_q;
    logic [              SPC_W-1:0] spc_q;
    logic [acg_pkg::CODE_IDX_W-1:0] clen_q;
    logic [                SIW-1:0] sidx_q;
    logic                           chip_end;
    logic                           per_end;

    assign chip_end    = (3'(sub_q) + 3'd1 >= spc_q);
    assign per_end     = chip_end && (cidx_q + 1'b1 == clen_q);
    assign sec_wrap[s] = shift_i && per_end;
    assign sec_idx[s]  = sidx_q;

    always_ff @(posedge clk_i) begin
      if (init_valid_i) begin
        cidx_q <= init_i[s].start_idx;
        sub_q  <= init_i[s].start_sub;
        spc_q  <= init_i[s].spc;
        clen_q <= init_i[s].code_len;
        sidx_q <= sec_i.idx[s];
      end else if (shift_i) begin
        sub_q <= chip_end ? '0 : sub_q + 1'b1;
        if (chip_end) begin
          cidx_q <= per_end ? '0 : cidx_q + 1'b1;
        end
        if (per_end) begin
          sidx_q <= (8'(sidx_q) + 8'd1 == 8'(sec_len_q[s])) ? '0 : sidx_q + 1'b1;
        end
      end
    end

    assign sec_chip[s] = sec_en_q && sec_cur_q[s];

    always_ff @(posedge clk_i) begin
      if (shift_i) begin
        code_q[s] <= {feed_chip[s] ^ sec_chip[s], code_q[s][N-1:1]};
      end
    end

`ifndef SYNTHESIS
    a_sidx_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (sec_en_q && shift_i) |-> (8'(sidx_q) < 8'(sec_len_q[s])))
    else $error("acg_acq_code: secondary index not below SL");

    a_sec_cur_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (sec_en_q && shift_i) |-> sec_cvld_q[s])
    else $error("acg_acq_code: secondary chip used before the lookup read it");

    a_sec_nxt_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (sec_en_q && sec_wrap[s]) |-> sec_nvld_q[s])
    else $error("acg_acq_code: secondary index wrapped before the lookup read its next chip");

    a_sec_grp_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_valid_i |-> (32'(sec_i.grp[s]) < S))
    else $error("acg_acq_code: section's code group out of range");

    a_pos_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (sec_en_q && shift_i) |-> (cidx_q < clen_q))
    else $error("acg_acq_code: replica position past the code length");
`endif
  end

  if (S < acg_acq_pkg::MAX_SEC) begin : g_unused_idx
    localparam int unsigned MS = acg_acq_pkg::MAX_SEC;
    logic unused_idx;
    assign unused_idx = ^{sec_i.idx[MS-1:S], sec_i.grp[MS-1:S], sec_i.len[MS-1:S],
                          sec_i.code[MS-1:S]};
  end
  if (S < 16) begin : g_unused_grp
    logic unused_grp;
    always_comb begin
      unused_grp = 1'b0;
      for (int unsigned s = 0; s < S; s++) begin
        unused_grp ^= ^sec_i.grp[s][3:IDX_W];
      end
    end
  end

  assign ready_o    = (&feed_ready) && sec_ready;
  assign code_o     = code_q;
  assign mem_busy_o = |feed_req;

  // ------------------------------------------------------------------------------------------
  // Code RAM arbitration: round robin, selection held while the RAM keeps the request waiting
  // ------------------------------------------------------------------------------------------
  logic [IDX_W-1:0] sel_idx;
  logic [IDX_W-1:0] rv_idx_q;  // feeder granted in the previous cycle

  if (S > 1) begin : g_arb
    logic             hold_q;
    logic [IDX_W-1:0] hold_idx_q;
    logic [    S-1:0] arb_req;
    logic [    S-1:0] arb_gnt;
    logic [IDX_W-1:0] arb_idx;

    // A held selection masks the other requests, so the arbiter grants it and its pointer moves
    // past it when the RAM grants.
    assign arb_req = hold_q ? (feed_req & (S'(1) << hold_idx_q)) : feed_req;

    acg_arb_rr #(
        .N(S)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (arb_req),
        .ack_i    (mem_gnt_i),
        .gnt_o    (arb_gnt),
        .gnt_idx_o(arb_idx)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q     <= 1'b0;
        hold_idx_q <= '0;
      end else begin
        hold_q <= mem_req_o && !mem_gnt_i;
        if (mem_req_o && !mem_gnt_i) begin
          hold_idx_q <= arb_idx;
        end
      end
    end

    assign sel_idx   = arb_idx;
    assign mem_req_o = |arb_req;
    assign feed_gnt  = mem_gnt_i ? arb_gnt : '0;
  end else begin : g_single
    assign sel_idx   = '0;
    assign mem_req_o = feed_req[0];
    assign feed_gnt  = S'(mem_gnt_i);
  end

  assign mem_addr_o = feed_addr[sel_idx];

  always_ff @(posedge clk_i) begin
    if (mem_req_o && mem_gnt_i) begin
      rv_idx_q <= sel_idx;
    end
  end

  always_comb begin
    feed_rvalid           = '0;
    feed_rvalid[rv_idx_q] = mem_rvalid_i;
  end

  // Assertions
`ifndef SYNTHESIS
  a_shift_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_i |-> ready_o)
  else $error("acg_acq_code: code registers shifted before every feeder is ready");

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(feed_gnt))
  else $error("acg_acq_code: code RAM grant not one-hot");

  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (feed_gnt & ~feed_req) == '0)
  else $error("acg_acq_code: code RAM grant to a feeder without a request");

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mem_req_o && !mem_gnt_i) |=> (mem_req_o && $stable(
      mem_addr_o
  )))
  else $error("acg_acq_code: code RAM request withdrawn or changed before the grant");

  a_init_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid_i |-> !mem_busy_o)
  else $error("acg_acq_code: feeders restarted with a code RAM request open");
`endif

endmodule
