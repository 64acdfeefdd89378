// acg_sbuf_snap: snapshot capture of the sample buffer (doc/units/sbuf.rst, section Snapshot
//   capture; records in doc/formats.rst, section Snapshot records).
// Function: on a host START, at a programmed sample index or sample-clock time, or at the
//   next time-capture strobe, reads 16 * BLOCKS samples of one band through the snapshot read
//   port in 30-word commands (acg_sbuf_snap_cmd, each offered once its samples are written)
//   and writes on the ring-3 record port a header record (start index, time tag), data
//   records of up to 240 samples and an end record (end code, samples, records dropped at
//   DMA staging). The read
//   port is never back-pressured and the record port has no ready. An overrun word stops the
//   capture; the open record is padded with zero samples. The time-capture value crosses from
//   the sample domain through an acg_fifo_async.
// Latency: START (register request cycle c0) -> header record 54 cycles later (MODE NOW,
//   SIDX) or 124 (TIME, TCAP after the strobe event); a word from the read port -> its beat
//   on rec_o two cycles after it arrives (one for a record's header beat).
// Handshakes: read-port command valid/ready (held until accepted), data always ready; record
//   port valid only; register port as in acg_pkg, response registered.
module acg_sbuf_snap #(
    parameter  acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type                                         req_t     = acg_pkg::acg_reg_req_t,
    parameter  type                                         rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter  type                                         cmd_t     = acg_pkg::acg_sbuf_cmd_t,
    parameter  type                                         data_t    = acg_pkg::acg_sbuf_data_t,
    parameter  type                                         rec_t     = acg_pkg::acg_rec_beat_t,
    parameter  logic              [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h2_1000,
    localparam int unsigned                                 NP        = CFG.num_ports
) (
    // Clock and reset (core domain)
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Sample domain: time-capture value from the time base (crossing only)
    input  logic                              clk_smp_i,
    input  logic                              rst_smp_ni,
    input  logic                              cap_valid_i,
    input  logic                     [  63:0] cap_time_i,
    // Band status and time mapping from the sample buffer
    input  acg_pkg::acg_sbuf_wstat_t [NP-1:0] wstat_i,
    input  acg_sbuf_pkg::sbuf_seg_t  [NP-1:0] seg_i,
    // Snapshot read port of the sample buffer
    output logic                              cmd_valid_o,
    input  logic                              cmd_ready_i,
    output cmd_t                              cmd_o,
    input  logic                              data_valid_i,
    output logic                              data_ready_o,
    input  data_t                             data_i,
    // Ring-3 record port of the DMA, and its staging drop pulse
    output rec_t                              rec_o,
    input  logic                              rec_drop_i,
    // No record within the next 54 cycles (idle, done or waiting for the strobe): another
    // record source may use the ring-3 port for a short record
    output logic                              quiet_o,
    // Register port (core domain)
    input  req_t                              reg_req_i,
    output rsp_t                              reg_rsp_o
);

  import acg_pkg::*;
  import acg_sbuf_pkg::*;

  localparam int unsigned RL_W = 4;  // data beats left in a record, 0 .. 15
  localparam logic [RL_W-1:0] REC_BEATS = RL_W'(SNAP_REC_BEATS);
  localparam logic [SIDX_W-1:0] REC_SAMPLES = SIDX_W'(SNAP_REC_SAMPLES);
  localparam logic [1:0] END_WAIT = 2'(SNAP_END_WAIT - 1);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sbuf_snap: invalid configuration");
  end

  typedef enum logic [3:0] {
    SN_IDLE     = 4'd0,  // no capture since reset
    SN_WAIT_CAP = 4'd1,  // MODE TCAP: waiting for the strobe event
    SN_MAP      = 4'd2,  // start index and time tag being computed
    SN_HDR0     = 4'd3,  // header record beat 0
    SN_HDR1     = 4'd4,  // header record beat 1
    SN_RUN      = 4'd5,  // reading and writing data records
    SN_PAD      = 4'd6,  // stopped: completing the open data record with zero samples
    SN_END_WAIT = 4'd7,  // waiting for the last drop decisions
    SN_END      = 4'd8,  // end record
    SN_DRAIN    = 4'd9,  // discarding the words of the streams still open
    SN_DONE     = 4'd10  // capture finished
  } sn_state_e;

  // Registers and settings
  snap_cfg_t                      cfg;
  logic                           start_req;
  logic                           abort_req;
  snap_stat_t                     stat;

  // Capture control
  sn_state_e                      state_q;
  logic                           start_ok;
  logic                           abort_ok;
  snap_mode_e                     mode_q;
  logic       [    PORT_ID_W-1:0] band_q;
  logic       [SNAP_BLOCKS_W-1:0] blocks_q;
  logic       [       TIME_W-1:0] stime_q;
  logic       [    SNAP_ID_W-1:0] snap_id_q;
  logic                           overrun_q;
  logic                           aborted_q;
  logic                           stop_q;
  snap_end_e                      end_code_q;
  logic                           run_started_q;
  logic       [              1:0] wait_q;
  logic       [       TIME_W-1:0] trig_q;
  logic       [             15:0] decim_q;
  logic       [       SIDX_W-1:0] start_q;
  logic       [       TIME_W-1:0] ttag_q;
  logic                           ttag_valid_q;

  // Time-capture crossing and time mapping
  logic                           cap_wr_ready;
  logic                           cap_rd_valid;
  logic       [             63:0] cap_rd_time;
  logic                           cap_evt;
  logic                           tm_start;
  logic                           tm_map;
  logic       [       TIME_W-1:0] tm_time;
  logic       [       SIDX_W-1:0] tm_sidx;
  sbuf_seg_t                      tm_seg;
  logic                           tm_done;
  logic       [       SIDX_W-1:0] tm_sidx_res;
  logic       [       TIME_W-1:0] tm_ttag;
  logic                           tm_ttag_valid;

  // Read commands
  logic                           cmd_fire;
  logic                           cmd_idle;

  // Words and records
  logic                           word_in;
  logic                           word_keep;
  logic                           word_ovr;
  logic                           par_q;
  logic       [      SWORD_W-1:0] lo_q;
  logic                           rec_open_q;
  logic       [         RL_W-1:0] rec_left_q;
  logic       [SNAP_BLOCKS_W-1:0] beats_left_q;
  logic       [             31:0] seq_q;
  logic       [       SIDX_W-1:0] rec_sidx_q;
  logic       [             31:0] samples_q;
  logic       [             31:0] drops_q;
  logic       [         RL_W-1:0] rec_n;
  logic                           all_in;
  rec_t                           rec_q;
  rec_t                           rec_d;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  acg_sbuf_snap_regs #(
      .req_t    (req_t),
      .rsp_t    (rsp_t),
      .BASE_ADDR(BASE_ADDR)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o),
      .cfg_o    (cfg),
      .start_o  (start_req),
      .abort_o  (abort_req),
      .stat_i   (stat)
  );

  // ------------------------------------------------------------------------------------------
  // Time-capture crossing: CAP is written at the time base's event and read every core cycle;
  // an event is used only while a TCAP capture waits for it.
  // ------------------------------------------------------------------------------------------
  acg_fifo_async #(
      .data_t(logic [63:0]),
      .DEPTH (4)
  ) u_cap_fifo (
      .wr_clk_i  (clk_smp_i),
      .wr_rst_ni (rst_smp_ni),
      .wr_valid_i(cap_valid_i),
      .wr_ready_o(cap_wr_ready),
      .wr_data_i (cap_time_i),
      .rd_clk_i  (clk_i),
      .rd_rst_ni (rst_ni),
      .rd_valid_o(cap_rd_valid),
      .rd_ready_i(1'b1),
      .rd_data_o (cap_rd_time)
  );

  assign cap_evt = cap_rd_valid && (state_q == SN_WAIT_CAP);
  assign quiet_o = (state_q == SN_IDLE) || (state_q == SN_DONE) || (state_q == SN_WAIT_CAP);

  // ------------------------------------------------------------------------------------------
  // Start, abort and the mapping cycle
  // ------------------------------------------------------------------------------------------
  assign start_ok = start_req && ((state_q == SN_IDLE) || (state_q == SN_DONE)) &&
      (cfg.blocks != '0);
  assign abort_ok = abort_req && !start_ok && (state_q != SN_IDLE) && (state_q != SN_DONE);

  // Mapping cycle c1: c0 for NOW, SIDX and TIME; the strobe event for TCAP.
  assign tm_start = (start_ok && (cfg.mode != SNAP_MODE_TCAP)) || cap_evt;
  assign tm_map = cap_evt || (cfg.mode == SNAP_MODE_TIME);
  assign tm_time = cap_evt ? (cap_rd_time + stime_q) : cfg.stime;
  assign tm_sidx = (cfg.mode == SNAP_MODE_NOW) ? wstat_i[cfg.band].wr_sidx : cfg.sidx;
  assign tm_seg = cap_evt ? seg_i[band_q] : seg_i[cfg.band];

  acg_sbuf_snap_tmap u_tmap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (tm_start),
      .map_i       (tm_map),
      .time_i      (tm_time),
      .sidx_i      (tm_sidx),
      .seg_i       (tm_seg),
      .done_o      (tm_done),
      .sidx_o      (tm_sidx_res),
      .ttag_o      (tm_ttag),
      .ttag_valid_o(tm_ttag_valid)
  );

  // ------------------------------------------------------------------------------------------
  // Capture state
  // ------------------------------------------------------------------------------------------
  assign all_in = (beats_left_q == '0) && !rec_open_q && !par_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SN_IDLE;
      wait_q  <= '0;
    end else if (start_ok) begin
      state_q <= (cfg.mode == SNAP_MODE_TCAP) ? SN_WAIT_CAP : SN_MAP;
    end else begin
      unique case (state_q)
        SN_IDLE:     state_q <= SN_IDLE;
        SN_WAIT_CAP: state_q <= abort_ok ? SN_DONE : (cap_evt ? SN_MAP : SN_WAIT_CAP);
        SN_MAP:      state_q <= abort_ok ? SN_DONE : (tm_done ? SN_HDR0 : SN_MAP);
        SN_HDR0:     state_q <= SN_HDR1;
        SN_HDR1:     state_q <= SN_RUN;
        SN_RUN: begin
          wait_q <= END_WAIT;
          if (stop_q) begin
            state_q <= rec_open_q ? SN_PAD : SN_END_WAIT;
          end else if (all_in) begin
            state_q <= SN_END_WAIT;
          end
        end
        SN_PAD: begin
          wait_q <= END_WAIT;
          if (rec_left_q == RL_W'(1)) begin
            state_q <= SN_END_WAIT;
          end
        end
        SN_END_WAIT: begin
          wait_q <= wait_q - 2'd1;
          if (wait_q == '0) begin
            state_q <= SN_END;
          end
        end
        SN_END:      state_q <= SN_DRAIN;
        SN_DRAIN: begin
          if (cmd_idle) begin
            state_q <= SN_DONE;
          end
        end
        SN_DONE:     state_q <= SN_DONE;
        default:     state_q <= SN_IDLE;
      endcase
    end
  end

  // Settings copied at c0, capture number, flags.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q        <= SNAP_MODE_NOW;
      band_q        <= '0;
      blocks_q      <= '0;
      stime_q       <= '0;
      snap_id_q     <= '0;
      overrun_q     <= 1'b0;
      aborted_q     <= 1'b0;
      stop_q        <= 1'b0;
      end_code_q    <= SNAP_END_COMPLETE;
      run_started_q <= 1'b0;
    end else if (start_ok) begin
      mode_q        <= cfg.mode;
      band_q        <= cfg.band;
      blocks_q      <= cfg.blocks;
      stime_q       <= cfg.stime;
      snap_id_q     <= snap_id_q + SNAP_ID_W'(1);
      overrun_q     <= 1'b0;
      aborted_q     <= 1'b0;
      stop_q        <= 1'b0;
      end_code_q    <= SNAP_END_COMPLETE;
      run_started_q <= 1'b0;
    end else begin
      if (abort_ok) begin
        aborted_q <= 1'b1;
      end
      // An abort after the header, or an overrun word, stops the reading; the first cause
      // gives the end code.
      if (word_in && word_ovr && (state_q == SN_RUN) && !stop_q) begin
        overrun_q  <= 1'b1;
        stop_q     <= 1'b1;
        end_code_q <= SNAP_END_OVERRUN;
      end else if (abort_ok && !stop_q && (state_q inside {SN_HDR0, SN_HDR1, SN_RUN})) begin
        stop_q     <= 1'b1;
        end_code_q <= SNAP_END_ABORTED;
      end
      if (cmd_fire) begin
        run_started_q <= 1'b1;
      end
    end
  end

  // Mapping results, trigger time and DECIM for the header (datapath).
  always_ff @(posedge clk_i) begin
    if (tm_start) begin
      trig_q  <= tm_map ? tm_time : '0;
      decim_q <= tm_seg.decim;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q      <= '0;
      ttag_q       <= '0;
      ttag_valid_q <= 1'b0;
    end else if (start_ok) begin
      ttag_valid_q <= 1'b0;
    end else if (tm_done && (state_q == SN_MAP)) begin
      start_q      <= tm_sidx_res;
      ttag_q       <= tm_ttag;
      ttag_valid_q <= tm_ttag_valid;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read commands: command k reads the 30 words (or the rest) of data record k, offered once
  // the writer is past its last sample (acg_sbuf_snap_cmd)
  // ------------------------------------------------------------------------------------------
  acg_sbuf_snap_cmd #(
      .cmd_t(cmd_t)
  ) u_cmd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (state_q == SN_HDR0),
      .run_i       (state_q == SN_RUN),
      .stop_i      (stop_q),
      .start_i     (start_q),
      .blocks_i    (blocks_q),
      .band_i      (band_q),
      .wr_sidx_i   (wstat_i[band_q].wr_sidx),
      .cmd_valid_o (cmd_valid_o),
      .cmd_ready_i (cmd_ready_i),
      .cmd_o       (cmd_o),
      .data_valid_i(data_valid_i),
      .data_last_i (data_i.last),
      .cmd_fire_o  (cmd_fire),
      .idle_o      (cmd_idle)
  );

  // ------------------------------------------------------------------------------------------
  // Words into data records. A record's header beat goes out with its first word, each data
  // beat with its second word; after a stop the open record is padded at one beat a cycle.
  // ------------------------------------------------------------------------------------------
  assign data_ready_o = 1'b1;
  assign word_in = data_valid_i;
  assign word_ovr = data_i.overrun;
  assign word_keep = word_in && !word_ovr && (state_q == SN_RUN) && !stop_q;
  assign rec_n = (beats_left_q >= SNAP_BLOCKS_W'(REC_BEATS)) ? REC_BEATS : beats_left_q[RL_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_q        <= 1'b0;
      rec_open_q   <= 1'b0;
      rec_left_q   <= '0;
      beats_left_q <= '0;
      seq_q        <= '0;
      rec_sidx_q   <= '0;
      samples_q    <= '0;
    end else if (start_ok) begin
      par_q        <= 1'b0;
      rec_open_q   <= 1'b0;
      rec_left_q   <= '0;
      beats_left_q <= cfg.blocks;
      seq_q        <= '0;
      samples_q    <= '0;
    end else begin
      if (state_q == SN_HDR0) begin
        rec_sidx_q <= start_q;
      end
      if (word_keep) begin
        samples_q <= samples_q + 32'd8;
        if (!par_q && !rec_open_q) begin
          rec_open_q   <= 1'b1;
          rec_left_q   <= rec_n;
          beats_left_q <= beats_left_q - SNAP_BLOCKS_W'(rec_n);
        end
      end
      if (word_keep || (state_q == SN_PAD)) begin
        par_q <= word_keep ? !par_q : 1'b0;
        if (par_q || (state_q == SN_PAD)) begin
          rec_left_q <= rec_left_q - RL_W'(1);
          if (rec_left_q == RL_W'(1)) begin
            rec_open_q <= 1'b0;
            seq_q      <= seq_q + 32'd1;
            rec_sidx_q <= rec_sidx_q + REC_SAMPLES;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_keep && !par_q) begin
      lo_q <= data_i.smp;
    end
  end

  // Records dropped at staging: pulses for this capture's records arrive from the header's
  // second beat to the end record's cycle (one cycle after each record's first beat).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q <= '0;
    end else if (start_ok) begin
      drops_q <= '0;
    end else if (rec_drop_i && (state_q inside {SN_HDR1, SN_RUN, SN_PAD, SN_END_WAIT, SN_END}))
    begin
      drops_q <= drops_q + 32'd1;
    end
  end

  // Record beats
  always_comb begin
    rec_d = '0;
    unique case (state_q)
      SN_HDR0: begin
        rec_d.valid         = 1'b1;
        rec_d.data[7:0]     = SNAP_TYPE_HDR;
        rec_d.data[11:8]    = 4'd1;
        rec_d.data[13:12]   = mode_q;
        rec_d.data[15:14]   = band_q;
        rec_d.data[23:16]   = snap_id_q;
        rec_d.data[24]      = ttag_valid_q;
        rec_d.data[55:32]   = blocks_q;
        rec_d.data[111:64]  = start_q;
        rec_d.data[127:112] = decim_q;
      end
      SN_HDR1: begin
        rec_d.valid        = 1'b1;
        rec_d.last         = 1'b1;
        rec_d.data[63:0]   = ttag_q;
        rec_d.data[127:64] = trig_q;
      end
      SN_RUN: begin
        if (word_keep && !par_q && !rec_open_q) begin
          rec_d.valid        = 1'b1;
          rec_d.data[7:0]    = SNAP_TYPE_DATA;
          rec_d.data[11:8]   = rec_n;
          rec_d.data[23:16]  = snap_id_q;
          rec_d.data[63:32]  = seq_q;
          rec_d.data[111:64] = rec_sidx_q;
        end else if (word_keep && par_q) begin
          rec_d.valid = 1'b1;
          rec_d.last  = (rec_left_q == RL_W'(1));
          rec_d.data  = {data_i.smp, lo_q};
        end
      end
      SN_PAD: begin
        rec_d.valid = 1'b1;
        rec_d.last  = (rec_left_q == RL_W'(1));
        rec_d.data  = par_q ? {SWORD_W'(0), lo_q} : '0;
      end
      SN_END: begin
        rec_d.valid        = 1'b1;
        rec_d.last         = 1'b1;
        rec_d.data[7:0]    = SNAP_TYPE_END;
        rec_d.data[13:12]  = end_code_q;
        rec_d.data[23:16]  = snap_id_q;
        rec_d.data[63:32]  = samples_q;
        rec_d.data[95:64]  = drops_q;
        rec_d.data[127:96] = seq_q;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
    end else begin
      rec_q <= rec_d;
    end
  end

  assign rec_o = rec_q;

  // ------------------------------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------------------------------
  always_comb begin
    stat = '0;
    unique case (state_q)
      SN_IDLE: stat.state = SNAP_ST_IDLE;
      SN_WAIT_CAP, SN_MAP, SN_HDR0, SN_HDR1: stat.state = SNAP_ST_ARMED;
      SN_RUN: stat.state = run_started_q ? SNAP_ST_RUNNING : SNAP_ST_ARMED;
      SN_DONE: stat.state = SNAP_ST_DONE;
      default: stat.state = SNAP_ST_RUNNING;
    endcase
    stat.overrun    = overrun_q;
    stat.aborted    = aborted_q;
    stat.dropped    = (drops_q != '0);
    stat.ttag_valid = ttag_valid_q;
    stat.snap_id    = snap_id_q;
    stat.start      = start_q;
    stat.ttag       = ttag_q;
    stat.samples    = samples_q;
    stat.drops      = drops_q;
  end

  // Assertions
`ifndef SYNTHESIS
  // Records: at most DMA_REC_MAX_BEATS beats, the last one with last = 1.
  logic [4:0] rec_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_beats_q <= '0;
    end else if (rec_q.valid) begin
      rec_beats_q <= rec_q.last ? 5'd0 : rec_beats_q + 5'd1;
    end
  end

  a_rec_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_q.valid && (32'(rec_beats_q) == DMA_REC_MAX_BEATS - 1)) |-> rec_q.last)
  else $error("acg_sbuf_snap: record longer than DMA_REC_MAX_BEATS beats");

  a_no_word_past_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (word_keep && !par_q && !rec_open_q) |-> (beats_left_q != '0))
  else $error("acg_sbuf_snap: a word beyond the capture's length");

  a_pad_only_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == SN_PAD) |-> (rec_open_q && (rec_left_q != '0)))
  else $error("acg_sbuf_snap: padding without an open record");

  a_cap_fifo_room :
  assert property (@(posedge clk_smp_i) disable iff (!rst_smp_ni) cap_valid_i |-> cap_wr_ready)
  else $error("acg_sbuf_snap: time-capture event lost (crossing FIFO full)");
`endif

endmodule
