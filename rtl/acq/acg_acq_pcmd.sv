// acg_acq_pcmd: pass-command builder of the acquisition control (acg_acq_ctl).
// Function: start_i builds one pass command: for section s = 0 .. S - 1 (one a cycle) the
//   first replica sample u[s] = (WS + r N) mod LC of rank r = s mod G, formed as u[s] = WS for
//   r = 0 and u[s] = (u[s - 1] + (N mod LC)) mod LC otherwise (one conditional subtraction,
//   both terms below LC). For the verification pass all sections are one group (r = s) and
//   run the code of group gbest_i. The command is then held: cmd_valid_o = issue_ok_i, until
//   accepted. The feeder inits carry the job's code with the group's overrides (memory code:
//   slot MEM_SLOT + g; dual LFSR, g >= 1: LFSR 2 INIT and OUT from ACQ_GRP_L2 g) and split
//   u[s] into code index u >> LOG2_SPC and sample in chip u mod SPC. Secondary code, per code
//   group g (the section's group, gbest_i for the verification): the index of u[s] is the
//   window's index wss_i[g] for r = 0 and otherwise that of u[s - 1] plus (N div LC) mod SL_g,
//   plus one when u[s - 1] + (N mod LC) wraps past LC (one conditional subtraction of SL_g);
//   each section carries its group's number and SL_g, and the command carries the job's code
//   rows of all groups.
// Latency: S cycles from start_i to a held command.
// Handshakes: start_i only while idle_o; cmd_valid_o / cmd_ready_i, payload held until
//   accepted; flush_i drops a command being built or held.
module acg_acq_pcmd
  import acg_acq_pkg::SEC_CODE_W;
  import acg_pkg::SEC_IDX_W;
  import acg_acq_pkg::SL_W;
#(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter  type               job_t = acg_pkg::acg_acq_job_t,
    localparam int unsigned       S     = CFG.acq_sections,
    localparam int unsigned       SW    = acg_pkg::SIDX_W,
    localparam int unsigned       LC_W  = 16
) (
    // Clock and reset
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // Job and its derived sizes (stable during the job)
    input  job_t                                                  job_i,
    input  logic                       [    31:0]                 ds_i,
    input  logic                       [LC_W-1:0]                 lc_i,
    input  logic                       [LC_W-1:0]                 nmod_i,
    input  logic                       [     3:0]                 rmask_i,
    input  logic                       [   S-1:0][          13:0] grp_l2_init_i,
    input  logic                       [   S-1:0][          13:0] grp_l2_out_i,
    input  logic                       [   S-1:0][SEC_CODE_W-1:0] sec_code_i,
    input  logic                       [   S-1:0][      SL_W-1:0] sl_i,
    input  logic                       [   S-1:0][ SEC_IDX_W-1:0] nq_i,
    // Build request
    input  logic                                                  start_i,
    input  logic                                                  verify_i,
    input  logic                       [LC_W-1:0]                 ws_i,
    input  logic                       [   S-1:0][ SEC_IDX_W-1:0] wss_i,
    input  logic                       [  SW-1:0]                 start_sidx_i,
    input  logic                       [    31:0]                 res0_i,
    input  logic                       [    31:0]                 fw_i,
    input  logic                                                  pbuf_i,
    input  logic                       [     3:0]                 gbest_i,
    input  logic                                                  flush_i,
    output logic                                                  idle_o,
    // Pass command to the datapath
    output logic                                                  cmd_valid_o,
    input  logic                                                  issue_ok_i,
    input  logic                                                  cmd_ready_i,
    output acg_acq_pkg::acg_acq_pass_t                            cmd_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;
  import acg_codegen_pkg::*;

  localparam int unsigned SEC_W = (S > 1) ? $clog2(S) : 1;

  typedef logic [LC_W-1:0] ph_t;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_pcmd: invalid configuration");
  end
  if ((S < 1) || (S > MAX_SEC)) begin : g_sec_check
    $error("acg_acq_pcmd: 1 .. MAX_SEC sections");
  end

  typedef enum logic [1:0] {
    PC_IDLE  = 2'd0,  // no command
    PC_BUILD = 2'd1,  // one section a cycle
    PC_HOLD  = 2'd2   // command complete, waiting for its issue
  } pcmd_e;

  pcmd_e                                state_q;
  logic                                 verify_q;
  logic  [       SW-1:0]                sidx_q;
  logic  [         31:0]                res0_q;
  logic  [         31:0]                fw_q;
  logic                                 pbuf_q;
  logic  [          3:0]                gbest_q;
  ph_t                                  ws_q;
  logic  [        S-1:0][SEC_IDX_W-1:0] wss_q;
  logic  [        S-1:0][     SL_W-1:0] len_q;
  logic  [    SEC_W-1:0]                gsel;
  logic  [     SL_W-1:0]                sl_sel;
  logic  [SEC_IDX_W-1:0]                nq_sel;
  logic  [SEC_IDX_W-1:0]                wss_sel;
  logic  [        S-1:0][SEC_IDX_W-1:0] ss_q;
  logic  [SEC_IDX_W-1:0]                ss_prev_q;
  logic  [  SEC_IDX_W:0]                ss_sum;
  logic  [SEC_IDX_W-1:0]                ss_sec;
  logic                                 u_wrap;
  ph_t   [        S-1:0]                u_q;
  ph_t                                  u_prev_q;
  logic  [    SEC_W-1:0]                sec_q;
  logic  [          3:0]                mask;
  logic                                 rank0;
  logic  [       LC_W:0]                u_sum;
  ph_t                                  u_sec;
  logic                                 last_sec;

  // ------------------------------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------------------------------
  assign last_sec = (32'(sec_q) == S - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PC_IDLE;
      sec_q   <= '0;
    end else if (flush_i) begin
      state_q <= PC_IDLE;
    end else begin
      unique case (state_q)
        PC_IDLE: begin
          if (start_i) begin
            state_q <= PC_BUILD;
            sec_q   <= '0;
          end
        end
        PC_BUILD: begin
          sec_q <= sec_q + 1'b1;
          if (last_sec) begin
            state_q <= PC_HOLD;
          end
        end
        PC_HOLD: begin
          if (cmd_ready_i && issue_ok_i) begin
            state_q <= PC_IDLE;
          end
        end
        default: state_q <= PC_IDLE;
      endcase
    end
  end

  assign idle_o      = (state_q == PC_IDLE);
  assign cmd_valid_o = (state_q == PC_HOLD) && issue_ok_i;

  always_ff @(posedge clk_i) begin
    if ((state_q == PC_IDLE) && start_i) begin
      verify_q <= verify_i;
      sidx_q   <= start_sidx_i;
      res0_q   <= res0_i;
      fw_q     <= fw_i;
      pbuf_q   <= pbuf_i;
      gbest_q  <= gbest_i;
      ws_q     <= ws_i;
      wss_q    <= wss_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // First replica sample of each section
  // ------------------------------------------------------------------------------------------
  assign mask = verify_q ? 4'(S - 1) : rmask_i;
  assign rank0 = ((4'(sec_q) & mask) == '0);
  // Code group of the section being built, and its secondary-code terms.
  assign gsel = verify_q ? SEC_W'(gbest_q) : SEC_W'(sec_q >> job_i.group);
  assign sl_sel = sl_i[gsel];
  assign nq_sel = nq_i[gsel];
  assign wss_sel = wss_q[gsel];
  assign u_sum = (LC_W + 1)'(u_prev_q) + (LC_W + 1)'(nmod_i);
  assign u_sec = rank0 ? ws_q :
      ((u_sum >= (LC_W + 1)'(lc_i)) ? LC_W'(u_sum - (LC_W + 1)'(lc_i)) : LC_W'(u_sum));

  // Secondary index of u[s]: both terms below SL, so a sum stays below 2 SL. Both sums (without
  // and with the wrap of u) are reduced beside the u addition and the wrap selects one, so the
  // index adds no delay after the wrap compare.
  function automatic logic [SEC_IDX_W-1:0] mod_sl(logic [SEC_IDX_W:0] x, logic [SL_W-1:0] sl);
    return (9'(x) >= 9'(sl)) ? SEC_IDX_W'(9'(x) - 9'(sl)) : SEC_IDX_W'(x);
  endfunction

  logic [SEC_IDX_W-1:0] ss_nowrap;
  logic [SEC_IDX_W-1:0] ss_wrap;

  assign u_wrap    = (u_sum >= (LC_W + 1)'(lc_i));
  assign ss_sum    = (SEC_IDX_W + 1)'(ss_prev_q) + (SEC_IDX_W + 1)'(nq_sel);
  assign ss_nowrap = mod_sl(ss_sum, sl_sel);
  assign ss_wrap   = mod_sl(ss_sum + 1'b1, sl_sel);
  assign ss_sec    = rank0 ? wss_sel : (u_wrap ? ss_wrap : ss_nowrap);

  always_ff @(posedge clk_i) begin
    if (state_q == PC_BUILD) begin
      u_q[sec_q]   <= u_sec;
      u_prev_q     <= u_sec;
      ss_q[sec_q]  <= ss_sec;
      ss_prev_q    <= ss_sec;
      len_q[sec_q] <= sl_sel;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Command
  // ------------------------------------------------------------------------------------------
  logic [S-1:0][3:0] grp;

  for (genvar s = 0; s < S; s++) begin : g_grp
    assign grp[s] = verify_q ? gbest_q : 4'(s >> job_i.group);
  end

  always_comb begin
    cmd_o            = '0;
    cmd_o.band       = job_i.band;
    cmd_o.start_sidx = sidx_q;
    cmd_o.res0       = res0_q;
    cmd_o.ds         = ds_i;
    cmd_o.fw         = fw_q;
    cmd_o.dop_step   = job_i.dop_step;
    cmd_o.rq_shift   = job_i.rq_shift;
    cmd_o.coh        = job_i.coh;
    cmd_o.noncoh     = job_i.noncoh;
    cmd_o.pbuf       = pbuf_q;
    cmd_o.sec.en     = job_i.sec_en;
    for (int unsigned s = 0; s < S; s++) begin
      cmd_o.sec.code[s] = sec_code_i[s];
      cmd_o.sec.grp[s]  = grp[s];
      cmd_o.sec.len[s]  = len_q[s];
      cmd_o.sec.idx[s]  = ss_q[s];
    end
    for (int unsigned s = 0; s < S; s++) begin
      cmd_o.feed[s].code_len = job_i.code_len;
      cmd_o.feed[s].code_src = job_i.code_src;
      cmd_o.feed[s].mem_slot          = job_i.code_src ? job_i.mem_slot + MEM_SLOT_W'(grp[s]) :
          job_i.mem_slot;
      cmd_o.feed[s].boc_en = job_i.boc_en;
      cmd_o.feed[s].lfsr[0].fb = job_i.l1_fb;
      cmd_o.feed[s].lfsr[0].out = job_i.l1_out;
      cmd_o.feed[s].lfsr[0].init = job_i.l1_init;
      cmd_o.feed[s].lfsr[0].short_len = job_i.l1_short;
      cmd_o.feed[s].lfsr[1].fb = job_i.l2_fb;
      cmd_o.feed[s].lfsr[1].out = job_i.l2_out;
      cmd_o.feed[s].lfsr[1].init = job_i.l2_init;
      cmd_o.feed[s].lfsr[1].short_len = job_i.l2_short;
      for (int unsigned g = 1; g < S; g++) begin
        if (!job_i.code_src && (32'(grp[s]) == g)) begin
          cmd_o.feed[s].lfsr[1].out  = grp_l2_out_i[g];
          cmd_o.feed[s].lfsr[1].init = grp_l2_init_i[g];
        end
      end
      cmd_o.feed[s].spc       = SPC_W'(1) << job_i.log2_spc;
      cmd_o.feed[s].start_idx = CODE_IDX_W'(u_q[s] >> job_i.log2_spc);
      cmd_o.feed[s].start_sub = SUB_W'(u_q[s] & ((LC_W'(1) << job_i.log2_spc) - 1'b1));
    end
  end

  // The command and the computations use only some descriptor fields.
  logic unused_job;
  assign unused_job = ^job_i;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o)
  else $error("acg_acq_pcmd: build started while a command is built or held");

  a_hold_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      (cmd_valid_o && !cmd_ready_i) |=> ((state_q == PC_HOLD) && $stable(
      u_q
  ) && $stable(
      sidx_q
  ) && $stable(
      fw_q
  ) && $stable(
      pbuf_q
  ) && $stable(
      res0_q
  )))
  else $error("acg_acq_pcmd: pass command changed before it was accepted");

  a_ss_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == PC_BUILD) |-> (8'(ss_sec) < sl_sel))
  else $error("acg_acq_pcmd: secondary index not below SL");

  a_gsel_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == PC_BUILD) |-> ((32'(gsel) < S) && (gsel == SEC_W'(grp[sec_q]))))
  else $error("acg_acq_pcmd: section's code group out of range");

  a_u_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == PC_BUILD) |-> (u_sec < lc_i))
  else $error("acg_acq_pcmd: first replica sample not below LC");
`endif

endmodule
