// acg_cov_lane: cover points of a correlator lane (test plan, lane chapter), bound into
//   acg_lane by the bind statement below; coverage builds only.
// Function: cp_overrun_word_mid_slot counts an overrun word from the buffer after the
//   active slot has taken words; cp_overrun_slot a slot of kind OVERRUN swapped in;
//   cp_drain_words a word discarded after a slot's boundary; cp_close_credit_stall a swap
//   that waits only for a close credit; cp_wb_stall a context write-back offered and not
//   accepted for WB_STALL_CYCLES cycles in a row; cp_ctx_switch_back_to_back a slot's first
//   word entering stage 1 in the cycle after the previous slot ended there;
//   cp_lane_idle_gate the lane's clock-gate enable (active_o) falling with test mode off.
// Latency: none (observer).
// Handshakes: none.
module acg_cov_lane (
    // Core clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Slot events at stage 1
    input logic ovr_word_mid_i,
    input logic ovr_slot_i,
    input logic drain_word_i,
    input logic credit_stall_i,
    input logic end_now_i,
    input logic swap_word_i,
    // Context write-back handshake
    input logic wb_valid_i,
    input logic wb_ready_i,
    // Clock-gate enable of the lane datapath and test mode
    input logic active_i,
    input logic test_mode_i
);

  localparam int unsigned WB_STALL_CYCLES = 4;

  logic       end_now_q;
  logic       active_q;
  logic [2:0] wb_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_now_q  <= 1'b0;
      active_q   <= 1'b0;
      wb_stall_q <= '0;
    end else begin
      end_now_q <= end_now_i;
      active_q  <= active_i;
      if (!(wb_valid_i && !wb_ready_i)) begin
        wb_stall_q <= '0;
      end else if (wb_stall_q != '1) begin
        wb_stall_q <= wb_stall_q + 3'd1;
      end
    end
  end

  cp_overrun_word_mid_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovr_word_mid_i);

  cp_overrun_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovr_slot_i);

  cp_drain_words :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_word_i);

  cp_close_credit_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) credit_stall_i);

  cp_wb_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_i && !wb_ready_i && (wb_stall_q == 3'(WB_STALL_CYCLES - 1)));

  cp_ctx_switch_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swap_word_i && end_now_q);

  cp_lane_idle_gate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_q && !active_i && !test_mode_i);

endmodule

bind acg_lane acg_cov_lane u_cov_lane (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ovr_word_mid_i(word_ovr && act_q && words_q),
    .ovr_slot_i(swap && nxt_ovr),
    .drain_word_i(drain_q && sb_data_valid_i && sb_data_ready_o),
    .credit_stall_i(!act_q && !drain_q && nxt_full && nxt_loaded &&
                    (nxt_ovr || (cg_nxt_ready && cmd_sent_q)) && (credit_q == '0)),
    .end_now_i(end_now),
    .swap_word_i(swap && !nxt_ovr && sb_data_valid_i),
    .wb_valid_i(wb_valid_o),
    .wb_ready_i(wb_ready_i),
    .active_i(active_o),
    .test_mode_i(test_en_i)
);
