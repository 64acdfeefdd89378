// acg_code_memrd: memory-code chip reader of one context.
// Function: a chip FIFO of 128 chips fed with 64-chip words of memory-code slot slot_i.
//   start_i empties the FIFO and restarts the reader at chip start_chip_i. The reader
//   requests the next word while at most 64 chips are buffered, counting the word in flight;
//   the words follow the code with wrap at CODE_LEN: a word contributes the chips from the
//   reader position to its end or to CODE_LEN - 1, whichever comes first, then chip 0
//   follows. pop_i consumes pop_cnt_i (0 .. STEPS, at most 8) chips; chips_o[u] is the u-th
//   oldest chip.
// Latency: a word granted in cycle t arrives in t + 1 and its chips are at chips_o from
//   t + 2. For words of 64 chips a request is raised at 57 .. 64 chips, so 8 chips a cycle
//   never empty the FIFO while the grant comes within 5 cycles.
// Handshakes: mem_req_o is held until mem_gnt_i (it drops only for start_i or en_i low);
//   mem_rvalid_i comes in the cycle after the grant. A word arriving at start_i is dropped.
module acg_code_memrd
  import acg_codegen_pkg::*;
#(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    parameter int unsigned STEPS = MAX_STEP,  // most chips popped in one cycle
    localparam int unsigned WORDS = CFG.code_slots * CFG.code_chips / MEM_WORD_W,
    localparam int unsigned ADDR_W = $clog2(WORDS),
    localparam int unsigned CIW = acg_pkg::CODE_IDX_W
) (
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Code: slot and length, stable while the reader is in use
    input  logic [MEM_SLOT_W-1:0] slot_i,
    input  logic [       CIW-1:0] code_len_i,
    // Control
    input  logic                  en_i,
    input  logic                  start_i,
    input  logic [       CIW-1:0] start_chip_i,
    // Chip output
    input  logic                  pop_i,
    input  logic [    STEP_W-1:0] pop_cnt_i,
    output logic [     STEPS-1:0] chips_o,
    output logic [CHIP_CNT_W-1:0] count_o,
    // Memory-code RAM client
    output logic                  mem_req_o,
    output logic [    ADDR_W-1:0] mem_addr_o,
    input  logic                  mem_gnt_i,
    input  logic                  mem_rvalid_i,
    input  logic [MEM_WORD_W-1:0] mem_rdata_i
);

  localparam int unsigned WPS = CFG.code_chips / MEM_WORD_W;  // RAM words per slot
  localparam int unsigned WORD_IDX_W = $clog2(WPS);
  localparam int unsigned SLOT_W = ADDR_W - WORD_IDX_W;
  localparam int unsigned NCH_W = MEM_WORD_SH + 1;  // 1 .. 64 chips of a word
  localparam int unsigned POP_W = $clog2(STEPS + 1);  // 0 .. STEPS chips a pop

  if (!acg_pkg::cfg_ok(
          CFG
      ) || (CFG.code_chips < 2 * MEM_WORD_W) || (CFG.code_slots < 2) || (STEPS < 1) ||
          (STEPS > MAX_STEP)) begin : g_cfg_check
    $error("acg_code_memrd: invalid configuration");
  end

  logic [  CHIP_FIFO-1:0] buf_q;
  logic [ CHIP_CNT_W-1:0] cnt_q;
  logic [        CIW-1:0] rd_chip_q;  // next chip to request
  logic                   inflight_q;  // a granted word arrives in this cycle
  logic [MEM_WORD_SH-1:0] first_q;  // first chip of the word in flight, bit position
  logic [ MEM_WORD_W-1:0] vmask_q;  // valid chips of the word in flight, after the shift
  logic [      NCH_W-1:0] nch_q;  // number of valid chips of the word in flight

  logic [            8:0] projected;
  logic [        CIW-1:0] code_last;
  logic                   unused_code_last;
  logic                   last_word;
  logic [      NCH_W-1:0] nchips;
  logic [        CIW-1:0] rd_chip_d;
  logic [     SLOT_W-1:0] slot_eff;
  logic                   push;
  logic [ MEM_WORD_W-1:0] word;
  logic [  CHIP_FIFO-1:0] buf_d;
  logic [ CHIP_CNT_W-1:0] cnt_d;
  logic [ CHIP_CNT_W-1:0] kept;  // chips left after the pop
  logic [      POP_W-1:0] pop_n;  // chips popped, 0 .. STEPS
  logic [  MEM_WORD_SH:0] put_pos;  // position of a new word: kept, at most 64

  // ------------------------------------------------------------------------------------------
  // Request: one word in flight at most
  // ------------------------------------------------------------------------------------------
  assign slot_eff = (32'(slot_i) < CFG.code_slots) ? SLOT_W'(slot_i) : '0;
  // The count includes the word arriving in this cycle, so a new request can follow a short
  // word at once and a granted word never finds more than 64 chips buffered.
  assign projected = 9'(cnt_q) + (inflight_q ? 9'(nch_q) : 9'd0);
  assign mem_req_o = en_i && !start_i && (projected <= 9'(MEM_REFILL));
  assign mem_addr_o = {slot_eff, rd_chip_q[MEM_WORD_SH+:WORD_IDX_W]};

  // The word holding chip CODE_LEN - 1 is the last one of the code.
  assign code_last = code_len_i - 1'b1;
  assign unused_code_last = ^code_last[MEM_WORD_SH-1:0];
  assign last_word = (rd_chip_q[CIW-1:MEM_WORD_SH] == code_last[CIW-1:MEM_WORD_SH]);
  assign nchips     = last_word ? NCH_W'(code_len_i - rd_chip_q) :
      NCH_W'(MEM_WORD_W) - NCH_W'(rd_chip_q[MEM_WORD_SH-1:0]);
  assign rd_chip_d = last_word ? '0 : {rd_chip_q[CIW-1:MEM_WORD_SH] + 1'b1, MEM_WORD_SH'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= mem_req_o && mem_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rd_chip_q <= start_chip_i;
    end else if (mem_req_o && mem_gnt_i) begin
      rd_chip_q <= rd_chip_d;
      first_q   <= rd_chip_q[MEM_WORD_SH-1:0];
      vmask_q   <= ~({MEM_WORD_W{1'b1}} << nchips);
      nch_q     <= nchips;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Chip FIFO: the buffer is kept zero above the count, so a new word is ORed in at the
  // count left after the pop.
  // ------------------------------------------------------------------------------------------
  // A word arriving in the cycle of start_i is dropped with the FIFO contents.
  assign push    = mem_rvalid_i && inflight_q;
  assign word    = (mem_rdata_i >> first_q) & vmask_q;
  assign pop_n   = pop_i ? POP_W'(pop_cnt_i) : '0;
  assign kept    = cnt_q - CHIP_CNT_W'(pop_n);
  // A word is requested at 64 chips or fewer, counting the word in flight, so it is placed
  // at a position of at most 64 (asserted): the shifter takes 7 bits of the count.
  assign put_pos = kept[MEM_WORD_SH:0];

  always_comb begin
    buf_d = buf_q >> pop_n;
    cnt_d = kept;
    if (push) begin
      buf_d = buf_d | (CHIP_FIFO'(word) << put_pos);
      cnt_d = kept + CHIP_CNT_W'(nch_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else if (start_i) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      buf_q <= '0;
    end else if (pop_i || push) begin
      buf_q <= buf_d;
    end
  end

  assign chips_o = buf_q[STEPS-1:0];
  assign count_o = cnt_q;

  // Assertions
`ifndef SYNTHESIS
  // Cover points
  cp_mem_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_o && mem_gnt_i && last_word && (code_len_i[MEM_WORD_SH-1:0] != '0));

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i |-> (CHIP_CNT_W'(pop_cnt_i) <= cnt_q))
  else $error("acg_code_memrd: chip FIFO underflow");

  a_put_pos :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> (kept <= CHIP_CNT_W'(MEM_REFILL)))
  else $error("acg_code_memrd: word placed above 64 chips");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> (9'(kept) + 9'(nch_q) <= 9'(CHIP_FIFO)))
  else $error("acg_code_memrd: chip FIFO written over 128 chips");

  a_pop_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> (pop_cnt_i <= STEP_W'(STEPS)))
  else $error("acg_code_memrd: more than STEPS chips popped");

  a_one_word_per_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_rvalid_i |-> inflight_q)
  else $error("acg_code_memrd: read data without a grant");

  a_word_per_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> mem_rvalid_i)
  else $error("acg_code_memrd: granted read returned no data");

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mem_req_o && !mem_gnt_i) |=> (mem_req_o || start_i || !en_i))
  else $error("acg_code_memrd: request withdrawn before its grant");
`endif

endmodule
