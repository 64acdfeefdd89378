// acg_dma_w: W engine of the results DMA.
// Function: the order FIFO holds {ring, length} of every loaded AW in AW order; the engine
//   takes the head burst's beats one a cycle from that ring's bus-side buffer (all of them
//   are buffered by construction): each pop reads the beat's data from the shared buffer
//   RAM (acg_dma_buf), and the data enter a three-beat W queue in the next cycle with WLAST
//   on the final one. While a burst's beats pass it counts the record ends among them (last
//   flags from the rings) and, with the final beat, hands the ring {length, record ends,
//   position of the last one} for the commit on the burst's response.
// Latency: an order entry written at edge t can pop its first beat at t + 1; the beat's
//   data drive WVALID from t + 3. Consecutive bursts follow with no idle cycle.
// Handshakes: order_* valid/ready; buf_pop_o takes the ring buffer's head beat (data at
//   buf_data_i one cycle later); a pop is issued only with room in the W queue for it and
//   for the beat in flight; w_valid_o / w_ready_i (AXI: WVALID held with a stable payload
//   until WREADY).
module acg_dma_w (
    // Clock and reset (bus domain)
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Order FIFO write (from the AW register load)
    input  logic                                              order_valid_i,
    output logic                                              order_ready_o,
    input  acg_dma_pkg::dma_order_t                           order_i,
    // Ring buffer heads; the popped beat's data from the shared RAM one cycle later
    input  logic                    [ acg_pkg::DMA_RINGS-1:0] buf_valid_i,
    input  logic                    [ acg_pkg::DMA_RINGS-1:0] buf_last_i,
    output logic                    [ acg_pkg::DMA_RINGS-1:0] buf_pop_o,
    input  logic                    [acg_pkg::AXI_DATA_W-1:0] buf_data_i,
    // Burst record-end information to the rings
    output logic                    [ acg_pkg::DMA_RINGS-1:0] meta_push_o,
    output acg_dma_pkg::dma_bmeta_t                           meta_o,
    // Bursts with W data still to send
    output logic                                              pending_o,
    // AXI W channel
    output logic                                              w_valid_o,
    input  logic                                              w_ready_i,
    output logic                    [acg_pkg::AXI_DATA_W-1:0] w_data_o,
    output logic                                              w_last_o
);

  import acg_dma_pkg::*;

  localparam int unsigned ORDER_CNT_W = $clog2(DMA_ORDER_DEPTH + 1);
  // W queue: the beat in flight from the RAM and one beat waiting behind the one at W keep a
  // pop every cycle while WREADY stays high.
  localparam int unsigned WQ_DEPTH = 3;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  typedef struct packed {
    logic [acg_pkg::AXI_DATA_W-1:0] data;
    logic                           last;
  } w_beat_t;

  dma_order_t                   head;
  logic                         head_valid;
  logic                         head_pop;
  logic       [ORDER_CNT_W-1:0] order_count;
  logic                         beat_go;
  logic                         beat_last;
  logic                         rd_inflight_q;
  logic                         wlast_q;
  logic       [   WQ_CNT_W-1:0] wq_count;
  logic                         wq_room;
  logic                         wq_ready;
  logic                         burst_end;
  logic       [  DMA_POS_W-1:0] pos_q;
  dma_len_t                     ends_q;
  logic       [  DMA_POS_W-1:0] end_pos_q;
  w_beat_t                      slice_in;
  w_beat_t                      slice_out;

  acg_fifo_sync #(
      .data_t(dma_order_t),
      .DEPTH (DMA_ORDER_DEPTH)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (order_valid_i),
      .in_ready_o (order_ready_o),
      .in_data_i  (order_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (order_count)
  );

  // ------------------------------------------------------------------------------------------
  // Beat sequencing
  // ------------------------------------------------------------------------------------------
  assign wq_room   = (32'(wq_count) + 32'(rd_inflight_q)) < WQ_DEPTH;
  assign beat_go   = head_valid && wq_room;
  assign beat_last = buf_last_i[head.ring];
  assign burst_end = (dma_len_t'(pos_q) == (head.len - dma_len_t'(1)));
  assign head_pop  = beat_go && burst_end;

  always_comb begin
    buf_pop_o            = '0;
    buf_pop_o[head.ring] = beat_go;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q     <= '0;
      ends_q    <= '0;
      end_pos_q <= '0;
    end else if (beat_go) begin
      if (burst_end) begin
        pos_q     <= '0;
        ends_q    <= '0;
        end_pos_q <= '0;
      end else begin
        pos_q  <= pos_q + DMA_POS_W'(1);
        ends_q <= ends_q + dma_len_t'(beat_last);
        if (beat_last) begin
          end_pos_q <= pos_q;
        end
      end
    end
  end

  // Record ends of the burst, including its final beat.
  always_comb begin
    meta_o.len     = head.len;
    meta_o.rec_cnt = ends_q + dma_len_t'(beat_last);
    meta_o.has_end = (ends_q != '0) || beat_last;
    meta_o.end_pos = beat_last ? pos_q : end_pos_q;
  end

  always_comb begin
    meta_push_o            = '0;
    meta_push_o[head.ring] = head_pop;
  end

  assign pending_o = head_valid;

  // ------------------------------------------------------------------------------------------
  // W queue: the popped beat's RAM data and WLAST enter it one cycle after the pop
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_inflight_q <= 1'b0;
    end else begin
      rd_inflight_q <= beat_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_go) begin
      wlast_q <= burst_end;
    end
  end

  assign slice_in.data = buf_data_i;
  assign slice_in.last = wlast_q;

  acg_fifo_sync #(
      .data_t(w_beat_t),
      .DEPTH (WQ_DEPTH)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_inflight_q),
      .in_ready_o (wq_ready),
      .in_data_i  (slice_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (slice_out),
      .count_o    (wq_count)
  );

  assign w_data_o = slice_out.data;
  assign w_last_o = slice_out.last;

  // Assertions
`ifndef SYNTHESIS
  a_beat_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_go |-> buf_valid_i[head.ring])
  else $error("acg_dma_w: burst beat not in the ring buffer");

  a_wq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_inflight_q |-> wq_ready)
  else $error("acg_dma_w: W queue written while full");

  a_head_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid |-> ((head.len != '0) && (head.len <= dma_len_t'(DMA_MAX_BURST)) &&
      (dma_len_t'(pos_q) < head.len)))
  else $error("acg_dma_w: order entry length out of range");

  a_order_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_valid_i |-> order_ready_o)
  else $error("acg_dma_w: order FIFO written while full");

  a_order_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(order_count) <= DMA_ORDER_DEPTH)
  else $error("acg_dma_w: order FIFO count out of range");

  a_pop_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(buf_pop_o))
  else $error("acg_dma_w: beats taken from two rings at once");
`endif

endmodule
