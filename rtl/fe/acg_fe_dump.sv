// acg_fe_dump: spectrum-dump sequencer of one front-end port (front-end chapter, section
//   Spectrum dump; record layout in the formats chapter, section Spectrum records).
// Function: CMD.DUMP arms a dump; the next group published by the detector whose spectrum
//   was stored in the result RAM is dumped: max(1, N / 32) records of a header beat (TYPE
//   0x07, port, DUMP_ID, SEQ, group, floor, L) and min(8, N / 4) data beats of four bins,
//   read from the result RAM (one bin a cycle, after any host MON_BIN read of that cycle)
//   and written whole into the 4-deep crossing FIFO (waiting while it is full). The result
//   RAM is held against new groups until the last bin is read. A stream stop ends the dump
//   after the record being written.
// Latency: the first header beat two cycles after the publication; then one beat every
//   five cycles or faster while the FIFO has room.
// Handshakes: FIFO write valid/ready (held while not ready, never dropped).
module acg_fe_dump #(
    parameter  acg_pkg::acg_cfg_t CFG  = acg_pkg::ACG_CFG_MAIN,
    parameter  int unsigned       PORT = 0,
    localparam int unsigned       N    = CFG.fe_mon_points,
    localparam int unsigned       L    = $clog2(N)
) (
    // Clock and reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Control
    input  logic                                           run_i,
    input  logic                                           cmd_dump_i,
    output logic                                           busy_o,
    output logic                   [acg_fe_pkg::CNT_W-1:0] cnt_o,
    // Detector publication of a group
    input  logic                                           pub_i,
    input  logic                                           pub_stored_i,
    input  logic                   [acg_fe_pkg::CNT_W-1:0] group_i,
    input  logic                   [                 28:0] floor_i,
    // Result RAM read port (shared with the host; the host read has priority)
    input  logic                                           host_rd_i,
    output logic                                           rd_en_o,
    output logic                   [                L-1:0] rd_idx_o,
    input  logic                   [                 28:0] rd_data_i,
    output logic                                           lock_o,
    // Crossing FIFO write side
    output logic                                           wr_valid_o,
    output acg_pkg::acg_rec_beat_t                         wr_beat_o,
    input  logic                                           wr_ready_i
);

  import acg_pkg::*;
  import acg_fe_pkg::*;

  localparam int unsigned NREC = (N / 32 > 0) ? N / 32 : 1;
  localparam int unsigned NDATA = (N / 4 < 8) ? N / 4 : 8;
  localparam logic [7:0] SPEC_TYPE = 8'h07;

  typedef enum logic [1:0] {
    DP_IDLE,  // no dump running
    DP_HDR,   // header beat of the record offered
    DP_READ,  // reading the four bins of a data beat
    DP_DATA   // data beat offered
  } dp_state_e;

  dp_state_e             state_q;
  logic                  pend_q;
  logic      [CNT_W-1:0] cnt_q;
  logic      [      7:0] id_q;
  logic      [CNT_W-1:0] group_q;
  logic      [     28:0] floor_q;
  logic      [      7:0] rec_q;
  logic      [      3:0] beat_q;
  logic      [      2:0] bin_q;
  logic                  rd_q;
  logic      [      1:0] slot_q;
  logic      [    127:0] data_q;
  logic      [    L-1:0] base;
  logic                  rd_go;
  logic                  last_rec;
  logic                  last_beat;
  logic                  stop_q;

  assign base      = L'(32 * 32'(rec_q) + 4 * 32'(beat_q));
  assign last_rec  = (32'(rec_q) == NREC - 1);
  assign last_beat = (32'(beat_q) == NDATA - 1);
  assign rd_go     = (state_q == DP_READ) && (bin_q < 3'd4) && !host_rd_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DP_IDLE;
      pend_q  <= 1'b0;
      cnt_q   <= '0;
      rec_q   <= '0;
      beat_q  <= '0;
      bin_q   <= '0;
      rd_q    <= 1'b0;
      slot_q  <= '0;
      stop_q  <= 1'b0;
    end else begin
      rd_q <= rd_go;
      if (!run_i) begin
        pend_q <= 1'b0;
        if (state_q != DP_IDLE) stop_q <= 1'b1;
      end else if (cmd_dump_i && (state_q == DP_IDLE)) begin
        // A command while a dump runs is merged into it.
        pend_q <= 1'b1;
      end
      unique case (state_q)
        DP_IDLE: begin
          stop_q <= 1'b0;
          if (run_i && pend_q && pub_i && pub_stored_i) begin
            pend_q  <= 1'b0;
            state_q <= DP_HDR;
            rec_q   <= '0;
          end
        end
        DP_HDR: begin
          if (wr_ready_i) begin
            state_q <= DP_READ;
            beat_q  <= '0;
            bin_q   <= '0;
            slot_q  <= '0;
          end
        end
        DP_READ: begin
          if (rd_go) bin_q <= bin_q + 3'd1;
          if (rd_q) begin
            slot_q <= slot_q + 2'd1;
            if (slot_q == 2'd3) state_q <= DP_DATA;
          end
        end
        default: begin
          if (wr_ready_i) begin
            if (!last_beat) begin
              state_q <= DP_READ;
              beat_q  <= beat_q + 4'd1;
              bin_q   <= '0;
              slot_q  <= '0;
            end else if (last_rec || stop_q || !run_i) begin
              state_q <= DP_IDLE;
              if (last_rec && !stop_q && run_i) cnt_q <= cnt_q + CNT_W'(1);
            end else begin
              state_q <= DP_HDR;
              rec_q   <= rec_q + 8'd1;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == DP_IDLE) && pub_i) begin
      id_q    <= cnt_q[7:0];
      group_q <= group_i;
      floor_q <= floor_i;
    end
    if (rd_q) begin
      data_q[32*slot_q+:32] <= 32'(rd_data_i);
    end
  end

  assign rd_en_o  = rd_go;
  assign rd_idx_o = base + L'(bin_q);
  assign lock_o   = (state_q != DP_IDLE);
  assign busy_o   = pend_q || (state_q != DP_IDLE);
  assign cnt_o    = cnt_q;

  always_comb begin
    wr_valid_o      = (state_q == DP_HDR) || (state_q == DP_DATA);
    wr_beat_o       = '0;
    wr_beat_o.valid = wr_valid_o;
    if (state_q == DP_HDR) begin
      wr_beat_o.last = 1'b0;
      wr_beat_o.data = {
        28'd0, 4'(L), 3'd0, floor_q, group_q, rec_q, id_q, 2'd0, 2'(PORT), 4'(NDATA), SPEC_TYPE
      };
    end else begin
      wr_beat_o.last = last_beat;
      wr_beat_o.data = data_q;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_valid_o && !wr_ready_i) |=> wr_valid_o)
  else $error("acg_fe_dump: beat withdrawn before the FIFO took it");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q))
  else $error("acg_fe_dump: unknown state");
`endif

endmodule
