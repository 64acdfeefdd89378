// acg_chan_regs: host access of the channel unit (core domain).
// Function: channel windows at BASE_ADDR + 0x100 c (CMD, CTRL, STATUS, EPOCH_CNT, LAST_TAG,
//   the shadow configuration fields 0x040 .. 0x0AC with FINGER f for f < num_fingers only,
//   the state fields 0x0C0 .. 0x0DC) and the global block at BASE_ADDR + 0x8000 (CHAN_INFO,
//   HO_CTRL, FREE_MASK, RUN_MASK, HO_COUNT, HO_FAIL, templates). RAM-backed fields are read,
//   and written by read-modify-write of the one or two 128-bit words that hold them, through
//   the unit's arbitrated RAM ports. Shadow writes are refused while UPD_PENDING (SHADOW_ERR)
//   or in FREE; state writes outside IDLE and OVERRUN. Keeps the per-channel shadow check
//   flags current. Unmapped offsets and windows of channels that do not exist answer err = 1.
// Latency: flop registers 2 cycles; a RAM field 3 to 5 cycles plus the wait for the RAM port
//   (acg_chan_arb: ahead of the loads after 6 waiting cycles, 3 with one lane); a command is
//   answered in the cycle the ownership arbiter applies it. Accesses wait while the
//   initialization sequencer runs.
// Handshakes: acg_pkg register port, answered through acg_reg_resp (a command in the
//   arbiter's cycle); RAM ports request/grant; op_valid_o until op_done_i.
module acg_chan_regs #(
    parameter  acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type                                         req_t     = acg_pkg::acg_reg_req_t,
    parameter  type                                         rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter  logic              [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h4_0000,
    localparam int unsigned                                 NCH       = CFG.num_chan,
    localparam int unsigned                                 TPL       = (NCH >= 64) ? 4 : 2,
    localparam int unsigned                                 IDXW      = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned                                 GW        = acg_pkg::GEN_W,
    localparam int unsigned                                 BW        = acg_pkg::CTX_BEAT_W,
    localparam int unsigned                                 SAW       = IDXW + 3,
    localparam int unsigned                                 CAW       = IDXW + 4,
    localparam int unsigned                                 KW        = acg_chan_pkg::CHK_W
) (
    // Clock and reset
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    // Register port
    input  req_t                                                             reg_req_i,
    output rsp_t                                                             reg_rsp_o,
    // Ownership arbiter
    output logic                                                             op_valid_o,
    output logic                        [IDXW-1:0]                           op_chan_o,
    output acg_chan_pkg::acg_chan_cmd_e                                      op_cmd_o,
    input  logic                                                             op_done_i,
    input  logic                                                             op_err_i,
    output logic                                                             w1c_valid_o,
    output logic                        [IDXW-1:0]                           w1c_chan_o,
    output logic                        [     3:0]                           w1c_mask_o,
    output logic                                                             shadow_err_o,
    output logic                        [IDXW-1:0]                           shadow_err_chan_o,
    output logic                                                             busy_o,
    output logic                                                             ho_en_o,
    input  logic                                                             init_busy_i,
    // Channel status
    input  acg_chan_pkg::acg_chan_st_e  [ NCH-1:0]                           st_i,
    input  logic                        [ NCH-1:0][                     1:0] owner_i,
    input  logic                        [ NCH-1:0][                  GW-1:0] gen_i,
    input  logic                        [ NCH-1:0]                           upd_pending_i,
    input  logic                        [ NCH-1:0]                           apply_i,
    input  logic                        [ NCH-1:0][                     3:0] sticky_i,
    input  logic                        [ NCH-1:0]                           free_i,
    input  logic                        [ NCH-1:0]                           run_i,
    input  logic                        [    31:0]                           ho_count_i,
    input  logic                        [    31:0]                           ho_fail_i,
    // Templates
    output logic                        [ TPL-1:0][acg_chan_pkg::BANK_W-1:0] tpl_o,
    // Shadow check flags
    output logic                                                             chk_wr_o,
    output logic                        [IDXW-1:0]                           chk_chan_o,
    output logic                        [  KW-1:0]                           chk_mask_o,
    output logic                        [  KW-1:0]                           chk_o,
    // State RAM ports
    output logic                                                             st_rd_req_o,
    output logic                        [ SAW-1:0]                           st_rd_addr_o,
    input  logic                                                             st_rd_gnt_i,
    input  logic                        [  BW-1:0]                           st_rd_data_i,
    output logic                                                             st_wr_req_o,
    output logic                        [ SAW-1:0]                           st_wr_addr_o,
    output logic                        [  BW-1:0]                           st_wr_data_o,
    input  logic                                                             st_wr_gnt_i,
    // Configuration RAM ports
    output logic                                                             cf_rd_req_o,
    output logic                        [ CAW-1:0]                           cf_rd_addr_o,
    input  logic                                                             cf_rd_gnt_i,
    input  logic                        [  BW-1:0]                           cf_rd_data_i,
    output logic                                                             cf_wr_req_o,
    output logic                        [ CAW-1:0]                           cf_wr_addr_o,
    output logic                        [  BW-1:0]                           cf_wr_data_o,
    input  logic                                                             cf_wr_gnt_i
);

  import acg_pkg::*;
  import acg_chan_pkg::*;

  localparam int unsigned AW = 16;  // window and global block offsets
  localparam int unsigned MASKW = (NCH + 31) / 32;
  localparam logic [31:0] INFO_VAL = {18'd0, 2'(TPL - 1), 4'(CFG.num_fingers - 1), 8'(NCH - 1)};
  localparam logic [BANK_W-1:0] BANK_RST = bank_reset();

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_regs: invalid configuration");
  end
  if (BASE_ADDR[AW-1:0] != '0) begin : g_base_check
    $error("acg_chan_regs: BASE_ADDR must be aligned to 64 KiB");
  end

  // Access kinds
  typedef enum logic [2:0] {
    K_ERR,    // answer err = 1
    K_FLOP,   // flop register, answered at once
    K_CMD,    // ownership command
    K_STATE,  // field of the state RAM
    K_CFG     // field of the configuration RAM
  } kind_e;

  typedef enum logic [2:0] {
    H_IDLE,
    H_CMD,
    H_RD,
    H_CAP,
    H_WR,
    H_RSP
  } hst_e;

  hst_e                                   hst_q;
  logic                                   widx_q;
  logic           [   BW-1:0]             d0_q;
  logic           [   BW-1:0]             d1_q;
  logic                                   rsp_go;
  logic                                   rsp_mapped;
  logic           [     31:0]             rsp_value;
  logic                                   unused_rsp_access;
  rsp_t                                   rsp;
  logic           [  NCH-1:0]             rd_active_q;
  logic                                   ho_en_q;
  logic           [  TPL-1:0][BANK_W-1:0] tpl_q;

  // Decode
  logic                                   in_win;
  logic                                   in_glb;
  logic           [ IDXW-1:0]             chan;
  logic                                   chan_ok;
  logic           [      7:0]             woff;
  logic           [     11:0]             goff;
  kind_e                                  kind;
  logic                                   wr;
  logic                                   refuse;
  logic                                   refuse_shadow;
  logic           [     31:0]             flop_rdata;
  logic                                   field_split;
  logic           [POS_W-1:0]             field_pos;
  logic           [      5:0]             field_w;
  logic                                   cfg_bank;
  logic                                   two_words;
  logic           [      2:0]             word0;
  logic           [     31:0]             wmask;
  logic           [     31:0]             fmask;
  logic           [     31:0]             fdata;
  logic           [    255:0]             old_words;
  logic           [   BW-1:0]             rd_word;
  logic           [    255:0]             cap_words;
  logic           [    255:0]             new_words;
  logic           [    255:0]             fmask_sh;
  logic           [     31:0]             field_rd;
  logic           [      2:0]             cmd_bit;
  logic                                   cmd_none;
  logic                                   tpl_hit;
  logic           [      1:0]             tpl_sel;
  acg_cfg_field_t                         cfield;
  logic           [      2:0]             word_now;
  logic                                   word_last;
  logic                                   ram_cfg_q;
  logic           [ IDXW-1:0]             ram_chan_q;
  logic                                   ram_bank_q;
  logic           [      2:0]             ram_word0_q;

  // ------------------------------------------------------------------------------------------
  // Address decode
  // ------------------------------------------------------------------------------------------
  assign in_win  = (reg_req_i.addr[REG_ADDR_W-1:15] == BASE_ADDR[REG_ADDR_W-1:15]);
  assign in_glb  = (reg_req_i.addr[REG_ADDR_W-1:12] == (BASE_ADDR[REG_ADDR_W-1:12] | 8'h08));
  assign chan    = IDXW'(reg_req_i.addr[14:8]);
  assign chan_ok = (32'(reg_req_i.addr[14:8]) < NCH);
  assign woff    = {reg_req_i.addr[7:2], 2'b00};
  assign goff    = {reg_req_i.addr[11:2], 2'b00};
  assign wr      = reg_req_i.write;
  assign cfield  = cfg_field(in_glb ? goff[7:0] : woff, CFG.num_fingers);

  for (genvar i = 0; i < 4; i++) begin : g_wmask
    assign wmask[8*i+:8] = {8{reg_req_i.wstrb[i]}};
  end

  // Command: the lowest set bit of [4:0]
  always_comb begin
    cmd_bit  = 3'd0;
    cmd_none = 1'b1;
    for (int i = 4; i >= 0; i--) begin
      if (reg_req_i.wdata[i]) begin
        cmd_bit  = 3'(i);
        cmd_none = 1'b0;
      end
    end
  end

  // Template window: TEMPLATE t at 0x100 + 0x100 t, offsets 0x40 .. 0xAC
  assign tpl_sel = goff[9:8] - 2'd1;
  assign tpl_hit = (goff[11:8] != 4'd0) && (32'(goff[11:8]) <= TPL) && cfield.hit &&
      (goff[7:0] >= 8'h40) && (goff[7:0] <= 8'hAC);

  always_comb begin
    kind          = K_ERR;
    flop_rdata    = '0;
    field_pos     = cfield.pos;
    field_w       = cfield.width;
    field_split   = cfield.split;
    cfg_bank      = !rd_active_q[chan] || wr;
    refuse        = 1'b0;
    refuse_shadow = 1'b0;
    if (in_win && chan_ok) begin
      case (woff)
        8'h00: kind = wr ? K_CMD : K_FLOP;
        8'h04: begin
          kind       = K_FLOP;
          flop_rdata = 32'(rd_active_q[chan]);
        end
        8'h08: begin
          kind = K_FLOP;
          flop_rdata = {
            12'd0,
            sticky_i[chan],
            4'd0,
            gen_i[chan],
            1'b0,
            apply_i[chan],
            upd_pending_i[chan],
            st_i[chan],
            owner_i[chan]
          };
        end
        // Read-only RAM fields: a write is ignored.
        8'h0C: begin
          kind      = wr ? K_FLOP : K_STATE;
          field_pos = POS_W'(256);
          field_w   = 6'd32;
        end
        8'h10, 8'h14: begin
          kind      = wr ? K_FLOP : K_STATE;
          field_pos = POS_W'((woff == 8'h10) ? 896 : 928);
          field_w   = (woff == 8'h10) ? 6'd32 : 6'd16;
        end
        8'hC0, 8'hC4, 8'hC8, 8'hCC, 8'hD0, 8'hD4, 8'hD8, 8'hDC: begin
          kind        = K_STATE;
          field_split = 1'b0;
          refuse      = wr && (st_i[chan] != CH_IDLE) && (st_i[chan] != CH_OVERRUN);
          case (woff)
            8'hC0:   {field_pos, field_w} = {POS_W'(0), 6'd32};
            8'hC4:   {field_pos, field_w} = {POS_W'(32), 6'd16};
            8'hC8:   {field_pos, field_w} = {POS_W'(128), 6'd32};
            8'hCC:   {field_pos, field_w} = {POS_W'(192), 6'd21};
            8'hD0:   {field_pos, field_w} = {POS_W'(213), 6'd18};
            8'hD4:   {field_pos, field_w} = {POS_W'(48), 6'd32};
            8'hD8:   {field_pos, field_w} = {POS_W'(80), 6'd32};
            default: {field_pos, field_w} = {POS_W'(160), 6'd32};
          endcase
        end
        default: begin
          if (cfield.hit) begin
            kind          = K_CFG;
            refuse_shadow = wr && upd_pending_i[chan];
            refuse        = wr && (upd_pending_i[chan] || (st_i[chan] == CH_FREE));
          end
        end
      endcase
    end else if (in_glb) begin
      kind = K_FLOP;
      case (goff)
        12'h000: flop_rdata = INFO_VAL;
        12'h004: flop_rdata = 32'(ho_en_q);
        12'h030: flop_rdata = ho_count_i;
        12'h034: flop_rdata = ho_fail_i;
        default: begin
          kind = K_ERR;
          for (int unsigned j = 0; j < MASKW; j++) begin
            if (goff == 12'(12'h010 + 4 * j)) begin
              kind       = K_FLOP;
              flop_rdata = 32'(free_i >> (32 * j));
            end
            if (goff == 12'(12'h020 + 4 * j)) begin
              kind       = K_FLOP;
              flop_rdata = 32'(run_i >> (32 * j));
            end
          end
          if (tpl_hit) begin
            kind = K_FLOP;
            flop_rdata = field_to_reg(32'(tpl_q[tpl_sel] >> cfield.pos) & width_mask(cfield.width),
                                      cfield.split);
          end
        end
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // RAM field access: one or two words, read (and for a write merged and written back)
  // ------------------------------------------------------------------------------------------
  assign word0     = 3'(field_pos >> 7);
  assign two_words = (32'(field_pos[6:0]) + 32'(field_w) > 128);
  assign word_now  = ram_word0_q + 3'(widx_q);

  // RAM, channel, bank and first word of the access, registered in its H_IDLE cycles: the
  // request is held stable until its answer, so the copy equals the live decode in every
  // later state, and the RAM requests and addresses come from flops instead of the address
  // decode (the configuration RAM address fans out to every macro tile).
  always_ff @(posedge clk_i) begin
    if ((hst_q == H_IDLE) && reg_req_i.valid) begin
      ram_cfg_q   <= (kind == K_CFG);
      ram_chan_q  <= chan;
      ram_bank_q  <= cfg_bank;
      ram_word0_q <= word0;
    end
  end
  assign word_last = !two_words || widx_q;
  assign old_words = {d1_q, d0_q};
  assign fmask = reg_to_field(wmask, field_split) & width_mask(field_w);
  assign fdata = reg_to_field(reg_req_i.wdata, field_split);
  assign fmask_sh = 256'(fmask) << field_pos[6:0];
  assign new_words = (old_words & ~fmask_sh) | ((256'(fdata) << field_pos[6:0]) & fmask_sh);
  // A read answers from the word arriving in H_CAP together with the one captured before.
  assign rd_word = ram_cfg_q ? cf_rd_data_i : st_rd_data_i;
  assign cap_words = widx_q ? {rd_word, d0_q} : {d1_q, rd_word};
  assign field_rd = field_to_reg(
      32'(cap_words >> field_pos[6:0]) & width_mask(field_w), field_split
  );

  always_comb begin
    st_rd_req_o  = (hst_q == H_RD) && !ram_cfg_q;
    st_rd_addr_o = {ram_chan_q, word_now};
    cf_rd_req_o  = (hst_q == H_RD) && ram_cfg_q;
    cf_rd_addr_o = {ram_bank_q, ram_chan_q, word_now};
    st_wr_req_o  = (hst_q == H_WR) && !ram_cfg_q;
    st_wr_addr_o = {ram_chan_q, word_now};
    st_wr_data_o = widx_q ? new_words[255:128] : new_words[127:0];
    cf_wr_req_o  = (hst_q == H_WR) && ram_cfg_q;
    cf_wr_addr_o = {1'b1, ram_chan_q, word_now};
    cf_wr_data_o = widx_q ? new_words[255:128] : new_words[127:0];
  end

  // ------------------------------------------------------------------------------------------
  // Access sequencer (one register access at a time, as the port protocol gives them)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hst_q  <= H_IDLE;
      widx_q <= 1'b0;
    end else begin
      case (hst_q)
        H_IDLE: begin
          widx_q <= 1'b0;
          if (reg_req_i.valid && !init_busy_i) begin
            if ((kind == K_ERR) || refuse || (kind == K_FLOP)) begin
              hst_q <= H_RSP;
            end else if (kind == K_CMD) begin
              hst_q <= cmd_none ? H_RSP : H_CMD;
            end else begin
              hst_q <= H_RD;
            end
          end
        end
        // A command is answered in the cycle the arbiter applies it (not registered), so its
        // effect (UPD_PENDING for UPDATE) is visible from the cycle after the answer.
        H_CMD: begin
          if (op_done_i) begin
            hst_q <= H_IDLE;
          end
        end
        H_RD: begin
          if (st_rd_gnt_i || cf_rd_gnt_i) begin
            hst_q <= H_CAP;
          end
        end
        H_CAP: begin
          if (!word_last) begin
            widx_q <= 1'b1;
            hst_q  <= H_RD;
          end else if (wr) begin
            widx_q <= 1'b0;
            hst_q  <= H_WR;
          end else begin
            hst_q <= H_RSP;
          end
        end
        H_WR: begin
          if (st_wr_gnt_i || cf_wr_gnt_i) begin
            if (word_last) begin
              hst_q <= H_RSP;
            end else begin
              widx_q <= 1'b1;
            end
          end
        end
        default: hst_q <= H_IDLE;
      endcase
    end
  end

  // Read data of the word read in the previous cycle
  always_ff @(posedge clk_i) begin
    if (hst_q == H_CAP) begin
      if (widx_q) begin
        d1_q <= rd_word;
      end else begin
        d0_q <= rd_word;
      end
    end
  end

  // Response. Every answer but a command's is registered in acg_reg_resp, offered in the
  // cycle the sequencer moves to H_RSP: a refused or unmapped access (err), a flop register,
  // a command without a set bit, the last word of a RAM read (the field) or write. A command
  // is answered in the cycle the arbiter applies it (op_done_i), which the same-cycle rule of
  // the shadow update depends on; that answer bypasses the registered stage.
  assign rsp_go = ((hst_q == H_IDLE) && reg_req_i.valid && !init_busy_i &&
                   ((kind == K_ERR) || refuse || (kind == K_FLOP) ||
                    ((kind == K_CMD) && cmd_none))) ||
      ((hst_q == H_CAP) && word_last && !wr) ||
      ((hst_q == H_WR) && (st_wr_gnt_i || cf_wr_gnt_i) && word_last);
  assign rsp_mapped = !((hst_q == H_IDLE) && ((kind == K_ERR) || refuse));
  assign rsp_value = (hst_q == H_IDLE) ? flop_rdata : field_rd;

  acg_reg_resp #(
      .rsp_t(rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(rsp_go),
      .req_write_i(wr),
      .reg_rsp_o  (rsp),
      .mapped_i   (rsp_mapped),
      .rd_value_i (rsp_value),
      .access_o   (unused_rsp_access)
  );

  always_comb begin
    reg_rsp_o = rsp;
    if (hst_q == H_CMD) begin
      reg_rsp_o.ready = op_done_i;
      reg_rsp_o.rdata = '0;
      reg_rsp_o.err   = op_err_i;
    end
  end

  assign busy_o     = (hst_q != H_IDLE);
  assign op_valid_o = (hst_q == H_CMD);
  assign op_chan_o  = chan;
  assign op_cmd_o   = acg_chan_cmd_e'(cmd_bit);

  // ------------------------------------------------------------------------------------------
  // Flop registers and status updates (applied in the access's decode cycle)
  // ------------------------------------------------------------------------------------------
  logic flop_wr;
  assign flop_wr           = (hst_q == H_IDLE) && reg_req_i.valid && !init_busy_i && wr &&
      (kind == K_FLOP) && !refuse;

  assign w1c_valid_o = flop_wr && in_win && (woff == 8'h08) && reg_req_i.wstrb[2];
  assign w1c_chan_o = chan;
  assign w1c_mask_o = reg_req_i.wdata[19:16];
  assign shadow_err_o      = (hst_q == H_IDLE) && reg_req_i.valid && !init_busy_i &&
      (kind == K_CFG) && refuse_shadow;
  assign shadow_err_chan_o = chan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= '0;
      ho_en_q     <= 1'b1;
      tpl_q       <= {TPL{BANK_RST}};
    end else if (flop_wr) begin
      if (in_win && (woff == 8'h04) && reg_req_i.wstrb[0]) begin
        rd_active_q[chan] <= reg_req_i.wdata[0];
      end
      if (in_glb && (goff == 12'h004) && reg_req_i.wstrb[0]) begin
        ho_en_q <= reg_req_i.wdata[0];
      end
      if (in_glb && tpl_hit) begin
        tpl_q[tpl_sel] <= (tpl_q[tpl_sel] & ~(BANK_W'(fmask) << cfield.pos)) |
            ((BANK_W'(fdata) << cfield.pos) & (BANK_W'(fmask) << cfield.pos));
      end
    end
  end

  assign ho_en_o = ho_en_q;
  assign tpl_o   = tpl_q;

  // Shadow check flags: updated with every host write of shadow word 0, 5 or 6.
  always_comb begin
    chk_wr_o   = cf_wr_req_o && cf_wr_gnt_i &&
        ((word_now == 3'd0) || (word_now == 3'd5) || (word_now == 3'd6));
    chk_chan_o = chan;
    chk_mask_o = (word_now == 3'd0) ? 4'b0001 : (word_now == 3'd5) ? 4'b0110 : 4'b1000;
    chk_o = chk_beat0(cf_wr_data_o[P_EPOCH_SAMPLES-1:0], CFG.code_chips, CFG.code_slots,
                      CFG.num_ports) | chk_beat5(cf_wr_data_o[26:18], cf_wr_data_o[11],
                                                 CFG.num_fingers) | chk_beat6(cf_wr_data_o[127:96]);
  end

  // Assertions
`ifndef SYNTHESIS
  // Register port protocol (request held until ready, ready a one-cycle pulse)
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_reg_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_i (reg_rsp_o)
  );

  a_one_ram_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {st_rd_req_o, cf_rd_req_o, st_wr_req_o, cf_wr_req_o}
  ))
  else $error("acg_chan_regs: more than one RAM request");

  a_no_shadow_write_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cf_wr_req_o && cf_wr_gnt_i) |-> !upd_pending_i[chan])
  else $error("acg_chan_regs: shadow written while UPD_PENDING");

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hst_q != H_IDLE) && (hst_q != H_RSP) |-> reg_req_i.valid)
  else $error("acg_chan_regs: request withdrawn before the response");
`endif

endmodule
