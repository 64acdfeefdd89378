// acg_fifo_async: asynchronous FIFO between two clock domains, flop storage.
// Function: DEPTH entries (power of two, at least 4) of data_t. Binary pointers one bit wider
//   than the address are converted to gray code in their own domain, registered, and crossed
//   with acg_sync_2ff; full and empty compare the local pointer with the synchronized remote
//   one, so both are pessimistic (full and empty release 2 to 3 cycles late, never early).
// Latency: a word written at a wr_clk_i edge is visible at rd_valid_o after 2 to 3 rd_clk_i
//   edges (gray register plus two-flop synchronizer).
// Handshakes: valid/ready on both sides; a word moves when valid and ready are both high.
//   wr_ready_o = not full; rd_valid_o = not empty; rd_data_o is the oldest word (first-word
//   fall-through) and stays stable while rd_valid_o is high and rd_ready_i is low.
// Reset: both sides must be reset together (overlapping resets); a reset of one side alone
//   loses or repeats words. Storage is not reset.
module acg_fifo_async #(
    parameter type         data_t = logic,
    parameter int unsigned DEPTH  = 8
) (
    // Write domain
    input  logic  wr_clk_i,
    input  logic  wr_rst_ni,
    input  logic  wr_valid_i,
    output logic  wr_ready_o,
    input  data_t wr_data_i,
    // Read domain
    input  logic  rd_clk_i,
    input  logic  rd_rst_ni,
    output logic  rd_valid_o,
    input  logic  rd_ready_i,
    output data_t rd_data_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  if ((DEPTH < 4) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_param_check
    $error("acg_fifo_async: DEPTH must be a power of two and at least 4");
  end

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t bin2gray(ptr_t b);
    return b ^ (b >> 1);
  endfunction

  function automatic ptr_t gray2bin(ptr_t g);
    ptr_t b;
    b[PTR_W-1] = g[PTR_W-1];
    for (int i = int'(PTR_W) - 2; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return b;
  endfunction

  data_t mem_q         [DEPTH];

  // Write domain
  ptr_t  wr_bin_q;
  ptr_t  wr_gray_q;
  ptr_t  wr_bin_next;
  ptr_t  rd_gray_wrclk;
  ptr_t  rd_bin_wrclk;
  logic  wr_full;
  logic  wr_fire;

  // Read domain
  ptr_t  rd_bin_q;
  ptr_t  rd_gray_q;
  ptr_t  rd_bin_next;
  ptr_t  wr_gray_rdclk;
  logic  rd_empty;
  logic  rd_fire;

  // ------------------------------------------------------------------------------------------
  // Write side
  // ------------------------------------------------------------------------------------------
  assign rd_bin_wrclk = gray2bin(rd_gray_wrclk);
  // Full: same address, opposite wrap bit.
  assign wr_full = (wr_bin_q[ADDR_W-1:0] == rd_bin_wrclk[ADDR_W-1:0]) &&
      (wr_bin_q[ADDR_W] != rd_bin_wrclk[ADDR_W]);
  assign wr_ready_o = ~wr_full;
  assign wr_fire = wr_valid_i & ~wr_full;
  assign wr_bin_next = wr_bin_q + ptr_t'(1);

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_fire) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= bin2gray(wr_bin_next);
    end
  end

  // The slot is written at the same edge that advances the write pointer; the gray pointer
  // reaches the read side at least two read edges later, after the data has settled.
  always_ff @(posedge wr_clk_i) begin
    if (wr_fire) begin
      mem_q[wr_bin_q[ADDR_W-1:0]] <= wr_data_i;
    end
  end

  acg_sync_2ff #(
      .WIDTH    (PTR_W),
      .RESET_VAL('0)
  ) u_sync_rd_ptr (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_wrclk)
  );

  // ------------------------------------------------------------------------------------------
  // Read side
  // ------------------------------------------------------------------------------------------
  // Empty: the gray pointers are equal (gray equality is binary equality).
  assign rd_empty    = (rd_gray_q == wr_gray_rdclk);
  assign rd_valid_o  = ~rd_empty;
  assign rd_fire     = rd_ready_i & ~rd_empty;
  assign rd_bin_next = rd_bin_q + ptr_t'(1);
  assign rd_data_o   = mem_q[rd_bin_q[ADDR_W-1:0]];

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_fire) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= bin2gray(rd_bin_next);
    end
  end

  acg_sync_2ff #(
      .WIDTH    (PTR_W),
      .RESET_VAL('0)
  ) u_sync_wr_ptr (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_rdclk)
  );

  // Assertions
  // Each property is one expression, so that the same text runs in simulation and in the
  // formal proof (dv/formal/fifo_async.sby, both clocks free). Checks that read the other
  // domain's registers are assertion logic only; they compare values, never synchronize.
`ifndef SYNTHESIS
  // Occupancy seen by the writer never exceeds DEPTH.
  a_wr_no_overflow :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
      (wr_bin_q - rd_bin_wrclk) <= ptr_t'(DEPTH))
  else $error("acg_fifo_async: write pointer ran more than DEPTH ahead");

  // True occupancy (write count minus read count, modulo the pointer range) is 0 to DEPTH on
  // both clocks: a read beyond the written words would wrap it above DEPTH (underflow), a
  // write into an unread slot would take it above DEPTH (overflow).
  a_wr_occupancy :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
      (wr_bin_q - rd_bin_q) <= ptr_t'(DEPTH))
  else $error("acg_fifo_async: occupancy beyond DEPTH (overflow or underflow)");

  a_rd_occupancy :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
      (wr_bin_q - rd_bin_q) <= ptr_t'(DEPTH))
  else $error("acg_fifo_async: occupancy beyond DEPTH (overflow or underflow)");

  a_wr_no_write_full :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni) !(wr_full && wr_fire))
  else $error("acg_fifo_async: write while full");

  a_rd_no_read_empty :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
      !(rd_empty && rd_fire))
  else $error("acg_fifo_async: read while empty");

  // The registered gray pointers are the gray code of their binary pointers.
  a_wr_gray_code :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni) wr_gray_q == bin2gray(
      wr_bin_q
  ))
  else $error("acg_fifo_async: write gray pointer differs from its binary pointer");

  a_rd_gray_code :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni) rd_gray_q == bin2gray(
      rd_bin_q
  ))
  else $error("acg_fifo_async: read gray pointer differs from its binary pointer");

  // Previous-cycle copies for the multi-cycle checks, so that every property is one
  // expression (no $past or implication under disable iff on an asynchronous reset).
  logic  rd_stall_q;
  data_t rd_data_prev_q;
  ptr_t  wr_gray_prev_q;
  ptr_t  rd_gray_prev_q;
  ptr_t  wr_gray_step;
  ptr_t  rd_gray_step;

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_stall_q     <= 1'b0;
      rd_gray_prev_q <= '0;
    end else begin
      rd_stall_q     <= rd_valid_o & ~rd_ready_i;
      rd_gray_prev_q <= rd_gray_q;
    end
  end

  always_ff @(posedge rd_clk_i) begin
    rd_data_prev_q <= rd_data_o;
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_gray_prev_q <= '0;
    end else begin
      wr_gray_prev_q <= wr_gray_q;
    end
  end

  assign wr_gray_step = wr_gray_q ^ wr_gray_prev_q;
  assign rd_gray_step = rd_gray_q ^ rd_gray_prev_q;

  // A presented word stays presented and unchanged until it is taken.
  a_rd_hold :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
      !rd_stall_q || (rd_valid_o && (rd_data_o == rd_data_prev_q)))
  else $error("acg_fifo_async: presented word changed before it was taken");

  // Each registered gray pointer changes in at most one bit per cycle of its own clock, so
  // the remote synchronizer never captures a pointer in the middle of a multi-bit change.
  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
      (wr_gray_step & (wr_gray_step - ptr_t'(1))) == '0)
  else $error("acg_fifo_async: write gray pointer moved by more than one bit");

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
      (rd_gray_step & (rd_gray_step - ptr_t'(1))) == '0)
  else $error("acg_fifo_async: read gray pointer moved by more than one bit");

  // Tracked-word scoreboard: one accepted word is labelled with its write count (the write
  // pointer when it was written) and followed to the read side; it must be read when the
  // read count reaches its label (none lost or read twice, in order) with its value, and
  // until then stay among the unread words. A proof picks the word freely (sb_pick is a free
  // input); a simulation follows each word accepted while none is followed. The follow state
  // is a toggle pair: started on the write clock, ended on the read clock.
  logic sb_pick;
`ifdef FORMAL
  (* anyseq *) logic sb_pick_free;
  assign sb_pick = sb_pick_free;
`else
  assign sb_pick = 1'b1;
`endif
  logic  sb_start_tgl_q;
  logic  sb_end_tgl_q;
  logic  sb_busy;
  logic  sb_start;
  logic  sb_out;
  ptr_t  sb_label_q;
  data_t sb_data_q;

  assign sb_busy  = sb_start_tgl_q ^ sb_end_tgl_q;
  assign sb_start = wr_fire & ~sb_busy & sb_pick;
  assign sb_out   = sb_busy & rd_fire & (rd_bin_q == sb_label_q);

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      sb_start_tgl_q <= 1'b0;
      sb_label_q     <= '0;
    end else if (sb_start) begin
      sb_start_tgl_q <= ~sb_start_tgl_q;
      sb_label_q     <= wr_bin_q;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (sb_start) begin
      sb_data_q <= wr_data_i;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      sb_end_tgl_q <= 1'b0;
    end else if (sb_out) begin
      sb_end_tgl_q <= ~sb_end_tgl_q;
    end
  end

  // The followed word is among the unread words: its distance from the read count is below
  // the occupancy.
  a_sb_held :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
      !sb_busy || ((sb_label_q - rd_bin_q) < (wr_bin_q - rd_bin_q)))
  else $error("acg_fifo_async: a word was lost");

  a_sb_order :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
      !sb_out || (rd_data_o == sb_data_q))
  else $error("acg_fifo_async: word out of order or corrupted");
`endif

endmodule
