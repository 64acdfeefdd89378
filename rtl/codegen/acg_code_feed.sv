// acg_code_feed: acquisition code feeder of one code group.
// Function: one replica sample a cycle for a group-correlator code chain: chip p[i] of the
//   job's primary code (dual LFSR or memory-code slot) for SPC = 1 .. 4 consecutive
//   samples, code index i increasing with wrap at CODE_LEN, XOR the BOC(1,1) sub-chip sign
//   (second half of the chip) for SPC = 2 or 4 with BOC_EN. init_valid_i registers the
//   job's code and the first sample (code index, sample in chip); the LFSR is prepared and
//   fast-forwarded from code index 0 at 8 chips a cycle, a memory code starts its reader at
//   the start index.
// Latency: init in cycle T; ready_o from T + 3 + ceil(start_idx / 8) (LFSR) or when the
//   reader holds more than 64 chips (memory code). chip_o is the present sample,
//   combinational from registers; adv_i moves to the next sample at the clock edge.
// Handshakes: init_valid_i at any time restarts the feeder (ready_o falls); adv_i only with
//   ready_o. The memory-code client holds a request until granted.
module acg_code_feed
  import acg_codegen_pkg::*;
#(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    parameter  type               init_t = acg_codegen_pkg::acg_feed_init_t,
    localparam int unsigned       ADDR_W = $clog2(CFG.code_slots * CFG.code_chips / MEM_WORD_W),
    localparam int unsigned       CIW    = acg_pkg::CODE_IDX_W
) (
    // Clock and reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Job code and first sample
    input  logic                   init_valid_i,
    input  init_t                  init_i,
    output logic                   ready_o,
    // Replica samples
    input  logic                   adv_i,
    output logic                   chip_o,
    // Memory-code RAM client
    output logic                   mem_req_o,
    output logic  [    ADDR_W-1:0] mem_addr_o,
    input  logic                   mem_gnt_i,
    input  logic                   mem_rvalid_i,
    input  logic  [MEM_WORD_W-1:0] mem_rdata_i
);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_code_feed: invalid configuration");
  end

  typedef enum logic [2:0] {
    FD_IDLE  = 3'd0,  // no job
    FD_PREP0 = 3'd1,  // LFSR tap rows
    FD_PREP1 = 3'd2,  // LFSR restart at code index 0, reader start
    FD_FFWD  = 3'd3,  // LFSR fast-forward to the start index
    FD_MFILL = 3'd4,  // reader prefill
    FD_RUN   = 3'd5   // samples
  } feed_e;

  typedef logic [STEP_W-1:0] step_t;

  init_t                              job_q;
  feed_e                              state_q;
  feed_e                              state_d;
  logic  [       CIW-1:0]             ffwd_q;  // chips still to skip
  logic  [     SUB_W-1:0]             sub_q;  // sample in chip
  logic                               chip_end;  // the present sample is the chip's last one
  logic                               half;  // second half of the chip
  logic                               lfsr_adv;
  step_t                              lfsr_steps;
  step_t                              ffwd_steps;
  logic  [  MAX_STEP-1:0]             lfsr_chips;
  logic  [  MAX_STEP-1:0]             mem_chips;
  logic  [CHIP_CNT_W-1:0]             mem_count;
  logic                               lfsr_ready;
  logic                               mem_en;
  logic                               unused_chips;
  logic  [           1:0][LFSR_W-1:0] unused_state;
  logic  [           1:0][LFSR_W-1:0] unused_cnt;

  // ------------------------------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FD_IDLE:  state_d = FD_IDLE;
      FD_PREP0: state_d = FD_PREP1;
      FD_PREP1: begin
        if (job_q.code_src) begin
          state_d = FD_MFILL;
        end else begin
          state_d = (job_q.start_idx != '0) ? FD_FFWD : FD_RUN;
        end
      end
      FD_FFWD: begin
        if (ffwd_q <= CIW'(MAX_STEP)) begin
          state_d = FD_RUN;
        end
      end
      FD_MFILL: begin
        if (mem_count > CHIP_CNT_W'(MEM_REFILL)) begin
          state_d = FD_RUN;
        end
      end
      FD_RUN:   state_d = FD_RUN;
      default:  state_d = FD_IDLE;
    endcase
    if (init_valid_i) begin
      state_d = FD_PREP0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FD_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_valid_i) begin
      job_q <= init_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Position: fast-forward count, sample in chip
  // ------------------------------------------------------------------------------------------
  assign ffwd_steps = (ffwd_q >= CIW'(MAX_STEP)) ? step_t'(MAX_STEP) : step_t'(ffwd_q);
  assign chip_end = (3'(sub_q) + 3'd1 >= job_q.spc);
  // SPC = 2: sample 1 is the second half; SPC = 4: samples 2 and 3.
  assign half       = job_q.boc_en && (((job_q.spc == 3'd2) && sub_q[0]) ||
      ((job_q.spc == 3'd4) && sub_q[1]));

  always_ff @(posedge clk_i) begin
    if (state_q == FD_PREP0) begin
      ffwd_q <= job_q.start_idx;
      sub_q  <= job_q.start_sub;
    end else if (state_q == FD_FFWD) begin
      ffwd_q <= ffwd_q - CIW'(ffwd_steps);
    end else if (adv_i) begin
      sub_q <= chip_end ? '0 : sub_q + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Chip sources
  // ------------------------------------------------------------------------------------------
  assign lfsr_adv   = !job_q.code_src && ((state_q == FD_FFWD) || (adv_i && chip_end));
  assign lfsr_steps = (state_q == FD_FFWD) ? ffwd_steps : step_t'(1);
  assign mem_en     = job_q.code_src && (state_q inside {FD_MFILL, FD_RUN});

  acg_code_lfsr u_lfsr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (job_q.lfsr),
      .code_len_i (job_q.code_len),
      .prep_i     (state_q == FD_PREP0),
      .prep_done_o(lfsr_ready),
      .ld_ctx_i   (1'b0),
      .ld_state_i ('0),
      .ld_cnt_i   ('0),
      .ld_pos_i   (state_q == FD_PREP1),
      .ld_init_i  (1'b1),
      .ld_head_i  ('0),
      .adv_i      (lfsr_adv),
      .steps_i    (lfsr_steps),
      .chips_o    (lfsr_chips),
      .state_o    (unused_state),
      .cnt_o      (unused_cnt)
  );

  acg_code_memrd #(
      .CFG(CFG)
  ) u_memrd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (job_q.mem_slot),
      .code_len_i  (job_q.code_len),
      .en_i        (mem_en),
      .start_i     (job_q.code_src && (state_q == FD_PREP1)),
      .start_chip_i(job_q.start_idx),
      .pop_i       (job_q.code_src && adv_i && chip_end),
      .pop_cnt_i   (step_t'(1)),
      .chips_o     (mem_chips),
      .count_o     (mem_count),
      .mem_req_o   (mem_req_o),
      .mem_addr_o  (mem_addr_o),
      .mem_gnt_i   (mem_gnt_i),
      .mem_rvalid_i(mem_rvalid_i),
      .mem_rdata_i (mem_rdata_i)
  );

  assign unused_chips = ^{lfsr_chips[MAX_STEP-1:1], mem_chips[MAX_STEP-1:1], unused_state,
                          unused_cnt};

  assign ready_o = (state_q == FD_RUN);
  assign chip_o = (job_q.code_src ? mem_chips[0] : lfsr_chips[0]) ^ half;

  // Assertions
`ifndef SYNTHESIS
  a_adv_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv_i |-> ready_o)
  else $error("acg_code_feed: sample taken before the feeder is ready");

  a_spc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_o |-> ((job_q.spc >= 3'd1) && (job_q.spc <= 3'd4) && (3'(sub_q) < job_q.spc)))
  else $error("acg_code_feed: samples per chip outside 1 .. 4");

  a_lfsr_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lfsr_adv |-> lfsr_ready)
  else $error("acg_code_feed: LFSR advanced before its tap rows");

  a_mem_chip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ready_o && job_q.code_src) |-> (mem_count != '0))
  else $error("acg_code_feed: memory reader empty");
`endif

endmodule
