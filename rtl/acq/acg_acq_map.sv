// acg_acq_map: correlation-map dump records of the acquisition search (DMA ring 2).
// Function: takes the words (the B MAG values of one phase j) of one section in scan order
//   (j ascending) and sends one record of 1 + B beats per four consecutive j (j0 = 4 i): beat 0
//   [7:0] TYPE 0x03, [11:8] LEN_M1 = B, [23:16] JOB_ID, [31:24] PASS, [35:32] section,
//   [47:40] j0, [63:48] ph of j0; beat 1 + q B / 4 + b / 4 holds the MAG of (j0 + q, b) at
//   [32 (b mod 4) +: 32] (formats chapter, correlation-map dump). The values of a record are
//   collected in a shift register; at its last word the record moves to the output shift
//   register and leaves in 1 + B consecutive cycles while the next record collects (the
//   search presents a record's four words once every 1 + B cycles at the most).
// Latency: beat 0 of a record the cycle after its last value, then one beat a cycle.
// Handshakes: map_o valid only (the DMA staging takes or drops whole records, never waits);
//   word_v_i valid only.
module acg_acq_map #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       B   = CFG.acq_bins,
    localparam int unsigned       J_W = $clog2(CFG.acq_taps)
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Words of the section being dumped, in scan order
    input  logic                                   word_v_i,
    input  logic                   [    3:0]       word_sec_i,
    input  logic                   [J_W-1:0]       word_j_i,
    input  logic                   [  B-1:0][31:0] word_mag_i,
    input  logic                   [   15:0]       word_ph_i,
    // Record header fields of the search
    input  logic                   [    7:0]       job_id_i,
    input  logic                   [    7:0]       pass_i,
    // Record beats to DMA ring 2
    output acg_pkg::acg_rec_beat_t                 map_o
);

  import acg_pkg::*;

  localparam int unsigned VALS = 4 * B;  // MAG values a record
  localparam int unsigned BEATS = 1 + B;  // beats a record
  localparam int unsigned BW = DMA_BEAT_W;
  localparam int unsigned CNT_W = $clog2(BEATS + 1);
  localparam logic [7:0] REC_TYPE = 8'h03;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_map: invalid configuration");
  end
  if ((BW != 128) || (B < 4) || !is_pow2(B) || (BEATS > DMA_REC_MAX_BEATS)) begin : g_param_check
    $error("acg_acq_map: needs 128-bit beats and 4 .. 15 bins, a power of two");
  end

  logic                      rec_first;  // first word of a record
  logic                      rec_last;  // last word of a record
  logic [VALS-B-1:0][  31:0] col_q;  // values of the words before the current one, oldest first
  logic [  VALS-1:0][  31:0] col_d;  // with the current word
  logic [    BW-1:0]         hdr_q;  // header of the record being collected
  logic [    BW-1:0]         hdr_d;
  logic [ BEATS-1:0][BW-1:0] out_q;  // beats leaving, next one in entry 0
  logic [ CNT_W-1:0]         out_cnt_q;  // beats left of the record leaving

  assign rec_first = word_v_i && (word_j_i[1:0] == 2'd0);
  assign rec_last  = word_v_i && (word_j_i[1:0] == 2'd3);

  // Value q B + b of the record is the MAG of (j0 + q, b).
  always_comb begin
    col_d = {word_mag_i, col_q};
  end

  always_comb begin
    hdr_d        = '0;
    hdr_d[7:0]   = REC_TYPE;
    hdr_d[11:8]  = 4'(B);
    hdr_d[23:16] = job_id_i;
    hdr_d[31:24] = pass_i;
    hdr_d[35:32] = word_sec_i;
    hdr_d[47:40] = 8'(word_j_i);
    hdr_d[63:48] = word_ph_i;
  end

  // Datapath registers: the collection and header registers.
  always_ff @(posedge clk_i) begin
    if (word_v_i) begin
      col_q <= col_d[VALS-1:B];
    end
    if (rec_first) begin
      hdr_q <= hdr_d;
    end
  end

  // Output shift register: loaded with a whole record, then one beat a cycle.
  always_ff @(posedge clk_i) begin
    if (rec_last) begin
      out_q[0] <= hdr_q;
      for (int k = 1; k < BEATS; k++) begin
        out_q[k] <= col_d[4*(k-1)+:4];
      end
    end else if (out_cnt_q != '0) begin
      out_q <= {{BW{1'b0}}, out_q[BEATS-1:1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_cnt_q <= '0;
    end else if (rec_last) begin
      out_cnt_q <= CNT_W'(BEATS);
    end else if (out_cnt_q != '0) begin
      out_cnt_q <= out_cnt_q - 1'b1;
    end
  end

  always_comb begin
    map_o.valid = (out_cnt_q != '0);
    map_o.last  = (out_cnt_q == CNT_W'(1));
    map_o.data  = out_q[0];
  end

  // Assertions
`ifndef SYNTHESIS
  // Independent beat counter of the record on map_o.
  logic [CNT_W-1:0] mon_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_idx_q <= '0;
    end else if (map_o.valid) begin
      mon_idx_q <= map_o.last ? '0 : (mon_idx_q + 1'b1);
    end
  end

  a_rec_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_last |-> (out_cnt_q <= CNT_W'(1)))
  else $error("acg_acq_map: a record completed while the previous one was still leaving");

  a_beats_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (map_o.valid && !map_o.last) |=> map_o.valid)
  else $error("acg_acq_map: gap inside a record");

  a_last_on_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      map_o.valid |-> (map_o.last == (mon_idx_q == CNT_W'(B))))
  else $error("acg_acq_map: last not on the record's final beat");

  a_header_type :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (map_o.valid && (mon_idx_q == '0)) |-> (map_o.data[7:0] == REC_TYPE))
  else $error("acg_acq_map: record does not start with its header");

  a_word_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      word_v_i
  ) && (!word_v_i || !$isunknown(
      word_j_i
  )))
  else $error("acg_acq_map: unknown word strobe");
`endif

endmodule
