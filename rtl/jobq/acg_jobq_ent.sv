// acg_jobq_ent: entry table of the acquisition job queue.
// Function: per descriptor entry the state (EMPTY, PENDING, RUNNING, DONE), the priority PRIO,
//   the sequence number and the last record STATUS, all in flops. The sequence number is
//   kept as the entry's age rank among the pending entries (0 the oldest): a submitted entry
//   gets the number of entries already pending; an entry leaving PENDING (start or cancel)
//   lowers the rank of every younger pending entry by one. Ranks stay unique and never wrap.
//   At most one of submit, cancel and start acts in a cycle (the run sequencer starts only in
//   a cycle without a host change); done returns the running entry to DONE.
//   fresh_o tells that the selection tree's result reflects the current table: no change of
//   a pending entry for the tree's latency.
// Latency: a change acts at the end of its cycle; fresh_o rises SEL_LAT + 1 cycles after the
//   last change.
// Handshakes: none (single-cycle commands, checked by assertions).
module acg_jobq_ent #(
    parameter  int unsigned D       = 16,
    parameter  int unsigned SEL_LAT = 2,
    localparam int unsigned IW      = $clog2(D),
    localparam int unsigned PW      = acg_jobq_pkg::PRIO_W
) (
    // Clock and reset
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Host commands (register block)
    input  logic                                         submit_i,
    input  logic                        [IW-1:0]         submit_idx_i,
    input  logic                        [PW-1:0]         submit_prio_i,
    input  logic                                         cancel_i,
    input  logic                        [IW-1:0]         cancel_idx_i,
    // Run sequencer
    input  logic                                         start_i,
    input  logic                        [IW-1:0]         start_idx_i,
    input  logic                                         done_i,
    input  logic                        [IW-1:0]         done_idx_i,
    input  logic                        [   3:0]         done_status_i,
    // Table
    output acg_jobq_pkg::acg_jobq_ent_e [ D-1:0]         state_o,
    output logic                        [ D-1:0][PW-1:0] prio_o,
    output logic                        [ D-1:0][IW-1:0] rank_o,
    output logic                        [ D-1:0][   3:0] last_status_o,
    output logic                        [ D-1:0]         pend_o,
    output logic                        [  IW:0]         npend_o,
    output logic                                         full_o,
    // A host command arrives in this cycle; the tree's result is current
    output logic                                         change_o,
    output logic                                         fresh_o
);

  import acg_jobq_pkg::*;

  localparam int unsigned CW = $clog2(SEL_LAT + 1) + 1;

  if ((D < 2) || ((D & (D - 1)) != 0)) begin : g_param_check
    $error("acg_jobq_ent: D must be a power of two of at least 2");
  end

  acg_jobq_ent_e [ D-1:0]         state_q;
  logic          [ D-1:0][PW-1:0] prio_q;
  logic          [ D-1:0][IW-1:0] rank_q;
  logic          [ D-1:0][   3:0] last_q;
  logic          [  IW:0]         npend_q;
  logic          [CW-1:0]         stale_q;
  logic                           cancel_act;
  logic                           change;
  logic                           leave;
  logic          [IW-1:0]         leave_idx;
  logic          [IW-1:0]         leave_rank;

  // A cancel acts only on a pending entry; anything else is ignored.
  assign cancel_act = cancel_i && (state_q[cancel_idx_i] == ENT_PENDING);
  assign leave      = cancel_act || start_i;
  assign leave_idx  = start_i ? start_idx_i : cancel_idx_i;
  assign leave_rank = rank_q[leave_idx];
  assign change     = submit_i || leave;
  // A host command in this cycle blocks a start (the start must not see it half done).
  assign change_o   = submit_i || cancel_i;

  // Entry states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {D{ENT_EMPTY}};
    end else begin
      for (int unsigned i = 0; i < D; i++) begin
        if (submit_i && (submit_idx_i == IW'(i))) begin
          state_q[i] <= ENT_PENDING;
        end else if (start_i && (start_idx_i == IW'(i))) begin
          state_q[i] <= ENT_RUNNING;
        end else if (cancel_act && (cancel_idx_i == IW'(i))) begin
          state_q[i] <= ENT_EMPTY;
        end else if (done_i && (done_idx_i == IW'(i))) begin
          state_q[i] <= ENT_DONE;
        end
      end
    end
  end

  // Priority, captured at submission (the descriptor is locked while pending or running)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
    end else if (submit_i) begin
      prio_q[submit_idx_i] <= submit_prio_i;
    end
  end

  // Age ranks. Only one entry enters or leaves PENDING in a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
    end else begin
      for (int unsigned i = 0; i < D; i++) begin
        if (submit_i && (submit_idx_i == IW'(i))) begin
          rank_q[i] <= IW'(npend_q);
        end else if (leave && (state_q[i] == ENT_PENDING) && (rank_q[i] > leave_rank)) begin
          rank_q[i] <= rank_q[i] - IW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      npend_q <= '0;
    end else if (submit_i) begin
      npend_q <= npend_q + (IW + 1)'(1);
    end else if (leave) begin
      npend_q <= npend_q - (IW + 1)'(1);
    end
  end

  // Last record status of each entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (done_i) begin
      last_q[done_idx_i] <= done_status_i;
    end
  end

  // Selection freshness: the tree samples the table every cycle and answers SEL_LAT cycles
  // later, so its result is current once SEL_LAT cycles have passed without a change. The
  // counter starts full after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= CW'(SEL_LAT);
    end else if (change) begin
      stale_q <= CW'(SEL_LAT);
    end else if (stale_q != '0) begin
      stale_q <= stale_q - CW'(1);
    end
  end

  assign fresh_o = (stale_q == '0) && !change_o;

  always_comb begin : p_pend
    for (int unsigned i = 0; i < D; i++) begin
      pend_o[i] = (state_q[i] == ENT_PENDING);
    end
  end

  // Full: no entry is EMPTY or DONE, so no descriptor can be written or submitted.
  always_comb begin : p_full
    full_o = 1'b1;
    for (int unsigned i = 0; i < D; i++) begin
      if ((state_q[i] == ENT_EMPTY) || (state_q[i] == ENT_DONE)) begin
        full_o = 1'b0;
      end
    end
  end

  assign state_o       = state_q;
  assign prio_o        = prio_q;
  assign rank_o        = rank_q;
  assign last_status_o = last_q;
  assign npend_o       = npend_q;

  // Assertions
`ifndef SYNTHESIS
  logic [D-1:0][D-1:0] same_rank;
  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      for (int unsigned j = 0; j < D; j++) begin
        same_rank[i][j] = (i != j) && pend_o[i] && pend_o[j] && (rank_q[i] == rank_q[j]);
      end
    end
  end

  a_one_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({submit_i, cancel_i, start_i}))
  else $error("acg_jobq_ent: more than one table command in a cycle");

  a_submit_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) submit_i |->
      ((state_q[submit_idx_i] == ENT_EMPTY) || (state_q[submit_idx_i] == ENT_DONE)))
  else $error("acg_jobq_ent: submit of an entry that is pending or running");

  a_start_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |->
      (state_q[start_idx_i] == ENT_PENDING))
  else $error("acg_jobq_ent: start of an entry that is not pending");

  a_done_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |->
      (state_q[done_idx_i] == ENT_RUNNING))
  else $error("acg_jobq_ent: done of an entry that is not running");

  a_ranks_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_rank == '0)
  else $error("acg_jobq_ent: two pending entries share an age rank");

  a_npend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(npend_q) == 32'($countones(pend_o)))
  else $error("acg_jobq_ent: pending count differs from the pending mask");

  logic [D-1:0] rank_bad;
  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      rank_bad[i] = pend_o[i] && ((IW + 1)'(rank_q[i]) >= npend_q);
    end
  end

  a_rank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_bad == '0)
  else $error("acg_jobq_ent: a pending entry's age rank is not below the pending count");
`endif

endmodule
