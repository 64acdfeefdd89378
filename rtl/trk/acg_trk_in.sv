// acg_trk_in: input side of the tracking-loop engine: close FIFOs, arbiter, fetch.
// Function: one 2-entry FIFO per lane takes the epoch-close messages with their acceptance
//   cycle. A round-robin arbiter moves FIFO heads into NFB = 4 fetch buffers, in order, so
//   that up to four configuration reads overlap and hide the channel unit's read latency.
//   For each buffer the engine requests the channel's configuration (4 beats: lane beats 0
//   and 1, loop beats 0 and 1 of the active bank) and reads the channel's loop state word
//   (the state RAM read port is used in the cycle of the allocation). A buffer with its
//   configuration and state complete is offered for issue; the oldest is issued first.
//   The buffers' message, state and configuration beats are held in five RAMs
//   (acg_ram_1r1w, one per write event); the head buffer (the next to issue) is read every
//   cycle, and a beat written to the head in the cycle of its read is forwarded from a
//   register, so its fields are ready in the cycle its fetch completes.
// Latency: FIFO push to allocation 1 cycle; allocation to configuration request 1 cycle;
//   last configuration beat to fetch_ready_o 1 cycle; 1 cycle after an issue to read the
//   next buffer (issues are at least 8 cycles apart).
// Handshakes: close_* valid/ready per lane (close_ready_o = FIFO not full); cfg_rd_*
//   valid/ready, request held until accepted, up to four requests outstanding, beats
//   answered in request order; cfg_rd_beat_i valid only; issue_i takes the offered buffer.
module acg_trk_in #(
    parameter  acg_pkg::acg_cfg_t CFG          = acg_pkg::ACG_CFG_MAIN,
    parameter  type               close_t      = acg_pkg::acg_epoch_close_t,
    parameter  type               cfg_rd_req_t = acg_pkg::acg_cfg_rd_req_t,
    parameter  type               cfg_beat_t   = acg_pkg::acg_ctx_beat_t,
    localparam int unsigned       NL           = CFG.num_lanes,
    localparam int unsigned       NCH          = CFG.num_chan,
    localparam int unsigned       NF           = CFG.num_fingers,
    localparam int unsigned       CH_W         = $clog2(NCH)
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Free-running cycle count (acceptance time of a message)
    input  logic                        [    31:0] cycle_i,
    // Epoch-close messages from the lanes
    input  logic                        [  NL-1:0] close_valid_i,
    output logic                        [  NL-1:0] close_ready_o,
    input  close_t                      [  NL-1:0] close_i,
    // Configuration read (channel unit)
    output logic                                   cfg_rd_valid_o,
    input  logic                                   cfg_rd_ready_i,
    output cfg_rd_req_t                            cfg_rd_o,
    input  cfg_beat_t                              cfg_rd_beat_i,
    // Loop state RAM read port (data one cycle after the read)
    output logic                                   st_rd_en_o,
    output logic                        [CH_W-1:0] st_rd_addr_o,
    input  acg_trk_pkg::acg_trk_state_t            st_rd_data_i,
    // Fetched message to the issue stage
    output logic                                   fetch_ready_o,
    output acg_trk_pkg::acg_trk_fetch_t            fetch_o,
    // Profile of the head buffer's configuration (valid from its loop beat 0; the profile
    // read one cycle before the issue)
    output logic                        [     3:0] head_prof_o,
    input  logic                                   issue_i,
    // Status
    output logic                        [  NL-1:0] fifo_nempty_o,
    output logic                        [  NL-1:0] accept_o,
    output logic                                   stall_o,
    output logic                                   busy_o
);

  import acg_pkg::*;
  import acg_trk_pkg::*;

  localparam int unsigned NFB = 4;  // fetch buffers
  localparam int unsigned FB_W = $clog2(NFB);
  localparam int unsigned LIDX_W = (NL > 1) ? $clog2(NL) : 1;
  // Context beat indices of an engine configuration read (channel chapter).
  localparam logic [3:0] IDX_LANE0 = 4'd8;
  localparam logic [3:0] IDX_LANE1 = 4'd9;
  localparam logic [3:0] IDX_LOOP0 = 4'd13;
  localparam logic [3:0] IDX_LOOP1 = 4'd14;
  localparam int unsigned CFG_RD_BEATS = 4;
  // Stored message: the acceptance time, the configuration's NF fingers (sums and saturation
  // flags; the engine reads no finger at or above NF) and the message fields below them in
  // acg_epoch_close_t.
  localparam int unsigned ACC_F_W = 2 * ACC_W;
  localparam int unsigned CLOSE_REST_W = $bits(acg_epoch_close_t) - MAX_FINGERS * (ACC_F_W + 1);
  localparam int unsigned MSG_W = 32 + NF * (ACC_F_W + 1) + CLOSE_REST_W;
  localparam int unsigned BEAT_W = 128;
  // Configuration beats kept in RAM, one RAM each: LANE1 (secondary code), LOOP0, LOOP1.
  localparam int unsigned NBR = 3;
  localparam int unsigned BR_LANE1 = 0;
  localparam int unsigned BR_LOOP0 = 1;
  localparam int unsigned BR_LOOP1 = 2;
  // Buffer RAM depths: NFB words used, padded in depth to a RAM macro (ram_words).
  localparam int unsigned MSG_WORDS = ram_words(NFB, MSG_W);
  localparam int unsigned ST_WORDS = ram_words(NFB, STATE_W);
  localparam int unsigned BEAT_WORDS = ram_words(NFB, BEAT_W);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_trk_in: invalid configuration");
  end
  // The close FIFO entry holds the message as acg_pkg::acg_epoch_close_t.
  if ($bits(close_t) != $bits(acg_epoch_close_t)) begin : g_close_check
    $error("acg_trk_in: close_t differs in size from acg_pkg::acg_epoch_close_t");
  end

  typedef logic [MSG_W-1:0] msg_word_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // Message word of the buffer RAM from a close FIFO entry, and back (fingers at and above
  // NF read zero).
  function automatic msg_word_t msg_pack(acg_trk_msg_t m);
    logic [NF-1:0][ACC_F_W-1:0] acc;
    acc = m.close.acc[NF-1:0];
    return {m.ts, acc, m.close.sat[NF-1:0], m.close[CLOSE_REST_W-1:0]};
  endfunction

  function automatic acg_trk_msg_t msg_unpack(msg_word_t w);
    acg_trk_msg_t m;
    m                         = '0;
    m.close[CLOSE_REST_W-1:0] = w[CLOSE_REST_W-1:0];
    m.close.sat[NF-1:0]       = w[CLOSE_REST_W+:NF];
    m.close.acc[NF-1:0]       = w[CLOSE_REST_W+NF+:NF*ACC_F_W];
    m.ts                      = w[MSG_W-1-:32];
    return m;
  endfunction

  // Close FIFOs
  acg_trk_msg_t   [                NL-1:0]      fifo_in;
  acg_trk_msg_t   [                NL-1:0]      fifo_out;
  logic           [                NL-1:0]      fifo_out_valid;
  logic           [                NL-1:0]      fifo_pop;
  logic           [                NL-1:0]      gnt;
  logic           [            LIDX_W-1:0]      gnt_idx;
  logic           [                NL-1:0][1:0] fifo_count;
  logic                                         head_valid;
  acg_trk_msg_t                                 head;

  // Fetch buffers: control and the small fields in flops, the rest in the buffer RAMs
  logic           [         CHAN_ID_W-1:0]      buf_chan_q     [NFB];
  logic           [                   3:0]      buf_prof_q     [NFB];
  logic           [acg_pkg::SEC_IDX_W-1:0]      buf_sec_len_q  [NFB];
  logic                                         head_rd;
  logic                                         head_ok_q;
  logic                                         msg_conflict;
  logic                                         st_conflict;
  logic           [               NBR-1:0]      beat_wr;
  logic           [               NBR-1:0]      beat_conflict;
  logic           [               NBR-1:0]      fwd_sel_q;
  beat_t                                        fwd_beat_q;
  msg_word_t                                    msg_rd;
  acg_trk_state_t                               st_rd;
  beat_t          [               NBR-1:0]      beat_rd;
  beat_t          [               NBR-1:0]      beat_head;
  logic           [               NFB-1:0]      busy_q;
  logic           [               NFB-1:0]      req_done_q;
  logic           [               NFB-1:0]      cfg_done_q;
  logic           [               NFB-1:0]      st_done_q;
  logic           [              FB_W-1:0]      alloc_ptr_q;
  logic           [              FB_W-1:0]      req_ptr_q;
  logic           [              FB_W-1:0]      beat_ptr_q;
  logic           [              FB_W-1:0]      issue_ptr_q;
  logic                                         st_cap_q;
  logic           [              FB_W-1:0]      st_cap_idx_q;
  logic           [                   2:0]      beat_cnt_q;
  logic                                         alloc;
  logic                                         req_fire;
  logic                                         beat_fire;
  logic                                         beat_last;

  // ------------------------------------------------------------------------------------------
  // Close FIFOs, one per lane; the lanes' close credits keep them from overflowing.
  // ------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NL; l++) begin : g_fifo
    assign fifo_in[l].ts    = cycle_i;
    assign fifo_in[l].close = close_i[l];

    acg_fifo_sync #(
        .data_t(acg_trk_msg_t),
        .DEPTH (2)
    ) u_close_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (close_valid_i[l]),
        .in_ready_o (close_ready_o[l]),
        .in_data_i  (fifo_in[l]),
        .out_valid_o(fifo_out_valid[l]),
        .out_ready_i(fifo_pop[l]),
        .out_data_o (fifo_out[l]),
        .count_o    (fifo_count[l])
    );
  end

  assign fifo_nempty_o = fifo_out_valid;
  assign accept_o      = close_valid_i & close_ready_o;
  assign stall_o       = |(close_valid_i & ~close_ready_o);

  // ------------------------------------------------------------------------------------------
  // Arbiter: round robin between the lanes' FIFO heads; the pointer moves on allocation.
  // ------------------------------------------------------------------------------------------
  if (NL > 1) begin : g_arb
    acg_arb_rr #(
        .N(NL)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (fifo_out_valid),
        .ack_i    (alloc),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx)
    );
  end else begin : g_one_lane
    assign gnt     = fifo_out_valid;
    assign gnt_idx = '0;
  end

  assign head_valid     = |fifo_out_valid;
  assign head           = fifo_out[gnt_idx];
  assign alloc          = head_valid & ~busy_q[alloc_ptr_q];
  assign fifo_pop       = alloc ? gnt : '0;

  // The state word is read in the allocation cycle and captured in the next one.
  assign st_rd_en_o     = alloc;
  assign st_rd_addr_o   = CH_W'(head.close.chan);

  // ------------------------------------------------------------------------------------------
  // Configuration read: requests in allocation order, beats in request order.
  // ------------------------------------------------------------------------------------------
  assign cfg_rd_valid_o = busy_q[req_ptr_q] & ~req_done_q[req_ptr_q];
  assign cfg_rd_o.chan  = buf_chan_q[req_ptr_q];
  assign req_fire       = cfg_rd_valid_o & cfg_rd_ready_i;
  assign beat_fire      = cfg_rd_beat_i.valid;
  assign beat_last      = cfg_rd_beat_i.valid & cfg_rd_beat_i.last;

  // ------------------------------------------------------------------------------------------
  // Fetch buffer control
  // ------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NFB; b++) begin : g_buf_ctrl
    logic sel_alloc;
    logic sel_req;
    logic sel_beat;
    logic sel_st;
    logic sel_issue;

    assign sel_alloc = alloc && (alloc_ptr_q == FB_W'(b));
    assign sel_req   = req_fire && (req_ptr_q == FB_W'(b));
    assign sel_beat  = beat_last && (beat_ptr_q == FB_W'(b));
    assign sel_st    = st_cap_q && (st_cap_idx_q == FB_W'(b));
    assign sel_issue = issue_i && (issue_ptr_q == FB_W'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[b]     <= 1'b0;
        req_done_q[b] <= 1'b0;
        cfg_done_q[b] <= 1'b0;
        st_done_q[b]  <= 1'b0;
      end else if (sel_alloc) begin
        busy_q[b]     <= 1'b1;
        req_done_q[b] <= 1'b0;
        cfg_done_q[b] <= 1'b0;
        st_done_q[b]  <= 1'b0;
      end else if (sel_issue) begin
        busy_q[b] <= 1'b0;
      end else begin
        if (sel_req) begin
          req_done_q[b] <= 1'b1;
        end
        if (sel_beat) begin
          cfg_done_q[b] <= 1'b1;
        end
        if (sel_st) begin
          st_done_q[b] <= 1'b1;
        end
      end
    end

    // Flop fields: the channel (configuration request) at allocation, the secondary code
    // length from lane beat 0.
    always_ff @(posedge clk_i) begin
      if (sel_alloc) begin
        buf_chan_q[b] <= head.close.chan;
      end
    end

    always_ff @(posedge clk_i) begin
      if (beat_fire && (beat_ptr_q == FB_W'(b)) && (cfg_rd_beat_i.idx == IDX_LANE0)) begin
        buf_sec_len_q[b] <= cfg_rd_beat_i.data[20:14];
      end
    end

    // PROFILE (loop beat 0 [3:0]), for the profile read before the issue.
    always_ff @(posedge clk_i) begin
      if (beat_wr[BR_LOOP0] && (beat_ptr_q == FB_W'(b))) begin
        buf_prof_q[b] <= cfg_rd_beat_i.data[3:0];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Buffer RAMs: message at allocation, state one cycle later, configuration per beat. The
  // head buffer is read every cycle while in use; a RAM is not read in a cycle in which it is
  // written at the head's address (not allowed by the RAM wrapper). A message or state write
  // to the head cannot be its last write (the configuration beats follow), so head_ok_q only
  // waits for the next read; a beat written to the head is forwarded from fwd_beat_q for one
  // cycle, until the RAM's own read data has it.
  // ------------------------------------------------------------------------------------------
  assign beat_wr[BR_LANE1] = beat_fire && (cfg_rd_beat_i.idx == IDX_LANE1);
  assign beat_wr[BR_LOOP0] = beat_fire && (cfg_rd_beat_i.idx == IDX_LOOP0);
  assign beat_wr[BR_LOOP1] = beat_fire && (cfg_rd_beat_i.idx == IDX_LOOP1);

  assign head_rd           = busy_q[issue_ptr_q];
  assign msg_conflict      = alloc && (alloc_ptr_q == issue_ptr_q);
  assign st_conflict       = st_cap_q && (st_cap_idx_q == issue_ptr_q);
  assign beat_conflict     = (beat_ptr_q == issue_ptr_q) ? beat_wr : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ok_q <= 1'b0;
      fwd_sel_q <= '0;
    end else begin
      // After an issue the pointer moves on: the next buffer's data come from the next read.
      head_ok_q <= head_rd && !issue_i && !msg_conflict && !st_conflict;
      fwd_sel_q <= issue_i ? '0 : beat_conflict;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|beat_conflict) begin
      fwd_beat_q <= cfg_rd_beat_i.data;
    end
  end

  acg_ram_1r1w #(
      .WORDS(MSG_WORDS),
      .WIDTH(MSG_W)
  ) u_buf_msg (
      .clk_i    (clk_i),
      .wr_en_i  (alloc),
      .wr_addr_i($clog2(MSG_WORDS)'(alloc_ptr_q)),
      .wr_data_i(msg_pack(head)),
      .rd_en_i  (head_rd && !msg_conflict),
      .rd_addr_i($clog2(MSG_WORDS)'(issue_ptr_q)),
      .rd_data_o(msg_rd)
  );

  acg_ram_1r1w #(
      .WORDS(ST_WORDS),
      .WIDTH(STATE_W)
  ) u_buf_state (
      .clk_i    (clk_i),
      .wr_en_i  (st_cap_q),
      .wr_addr_i($clog2(ST_WORDS)'(st_cap_idx_q)),
      .wr_data_i(st_rd_data_i),
      .rd_en_i  (head_rd && !st_conflict),
      .rd_addr_i($clog2(ST_WORDS)'(issue_ptr_q)),
      .rd_data_o(st_rd)
  );

  for (genvar r = 0; r < NBR; r++) begin : g_beat_ram
    acg_ram_1r1w #(
        .WORDS(BEAT_WORDS),
        .WIDTH(BEAT_W)
    ) u_buf_beat (
        .clk_i    (clk_i),
        .wr_en_i  (beat_wr[r]),
        .wr_addr_i($clog2(BEAT_WORDS)'(beat_ptr_q)),
        .wr_data_i(cfg_rd_beat_i.data),
        .rd_en_i  (head_rd && !beat_conflict[r]),
        .rd_addr_i($clog2(BEAT_WORDS)'(issue_ptr_q)),
        .rd_data_o(beat_rd[r])
    );

    assign beat_head[r] = fwd_sel_q[r] ? fwd_beat_q : beat_rd[r];
  end

  // ------------------------------------------------------------------------------------------
  // Pointers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= '0;
      req_ptr_q    <= '0;
      beat_ptr_q   <= '0;
      issue_ptr_q  <= '0;
      st_cap_q     <= 1'b0;
      st_cap_idx_q <= '0;
      beat_cnt_q   <= '0;
    end else begin
      alloc_ptr_q  <= alloc_ptr_q + FB_W'(alloc);
      req_ptr_q    <= req_ptr_q + FB_W'(req_fire);
      beat_ptr_q   <= beat_ptr_q + FB_W'(beat_last);
      issue_ptr_q  <= issue_ptr_q + FB_W'(issue_i);
      st_cap_q     <= alloc;
      st_cap_idx_q <= alloc_ptr_q;
      if (beat_last) begin
        beat_cnt_q <= '0;
      end else if (beat_fire) begin
        beat_cnt_q <= beat_cnt_q + 3'd1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Offer to the issue stage
  // ------------------------------------------------------------------------------------------
  assign fetch_ready_o    = busy_q[issue_ptr_q] & cfg_done_q[issue_ptr_q] & st_done_q[issue_ptr_q] &
      head_ok_q;
  assign fetch_o.msg = msg_unpack(msg_rd);
  assign fetch_o.sec_len = buf_sec_len_q[issue_ptr_q];
  assign fetch_o.sec_code = beat_head[BR_LANE1];
  assign fetch_o.cfg = {beat_head[BR_LOOP1], beat_head[BR_LOOP0]};
  assign fetch_o.state = st_rd;
  // The loop beat 0 of the head may arrive in the cycle of the profile read.
  assign head_prof_o = beat_conflict[BR_LOOP0] ? cfg_rd_beat_i.data[3:0] : buf_prof_q[issue_ptr_q];
  assign busy_o = |busy_q;

  // Assertions
`ifndef SYNTHESIS
  a_cfg_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cfg_rd_valid_o && !cfg_rd_ready_i) |=> (cfg_rd_valid_o && $stable(
      cfg_rd_o
  )))
  else $error("acg_trk_in: configuration request changed before it was accepted");

  a_beat_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire |-> (busy_q[beat_ptr_q] && req_done_q[beat_ptr_q] && !cfg_done_q[beat_ptr_q]))
  else $error("acg_trk_in: configuration beat without a pending fetch");

  a_four_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_last |-> (beat_cnt_q == 3'(CFG_RD_BEATS - 1)))
  else $error("acg_trk_in: a configuration read did not have four beats");

  a_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_fire && !beat_last) |-> (beat_cnt_q < 3'(CFG_RD_BEATS - 1)))
  else $error("acg_trk_in: more than four beats in a configuration read");

  a_beat_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire |-> (cfg_rd_beat_i.idx inside {IDX_LANE0, IDX_LANE1, IDX_LOOP0, IDX_LOOP1}))
  else $error("acg_trk_in: configuration beat with an unexpected index");

  a_issue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> fetch_ready_o)
  else $error("acg_trk_in: issue without a complete fetch");

  a_fwd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fwd_sel_q))
  else $error("acg_trk_in: more than one configuration beat forwarded");

  a_head_write_not_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (msg_conflict || st_conflict) |-> !(beat_last && (beat_ptr_q == issue_ptr_q)))
  else $error("acg_trk_in: message or state written with the head's last beat");

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("acg_trk_in: arbiter grant not one-hot");

  for (genvar l = 0; l < NL; l++) begin : g_fifo_chk
    a_fifo_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count[l] <= 2'd2)
    else $error("acg_trk_in: close FIFO count beyond its depth");
  end

  a_pop_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fifo_pop & ~fifo_out_valid) == '0)
  else $error("acg_trk_in: close FIFO read while empty");

  // Cover points
  for (genvar l = 0; l < NL; l++) begin : g_fifo_cov
    cp_close_fifo_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_count[l] == 2'd2);
  end
`endif

endmodule
