// acg_acq_rd_cmd: read-command sequencer of the acquisition input reader (acg_acq_rd).
// Function: the reader's pass state (idle, first stream length, reading, drain after a pass
//   end) and its read streams: commands of up to 64 words from the pass's first input sample
//   (shorter near the pass end, from an upper bound of the samples still needed, found from
//   the dumps still needed and DS), at most two streams open, the port's words taken while the
//   pipeline moves. Every command of a pass after its first is a continuation (cont = 1), so
//   that a segment start at its first sample ends the read; the first has cont = 0 (a pass may
//   start at a segment base). Every pass end or drop (flush_i) cancels the open streams and
//   the pending command. A pass started while streams are open waits in the drain state for
//   the port. abort_i wins over start_i in the same cycle and over a pass waiting for the
//   drain: the reader then reads no pass.
// Latency: start_i in cycle T: the first command is raised in T + 2 (T + 1 is the length
//   step), or after the drain; take_o in the cycle the port's word is taken.
// Handshakes: read port command valid/ready (the command held until accepted or cancelled);
//   data valid/ready (ready while a stream is open and the pipeline moves, or in the drain).
//   wait_o (level): the pass needs a word and has room for it, a stream is open past the
//   port's first-word latency and no word arrives (the writer has not written it yet).
module acg_acq_rd_cmd #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter  type               cmd_t = acg_pkg::acg_sbuf_cmd_t,
    localparam int unsigned       REM_W = 32,
    localparam int unsigned       WC_W  = 10
) (
    // Clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Pass start and fields (stable from start_i to the end of the pass)
    input  logic                          start_i,
    input  logic [acg_pkg::PORT_ID_W-1:0] band_i,
    input  logic [   acg_pkg::SIDX_W-1:0] sidx_i,
    input  logic [    acg_pkg::NCO_W-1:0] ds_i,
    // Drop the pass
    input  logic                          abort_i,
    // Sample-buffer read port (the word itself goes to the pipeline)
    output logic                          sb_cmd_valid_o,
    input  logic                          sb_cmd_ready_i,
    output cmd_t                          sb_cmd_o,
    output logic                          sb_cmd_cancel_o,
    input  logic                          sb_data_valid_i,
    output logic                          sb_data_ready_o,
    input  logic                          sb_data_last_i,     // last word of its stream
    input  logic                          sb_data_overrun_i,
    // Pipeline (acg_acq_rd_nco, acg_acq_rd_iad)
    output logic                          take_o,             // a word of the pass is taken
    input  logic                          adv_i,              // the pipeline moves
    input  logic                          flush_i,            // the pass ends or is dropped
    input  logic [             REM_W-1:0] rem_i,              // dumps the pass still needs
    input  logic [              WC_W-1:0] wcnt_i,             // words counted by stage 1
    // Events
    output logic                          wait_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_rd_cmd: invalid configuration");
  end

  localparam int unsigned W = SMP_PER_WORD;
  localparam int unsigned STREAM_WORDS = 64;  // longest read command, words
  localparam int unsigned SW_W = $clog2(STREAM_WORDS + 1);
  localparam int unsigned SH_W = 6;  // 1 .. 32
  localparam int unsigned UB_W = 12;  // bound of the samples still needed, saturated
  localparam int unsigned UB_MAX = 2047;  // saturation: more than 64 words in any case
  localparam logic [5:0] K_ONE = 6'd32;  // k for DS a power of two
  localparam int unsigned SB_LAT = 8;  // port's first-word latency after the command, cycles
  localparam int unsigned LAT_W = $clog2(SB_LAT + 1);

  typedef enum logic [1:0] {
    RD_IDLE  = 2'd0,  // no pass, no stream
    RD_PREP  = 2'd3,  // one cycle: the first stream length from the pass's dump count
    RD_RUN   = 2'd1,  // reading the pass
    RD_DRAIN = 2'd2   // after a pass end: its streams cancelled, until the port is free
  } rd_e;

  // ------------------------------------------------------------------------------------------
  // Pass constants of the stream length bound
  // ------------------------------------------------------------------------------------------
  logic [SH_W-1:0] ds_sh_q;  // 32 - floor(log2 DS)
  logic [     5:0] ds_k_q;  // at most 2^sh k / 32 input samples per dump

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ds_sh_q <= SH_W'(32);
      ds_k_q  <= K_ONE;
      for (int b = 0; b < NCO_W; b++) begin
        if (ds_i[b]) begin
          ds_sh_q <= SH_W'(NCO_W - b);
          // DS >= 2^b (1 + m / 8) with m the three bits below the leading one: at most
          // 2^sh 8 / (8 + m) <= 2^sh k / 32 input samples per dump.
          if (b >= 3) begin
            unique case ({
              ds_i[(b>=3)?b-1 : 0], ds_i[(b>=3)?b-2 : 0], ds_i[(b>=3)?b-3 : 0]
            })
              3'd0:    ds_k_q <= 6'd32;
              3'd1:    ds_k_q <= 6'd29;
              3'd2:    ds_k_q <= 6'd26;
              3'd3:    ds_k_q <= 6'd24;
              3'd4:    ds_k_q <= 6'd22;
              3'd5:    ds_k_q <= 6'd20;
              3'd6:    ds_k_q <= 6'd19;
              default: ds_k_q <= 6'd18;
            endcase
          end else begin
            ds_k_q <= K_ONE;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // State, read commands and stream tracking
  // ------------------------------------------------------------------------------------------
  rd_e                  state_q;
  rd_e                  state_d;
  logic                 run_pend_q;  // a pass waits for the open stream's drain
  logic                 cmd_pend_q;
  logic [          1:0] open_q;  // streams accepted by the port and not yet ended (0 .. 2)
  logic                 ovr_seen_q;  // an overrun word was taken; no further command
  logic [   SIDX_W-1:0] next_cmd_q;
  logic [    LAT_W-1:0] lat_q;
  logic                 take;
  logic                 strm_busy;
  logic                 cmd_raise;
  logic [     SW_W-1:0] words_now;  // stream length for the present dump count
  logic [     UB_W-1:0] ub_q;  // samples still needed after word ub_wcnt_q, at most
  logic [     WC_W-1:0] ub_wcnt_q;
  logic [     WC_W-1:0] w_iss_q;  // words of the commands raised in the pass (low bits)
  logic [     SW_W-1:0] cmd_words_q;  // the pending command: length, first sample, band
  logic [   SIDX_W-1:0] cmd_start_q;
  logic [PORT_ID_W-1:0] cmd_band_q;
  logic                 cmd_cont_q;  // and continuation
  logic                 first_q;  // the pass has raised no command yet

  assign strm_busy = cmd_pend_q || (open_q != '0);
  assign sb_data_ready_o = (open_q != '0) && ((state_q == RD_DRAIN) ||
                                           ((state_q == RD_RUN) && adv_i && !ovr_seen_q));
  assign take = sb_data_valid_i && sb_data_ready_o;
  assign take_o = take && (state_q == RD_RUN);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RD_IDLE: begin
        if (start_i && !abort_i) begin
          state_d = strm_busy ? RD_DRAIN : RD_PREP;
        end
      end
      RD_PREP: begin
        state_d = abort_i ? RD_IDLE : RD_RUN;
      end
      RD_RUN: begin
        if (flush_i) begin
          state_d = RD_DRAIN;
        end
      end
      RD_DRAIN: begin
        if (!strm_busy) begin
          state_d = (!abort_i && (run_pend_q || start_i)) ? RD_PREP : RD_IDLE;
        end
      end
      default: state_d = RD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= RD_IDLE;
      run_pend_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (abort_i || (state_d != RD_DRAIN)) begin
        run_pend_q <= 1'b0;
      end else if (start_i) begin
        run_pend_q <= 1'b1;
      end
    end
  end

  // Streams: the next command is offered as soon as the previous one is accepted; the port
  // takes it while the previous stream's words are still delivered (or, on a port that serves
  // one stream at a time, after its last word), so at most two streams are open. A cancel
  // ends them all and refuses the pending command in its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pend_q <= 1'b0;
      open_q     <= '0;
      lat_q      <= '0;
    end else if (sb_cmd_cancel_o) begin
      cmd_pend_q <= 1'b0;
      open_q     <= '0;
      lat_q      <= '0;
    end else begin
      if (sb_cmd_valid_o && sb_cmd_ready_i) begin
        cmd_pend_q <= 1'b0;
      end else if (cmd_raise) begin
        cmd_pend_q <= 1'b1;
      end
      if ((sb_cmd_valid_o && sb_cmd_ready_i) && !(take && sb_data_last_i)) begin
        open_q <= open_q + 1'b1;
      end else if (!(sb_cmd_valid_o && sb_cmd_ready_i) && (take && sb_data_last_i)) begin
        open_q <= open_q - 1'b1;
      end
      if (sb_cmd_valid_o && sb_cmd_ready_i) begin
        lat_q <= LAT_W'(SB_LAT);
      end else if (lat_q != '0) begin
        lat_q <= lat_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_seen_q <= 1'b0;
    end else if (start_i) begin
      ovr_seen_q <= 1'b0;
    end else if (take_o && sb_data_overrun_i) begin
      ovr_seen_q <= 1'b1;
    end
  end

  // None while the words already requested cover what the pass can still need. A full
  // stream is offered during the previous one; a shorter (last) one only with the previous
  // stream's last word, when the bound is tightest.
  assign cmd_raise = (state_q == RD_RUN) && !ovr_seen_q && !flush_i && !cmd_pend_q &&
      (words_now != '0) && ((open_q == '0) || ((open_q == 2'd1) &&
      ((words_now == SW_W'(STREAM_WORDS)) || (take && sb_data_last_i))));

  // Stream length: 64 words, fewer near the pass end, so that as little as possible of the
  // last stream lies beyond the pass's last dump (its drain waits for the writer). The r-th
  // dump from any residue comes within ceil(r 2^32 / DS) input samples, and 2^32 / DS <=
  // 2^sh k / 32. ub_q bounds the samples still needed after the words counted by stage 1
  // (taken at the same time as rem_i); the words taken since (at most a few, in stages 0 and
  // 1 or at the port) are subtracted. The bound is exact for DS a power of two and at most
  // 6 % long otherwise; a short one would cost a command, never data.
  always_ff @(posedge clk_i) begin
    logic [NCO_W+15:0] full;
    full = ((((NCO_W + 16)'(rem_i[9:0]) * (NCO_W + 16)'(ds_k_q)) << ds_sh_q) +
            (NCO_W + 16)'(31)) >> 5;
    if ((rem_i >= REM_W'(1024)) || (full >= (NCO_W + 16)'(UB_MAX))) begin
      ub_q <= UB_W'(UB_MAX);
    end else begin
      ub_q <= UB_W'(full);
    end
    ub_wcnt_q <= wcnt_i;
  end

  always_comb begin
    logic [UB_W-1:0] need_w;  // words needed after the counted ones
    logic [WC_W-1:0] ahead;  // words taken or requested beyond the counted ones
    need_w = (ub_q + UB_W'(W - 1)) >> 3;
    ahead  = w_iss_q - ub_wcnt_q;
    if (need_w <= UB_W'(ahead)) begin
      words_now = '0;
    end else if (need_w - UB_W'(ahead) >= UB_W'(STREAM_WORDS)) begin
      words_now = SW_W'(STREAM_WORDS);
    end else begin
      words_now = SW_W'(need_w - UB_W'(ahead));
    end
  end

  // The command is formed when it is raised and held in its own registers: a pass may end
  // or be dropped and the next one start while it waits for the port. A command after the
  // pass's first starts where the previous one ended, so it is a continuation: the port then
  // also ends the read at a segment that starts at its first sample, which no command's own
  // stream covers otherwise.
  always_ff @(posedge clk_i) begin
    if (cmd_raise) begin
      cmd_words_q <= words_now;
      cmd_start_q <= next_cmd_q;
      cmd_band_q  <= band_i;
      cmd_cont_q  <= !first_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (start_i) begin
      first_q <= 1'b1;
    end else if (cmd_raise) begin
      first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_iss_q <= '0;
    end else if (start_i) begin
      w_iss_q <= '0;
    end else if (cmd_raise) begin
      w_iss_q <= w_iss_q + WC_W'(words_now);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      next_cmd_q <= sidx_i;
    end else if (cmd_raise) begin
      next_cmd_q <= next_cmd_q + (SIDX_W'(words_now) << 3);
    end
  end

  always_comb begin
    sb_cmd_o       = '0;
    sb_cmd_o.cont  = cmd_cont_q;
    sb_cmd_o.band  = cmd_band_q;
    sb_cmd_o.start = cmd_start_q;
    sb_cmd_o.words = SBUF_LEN_W'(cmd_words_q);
  end
  assign sb_cmd_valid_o = cmd_pend_q;

  assign wait_o = (open_q != '0) && (lat_q == '0) && !sb_data_valid_i &&
      (((state_q == RD_RUN) && adv_i && !ovr_seen_q) || ((state_q == RD_DRAIN) && run_pend_q));

  // Every end of a pass cancels the port's streams: the words after the pass's last needed
  // word are never used, and a stream waiting for samples not yet written would otherwise
  // hold the port until the writer reaches them.
  assign sb_cmd_cancel_o = flush_i;

  // Assertions
`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sb_cmd_valid_o && !sb_cmd_ready_i && !sb_cmd_cancel_o) |=> (sb_cmd_valid_o && $stable(
      sb_cmd_o
  )))
  else $error("acg_acq_rd_cmd: read command withdrawn or changed before it was accepted");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> (state_q inside {RD_IDLE, RD_DRAIN}))
  else $error("acg_acq_rd_cmd: pass started while a pass is read");

  // An abort drops the pass, also one started in the same cycle or waiting for the drain.
  a_abort_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i |=> (!(state_q inside {RD_PREP, RD_RUN}) && !run_pend_q))
  else $error("acg_acq_rd_cmd: pass read after an abort");

  // Only the command at the pass's first sample is not a continuation (a pending command
  // always belongs to the pass: every pass end or drop cancels it).
  a_cont_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sb_cmd_valid_o |-> (sb_cmd_o.cont == (sb_cmd_o.start != sidx_i)))
  else $error("acg_acq_rd_cmd: continuation bit wrong for the command's place in the pass");

  a_two_streams :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= 2'd2)
  else $error("acg_acq_rd_cmd: more than two read streams open");

  a_no_data_without_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> (open_q != '0))
  else $error("acg_acq_rd_cmd: word taken without an open stream");
`endif

endmodule
