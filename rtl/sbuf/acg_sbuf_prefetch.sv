// acg_sbuf_prefetch: return path and prefetch FIFO of one sample-buffer read port.
// Function: registers the issued entries (one or two a cycle, or an overrun entry), selects
//   the read data of their band and bank one cycle after the RAM read and registers it,
//   aligns the entries to the stream's sample offset (acg_sbuf_align) and stores the aligned
//   words in an SBUF_PREFETCH-word FIFO of two interleaved halves (two words in a cycle, one
//   out), which drives data_o with the stored codes expanded back to acg_smp_code_t.
// Latency: an entry issued in cycle t (issue_i) is on data_o in t + 3 when the FIFO is
//   empty and the word is complete (an unaligned stream's first word needs two entries).
// Handshakes: issue_* single-cycle; the reader reserves FIFO room (resv_o) before it issues,
//   so no word is ever refused. data_valid_o / data_ready_i valid/ready.
//   resv_o: words in the FIFO plus entries in flight (at most SBUF_PREFETCH). flush_i (a
//   cancel of the port) discards the entries in flight, those issued in the same cycle
//   included, and the FIFO's words at the end of that cycle.
module acg_sbuf_prefetch #(
    parameter  acg_pkg::acg_cfg_t CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type               data_t    = acg_pkg::acg_sbuf_data_t,
    localparam int unsigned       NP        = CFG.num_ports,
    localparam int unsigned       NB        = CFG.sbuf_banks,
    localparam int unsigned       RAM_W     = 16 * CFG.smp_bits + 1,
    localparam int unsigned       BANK_BITS = $clog2(CFG.sbuf_banks),
    localparam int unsigned       BANK_W    = (BANK_BITS > 0) ? BANK_BITS : 1
) (
    // Clock and reset
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // Cancel of every stream of the port
    input  logic                                                  flush_i,
    // Issued entries: slot 0 (read or overrun), slot 1 (second read, with slot 0)
    input  logic                                                  issue_i,
    input  logic                                                  issue2_i,
    input  logic                                                  issue_ovr_i,
    input  logic                                                  first_i,
    input  logic                                                  seg0_i,
    input  logic  [                   2:0]                        off_i,
    input  logic                                                  sid_i,
    input  logic  [                   1:0]                        last_i,
    input  logic  [acg_pkg::PORT_ID_W-1:0]                        band_i,
    input  logic  [                   1:0][BANK_W-1:0]            bank_i,
    // Read data of every bank, one cycle after the RAM read
    input  logic  [                NP-1:0][    NB-1:0][RAM_W-1:0] ram_rdata_i,
    // Aligned data
    output logic                                                  data_valid_o,
    input  logic                                                  data_ready_i,
    output data_t                                                 data_o,
    // Reservation, end of stream and status
    output logic  [                   3:0]                        resv_o,
    output logic                                                  ended_o,
    output logic                                                  ended_sid_o,
    output logic                                                  busy_o,
    output logic                                                  last_pop_o,
    output logic                                                  ovr_evt_o
);

  import acg_pkg::*;
  import acg_sbuf_pkg::*;

  localparam int unsigned SB = CFG.smp_bits;
  localparam int unsigned DATA_W = 16 * SB;
  localparam int unsigned FIFO_W = DATA_W + 2;
  localparam int unsigned P = SBUF_PREFETCH;
  localparam int unsigned CNT_W = $clog2(P + 1);
  // The prefetch FIFO is two interleaved halves, so that it takes two words a cycle.
  localparam int unsigned PH = P / 2;
  localparam int unsigned HCNT_W = $clog2(PH + 1);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sbuf_prefetch: invalid configuration");
  end
  if ((P < 4) || (P % 2 != 0)) begin : g_prefetch_check
    $error("acg_sbuf_prefetch: prefetch depth must be even and at least 4");
  end

  // Return pipeline (two slots): p1 = RAM access done, p2 = registered RAM data
  logic [          1:0]             p1_valid_q;
  logic                             p1_ovr_q;
  logic                             p1_first_q;
  logic                             p1_seg0_q;
  logic [          2:0]             p1_off_q;
  logic                             p1_sid_q;
  logic [          1:0]             p1_last_q;
  logic [PORT_ID_W-1:0]             p1_band_q;
  logic [          1:0][BANK_W-1:0] p1_bank_q;
  logic [          1:0][ RAM_W-1:0] rdata_sel;
  logic [          1:0]             p2_valid_q;
  logic                             p2_ovr_q;
  logic                             p2_first_q;
  logic                             p2_seg0_q;
  logic [          2:0]             p2_off_q;
  logic                             p2_sid_q;
  logic [          1:0]             p2_last_q;
  logic [          1:0][ RAM_W-1:0] p2_data_q;

  // Aligner and prefetch FIFO (halves h = 0, 1; word n of the stream in half n mod 2)
  logic [          1:0]             al_valid;
  logic [          1:0][DATA_W-1:0] al_data;
  logic [          1:0]             al_overrun;
  logic [          1:0]             al_last;
  logic [          1:0][FIFO_W-1:0] al_word;
  logic [   FIFO_W-1:0]             wr_first;
  logic                             wr_one;
  logic                             wr_two;
  logic                             wsel_q;
  logic                             rsel_q;
  logic [          1:0]             half_in_valid;
  logic [          1:0]             half_in_ready;
  logic [          1:0][FIFO_W-1:0] half_in_data;
  logic [          1:0]             half_out_valid;
  logic [          1:0]             half_out_ready;
  logic [          1:0][FIFO_W-1:0] half_out_data;
  logic [          1:0][HCNT_W-1:0] half_count;
  logic [   FIFO_W-1:0]             fifo_out;
  logic [    CNT_W-1:0]             fifo_count;
  logic                             out_overrun;
  logic                             out_last;
  logic                             data_take;

  // ------------------------------------------------------------------------------------------
  // Return pipeline: p1 = RAM access done, p2 = registered RAM data
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= '0;
      p1_ovr_q   <= 1'b0;
      p1_first_q <= 1'b0;
      p1_seg0_q  <= 1'b0;
      p1_off_q   <= '0;
      p1_sid_q   <= 1'b0;
      p1_last_q  <= '0;
      p1_band_q  <= '0;
      p1_bank_q  <= '0;
    end else begin
      p1_valid_q <= flush_i ? 2'b00 : {issue2_i, issue_i};
      if (issue_i) begin
        p1_ovr_q   <= issue_ovr_i;
        p1_first_q <= first_i;
        p1_seg0_q  <= seg0_i;
        p1_off_q   <= off_i;
        p1_sid_q   <= sid_i;
        p1_last_q  <= last_i;
        p1_band_q  <= band_i;
        p1_bank_q  <= bank_i;
      end
    end
  end

  // The RAM outputs of the banks read in the previous cycle, registered before the aligner.
  always_comb begin
    rdata_sel = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned b = 0; b < NP; b++) begin
        for (int unsigned k = 0; k < NB; k++) begin
          if ((32'(p1_band_q) == b) && (32'(p1_bank_q[s]) == k)) begin
            rdata_sel[s] = ram_rdata_i[b][k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= '0;
      p2_ovr_q   <= 1'b0;
      p2_first_q <= 1'b0;
      p2_seg0_q  <= 1'b0;
      p2_off_q   <= '0;
      p2_sid_q   <= 1'b0;
      p2_last_q  <= '0;
    end else begin
      p2_valid_q <= flush_i ? 2'b00 : p1_valid_q;
      if (p1_valid_q[0]) begin
        p2_ovr_q   <= p1_ovr_q;
        p2_first_q <= p1_first_q;
        p2_seg0_q  <= p1_seg0_q;
        p2_off_q   <= p1_off_q;
        p2_sid_q   <= p1_sid_q;
        p2_last_q  <= p1_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q[0] && !p1_ovr_q) begin
      p2_data_q[0] <= rdata_sel[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q[1]) begin
      p2_data_q[1] <= rdata_sel[1];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Alignment and prefetch FIFO
  // ------------------------------------------------------------------------------------------
  acg_sbuf_align #(
      .SB(SB)
  ) u_align (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .off_i        (p2_off_q),
      .sid_i        (p2_sid_q),
      .ent_valid_i  (p2_valid_q),
      .ent_ovr_i    ({1'b0, p2_ovr_q}),
      .ent_first_i  (p2_first_q),
      .ent_seg0_i   (p2_seg0_q),
      .ent_last_i   (p2_last_q),
      .ent_data_i   (p2_data_q),
      .out_valid_o  (al_valid),
      .out_data_o   (al_data),
      .out_overrun_o(al_overrun),
      .out_last_o   (al_last),
      .ended_o      (ended_o),
      .ended_sid_o  (ended_sid_o)
  );

  // Up to two aligned words a cycle, in order: the first goes to half wsel_q, the second to
  // the other half. A flush drops the aligned words of its cycle (the FIFO flush wins over
  // its write) and starts both halves empty at half 0. Reading alternates between the halves
  // from rsel_q, so the halves hold the stream's words alternately and their heads are the two
  // oldest words.
  for (genvar s = 0; s < 2; s++) begin : g_al_word
    assign al_word[s] = {al_data[s], al_overrun[s], al_last[s]};
  end

  assign wr_one   = al_valid[0] ^ al_valid[1];
  assign wr_two   = al_valid[0] & al_valid[1];
  assign wr_first = al_valid[0] ? al_word[0] : al_word[1];

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      if (32'(wsel_q) == h) begin
        half_in_valid[h] = wr_one | wr_two;
        half_in_data[h]  = wr_first;
      end else begin
        half_in_valid[h] = wr_two;
        half_in_data[h]  = al_word[1];
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_prefetch
    acg_fifo_sync #(
        .data_t(logic [FIFO_W-1:0]),
        .DEPTH (PH)
    ) u_prefetch (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (half_in_valid[h]),
        .in_ready_o (half_in_ready[h]),
        .in_data_i  (half_in_data[h]),
        .out_valid_o(half_out_valid[h]),
        .out_ready_i(half_out_ready[h]),
        .out_data_o (half_out_data[h]),
        .count_o    (half_count[h])
    );
  end

  assign half_out_ready[0] = data_ready_i & ~rsel_q;
  assign half_out_ready[1] = data_ready_i & rsel_q;
  assign data_valid_o      = rsel_q ? half_out_valid[1] : half_out_valid[0];
  assign fifo_out          = rsel_q ? half_out_data[1] : half_out_data[0];
  assign fifo_count        = CNT_W'(half_count[0]) + CNT_W'(half_count[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wsel_q <= 1'b0;
      rsel_q <= 1'b0;
    end else if (flush_i) begin
      wsel_q <= 1'b0;
      rsel_q <= 1'b0;
    end else begin
      wsel_q <= wsel_q ^ wr_one;
      rsel_q <= rsel_q ^ data_take;
    end
  end

  // Stored codes back to acg_smp_code_t: a 2-bit code is {sign, mag[2]}, mag[1:0] = 0.
  for (genvar j = 0; j < SMP_PER_WORD; j++) begin : g_unpack
    if (SB == 4) begin : g_smp4
      assign data_o.smp[j].i = fifo_out[2+2*SB*j+SB+:SB];
      assign data_o.smp[j].q = fifo_out[2+2*SB*j+:SB];
    end else begin : g_smp2
      assign data_o.smp[j].i = {fifo_out[2+2*SB*j+SB+1], fifo_out[2+2*SB*j+SB], 2'b00};
      assign data_o.smp[j].q = {fifo_out[2+2*SB*j+1], fifo_out[2+2*SB*j], 2'b00};
    end
  end

  assign out_overrun = fifo_out[1];
  assign out_last = fifo_out[0];
  assign data_o.overrun = out_overrun;
  assign data_o.last = out_last;

  // A word presented in a flush cycle is discarded with the stream, taken or not.
  assign data_take = data_valid_o & data_ready_i & ~flush_i;

  // Reservation: words in the prefetch FIFO plus entries in flight (at most 2 + 2).
  assign resv_o = 4'(fifo_count) + 4'(p1_valid_q[0]) + 4'(p1_valid_q[1]) + 4'(p2_valid_q[0]) +
      4'(p2_valid_q[1]);
  assign busy_o = (fifo_count != '0) | (|p1_valid_q) | (|p2_valid_q);
  assign last_pop_o = data_take & out_last;
  assign ovr_evt_o = data_take & out_overrun;

  // Assertions
`ifndef SYNTHESIS
  a_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (data_valid_o && !data_ready_i && !flush_i) |=> (data_valid_o && $stable(
      data_o
  )))
  else $error("acg_sbuf_prefetch: data changed before it was taken");

  a_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(resv_o) <= P)
  else $error("acg_sbuf_prefetch: prefetch reservation above the FIFO depth");

  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (half_in_valid & ~half_in_ready) == '0)
  else $error("acg_sbuf_prefetch: aligned word with the prefetch FIFO full");

  // Word order: the half at rsel_q holds the oldest word, so it holds as many words as the
  // other half or one more, and the next write goes to the half after the newest word.
  a_fifo_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((rsel_q ? half_count[1] : half_count[0]) - (rsel_q ? half_count[0] : half_count[1])
      <= HCNT_W'(1)) && ((wsel_q ^ rsel_q) == fifo_count[0]))
  else $error("acg_sbuf_prefetch: prefetch halves out of order");

  a_overrun_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (data_valid_o && out_overrun) |-> out_last)
  else $error("acg_sbuf_prefetch: overrun word that does not end the stream");
`endif

endmodule
