// acg_sbuf_align: sample alignment and stream end of one read port.
// Function: turns the stream's RAM entries (words w0, w0 + 1, ...) into aligned words of
//   samples start + 8k .. start + 8k + 7. With off = start mod 8 = 0 each entry is one
//   output word; otherwise output k is samples off .. 7 of entry k and 0 .. off - 1 of entry
//   k + 1, and the entry is held for the next output. An entry marked overwritten, or an
//   entry after the first that carries the segment-start flag (the first too when ent_seg0_i:
//   a continuation that starts at the segment base), gives an overrun word (zero samples,
//   overrun = 1, last = 1) and ends the stream; later entries are discarded.
//   Takes up to two consecutive entries a cycle: slot 0 the older, slot 1 (only with slot 0)
//   the next; slot 1 is never the stream's first entry.
// Latency: 0 cycles from ent_* to out_* (the entry registers are in the reader).
// Handshakes: none; the reader reserves prefetch FIFO room before it requests an entry, so
//   every out_valid_o is taken. Each entry carries its stream's offset and parity; a
//   stream's first entry (slot 0 with ent_first_i) clears the end-of-stream state, so the
//   entries of the next stream may follow the previous stream's last entry at once.
//   flush_i (a cancel of the port) clears it too; the reader sends no entry in that cycle's
//   successors until a new stream's first.
module acg_sbuf_align #(
    parameter  int unsigned SB     = 4,
    localparam int unsigned DATA_W = 16 * SB,
    localparam int unsigned RAM_W  = DATA_W + 1
) (
    // Clock and reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Cancel of every stream of the port (no entry of a cancelled stream follows)
    input  logic                   flush_i,
    // Stream of the entries: sample offset and stream parity
    input  logic [2:0]             off_i,
    input  logic                   sid_i,
    // RAM entries (registered RAM outputs), slot 0 older than slot 1
    input  logic [1:0]             ent_valid_i,
    input  logic [1:0]             ent_ovr_i,
    input  logic                   ent_first_i,
    input  logic                   ent_seg0_i,
    input  logic [1:0]             ent_last_i,
    input  logic [1:0][ RAM_W-1:0] ent_data_i,
    // Aligned words into the prefetch FIFO, slot 0 before slot 1
    output logic [1:0]             out_valid_o,
    output logic [1:0][DATA_W-1:0] out_data_o,
    output logic [1:0]             out_overrun_o,
    output logic [1:0]             out_last_o,
    // The last word of the stream with parity ended_sid_o has been produced (registered)
    output logic                   ended_o,
    output logic                   ended_sid_o
);

  localparam int unsigned SMP_W = 2 * SB;
  localparam int unsigned NSMP = acg_pkg::SMP_PER_WORD;

  logic                          ended_q;
  logic                          ended_sid_q;
  logic                          new_stream;
  logic [DATA_W-1:0]             held_q;
  logic [       1:0][DATA_W-1:0] ent_smp;
  logic [       1:0][DATA_W-1:0] ent_prev;
  logic [       1:0]             ent_seg;
  logic [       1:0]             ent_bad;
  logic [       1:0]             ent_take;
  logic                          ent_end0;
  logic                          ent_hold_only;
  logic [       3:0]             shift;
  logic [       1:0][DATA_W-1:0] aligned;

  for (genvar s = 0; s < 2; s++) begin : g_ent
    assign ent_smp[s] = ent_data_i[s][DATA_W-1:0];
    assign ent_seg[s] = ent_data_i[s][DATA_W];
  end

  // Overwritten entry, or a segment start inside the read (the first entry may start a
  // segment: the stream then begins at or after the discontinuity, unless it continues an
  // earlier command's read there). Slot 1 is never first.
  assign ent_bad[0]    = ent_ovr_i[0] | (ent_seg[0] & (~ent_first_i | ent_seg0_i));
  assign ent_bad[1]    = ent_ovr_i[1] | ent_seg[1];
  // Slot 0 ends the stream: slot 1 of the same cycle is then discarded.
  assign ent_end0      = ent_bad[0] | ent_last_i[0];
  // A new stream's first entry is taken whatever the previous stream's end state.
  assign new_stream    = ent_valid_i[0] & ent_first_i;
  assign ent_take[0]   = ent_valid_i[0] & (~ended_q | ent_first_i);
  assign ent_take[1]   = ent_valid_i[1] & (~ended_q | new_stream) & ~(ent_valid_i[0] & ent_end0);
  // The first entry of an unaligned stream only supplies samples to output word 0.
  assign ent_hold_only = ent_first_i & (off_i != 3'd0) & ~ent_bad[0];

  // Slot 1 pairs with slot 0 (it only comes with a good slot 0), slot 0 with the held entry.
  assign ent_prev[0]   = held_q;
  assign ent_prev[1]   = ent_smp[0];

  // Output sample i is sample (shift + i) of {entry, previous}: shift = off, or 8 when
  // aligned.
  assign shift         = (off_i == 3'd0) ? 4'd8 : {1'b0, off_i};

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      logic [2*DATA_W-1:0] both;
      both       = {ent_smp[e], ent_prev[e]};
      aligned[e] = '0;
      for (int unsigned i = 0; i < NSMP; i++) begin
        for (int unsigned s = 1; s <= NSMP; s++) begin
          if (32'(shift) == s) begin
            aligned[e][i*SMP_W+:SMP_W] = both[(s+i)*SMP_W+:SMP_W];
          end
        end
      end
    end
  end

  assign out_valid_o[0] = ent_take[0] & ~ent_hold_only;
  assign out_valid_o[1] = ent_take[1];
  for (genvar s = 0; s < 2; s++) begin : g_out
    assign out_data_o[s]    = ent_bad[s] ? '0 : aligned[s];
    assign out_overrun_o[s] = ent_bad[s];
    assign out_last_o[s]    = ent_bad[s] | ent_last_i[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q     <= 1'b0;
      ended_sid_q <= 1'b0;
    end else if (flush_i) begin
      ended_q <= 1'b0;
    end else if ((out_valid_o & out_last_o) != 2'b00) begin
      ended_q     <= 1'b1;
      ended_sid_q <= sid_i;
    end else if (new_stream) begin
      ended_q <= 1'b0;
    end
  end

  // The held entry is the newest good entry taken.
  always_ff @(posedge clk_i) begin
    if (ent_take[1] && !ent_bad[1]) begin
      held_q <= ent_smp[1];
    end else if (ent_take[0] && !ent_bad[0]) begin
      held_q <= ent_smp[0];
    end
  end

  assign ended_o     = ended_q;
  assign ended_sid_o = ended_sid_q;

  // Assertions
`ifndef SYNTHESIS
  // An entry that is not a stream's first belongs to the stream of the previous entry.
  logic sid_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sid_prev_q <= 1'b0;
    end else if (ent_valid_i[0]) begin
      sid_prev_q <= sid_i;
    end
  end

  a_same_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ent_valid_i[0] && !ent_first_i) |-> (sid_i == sid_prev_q))
  else $error("acg_sbuf_align: entry of a new stream without the first-entry flag");

  a_slot1_with_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_valid_i[1] |-> (ent_valid_i[0] && !ent_ovr_i[0] && !ent_first_i))
  else $error("acg_sbuf_align: second entry without a readable first entry");

  a_slot1_pairs_good_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ent_take[1] |-> !ent_bad[0])
  else $error("acg_sbuf_align: second entry aligned against a bad first entry");
`endif

endmodule
