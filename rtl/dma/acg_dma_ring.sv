// acg_dma_ring: one ring's bus-side engine.
// Function: entry (whole-record ring-full and state check, reservation pointer), bus-side
//   buffer of BUF_BEATS beats, burst request (full burst or coalescing flush, never across
//   4 KiB), outstanding count, commit of records on OKAY responses (write index, committed
//   count, threshold event with count and timeout rules), ring state (OFF, RUN, DRAIN,
//   STOP), error log and discard of unassigned beats after an error.
// Latency: a request is evaluated from the registers and presented one cycle later; it is
//   withdrawn for one cycle after each grant. A B (already registered by acg_dma_b) updates
//   the write index, counters and events at the next edge. A beat pushed in a cycle counts
//   as buffered from the next one.
// Handshakes: in_* valid/ready from the asynchronous FIFO; a beat is pushed only with the
//   shared RAM's write grant (buf_wr_req_o / buf_wr_gnt_i, acg_dma_buf); req_valid_o with
//   req_gnt_i (the grant takes the request in that cycle); buf_* head of the buffer (its
//   data is read from the shared RAM by the pop), popped only for beats assigned to issued
//   bursts; meta_push_i and b_valid_i are single-cycle events.
module acg_dma_ring #(
    parameter  acg_pkg::acg_cfg_t CFG        = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       BUF_ADDR_W = $clog2(acg_dma_pkg::buf_beats(CFG.dma_stage_beats))
) (
    // Clock and reset (bus domain)
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Configuration and status
    input  acg_dma_pkg::dma_ring_cfg_t                                cfg_i,
    output acg_dma_pkg::dma_ring_stat_t                               stat_o,
    input  logic                        [acg_dma_pkg::DMA_DROP_W-1:0] stage_drop_gray_i,
    // Quiesce: flush without coalescing, or hold all requests once drained
    input  logic                                                      flush_all_i,
    input  logic                                                      hold_i,
    // Beats from the asynchronous FIFO
    input  logic                                                      in_valid_i,
    output logic                                                      in_ready_o,
    input  acg_dma_pkg::dma_beat_t                                    in_beat_i,
    // Burst request to the AW arbiter
    output logic                                                      req_valid_o,
    output logic                        [    acg_pkg::AXI_ADDR_W-1:0] req_addr_o,
    output acg_dma_pkg::dma_len_t                                     req_len_o,
    input  logic                                                      req_gnt_i,
    // Push of the beat data into the shared buffer RAM (acg_dma_buf)
    output logic                                                      buf_wr_req_o,
    input  logic                                                      buf_wr_gnt_i,
    output logic                        [             BUF_ADDR_W-1:0] buf_wr_ptr_o,
    output logic                        [    acg_pkg::DMA_BEAT_W-1:0] buf_wr_data_o,
    // Buffer head, popped by the W engine (its data is read from the shared RAM)
    output logic                                                      buf_valid_o,
    output logic                                                      buf_last_o,
    output logic                        [             BUF_ADDR_W-1:0] buf_rd_ptr_o,
    input  logic                                                      buf_pop_i,
    // Burst record-end information from the W engine, at the burst's last beat
    input  logic                                                      meta_push_i,
    input  acg_dma_pkg::dma_bmeta_t                                   meta_i,
    // Registered B response of this ring
    input  logic                                                      b_valid_i,
    input  logic                        [                        1:0] b_resp_i,
    // Events (one-cycle pulses); full_drop_o: a record dropped in RUN by the ring-full rule
    output logic                                                      thresh_evt_o,
    output logic                                                      err_evt_o,
    output logic                                                      full_drop_o
);

  import acg_dma_pkg::*;

  localparam int unsigned BUF_BEATS = buf_beats(CFG.dma_stage_beats);
  localparam int unsigned BUF_CNT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned META_CNT_W = $clog2(DMA_OUT_MAX + 1);
  localparam int unsigned ADDR_W = acg_pkg::AXI_ADDR_W;
  localparam logic [DMA_OUT_W-1:0] OUT_LIMIT = DMA_OUT_W'(DMA_OUT_MAX);
  // Accept a record only with at least DMA_REC_MAX_BEATS beats free plus the one beat that
  // is always left unwritten before the read index.
  localparam dma_bidx_t ROOM_MIN = dma_bidx_t'(acg_pkg::DMA_REC_MAX_BEATS + 1);

  localparam bit BUF_OK = (BUF_BEATS >= DMA_MAX_BURST) && acg_pkg::is_pow2(BUF_BEATS);

  if (!acg_pkg::cfg_ok(CFG) || !BUF_OK) begin : g_cfg_check
    $error("acg_dma_ring: invalid configuration or bus-side buffer size");
  end

  typedef enum logic [1:0] {
    ENT_IDLE   = 2'd0,  // the next beat is a record's first beat
    ENT_ACCEPT = 2'd1,  // pushing the open record into the buffer
    ENT_DROP   = 2'd2   // discarding the open record
  } entry_state_e;

  // Registers
  dma_ring_state_e                    state_q;
  dma_ring_state_e                    state_d;
  entry_state_e                       ent_q;
  entry_state_e                       ent_d;
  dma_bidx_t                          res_ptr_q;
  dma_bidx_t                          iss_ptr_q;
  dma_bidx_t                          ack_ptr_q;
  dma_bidx_t                          wr_idx_q;
  dma_bidx_t                          wr_idx_d;
  logic            [   BUF_CNT_W-1:0] avail_q;
  logic            [   BUF_CNT_W-1:0] assigned_q;
  logic            [   DMA_OUT_W-1:0] out_q;
  logic            [  DMA_BTMO_W-1:0] btmr_q;
  logic                               req_q;
  logic            [      ADDR_W-1:0] req_addr_q;
  dma_len_t                           req_len_q;
  logic            [  DMA_ICNT_W-1:0] pend_q;
  logic            [  DMA_ITMO_W-1:0] itmr_q;
  logic                               thresh_evt_q;
  logic                               err_evt_q;
  logic                               full_drop_q;
  logic                               err_valid_q;
  logic            [      ADDR_W-1:0] err_addr_q;
  logic            [             1:0] err_resp_q;
  logic            [  DMA_DROP_W-1:0] drop_ring_q;
  logic            [  DMA_DROP_W-1:0] drop_stage_q;
  logic            [DMA_COMMIT_W-1:0] commit_q;

  // Entry and buffer
  logic                               first_beat;
  dma_bidx_t                          room;
  logic                               room_ok;
  logic                               accept_new;
  logic                               take_accept;
  logic                               in_fire;
  logic                               push;
  logic                               entry_drop;
  logic                               buf_in_ready;
  logic            [   BUF_CNT_W-1:0] buf_count;
  logic                               discard_pop;
  logic                               discard_drop;
  logic                               buf_pop;

  // Burst request
  logic            [    DMA_PAGE_W:0] to_page;
  dma_len_t                           n_max;
  logic                               full_burst;
  logic                               flush;
  logic                               can_req;
  dma_len_t                           len_next;
  logic            [      ADDR_W-1:0] addr_next;
  logic                               issuing;

  // Responses and commit
  dma_bmeta_t                         meta_head;
  logic                               meta_valid;
  logic                               meta_ready;
  logic            [  META_CNT_W-1:0] meta_count;
  logic                               b_ok;
  logic                               committing;
  logic                               b_error;
  logic                               commit;
  logic                               error;
  dma_len_t                           rec_add;
  logic            [    DMA_ICNT_W:0] pend_sum;
  logic                               cnt_hit;
  logic                               tmo_hit;
  logic                               thresh;

  // State
  logic                               busy;
  logic                               start;

  // ------------------------------------------------------------------------------------------
  // Entry: whole-record decision at the first beat
  // ------------------------------------------------------------------------------------------
  assign first_beat   = (ent_q == ENT_IDLE);
  // room = (RD_IDX - RES) mod SIZE in beats; 0 means the ring is empty.
  assign room         = (cfg_i.rd_idx - res_ptr_q) & cfg_i.mask;
  assign room_ok      = (room == '0) || (room >= ROOM_MIN);
  assign accept_new   = (state_q == RING_RUN) && room_ok;
  assign take_accept  = first_beat ? accept_new : (ent_q == ENT_ACCEPT);
  // A beat for the buffer waits for room and for the shared RAM's write port.
  assign buf_wr_req_o = in_valid_i && take_accept && buf_in_ready;
  assign in_ready_o   = take_accept ? (buf_in_ready && buf_wr_gnt_i) : 1'b1;
  assign in_fire      = in_valid_i && in_ready_o;
  assign push         = in_fire && take_accept;
  assign entry_drop   = in_fire && first_beat && !accept_new;

  always_comb begin
    ent_d = ent_q;
    if (in_fire) begin
      if (in_beat_i.last) begin
        ent_d = ENT_IDLE;
      end else if (first_beat) begin
        ent_d = accept_new ? ENT_ACCEPT : ENT_DROP;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_q <= ENT_IDLE;
    end else begin
      ent_q <= ent_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_ptr_q <= '0;
    end else if (start) begin
      res_ptr_q <= wr_idx_q & cfg_i.mask;
    end else if (push) begin
      res_ptr_q <= (res_ptr_q + dma_bidx_t'(1)) & cfg_i.mask;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Bus-side buffer: BUF_BEATS beats; the data sit in this ring's part of the shared RAM
  // (acg_dma_buf, written with the push), the last flags in an acg_fifo_sync here, so that
  // the W engine's record ends and the discard after an error need no RAM read. buf_count
  // counts every buffered beat.
  // ------------------------------------------------------------------------------------------
  // After an error, beats not assigned to a burst are discarded once the assigned ones have
  // gone to W (they are older and sit at the head).
  assign discard_pop  = (state_q == RING_STOP) && (assigned_q == '0) && buf_valid_o;
  assign discard_drop = discard_pop && buf_last_o;
  assign buf_pop      = buf_pop_i || discard_pop;

  acg_fifo_sync #(
      .data_t(logic),
      .DEPTH (BUF_BEATS)
  ) u_buf_last (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (buf_in_ready),
      .in_data_i  (in_beat_i.last),
      .out_valid_o(buf_valid_o),
      .out_ready_i(buf_pop),
      .out_data_o (buf_last_o),
      .count_o    (buf_count)
  );

  // Beat positions in the shared RAM: a pushed beat goes to the low bits of its ring offset
  // RES, so the buffered beats sit at consecutive positions ending just before RES and the
  // head is buf_count positions back (BUF_BEATS divides the ring size, so the positions
  // wrap with RES). RES is reloaded only with the buffer empty (at a start).
  assign buf_wr_ptr_o  = res_ptr_q[BUF_ADDR_W-1:0];
  assign buf_rd_ptr_o  = res_ptr_q[BUF_ADDR_W-1:0] - buf_count[BUF_ADDR_W-1:0];
  assign buf_wr_data_o = in_beat_i.data;

  // ------------------------------------------------------------------------------------------
  // Beat accounting: avail = buffered and unassigned, assigned = in issued bursts, not yet
  // taken by W.
  // ------------------------------------------------------------------------------------------
  assign issuing       = req_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
    end else begin
      avail_q <= avail_q + BUF_CNT_W'(push) - BUF_CNT_W'(discard_pop) -
          (issuing ? BUF_CNT_W'(req_len_q) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assigned_q <= '0;
    end else begin
      assigned_q <= assigned_q + (issuing ? BUF_CNT_W'(req_len_q) : '0) - BUF_CNT_W'(buf_pop_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_q + DMA_OUT_W'(issuing) - DMA_OUT_W'(b_valid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_ptr_q <= '0;
    end else if (start) begin
      iss_ptr_q <= wr_idx_q & cfg_i.mask;
    end else if (issuing) begin
      iss_ptr_q <= (iss_ptr_q + dma_bidx_t'(req_len_q)) & cfg_i.mask;
    end
  end

  // Coalescing timer: bus cycles with unassigned beats since the last issue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btmr_q <= '0;
    end else if ((avail_q == '0) || issuing) begin
      btmr_q <= '0;
    end else if (btmr_q != '1) begin
      btmr_q <= btmr_q + DMA_BTMO_W'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Burst request (registered)
  // ------------------------------------------------------------------------------------------
  // Beats left to the next 4 KiB boundary (the ring end is one): 1 .. 256.
  assign to_page = (DMA_PAGE_W + 1)'(DMA_PAGE_BEATS) - (DMA_PAGE_W + 1)'(iss_ptr_q[DMA_PAGE_W-1:0]);
  assign n_max = (to_page < (DMA_PAGE_W + 1)'(cfg_i.burst_len)) ? dma_len_t'(to_page) :
      cfg_i.burst_len;
  assign full_burst = (avail_q >= BUF_CNT_W'(n_max));
  assign flush = (btmr_q >= cfg_i.burst_tmo) || (state_q == RING_DRAIN) || flush_all_i;
  assign can_req = ((state_q == RING_RUN) || (state_q == RING_DRAIN)) && (avail_q != '0) &&
      (out_q < OUT_LIMIT) && !hold_i && (full_burst || flush);
  assign len_next = full_burst ? n_max : dma_len_t'(avail_q);
  assign addr_next = {cfg_i.base, 12'h000} + ADDR_W'({iss_ptr_q, 4'h0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else begin
      req_q <= can_req && !issuing;
    end
  end

  always_ff @(posedge clk_i) begin
    if (can_req) begin
      req_addr_q <= addr_next;
      req_len_q  <= len_next;
    end
  end

  // The request is withdrawn in the cycle an error response is processed, so that no AW of a
  // stopped ring is loaded after that cycle.
  assign req_valid_o = req_q && ((state_q == RING_RUN) || (state_q == RING_DRAIN)) &&
      !hold_i && !(b_valid_i && b_resp_i[1]);
  assign req_addr_o = req_addr_q;
  assign req_len_o = req_len_q;

  // ------------------------------------------------------------------------------------------
  // Burst metadata (one entry per outstanding burst whose W data has left the buffer)
  // ------------------------------------------------------------------------------------------
  acg_fifo_sync #(
      .data_t(dma_bmeta_t),
      .DEPTH (DMA_OUT_MAX)
  ) u_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (meta_push_i),
      .in_ready_o (meta_ready),
      .in_data_i  (meta_i),
      .out_valid_o(meta_valid),
      .out_ready_i(b_valid_i),
      .out_data_o (meta_head),
      .count_o    (meta_count)
  );

  // ------------------------------------------------------------------------------------------
  // Responses: commit on OKAY, stop on SLVERR or DECERR
  // ------------------------------------------------------------------------------------------
  assign b_ok       = !b_resp_i[1];
  assign committing = (state_q == RING_RUN) || (state_q == RING_DRAIN);
  assign commit     = b_valid_i && b_ok && committing;
  assign b_error    = b_valid_i && !b_ok;
  assign error      = b_error && committing;
  assign rec_add    = commit ? meta_head.rec_cnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_ptr_q <= '0;
    end else if (start) begin
      ack_ptr_q <= wr_idx_q & cfg_i.mask;
    end else if (b_valid_i) begin
      ack_ptr_q <= (ack_ptr_q + dma_bidx_t'(meta_head.len)) & cfg_i.mask;
    end
  end

  always_comb begin
    wr_idx_d = wr_idx_q;
    if (commit && meta_head.has_end) begin
      wr_idx_d = (ack_ptr_q + dma_bidx_t'(meta_head.end_pos) + dma_bidx_t'(1)) & cfg_i.mask;
    end else if (cfg_i.wr_idx_we && (state_q == RING_OFF)) begin
      wr_idx_d = cfg_i.wr_idx_wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_idx_q <= '0;
    end else begin
      wr_idx_q <= wr_idx_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
    end else if (commit) begin
      commit_q <= commit_q + DMA_COMMIT_W'(rec_add);
    end
  end

  // Error log: the first failing burst since the ring entered RUN (later errors arrive in
  // STOP, where committing is low).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_addr_q  <= '0;
      err_resp_q  <= '0;
    end else if (error) begin
      err_valid_q <= 1'b1;
      err_addr_q  <= {cfg_i.base, 12'h000} + ADDR_W'({ack_ptr_q, 4'h0});
      err_resp_q  <= b_resp_i;
    end else if (start) begin
      err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_evt_q <= 1'b0;
    end else begin
      err_evt_q <= error;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Threshold event: count rule and timeout rule over committed records
  // ------------------------------------------------------------------------------------------
  assign pend_sum = {1'b0, pend_q} + (DMA_ICNT_W + 1)'(rec_add);
  assign cnt_hit  = (cfg_i.irq_count != '0) && (pend_sum >= {1'b0, cfg_i.irq_count});
  assign tmo_hit  = (cfg_i.irq_tmo != '0) && (pend_q != '0) && (itmr_q >= cfg_i.irq_tmo);
  assign thresh   = cnt_hit || tmo_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else if (thresh) begin
      pend_q <= '0;
    end else if (pend_sum[DMA_ICNT_W]) begin
      pend_q <= '1;
    end else begin
      pend_q <= pend_sum[DMA_ICNT_W-1:0];
    end
  end

  // Timer: cycles since PEND became non-zero (zero in the first such cycle).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itmr_q <= '0;
    end else if (thresh || (pend_q == '0)) begin
      itmr_q <= '0;
    end else if (itmr_q != '1) begin
      itmr_q <= itmr_q + DMA_ITMO_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_evt_q <= 1'b0;
    end else begin
      thresh_evt_q <= thresh;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Drop counters
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_ring_q <= '0;
    end else if (entry_drop || discard_drop) begin
      drop_ring_q <= drop_ring_q + DMA_DROP_W'(entry_drop) + DMA_DROP_W'(discard_drop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_stage_q <= '0;
    end else begin
      drop_stage_q <= gray2bin(stage_drop_gray_i);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Ring state
  // ------------------------------------------------------------------------------------------
  assign busy = (buf_count != '0) || (ent_q == ENT_ACCEPT) || (out_q != '0);
  assign start = ((state_q == RING_OFF) && cfg_i.en) ||
      ((state_q == RING_STOP) && !busy && cfg_i.en && cfg_i.restart);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RING_OFF: begin
        if (cfg_i.en) begin
          state_d = RING_RUN;
        end
      end
      RING_RUN: begin
        if (error) begin
          state_d = RING_STOP;
        end else if (!cfg_i.en) begin
          state_d = RING_DRAIN;
        end
      end
      RING_DRAIN: begin
        if (error) begin
          state_d = RING_STOP;
        end else if (!busy) begin
          state_d = RING_OFF;
        end
      end
      RING_STOP: begin
        if (!busy && !cfg_i.en) begin
          state_d = RING_OFF;
        end else if (!busy && cfg_i.restart) begin
          state_d = RING_RUN;
        end
      end
      default: state_d = RING_OFF;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RING_OFF;
    end else begin
      state_q <= state_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Status and events
  // ------------------------------------------------------------------------------------------
  always_comb begin
    stat_o             = '0;
    stat_o.state       = state_q;
    stat_o.busy        = busy;
    stat_o.err_valid   = err_valid_q;
    stat_o.outstanding = out_q;
    stat_o.wr_idx      = wr_idx_q;
    stat_o.err_addr    = err_addr_q;
    stat_o.err_resp    = err_resp_q;
    stat_o.drop_stage  = drop_stage_q;
    stat_o.drop_ring   = drop_ring_q;
    stat_o.commit      = commit_q;
    stat_o.irq_wait    = (pend_q != '0) && (cfg_i.irq_tmo != '0);
  end

  // Ring-full drop: the entry drops a record in RUN only because the ring lacks room.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_drop_q <= 1'b0;
    end else begin
      full_drop_q <= entry_drop && (state_q == RING_RUN);
    end
  end

  assign thresh_evt_o = thresh_evt_q;
  assign err_evt_o    = err_evt_q;
  assign full_drop_o  = full_drop_q;

  // Assertions
  // Each property is one expression, so that the same text runs in simulation and in the
  // formal proof (dv/formal/dma_ring.sby).
`ifndef SYNTHESIS
  a_full_drop_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(entry_drop && (state_q == RING_RUN)) || !room_ok)
  else $error("acg_dma_ring: ring-full drop with room in the ring");

  a_buf_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push || buf_in_ready)
  else $error("acg_dma_ring: bus-side buffer written while full");

  a_buf_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !buf_pop || buf_valid_o)
  else $error("acg_dma_ring: bus-side buffer read while its head is empty");

  // The buffer positions follow RES (see above), so RES may be reloaded only while the buffer
  // is empty and no beat is pushed.
  a_start_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start || ((buf_count == '0) && !push))
  else $error("acg_dma_ring: ring started with beats in the bus-side buffer");

  a_buf_account :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(avail_q) + 32'(assigned_q)) == 32'(buf_count))
  else $error("acg_dma_ring: beat accounting differs from the buffer count");

  a_pop_assigned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !buf_pop_i || (buf_valid_o && (assigned_q != '0)))
  else $error("acg_dma_ring: W took a beat not assigned to a burst");

  a_pop_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(buf_pop_i && discard_pop))
  else $error("acg_dma_ring: W and discard popped together");

  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_gnt_i || req_valid_o)
  else $error("acg_dma_ring: grant without request");

  a_req_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !req_valid_o || ((req_len_q != '0) && (req_len_q <= dma_len_t'(DMA_MAX_BURST)) &&
      (BUF_CNT_W'(req_len_q) <= avail_q)))
  else $error("acg_dma_ring: burst requested without its data buffered");

  a_req_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !req_valid_o || ((32'(req_addr_q[11:4]) + 32'(req_len_q)) <= DMA_PAGE_BEATS))
  else $error("acg_dma_ring: burst crosses a 4 KiB boundary");

  a_out_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_q <= OUT_LIMIT)
  else $error("acg_dma_ring: outstanding count above the limit");

  a_out_no_issue_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issuing || (out_q < OUT_LIMIT))
  else $error("acg_dma_ring: burst issued with the outstanding limit reached");

  a_b_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !b_valid_i || ((out_q != '0) && meta_valid))
  else $error("acg_dma_ring: response with no burst outstanding");

  a_meta_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !meta_push_i || meta_ready)
  else $error("acg_dma_ring: burst metadata FIFO overflow");

  a_meta_le_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(meta_count) <= 32'(out_q))
  else $error("acg_dma_ring: more burst metadata than outstanding bursts");

  // Ordering: the write index moves only on an OKAY response in RUN or DRAIN (or a software
  // write in OFF); a stopped ring never moves it and requests no burst.
  a_wr_idx_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_idx_d == wr_idx_q) || commit || (cfg_i.wr_idx_we && (state_q == RING_OFF)))
  else $error("acg_dma_ring: write index moved without an OKAY response");

  a_wr_idx_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((state_q == RING_STOP) && (wr_idx_d != wr_idx_q)))
  else $error("acg_dma_ring: write index moved in a stopped ring");

  a_no_req_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !((state_q == RING_STOP) && req_valid_o))
  else $error("acg_dma_ring: burst requested by a stopped ring");

  // Tracked record end: one accepted record end is followed from its push, with its ring
  // position and the write index at that time, until an OKAY response (from the B input,
  // not from the commit logic) of the burst that holds it (the head burst when it arrives
  // covers its position) with no error response of the ring since the push. Until then the
  // write index must not pass it: the record is not exposed before its burst and every
  // earlier one have an OKAY. A proof picks the record end freely (sb_pick is a free input);
  // a simulation follows each record end pushed while none is followed.
  // Tracking ends at a start and in OFF (a software write of the write index).
  logic sb_pick;
`ifdef FORMAL
  (* anyseq *) logic sb_pick_free;
  assign sb_pick = sb_pick_free;
`else
  assign sb_pick = 1'b1;
`endif
  logic      sb_valid_q;
  logic      sb_okay_q;
  logic      sb_err_q;
  dma_bidx_t sb_pos_q;
  dma_bidx_t sb_ref_q;
  logic      sb_start;
  logic      sb_covered;

  assign sb_start   = push & in_beat_i.last & ~sb_valid_q & sb_pick;
  assign sb_covered = ((sb_pos_q - ack_ptr_q) & cfg_i.mask) < dma_bidx_t'(meta_head.len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_valid_q <= 1'b0;
      sb_okay_q  <= 1'b0;
      sb_err_q   <= 1'b0;
      sb_pos_q   <= '0;
      sb_ref_q   <= '0;
    end else if (start || (state_q == RING_OFF)) begin
      sb_valid_q <= 1'b0;
    end else if (sb_start) begin
      sb_valid_q <= 1'b1;
      sb_okay_q  <= 1'b0;
      sb_err_q   <= 1'b0;
      sb_pos_q   <= res_ptr_q;
      sb_ref_q   <= wr_idx_q;
    end else if (sb_valid_q && b_valid_i) begin
      if (b_resp_i[1]) begin
        sb_err_q <= 1'b1;
      end else if (sb_covered && !sb_err_q) begin
        sb_okay_q <= 1'b1;
      end
    end
  end

  a_rec_not_exposed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(sb_valid_q && !sb_okay_q) ||
      (((wr_idx_q - sb_ref_q) & cfg_i.mask) <= ((sb_pos_q - sb_ref_q) & cfg_i.mask)))
  else $error("acg_dma_ring: record exposed before the OKAY of its burst");
`endif

endmodule
