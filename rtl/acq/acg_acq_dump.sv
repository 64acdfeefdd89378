// acg_acq_dump: correlation-map dump of one search pass (DMA ring 2), beside the pass search.
// Function: takes the dump command of a search pass with MAP_DUMP when the search takes it,
//   then reads the pass buffer one word (the B cells of phase j) at a time of one section,
//   section after section, j ascending: four words (one record, acg_acq_map) in cycles 0 .. 3
//   of every 1 + B cycles, the rate at which a record's 1 + B beats leave on ring 2. The
//   search has the read port first: while hold_i is high the dump neither reads nor counts,
//   so a record's words may spread out but records never come closer than 1 + B cycles.
//   The phase of cell (s, j) is win + r N + j, r = s mod 2^group. A dump always completes
//   (abort and overrun of a job do not stop it); its buffer stays busy until its last read.
// Latency: S (N / 4) (1 + B) cycles a dump without hold (main 4,608); the last record's last
//   beat leaves 3 + B cycles after the last read, with done_o.
// Handshakes: cmd_valid_i accepted only while busy_o is low (caller checks); rd_o to
//   acg_acq_pi, read data on rd_word_i one cycle after rd_o; map_o valid only; done_o one
//   cycle, with the command's JOB_ID and PASS on done_job_o and done_pass_o.
module acg_acq_dump #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S      = CFG.acq_sections,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       B      = CFG.acq_bins,
    localparam int unsigned       J_W    = $clog2(N),
    localparam int unsigned       CELL_W = acg_acq_pkg::CELL_W
) (
    // Clock and reset
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Dump command (the search command of a pass with MAP_DUMP)
    input  logic                                                    cmd_valid_i,
    input  acg_acq_pkg::acg_acq_srch_t                              cmd_i,
    output logic                                                    busy_o,
    output logic                                                    pbuf_o,
    output logic                                                    active_o,
    output logic                                                    done_o,
    output logic                       [    7:0]                    done_job_o,
    output logic                       [    7:0]                    done_pass_o,
    // Pass-buffer read port (shared with the search, which has priority)
    input  logic                                                    hold_i,
    output logic                                                    rd_o,
    output logic                                                    rd_pbuf_o,
    output logic                       [J_W-1:0]                    rd_j_o,
    input  logic                       [  S-1:0][B-1:0][CELL_W-1:0] rd_word_i,
    // Correlation-map dump records (DMA ring 2)
    output acg_pkg::acg_rec_beat_t                                  map_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned SEC_W = $clog2(S);
  localparam int unsigned PH_W = ACQ_PH_W;
  localparam int unsigned REC_CYC = 1 + B;  // cycles a record takes on ring 2
  localparam int unsigned PC_W = $clog2(REC_CYC);
  localparam int unsigned TAIL = 3 + B;  // last read to the record's last beat
  localparam int unsigned TAIL_W = $clog2(TAIL + 1);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_dump: invalid configuration");
  end
  if ((S < 2) || (S > MAX_SEC) || !is_pow2(
          S
      ) || !is_pow2(
          N
      ) || (N < 8) || (N > MAX_TAPS) || !is_pow2(
          B
      ) || (B < 4) || (B > MAX_BINS)) begin : g_size_check
    $error("acg_acq_dump: needs 2 .. 16 sections, 8 .. 128 taps and 4 .. 8 bins, powers of two");
  end

  typedef enum logic [1:0] {
    D_IDLE,  // no dump
    D_READ,  // reading the pass buffer
    D_TAIL   // last record leaving
  } dump_e;

  dump_e                      st_q;
  acg_acq_srch_t              cmd_q;  // command, kept for the whole dump
  logic          [ SEC_W-1:0] sec_q;
  logic          [   J_W-1:0] j_q;
  logic          [  PC_W-1:0] pc_q;  // cycle within a record's time
  logic          [TAIL_W-1:0] tail_q;
  logic                       advance;  // the dump may use this cycle
  logic                       rd;
  logic                       rd_last;
  logic                       accept;
  logic                       rd_v_q;  // read data on rd_word_i

  assign accept  = cmd_valid_i && (st_q == D_IDLE);
  assign advance = (st_q == D_READ) && !hold_i;
  assign rd      = advance && (pc_q < PC_W'(4));
  assign rd_last = rd && (j_q == J_W'(N - 1)) && (sec_q == SEC_W'(S - 1));

  // ------------------------------------------------------------------------------------------
  // Sequencing
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q   <= D_IDLE;
      tail_q <= '0;
    end else begin
      unique case (st_q)
        D_IDLE: begin
          if (accept) begin
            st_q <= D_READ;
          end
        end
        D_READ: begin
          if (rd_last) begin
            st_q   <= D_TAIL;
            tail_q <= TAIL_W'(TAIL);
          end
        end
        D_TAIL: begin
          tail_q <= tail_q - 1'b1;
          if (tail_q == TAIL_W'(1)) begin
            st_q <= D_IDLE;
          end
        end
        default: st_q <= D_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (accept) begin
      cmd_q <= cmd_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q <= '0;
      j_q   <= '0;
      pc_q  <= '0;
    end else if (accept) begin
      sec_q <= '0;
      j_q   <= '0;
      pc_q  <= '0;
    end else if (advance) begin
      pc_q <= (pc_q == PC_W'(REC_CYC - 1)) ? '0 : (pc_q + 1'b1);
      if (rd) begin
        j_q <= j_q + 1'b1;
        if (j_q == J_W'(N - 1)) begin
          sec_q <= sec_q + 1'b1;
        end
      end
    end
  end

  // The search fields other than these are not used by the dump.
  logic unused_cmd;
  assign unused_cmd  = ^{cmd_q.phase_count, cmd_q.verify, cmd_q.first, cmd_q.map_dump,
                        cmd_q.dpass, cmd_q.zc, cmd_q.zb, cmd_q.floor};

  assign busy_o = (st_q != D_IDLE);
  assign pbuf_o = cmd_q.pbuf;
  assign active_o = (st_q == D_READ) || rd_v_q;
  assign done_o = (st_q == D_TAIL) && (tail_q == TAIL_W'(1));
  assign done_job_o = cmd_q.job_id;
  assign done_pass_o = cmd_q.pass;
  assign rd_o = rd;
  assign rd_pbuf_o = cmd_q.pbuf;
  assign rd_j_o = j_q;

  // ------------------------------------------------------------------------------------------
  // Word stages: the read's section, j and phase (read cycle), then the section's B MAG values
  // from the read data (one cycle later), then acg_acq_map.
  // ------------------------------------------------------------------------------------------
  logic [    SEC_W-1:0]       rd_sec_q;
  logic [      J_W-1:0]       rd_j_q;
  logic [     PH_W-1:0]       rd_ph_q;
  logic                       w_v_q;
  logic [    SEC_W-1:0]       w_sec_q;
  logic [      J_W-1:0]       w_j_q;
  logic [     PH_W-1:0]       w_ph_q;
  logic [        B-1:0][31:0] w_mag_q;
  logic [    SEC_W-1:0]       rank;
  logic [SEC_W+J_W-1:0]       rank_j;

  // r = s mod 2^group; r N + j is the concatenation {r, j}.
  assign rank   = sec_q & SEC_W'((32'd1 << cmd_q.group) - 32'd1);
  assign rank_j = {rank, j_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_v_q <= 1'b0;
      w_v_q  <= 1'b0;
    end else begin
      rd_v_q <= rd;
      w_v_q  <= rd_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd) begin
      rd_sec_q <= sec_q;
      rd_j_q   <= j_q;
      rd_ph_q  <= cmd_q.win + PH_W'(rank_j);
    end
    if (rd_v_q) begin
      w_sec_q <= rd_sec_q;
      w_j_q   <= rd_j_q;
      w_ph_q  <= rd_ph_q;
      for (int b = 0; b < B; b++) begin
        w_mag_q[b] <= rd_word_i[rd_sec_q][b][CELL_W-1-:NC_W];
      end
    end
  end

  acg_acq_map #(
      .CFG(CFG)
  ) u_map (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .word_v_i  (w_v_q),
      .word_sec_i(4'(w_sec_q)),
      .word_j_i  (w_j_q),
      .word_mag_i(w_mag_q),
      .word_ph_i (w_ph_q),
      .job_id_i  (cmd_q.job_id),
      .pass_i    (cmd_q.pass),
      .map_o     (map_o)
  );

  // Assertions
`ifndef SYNTHESIS
  a_cmd_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> !busy_o)
  else $error("acg_acq_dump: dump command while a dump runs");

  a_cmd_search_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i |-> (cmd_i.map_dump && !cmd_i.verify))
  else $error("acg_acq_dump: dump command of a pass without MAP_DUMP or of the verification");

  a_no_read_on_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !rd_o)
  else $error("acg_acq_dump: read while the search holds the read port");

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o)
  else $error("acg_acq_dump: done longer than one cycle");

  a_map_quiet_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> !map_o.valid)
  else $error("acg_acq_dump: map beat after the dump ended");
`endif

endmodule
