// acg_sbuf_reader: one read port of the sample buffer (lane, acquisition or snapshot).
// Function: accepts a command (band, start sample index, words), computes the 46-bit word
//   distance from the band's writer to the first entry in two pipelined stages, then keeps
//   that distance exact with a narrow counter (+1 per word written, -1 per entry read).
//   Requests the next RAM entry through the bank arbiters while it is written (distance
//   >= 1), not overwritten (distance <= words) and the prefetch FIFO has room, and with two
//   or more banks also the entry after it (another bank) when that is written and there is
//   room for both; an overwritten entry ends the stream with an overrun word. Entries return
//   through acg_sbuf_prefetch (return pipeline, acg_sbuf_align, 8-word FIFO) to data_o.
// Latency: command accepted in cycle A; distance in A+1 and A+2, loaded in A+3, first RAM
//   request in A+4; a request in cycle t reaches data_o in t+3. First word in A+7 (aligned
//   start) or A+8 (unaligned start) when the samples are written and the banks are free.
// Handshakes: valid/ready on cmd_* and data_*; cmd_ready_o is high while no stream requests
//   entries, and in the cycle the requesting stream issues its last request (or ends at an
//   overwritten entry), while at most one accepted stream has words to deliver: back-to-back
//   streams' words follow each other on data_o without a gap.
//   ram_req_o[s] is held until ram_gnt_i[s]; slot 1 counts only with slot 0 granted.
//   cancel_i ends every stream at the end of its cycle (requests, entries in flight,
//   prefetched words); cmd_ready_o is 0 in that cycle and a pending command may be withdrawn.
module acg_sbuf_reader #(
    parameter  acg_pkg::acg_cfg_t CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type               cmd_t     = acg_pkg::acg_sbuf_cmd_t,
    parameter  type               data_t    = acg_pkg::acg_sbuf_data_t,
    localparam int unsigned       NP        = CFG.num_ports,
    localparam int unsigned       NB        = CFG.sbuf_banks,
    localparam int unsigned       RAM_W     = 16 * CFG.smp_bits + 1,
    localparam int unsigned       BANK_BITS = $clog2(CFG.sbuf_banks),
    localparam int unsigned       BANK_W    = (BANK_BITS > 0) ? BANK_BITS : 1,
    localparam int unsigned       ROW_W     = $clog2(CFG.sbuf_words / CFG.sbuf_banks),
    localparam int unsigned       WIDX_W    = acg_sbuf_pkg::SBUF_WIDX_W
) (
    // Clock and reset
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // Read command
    input  logic                                                  cmd_valid_i,
    output logic                                                  cmd_ready_o,
    input  cmd_t                                                  cmd_i,
    input  logic                                                  cancel_i,
    // Aligned data
    output logic                                                  data_valid_o,
    input  logic                                                  data_ready_i,
    output data_t                                                 data_o,
    // Writers: write index in words and RAM write strobe of every band
    input  logic  [                NP-1:0][WIDX_W-1:0]            widx_i,
    input  logic  [                NP-1:0]                        wr_strobe_i,
    // Bank requests, slot 0 next entry, slot 1 the entry after it (held until granted)
    output logic  [                   1:0]                        ram_req_o,
    output logic  [acg_pkg::PORT_ID_W-1:0]                        ram_band_o,
    output logic  [                   1:0][BANK_W-1:0]            ram_bank_o,
    output logic  [                   1:0][ ROW_W-1:0]            ram_row_o,
    input  logic  [                   1:0]                        ram_gnt_i,
    // Read data of every bank, one cycle after the RAM read
    input  logic  [                NP-1:0][    NB-1:0][RAM_W-1:0] ram_rdata_i,
    // Status
    output logic                                                  busy_o,
    output logic                                                  ovr_evt_o
);

  import acg_pkg::*;
  import acg_sbuf_pkg::*;

  localparam int unsigned ADDR_W = $clog2(CFG.sbuf_words);
  localparam int unsigned P = SBUF_PREFETCH;
  // Two entries a cycle need two banks (consecutive entries are in different banks).
  localparam bit DUAL = (NB > 1);
  localparam int unsigned LO_W = SBUF_DIST_LO_W;
  localparam int unsigned D_W = WIDX_W + 1;  // signed writer-to-entry distance
  localparam int unsigned HI_W = D_W - LO_W;
  localparam int unsigned LEFT_W = SBUF_LEFT_W;
  // The narrow distance covers -2N .. 2N - 1; the loaded value is within -N .. N + 1.
  localparam int unsigned DIST_W = ADDR_W + 2;
  localparam logic signed [DIST_W-1:0] DIST_N = DIST_W'(CFG.sbuf_words);
  localparam logic signed [DIST_W-1:0] DIST_SAT = DIST_W'(CFG.sbuf_words + 1);
  localparam logic signed [D_W-1:0] D_N = D_W'(CFG.sbuf_words);

  if (!acg_pkg::cfg_ok(CFG) || (CFG.sbuf_words / CFG.sbuf_banks < 2)) begin : g_cfg_check
    $error("acg_sbuf_reader: invalid configuration");
  end
  if (WIDX_W <= LO_W) begin : g_dist_check
    $error("acg_sbuf_reader: distance split wider than the word index");
  end

  typedef enum logic [2:0] {
    RD_IDLE    = 3'd0,  // no stream open
    RD_DIST_LO = 3'd1,  // low half of the writer-to-entry distance
    RD_DIST_HI = 3'd2,  // high half
    RD_LOAD    = 3'd3,  // classify and load the narrow distance
    RD_STREAM  = 3'd4   // request entries, deliver words
  } rd_state_e;

  rd_state_e                     state_q;
  rd_state_e                     state_d;
  logic                          cmd_take;

  // Stream parameters
  logic        [  PORT_ID_W-1:0] band_q;
  logic                          band_ok_q;
  logic        [            2:0] off_q;
  // A continuation starting on a word boundary: a segment start at its first entry (at
  // 'start' itself) ends the stream. Unaligned, the first entry's segment base lies before
  // 'start', in the samples the previous command read.
  logic                          seg0_q;
  logic        [     WIDX_W-1:0] w0_q;
  logic        [     ADDR_W-1:0] addr_q;
  logic        [     ADDR_W-1:0] addr1_q;
  logic        [     ADDR_W-1:0] addr2;
  logic        [     ADDR_W-1:0] addr3;
  logic        [     LEFT_W-1:0] left1;
  logic        [     LEFT_W-1:0] left2;
  logic        [     LEFT_W-1:0] left_q;
  logic                          first_q;
  logic        [     LEFT_W-1:0] left_init;
  logic                          sid_q;  // stream parity, per command
  logic                          req_end;  // the stream requests no entry
  logic                          req_last;  // this cycle ends its requests
  logic        [            1:0] open_q;  // accepted streams not delivered

  // Writer of the stream's band
  logic        [     WIDX_W-1:0] widx_sel;
  logic                          wr_inc;

  // Distance pipeline and narrow distance
  logic        [       LO_W-1:0] dlo_q;
  logic                          dborrow_q;
  logic        [WIDX_W-LO_W-1:0] whi_q;
  logic        [       HI_W-1:0] dhi_q;
  logic        [         LO_W:0] dlo_diff;
  logic signed [        D_W-1:0] d_full;
  logic                          d_far;
  logic                          d_past;
  logic signed [     DIST_W-1:0] dist_q;
  logic signed [     DIST_W-1:0] dist_d;
  logic signed [     DIST_W-1:0] dist_sat;
  logic signed [     DIST_W-1:0] dist_base;
  logic signed [     DIST_W-1:0] dist_rd1;
  logic signed [     DIST_W-1:0] dist_rd2;

  // Request issue
  logic                          stream_open;
  logic        [            3:0] resv;
  logic                          credit_ok;
  logic                          credit2_ok;
  logic                          ovr_now;
  logic                          written;
  logic                          written2;
  logic                          issue_rd;
  logic                          issue_rd2;
  logic        [            1:0] issue_n;
  logic                          issue_ovr;
  logic                          issue;

  // Return path and prefetch FIFO
  logic                          al_ended;
  logic                          al_ended_sid;
  logic                          al_end_same;
  logic                          pf_busy;
  logic                          last_pop;

  // ------------------------------------------------------------------------------------------
  // Command and state
  // ------------------------------------------------------------------------------------------
  assign cmd_take = cmd_valid_i & cmd_ready_o;

  // Far-future starts (more than N words ahead of the writer) recompute the distance until
  // they come within range, so the narrow counter never wraps.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RD_IDLE:    if (cmd_take) state_d = RD_DIST_LO;
      RD_DIST_LO: state_d = RD_DIST_HI;
      RD_DIST_HI: state_d = RD_LOAD;
      RD_LOAD:    state_d = (band_ok_q && d_far) ? RD_DIST_LO : RD_STREAM;
      RD_STREAM: begin
        if (cmd_take) begin
          state_d = RD_DIST_LO;
        end else if (req_end || req_last) begin
          state_d = RD_IDLE;
        end
      end
      default:    state_d = RD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RD_IDLE;
    end else if (cancel_i) begin
      state_q <= RD_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // words = 0 is served as 65,536 words; an unaligned start needs one more entry.
  assign left_init = ((cmd_i.words == '0) ? LEFT_W'(1 << SBUF_LEN_W) : LEFT_W'(cmd_i.words)) +
      LEFT_W'(cmd_i.start[2:0] != 3'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_q    <= '0;
      band_ok_q <= 1'b0;
      off_q     <= '0;
      seg0_q    <= 1'b0;
      sid_q     <= 1'b0;
    end else if (cmd_take) begin
      band_q    <= cmd_i.band;
      band_ok_q <= (32'(cmd_i.band) < NP);
      off_q     <= cmd_i.start[2:0];
      seg0_q    <= cmd_i.cont && (cmd_i.start[2:0] == 3'd0);
      sid_q     <= ~sid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      w0_q <= cmd_i.start[SIDX_W-1:3];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Writer of the stream's band
  // ------------------------------------------------------------------------------------------
  always_comb begin
    widx_sel = '0;
    wr_inc   = 1'b0;
    for (int unsigned b = 0; b < NP; b++) begin
      if (32'(band_q) == b) begin
        widx_sel = widx_i[b];
        wr_inc   = wr_strobe_i[b];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Distance: d = widx - w0 over 46 bits in two stages, then a narrow exact counter
  // ------------------------------------------------------------------------------------------
  assign dlo_diff = {1'b0, widx_sel[LO_W-1:0]} - {1'b0, w0_q[LO_W-1:0]};

  always_ff @(posedge clk_i) begin
    if (state_q == RD_DIST_LO) begin
      dlo_q     <= dlo_diff[LO_W-1:0];
      dborrow_q <= dlo_diff[LO_W];
      whi_q     <= widx_sel[WIDX_W-1:LO_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RD_DIST_HI) begin
      dhi_q <= {1'b0, whi_q} - {1'b0, w0_q[WIDX_W-1:LO_W]} - HI_W'(dborrow_q);
    end
  end

  assign d_full = $signed({dhi_q, dlo_q});
  assign d_far  = (d_full < -D_N);
  assign d_past = (d_full > D_N);

  // The counter starts in RD_DIST_LO with the writes of that cycle (the distance is taken
  // from the write index of that cycle) and adds the 46-bit result in RD_LOAD.
  always_comb begin
    logic signed [DIST_W:0] sum;
    sum = '0;
    unique case (state_q)
      RD_DIST_LO: sum = (DIST_W + 1)'(wr_inc);
      RD_DIST_HI: sum = (DIST_W + 1)'(dist_q) + (DIST_W + 1)'(wr_inc);
      RD_LOAD: begin
        if (!band_ok_q || d_past) begin
          sum = (DIST_W + 1)'(DIST_SAT);
        end else begin
          sum = (DIST_W + 1)'(dist_q) + (DIST_W + 1)'(wr_inc) +
              (DIST_W + 1)'($signed(d_full[DIST_W-1:0]));
        end
      end
      RD_STREAM:  sum = (DIST_W + 1)'(dist_q) + (DIST_W + 1)'(wr_inc);
      default:    sum = (DIST_W + 1)'(dist_q);
    endcase
    // Above N + 1 every entry is overwritten: saturate so that a long stall cannot wrap.
    dist_sat = (sum > (DIST_W + 1)'(DIST_SAT)) ? DIST_SAT : DIST_W'(sum);
  end

  // Entries read in RD_STREAM: the results for one and two entries are formed from
  // registers, in parallel with the bank arbitration, and the grants only select one. A
  // read needs dist_q <= N, so neither result needs the saturation.
  assign dist_base = dist_q + DIST_W'(wr_inc);
  assign dist_rd1  = dist_base - DIST_W'(1);
  assign dist_rd2  = dist_base - DIST_W'(2);
  assign dist_d    = issue_rd2 ? dist_rd2 : (issue_rd ? dist_rd1 : dist_sat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_q <= '0;
    end else begin
      dist_q <= dist_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Entry requests
  // ------------------------------------------------------------------------------------------
  // The aligner's end of stream stops the requests only of the stream it belongs to: the
  // next stream may already be requesting while the previous one's entries are in flight.
  assign al_end_same = al_ended & (al_ended_sid == sid_q);
  assign req_end = (left_q == '0) | al_end_same;
  assign stream_open = (state_q == RD_STREAM) & ~req_end;
  // The stream issues its last request now: one entry left and read, two left and both read,
  // or its overrun word.
  assign req_last = issue_ovr | (issue_rd & (left_q == LEFT_W'(1))) |
      (issue_rd2 & (left_q == LEFT_W'(2)));
  assign credit_ok = (32'(resv) < P);
  assign credit2_ok = (32'(resv) + 2 <= P);
  assign ovr_now = (dist_q > DIST_N);
  assign written = (dist_q > DIST_W'(0));
  assign written2 = (dist_q > DIST_W'(1));

  // Slot 1 asks for the entry after slot 0's. It is not used for the stream's first entry
  // (so the first word keeps the single-request latency) nor for the last. Slot 0's entry
  // is not overwritten, so slot 1's, one word newer, is not either.
  assign ram_req_o[0] = stream_open & credit_ok & written & ~ovr_now;
  assign ram_req_o[1] = DUAL & ram_req_o[0] & credit2_ok & written2 & ~first_q &
      (left_q > LEFT_W'(1));
  assign ram_band_o = band_q;
  assign ram_bank_o[0] = BANK_W'(addr_q & ADDR_W'(NB - 1));
  assign ram_row_o[0] = ROW_W'(addr_q >> BANK_BITS);
  assign ram_bank_o[1] = BANK_W'(addr1_q & ADDR_W'(NB - 1));
  assign ram_row_o[1] = ROW_W'(addr1_q >> BANK_BITS);

  // Entries are taken in order: slot 1 counts only together with slot 0 (a slot 1 grant
  // without slot 0 is a wasted read of its bank and is requested again).
  assign issue_rd = ram_req_o[0] & ram_gnt_i[0];
  assign issue_rd2 = issue_rd & ram_req_o[1] & ram_gnt_i[1];
  assign issue_n = {1'b0, issue_rd} + {1'b0, issue_rd2};
  assign issue_ovr = stream_open & credit_ok & ovr_now;
  assign issue = issue_rd | issue_ovr;

  // Next addresses and counts for one or two entries read, selected by the grants.
  assign addr2 = addr1_q + ADDR_W'(1);
  assign addr3 = addr1_q + ADDR_W'(2);
  assign left1 = left_q - LEFT_W'(1);
  assign left2 = left_q - LEFT_W'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q  <= '0;
      addr1_q <= '0;
      left_q  <= '0;
      first_q <= 1'b0;
    end else if (cancel_i) begin
      left_q <= '0;
    end else if (cmd_take) begin
      addr_q  <= cmd_i.start[3+:ADDR_W];
      addr1_q <= cmd_i.start[3+:ADDR_W] + ADDR_W'(1);
      left_q  <= left_init;
      first_q <= 1'b1;
    end else if (issue_ovr) begin
      left_q <= '0;
    end else if (issue_rd) begin
      addr_q  <= issue_rd2 ? addr2 : addr1_q;
      addr1_q <= issue_rd2 ? addr3 : addr2;
      left_q  <= issue_rd2 ? left2 : left1;
      first_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Return path, alignment and prefetch FIFO. resv: words in the prefetch FIFO plus entries in
  // flight (at most 2 + 2).
  // ------------------------------------------------------------------------------------------
  acg_sbuf_prefetch #(
      .CFG   (CFG),
      .data_t(data_t)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cancel_i),
      .issue_i     (issue),
      .issue2_i    (issue_rd2),
      .issue_ovr_i (issue_ovr),
      .first_i     (first_q),
      .off_i       (off_q),
      .seg0_i      (seg0_q),
      .sid_i       (sid_q),
      .last_i      ({(left_q == LEFT_W'(2)), issue_ovr | (left_q == LEFT_W'(1))}),
      .band_i      (band_q),
      .bank_i      (ram_bank_o),
      .ram_rdata_i (ram_rdata_i),
      .data_valid_o(data_valid_o),
      .data_ready_i(data_ready_i),
      .data_o      (data_o),
      .resv_o      (resv),
      .ended_o     (al_ended),
      .ended_sid_o (al_ended_sid),
      .busy_o      (pf_busy),
      .last_pop_o  (last_pop),
      .ovr_evt_o   (ovr_evt_o)
  );

  // Streams accepted and not yet delivered to their last word: at most two (the one
  // delivering and the one requesting), so a command needs at most one open before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (cancel_i) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 2'(cmd_take) - 2'(last_pop);
    end
  end

  assign cmd_ready_o = ~cancel_i & (open_q <= 2'd1) &
      ((state_q == RD_IDLE) | ((state_q == RD_STREAM) & (req_end | req_last)));
  assign busy_o = (state_q != RD_IDLE) | pf_busy;

  // Assertions
`ifndef SYNTHESIS
  // Full-width copy of the next entry's word index, to check the narrow distance.
  logic        [WIDX_W-1:0] chk_entry_q;
  logic signed [   D_W-1:0] chk_dist;

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      chk_entry_q <= cmd_i.start[SIDX_W-1:3];
    end else if (issue_rd) begin
      chk_entry_q <= chk_entry_q + WIDX_W'(issue_n);
    end
  end

  assign chk_dist = $signed({1'b0, widx_sel}) - $signed({1'b0, chk_entry_q});

  a_cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_valid_i && !cmd_ready_o && !cancel_i) |=> (cmd_valid_i && $stable(
      cmd_i
  )))
  else $error("acg_sbuf_reader: command changed or withdrawn before it was accepted");

  a_cmd_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_take |-> (cmd_i.words != '0))
  else $error("acg_sbuf_reader: command with words = 0");

  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ram_gnt_i & ~ram_req_o) == '0)
  else $error("acg_sbuf_reader: grant without request");

  if (!DUAL) begin : g_chk_single_bank
    a_slot1_single_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ram_req_o[1])
    else $error("acg_sbuf_reader: second request with a single bank");
  end

  a_dist_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_q == RD_STREAM) && band_ok_q) |->
      ((chk_dist > D_N) ? (dist_q == DIST_SAT) : (D_W'(dist_q) == chk_dist)))
  else $error("acg_sbuf_reader: narrow distance differs from the full-width distance");

  a_read_valid_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_rd |-> ((chk_dist >= D_W'(1)) && (chk_dist <= D_N)))
  else $error("acg_sbuf_reader: RAM read of an unwritten or overwritten entry");

  a_read2_valid_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_rd2 |-> ((chk_dist >= D_W'(2)) && (chk_dist <= D_N)))
  else $error("acg_sbuf_reader: second RAM read of an unwritten or overwritten entry");

  a_addr1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == RD_STREAM) |-> (addr1_q == addr_q + ADDR_W'(1)))
  else $error("acg_sbuf_reader: second-slot address is not the next entry");

  a_overrun_real :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_ovr && band_ok_q) |-> (chk_dist > D_N))
  else $error("acg_sbuf_reader: overrun flagged for an entry that is not overwritten");

  // A word is delivered only for an accepted stream; never more than two streams open.
  a_stream_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (open_q <= 2'd2) && (!data_valid_o || (open_q != '0)))
  else $error("acg_sbuf_reader: word delivered for no accepted stream, or three streams open");

  a_cancel_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cancel_i |=> ((state_q == RD_IDLE) && (open_q == '0) && !data_valid_o && !pf_busy))
  else $error("acg_sbuf_reader: a stream, an entry or a word is left after a cancel");

  a_cmd_one_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_take |-> (open_q <= 2'd1))
  else $error("acg_sbuf_reader: command accepted with two streams open");

`endif

endmodule
