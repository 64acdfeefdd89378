// acg_sbuf_snap_cmd: read-command sequencer of snapshot capture.
// Function: command k of a capture reads the 30 words (or the rest) of data record k from
//   the capture's start index; it is offered once the band's writer is past its last sample
//   and held until accepted. Commands after the first are continuations (cont = 1), so a
//   segment that starts at a command's first sample ends the capture. A stop ends the
//   sequence (an offered command is still held until accepted). Counts the streams accepted
//   and not yet ended by their last word.
// Latency: load_i in cycle c (the header's first beat): the first command's word count and
//   end index are registered by c + 2 and c + 3; a command is offered one cycle after a
//   cycle with run_i high and the registered write index at or past its end, so at c + 4 at
//   the earliest, and the next one four cycles after the previous one is accepted.
// Handshakes: cmd_valid_o / cmd_ready_i valid/ready (held until accepted); data_valid_i
//   with data_last_i ends one stream. idle_o: no command pending or offered, no stream open.
module acg_sbuf_snap_cmd #(
    parameter type cmd_t = acg_pkg::acg_sbuf_cmd_t
) (
    // Clock and reset (core domain)
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Capture control
    input  logic                                   load_i,
    input  logic                                   run_i,
    input  logic                                   stop_i,
    input  logic [            acg_pkg::SIDX_W-1:0] start_i,
    input  logic [acg_sbuf_pkg::SNAP_BLOCKS_W-1:0] blocks_i,
    input  logic [         acg_pkg::PORT_ID_W-1:0] band_i,
    // Write index of the capture's band (every cycle)
    input  logic [            acg_pkg::SIDX_W-1:0] wr_sidx_i,
    // Snapshot read port: command, and the end of each stream
    output logic                                   cmd_valid_o,
    input  logic                                   cmd_ready_i,
    output cmd_t                                   cmd_o,
    input  logic                                   data_valid_i,
    input  logic                                   data_last_i,
    // Status
    output logic                                   cmd_fire_o,
    output logic                                   idle_o
);

  import acg_pkg::*;
  import acg_sbuf_pkg::*;

  localparam int unsigned WORDS_W = SNAP_BLOCKS_W + 1;  // words of a capture: 2 * BLOCKS
  localparam int unsigned CW_W = 5;  // words of one command, 1 .. 30
  localparam logic [CW_W-1:0] CMD_WORDS = CW_W'(SNAP_CMD_WORDS);
  localparam logic [SIDX_W-1:0] REC_SAMPLES = SIDX_W'(SNAP_REC_SAMPLES);

  // Command sequencer: words of the next command, its end index, wait for the writer, offer.
  typedef enum logic [2:0] {
    CS_NONE  = 3'd0,
    CS_WORDS = 3'd1,
    CS_END   = 3'd2,
    CS_WAIT  = 3'd3,
    CS_OFFER = 3'd4
  } cs_state_e;

  cs_state_e               cs_q;
  logic                    cmd_valid_q;
  logic      [ SIDX_W-1:0] cmd_start_q;
  logic                    cmd_cont_q;
  logic      [   CW_W-1:0] cmd_words_q;
  logic      [ SIDX_W-1:0] cmd_end_q;
  logic      [WORDS_W-1:0] words_left_q;
  logic      [ SIDX_W-1:0] w_q;
  logic                    cmd_fire;
  logic      [        1:0] open_q;
  logic                    stream_end;

  assign cmd_fire = cmd_valid_q && cmd_ready_i;

  // W only grows, so the registered copy of W is a safe bound for the offer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cs_q        <= CS_NONE;
      cmd_valid_q <= 1'b0;
    end else begin
      unique case (cs_q)
        CS_NONE: begin
          if (load_i) begin
            cs_q <= CS_WORDS;
          end
        end
        CS_WORDS: cs_q <= stop_i ? CS_NONE : CS_END;
        CS_END:   cs_q <= stop_i ? CS_NONE : CS_WAIT;
        CS_WAIT: begin
          if (stop_i) begin
            cs_q <= CS_NONE;
          end else if (run_i && (w_q >= cmd_end_q)) begin
            cs_q        <= CS_OFFER;
            cmd_valid_q <= 1'b1;
          end
        end
        CS_OFFER: begin
          if (cmd_ready_i) begin
            cmd_valid_q <= 1'b0;
            cs_q        <= (words_left_q == WORDS_W'(cmd_words_q)) ? CS_NONE : CS_WORDS;
          end
        end
        default:  cs_q <= CS_NONE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    w_q <= wr_sidx_i;
    if (load_i) begin
      cmd_start_q  <= start_i;
      cmd_cont_q   <= 1'b0;
      words_left_q <= {blocks_i, 1'b0};
    end else if (cmd_fire) begin
      cmd_start_q  <= cmd_start_q + REC_SAMPLES;
      cmd_cont_q   <= 1'b1;
      words_left_q <= words_left_q - WORDS_W'(cmd_words_q);
    end
    if (cs_q == CS_WORDS) begin
      cmd_words_q <= (words_left_q >= WORDS_W'(CMD_WORDS)) ? CMD_WORDS : words_left_q[CW_W-1:0];
    end
    if (cs_q == CS_END) begin
      cmd_end_q <= cmd_start_q + (SIDX_W'(cmd_words_q) << 3);
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  always_comb begin
    cmd_o       = '0;
    cmd_o.band  = band_i;
    cmd_o.start = cmd_start_q;
    cmd_o.words = SBUF_LEN_W'(cmd_words_q);
    cmd_o.cont  = cmd_cont_q;
  end

  // Open streams: +1 per accepted command, -1 per last word (an overrun word is also last).
  assign stream_end = data_valid_i && data_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 2'(cmd_fire) - 2'(stream_end);
    end
  end

  assign cmd_fire_o = cmd_fire;
  assign idle_o     = (cs_q == CS_NONE) && (open_q == '0);

  // Assertions
`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_valid_o && !cmd_ready_i) |=> (cmd_valid_o && $stable(
      cmd_o
  )))
  else $error("acg_sbuf_snap_cmd: read command withdrawn or changed before acceptance");

  a_cmd_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o |-> ((cmd_words_q != '0) && (cmd_words_q <= CMD_WORDS)))
  else $error("acg_sbuf_snap_cmd: read command of 0 or more than 30 words");

  a_cmd_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o |-> (wr_sidx_i >= cmd_start_q + 48'(8 * 32'(cmd_words_q))))
  else $error("acg_sbuf_snap_cmd: read command offered before its samples were written");

  a_open_streams :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (open_q <= 2'd2) && (data_valid_i -> (open_q != '0)))
  else $error("acg_sbuf_snap_cmd: data without an open stream, or more than two streams open");

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cs_q inside {CS_NONE, CS_WORDS, CS_END,
      CS_WAIT, CS_OFFER})
  else $error("acg_sbuf_snap_cmd: illegal sequencer state");
`endif

endmodule
