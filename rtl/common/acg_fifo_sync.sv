// acg_fifo_sync: synchronous FIFO, first-word fall-through flops or RAM storage.
// Function: DEPTH entries (any DEPTH >= 1) of data_t. flush_i empties the FIFO at the next
//   edge; a write in the same cycle as flush_i is discarded. count_o is the occupancy.
//   RAM = 1: storage in an acg_ram_1r1w of RAM_WORDS >= DEPTH words (RAM_WORDS > DEPTH pads
//   a small store so that it maps onto a macro; DEPTH >= 2).
// Latency: flops: a word written at an edge is at out_data_o after that edge (1 cycle).
//   RAM: a word taken (out_valid_o and out_ready_i) in cycle t is at out_data_o in t + 1,
//   held there until the next word is taken; the first word is taken in the cycle after
//   the edge that wrote it at the earliest.
// Handshakes: valid/ready on both sides; a word moves when valid and ready are both high.
//   in_ready_o = not full (no path from out_ready_i, so a full FIFO does not accept a word
//   in the cycle it releases one); out_valid_o = not empty; flops: out_data_o is the oldest
//   word and stays stable while out_valid_o is high and out_ready_i is low.
// Reset: pointers and count are reset; storage is not.
module acg_fifo_sync #(
    parameter  type         data_t    = logic,
    parameter  int unsigned DEPTH     = 4,
    parameter  bit          RAM       = 1'b0,
    parameter  int unsigned RAM_WORDS = DEPTH,
    localparam int unsigned CNT_W     = $clog2(DEPTH + 1)
) (
    // Clock and reset
    input  logic              clk_i,
    input  logic              rst_ni,
    // Control
    input  logic              flush_i,
    // Input stream
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  data_t             in_data_i,
    // Output stream
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output data_t             out_data_o,
    // Status
    output logic  [CNT_W-1:0] count_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

  if (DEPTH < 1) begin : g_param_check
    $error("acg_fifo_sync: DEPTH must be at least 1");
  end
  if (RAM && ((DEPTH < 2) || (RAM_WORDS < DEPTH))) begin : g_ram_param_check
    $error("acg_fifo_sync: RAM storage needs DEPTH >= 2 and RAM_WORDS >= DEPTH");
  end

  typedef logic [ADDR_W-1:0] addr_t;

  addr_t             wr_addr_q;
  addr_t             rd_addr_q;
  logic  [CNT_W-1:0] count_q;
  logic              full;
  logic              empty;
  logic              push;
  logic              pop;

  assign full        = (count_q == FULL_CNT);
  assign empty       = (count_q == '0);
  assign push        = in_valid_i & ~full & ~flush_i;
  assign pop         = out_ready_i & ~empty & ~flush_i;

  assign in_ready_o  = ~full;
  assign out_valid_o = ~empty;
  assign count_o     = count_q;

  // Pointers wrap at DEPTH - 1 so that DEPTH need not be a power of two.
  function automatic addr_t addr_inc(addr_t a);
    return (a == LAST_ADDR) ? '0 : a + addr_t'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
    end else if (flush_i) begin
      wr_addr_q <= '0;
    end else if (push) begin
      wr_addr_q <= addr_inc(wr_addr_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_addr_q <= '0;
    end else if (flush_i) begin
      rd_addr_q <= '0;
    end else if (pop) begin
      rd_addr_q <= addr_inc(rd_addr_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + CNT_W'(1);
    end else if (pop && !push) begin
      count_q <= count_q - CNT_W'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Storage
  // ------------------------------------------------------------------------------------------
  if (RAM) begin : g_ram
    localparam int unsigned RAM_ADDR_W = $clog2(RAM_WORDS);

    logic [$bits(data_t)-1:0] rd_data;

    // A taken word is never the one being written: with the FIFO not empty the read pointer
    // differs from the write pointer unless the FIFO is full, and a full FIFO takes no word.
    acg_ram_1r1w #(
        .WORDS(RAM_WORDS),
        .WIDTH($bits(data_t))
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (push),
        .wr_addr_i(RAM_ADDR_W'(wr_addr_q)),
        .wr_data_i(in_data_i),
        .rd_en_i  (pop),
        .rd_addr_i(RAM_ADDR_W'(rd_addr_q)),
        .rd_data_o(rd_data)
    );

    assign out_data_o = data_t'(rd_data);
  end else begin : g_flops
    data_t mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_addr_q] <= in_data_i;
      end
    end

    assign out_data_o = mem_q[rd_addr_q];
  end

  // Assertions
  // Each property is one expression, so that the same text runs in simulation and in the
  // formal proofs (dv/formal/fifo_sync_*.sby). The RAM-storage proof reads the design with
  // SYNTHESIS defined (the RAM wrapper's own checks are not in that form) and FORMAL, which
  // keeps these checks.
`ifndef SYNTHESIS
  `define ACG_FIFO_SYNC_CHECKS
`elsif FORMAL
  `define ACG_FIFO_SYNC_CHECKS
`endif
`ifdef ACG_FIFO_SYNC_CHECKS
  a_no_write_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(full && push))
  else $error("acg_fifo_sync: write while full");

  a_no_read_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(empty && pop))
  else $error("acg_fifo_sync: read while empty");

  // Only meaningful when the count register can hold values above DEPTH.
  if ((DEPTH + 1) != (1 << CNT_W)) begin : g_count_range_check
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FULL_CNT)
    else $error("acg_fifo_sync: count above DEPTH");
  end

  a_flags_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_ready_o == (count_o != FULL_CNT)) && (out_valid_o == (count_o != '0)))
  else $error("acg_fifo_sync: flags disagree with the count");

  // Only meaningful when the pointers can hold values above DEPTH - 1.
  if (DEPTH != (1 << ADDR_W)) begin : g_addr_range_check
    a_addr_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (wr_addr_q <= LAST_ADDR) && (rd_addr_q <= LAST_ADDR))
    else $error("acg_fifo_sync: pointer beyond DEPTH - 1");
  end

  // The count equals the pointer distance (DEPTH when full, where the pointers meet).
  int unsigned ptr_dist;

  assign ptr_dist = ((wr_addr_q >= rd_addr_q) ? 0 : DEPTH) + 32'(wr_addr_q) - 32'(rd_addr_q);

  a_count_ptr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(count_q) == ptr_dist) || (full && (ptr_dist == 0)))
  else $error("acg_fifo_sync: count disagrees with the pointers");

  // Tracked-word scoreboard: one accepted word is followed to the output with the number of
  // words ahead of it; it must leave after exactly those words (no loss, no duplication, in
  // order) and with its value. A proof picks the word freely (sb_pick is a free input), so
  // the check covers every word; a simulation follows each word accepted while none is
  // followed. A flush ends the tracking.
  logic sb_pick;
`ifdef FORMAL
  (* anyseq *) logic sb_pick_free;
  assign sb_pick = sb_pick_free;
`else
  assign sb_pick = 1'b1;
`endif
  logic              sb_valid_q;
  logic  [CNT_W-1:0] sb_ahead_q;
  data_t             sb_data_q;
  logic              sb_start;
  logic              sb_out;

  assign sb_start = push & ~sb_valid_q & sb_pick;
  assign sb_out   = sb_valid_q & pop & (sb_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_valid_q <= 1'b0;
      sb_ahead_q <= '0;
    end else begin
      if (flush_i) begin
        sb_valid_q <= 1'b0;
      end else if (sb_start) begin
        sb_valid_q <= 1'b1;
        sb_ahead_q <= count_q - CNT_W'(pop);
      end else if (sb_out) begin
        sb_valid_q <= 1'b0;
      end else if (sb_valid_q && pop) begin
        sb_ahead_q <= sb_ahead_q - CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_start) begin
      sb_data_q <= in_data_i;
    end
  end

  // The followed word is still held: fewer words ahead of it than words in the FIFO.
  a_sb_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sb_valid_q || (sb_ahead_q < count_q))
  else $error("acg_fifo_sync: a word was lost");

  // Previous-cycle copy, so that the hold check is one expression.
  data_t out_data_prev_q;

  always_ff @(posedge clk_i) begin
    out_data_prev_q <= out_data_o;
  end

  if (RAM) begin : g_ram_check
    // The read data of the last taken word is held until the next word is taken.
    logic pop_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pop_q <= 1'b0;
      end else begin
        pop_q <= pop;
      end
    end

    a_out_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop_q || (out_data_o == out_data_prev_q))
    else $error("acg_fifo_sync: read data changed without a read");

    // The RAM is never read at the address written in the same cycle.
    a_ram_no_same_addr :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(push && pop && (wr_addr_q == rd_addr_q)))
    else $error("acg_fifo_sync: RAM read of the word written in the same cycle");

    // The followed word is at out_data_o in the cycle after it was taken.
    logic sb_out_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sb_out_q <= 1'b0;
      end else begin
        sb_out_q <= sb_out;
      end
    end

    a_sb_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !sb_out_q || (out_data_o == sb_data_q))
    else $error("acg_fifo_sync: word out of order or corrupted");
  end else begin : g_flops_check
    // The head word is presented until it is taken.
    logic out_stall_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_stall_q <= 1'b0;
      end else begin
        out_stall_q <= out_valid_o & ~out_ready_i & ~flush_i;
      end
    end

    a_out_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !out_stall_q || (out_valid_o && (out_data_o == out_data_prev_q)))
    else $error("acg_fifo_sync: presented word changed before it was taken");

    // The followed word is at out_data_o in the cycle it is taken.
    a_sb_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !sb_out || (out_data_o == sb_data_q))
    else $error("acg_fifo_sync: word out of order or corrupted");
  end
  `undef ACG_FIFO_SYNC_CHECKS
`endif

endmodule
