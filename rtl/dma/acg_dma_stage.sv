// acg_dma_stage: one ring's record staging in the core domain.
// Function: takes record beats (valid only, never back-pressured); at a record's first beat
//   the record is accepted if at least DMA_REC_MAX_BEATS beats are free, else dropped whole
//   and counted. Accepted beats are written into a STAGE_BEATS-deep store (acg_fifo_sync on
//   an acg_ram_1r1w, padded in depth to a RAM macro where it is smaller) and read out into
//   a small queue towards the asynchronous FIFO; a beat that finds the storage empty and the
//   queue not full bypasses the RAM. The 16th beat of a record is stored with last forced to
//   1 (protocol guard). The drop count is a registered gray code for the crossing.
// Latency: a bypassing beat is at out_valid_o one cycle after it is presented; a beat
//   written into the RAM at edge t is read at t + 1 and reaches out_valid_o one edge later.
// Handshakes: rec_i valid only; out_* valid/ready (first-word fall-through queue).
// busy_o: a beat is staged, being read, queued, or a record is open, or a beat was handed to
//   the crossing within the last DMA_HOLD_CYC cycles.
module acg_dma_stage #(
    parameter acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter type               rec_t = acg_pkg::acg_rec_beat_t
) (
    // Clock and reset (core domain)
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Record port
    input  rec_t                                                 rec_i,
    // Staged beats towards the asynchronous FIFO
    output logic                                                 out_valid_o,
    input  logic                                                 out_ready_i,
    output acg_dma_pkg::dma_beat_t                               out_beat_o,
    // Drop count and status
    output logic                                                 drop_evt_o,
    output logic                   [acg_dma_pkg::DMA_DROP_W-1:0] drop_gray_o,
    output logic                                                 busy_o
);

  import acg_dma_pkg::*;

  localparam int unsigned STAGE_BEATS = CFG.dma_stage_beats;
  localparam int unsigned MAX_REC = acg_pkg::DMA_REC_MAX_BEATS;
  localparam int unsigned CNT_W = $clog2(STAGE_BEATS + 1);
  localparam int unsigned BEAT_W = $bits(dma_beat_t);
  // Storage RAM depth: STAGE_BEATS words are used; a smaller store is padded so that it maps
  // onto a RAM macro rather than flops (acg_dma_pkg::ram_words).
  localparam int unsigned RAM_WORDS = ram_words(STAGE_BEATS, BEAT_W);
  localparam int unsigned OUTQ_CNT_W = $clog2(DMA_OUTQ_DEPTH + 1);
  localparam int unsigned REC_CNT_W = $clog2(MAX_REC);
  localparam logic [CNT_W-1:0] ACCEPT_MAX = CNT_W'(STAGE_BEATS - MAX_REC);
  localparam logic [REC_CNT_W-1:0] LAST_POS = REC_CNT_W'(MAX_REC - 1);

  if (!acg_pkg::cfg_ok(CFG) || !acg_pkg::is_pow2(CFG.dma_stage_beats)) begin : g_cfg_check
    $error("acg_dma_stage: configuration invalid or dma_stage_beats not a power of two");
  end

  typedef enum logic [1:0] {
    REC_IDLE   = 2'd0,  // no record open: the next beat is a first beat
    REC_ACCEPT = 2'd1,  // storing the open record
    REC_DROP   = 2'd2   // discarding the rest of the open record
  } rec_state_e;

  rec_state_e                  rec_state_q;
  rec_state_e                  rec_state_d;
  logic       [ REC_CNT_W-1:0] rec_beats_q;
  logic       [     CNT_W-1:0] count;
  logic                        rd_inflight_q;
  logic       [DMA_DROP_W-1:0] drop_cnt_q;
  logic       [DMA_DROP_W-1:0] drop_gray_q;
  logic       [DMA_HOLD_W-1:0] hold_q;
  logic                        drop_evt_q;

  logic                        first_beat;
  logic                        room_ok;
  logic                        accept_first;
  logic                        drop_first;
  logic                        wr_en;
  logic                        bypass;
  logic                        ram_wr;
  logic                        outq_push;
  dma_beat_t                   outq_beat;
  logic                        forced_last;
  logic                        wr_last;
  logic                        stg_ready;
  logic                        stg_valid;
  logic                        rd_room;
  logic                        rd_en;
  dma_beat_t                   ram_rdata;
  dma_beat_t                   ram_wbeat;
  logic                        outq_ready;
  logic       [OUTQ_CNT_W-1:0] outq_count;
  logic                        out_fire;

  // ------------------------------------------------------------------------------------------
  // Accept or drop, decided once per record at its first beat
  // ------------------------------------------------------------------------------------------
  assign first_beat   = (rec_state_q == REC_IDLE);
  // count does not yet include a beat read out this cycle, so room is never overstated.
  assign room_ok      = (count <= ACCEPT_MAX);
  assign accept_first = rec_i.valid && first_beat && room_ok;
  assign drop_first   = rec_i.valid && first_beat && !room_ok;
  assign wr_en        = accept_first || (rec_i.valid && (rec_state_q == REC_ACCEPT));
  assign forced_last  = (rec_beats_q == LAST_POS);
  assign wr_last      = rec_i.last || forced_last;

  always_comb begin
    rec_state_d = rec_state_q;
    if (rec_i.valid) begin
      unique case (rec_state_q)
        REC_IDLE: begin
          if (rec_i.last) begin
            rec_state_d = REC_IDLE;
          end else begin
            rec_state_d = room_ok ? REC_ACCEPT : REC_DROP;
          end
        end
        REC_ACCEPT: begin
          if (rec_i.last) begin
            rec_state_d = REC_IDLE;
          end else if (forced_last) begin
            rec_state_d = REC_DROP;
          end
        end
        REC_DROP: begin
          if (rec_i.last) begin
            rec_state_d = REC_IDLE;
          end
        end
        default: rec_state_d = REC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_state_q <= REC_IDLE;
    end else begin
      rec_state_q <= rec_state_d;
    end
  end

  // Beats stored of the open record; a first beat finds zero here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_beats_q <= '0;
    end else if (wr_en) begin
      rec_beats_q <= wr_last ? '0 : rec_beats_q + REC_CNT_W'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Staging storage
  // ------------------------------------------------------------------------------------------
  // Storage: count is the number of beats written and not yet read (a beat counts until its
  // read is issued, the cycle after it was written at the earliest); the read data follow
  // one cycle after the read. A read is issued only when the queue will have room for its
  // data one cycle later.
  assign rd_room = (32'(outq_count) + 32'(rd_inflight_q)) < DMA_OUTQ_DEPTH;
  assign rd_en = stg_valid && rd_room;
  // With the storage empty and no read in flight every older beat is already in the queue,
  // so a new beat may go straight to the queue without reordering. This keeps count at zero
  // while the bus side keeps up, so back-to-back records are accepted.
  assign bypass = wr_en && (count == '0) && !rd_inflight_q && (32'(outq_count) < DMA_OUTQ_DEPTH);
  assign ram_wr = wr_en && !bypass;

  assign ram_wbeat.last = wr_last;
  assign ram_wbeat.data = rec_i.data;

  acg_fifo_sync #(
      .data_t   (dma_beat_t),
      .DEPTH    (STAGE_BEATS),
      .RAM      (1'b1),
      .RAM_WORDS(RAM_WORDS)
  ) u_store (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ram_wr),
      .in_ready_o (stg_ready),
      .in_data_i  (ram_wbeat),
      .out_valid_o(stg_valid),
      .out_ready_i(rd_room),
      .out_data_o (ram_rdata),
      .count_o    (count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_inflight_q <= 1'b0;
    end else begin
      rd_inflight_q <= rd_en;
    end
  end

  // Queue input: RAM read data or a bypassing beat, never both (a bypass needs no read in
  // flight).
  assign outq_push = rd_inflight_q || bypass;
  assign outq_beat = rd_inflight_q ? ram_rdata : ram_wbeat;

  acg_fifo_sync #(
      .data_t(dma_beat_t),
      .DEPTH (DMA_OUTQ_DEPTH)
  ) u_outq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (outq_push),
      .in_ready_o (outq_ready),
      .in_data_i  (outq_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_beat_o),
      .count_o    (outq_count)
  );

  assign out_fire = out_valid_o && out_ready_i;

  // ------------------------------------------------------------------------------------------
  // Drop count (gray register feeds the synchronizer directly) and status
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_cnt_q  <= '0;
      drop_gray_q <= '0;
    end else if (drop_first) begin
      drop_cnt_q  <= drop_cnt_q + DMA_DROP_W'(1);
      drop_gray_q <= bin2gray(drop_cnt_q + DMA_DROP_W'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_evt_q <= 1'b0;
    end else begin
      drop_evt_q <= drop_first;
    end
  end

  // Holds busy while a beat handed to the crossing may not yet be visible on the bus side
  // (the crossing shows a word 2 to 3 bus cycles after it is written).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (out_fire) begin
      hold_q <= DMA_HOLD_W'(DMA_HOLD_CYC);
    end else if (hold_q != '0) begin
      hold_q <= hold_q - DMA_HOLD_W'(1);
    end
  end

  assign drop_evt_o = drop_evt_q;
  assign drop_gray_o = drop_gray_q;
  assign busy_o = (count != '0) || rd_inflight_q || out_valid_o ||
      (rec_state_q == REC_ACCEPT) || (hold_q != '0);

  // Assertions
`ifndef SYNTHESIS
  a_no_write_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_wr |-> stg_ready)
  else $error("acg_dma_stage: write into a full staging");

  a_outq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outq_push |-> outq_ready)
  else $error("acg_dma_stage: queue written while full");

  a_outq_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_inflight_q && bypass))
  else $error("acg_dma_stage: RAM data and bypass beat in the same cycle");

  a_rec_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_i.valid && (rec_state_q == REC_ACCEPT) && forced_last) |-> rec_i.last)
  else $error("acg_dma_stage: record longer than DMA_REC_MAX_BEATS");

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_state_q == REC_IDLE) || (rec_state_q == REC_ACCEPT) || (rec_state_q == REC_DROP))
  else $error("acg_dma_stage: illegal record state");

  a_rec_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rec_i.valid))
  else $error("acg_dma_stage: unknown record valid");
`endif

endmodule
