// acg_sbuf_spec: spectrum-record merger onto ring 3 (front-end chapter, section Spectrum
//   dump).
// Function: takes whole spectrum records from the front-end ports' dump FIFOs (core side,
//   round-robin between ports, one record at a time) into a record buffer of 16 beats, and
//   forwards a buffered record on ring 3 on consecutive cycles, starting only while snapshot
//   capture has no record coming (snap_quiet_i); otherwise ring 3 carries the snapshot
//   records unchanged. The staging drop pulse of a forwarded spectrum record is not passed
//   to snapshot capture (it is counted by the DMA's REC_DROP only).
// Latency: a record is forwarded from the cycle after its last beat is buffered (if quiet),
//   one beat a cycle.
// Handshakes: port side valid/ready: the ports' beats and valids come from their output
//   registers (acg_fe), spec_ready_o is decoded from this unit's state and port-select
//   registers only (at most one port, asserted), one beat a cycle; ring-3 record port valid
//   only (never back-pressured).
module acg_sbuf_spec #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter  type               rec_t = acg_pkg::acg_rec_beat_t,
    localparam int unsigned       NP    = CFG.num_ports
) (
    // Clock and reset (core domain)
    input  logic          clk_i,
    input  logic          rst_ni,
    // Spectrum beats of the ports
    input  logic [NP-1:0] spec_valid_i,
    input  rec_t [NP-1:0] spec_i,
    output logic [NP-1:0] spec_ready_o,
    // Snapshot capture's record port and its quiet state
    input  rec_t          snap_rec_i,
    input  logic          snap_quiet_i,
    output logic          snap_drop_o,
    // Ring-3 record port of the DMA and its staging drop pulse
    output rec_t          rec_o,
    input  logic          rec_drop_i
);

  localparam int unsigned DEPTH = acg_pkg::DMA_REC_MAX_BEATS;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SEL_W = (NP > 1) ? $clog2(NP) : 1;

  typedef enum logic [1:0] {
    SP_PICK,  // choosing a port with a beat waiting
    SP_FILL,  // taking the chosen port's record
    SP_HOLD,  // record buffered, waiting for a quiet snapshot port
    SP_FWD    // forwarding the record
  } sp_state_e;

  sp_state_e             state_q;
  logic      [SEL_W-1:0] sel_q;
  logic      [SEL_W-1:0] rr_q;
  logic      [PTR_W-1:0] wp_q;
  logic      [PTR_W-1:0] rp_q;
  rec_t      [DEPTH-1:0] buf_q;
  logic                  take;
  logic                  fwd_first_q;
  logic                  found;
  logic      [SEL_W-1:0] pick;

  // Round-robin choice: the first port with a beat waiting from rr_q on.
  always_comb begin
    found = 1'b0;
    pick  = rr_q;
    for (int unsigned i = 0; i < NP; i++) begin
      int unsigned p;
      p = 32'(rr_q) + i;
      if (p >= NP) p = p - NP;
      if (!found && spec_valid_i[p]) begin
        found = 1'b1;
        pick  = SEL_W'(p);
      end
    end
  end

  assign take = (state_q == SP_FILL) && spec_valid_i[sel_q];

  always_comb begin
    spec_ready_o = '0;
    if (state_q == SP_FILL) spec_ready_o[sel_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SP_PICK;
      sel_q       <= '0;
      rr_q        <= '0;
      wp_q        <= '0;
      rp_q        <= '0;
      fwd_first_q <= 1'b0;
    end else begin
      fwd_first_q <= (state_q == SP_FWD) && (rp_q == '0);
      unique case (state_q)
        SP_PICK: begin
          wp_q <= '0;
          if (found) begin
            state_q <= SP_FILL;
            sel_q   <= pick;
          end
        end
        SP_FILL: begin
          if (take) begin
            wp_q <= wp_q + PTR_W'(1);
            if (spec_i[sel_q].last) state_q <= SP_HOLD;
          end
        end
        SP_HOLD: begin
          rp_q <= '0;
          if (snap_quiet_i) state_q <= SP_FWD;
        end
        default: begin
          rp_q <= rp_q + PTR_W'(1);
          if (buf_q[rp_q].last) begin
            state_q <= SP_PICK;
            rr_q    <= (32'(sel_q) == NP - 1) ? '0 : sel_q + SEL_W'(1);
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      buf_q[wp_q]       <= spec_i[sel_q];
      buf_q[wp_q].valid <= 1'b1;
    end
  end

  always_comb begin
    rec_o = snap_rec_i;
    if (state_q == SP_FWD) begin
      rec_o       = buf_q[rp_q];
      rec_o.valid = 1'b1;
    end
  end

  // The staging drop pulse comes one cycle after a record's first beat.
  assign snap_drop_o = rec_drop_i & ~fwd_first_q;

  // Assertions
`ifndef SYNTHESIS
  a_no_snapshot_beat_while_forwarding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == SP_FWD) |-> !snap_rec_i.valid)
  else $error("acg_sbuf_spec: snapshot record beat while a spectrum record is forwarded");

  a_record_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> (spec_i[sel_q].last || (wp_q != PTR_W'(DEPTH - 1))))
  else $error("acg_sbuf_spec: spectrum record longer than the record buffer");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q))
  else $error("acg_sbuf_spec: unknown state");

  a_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(spec_ready_o))
  else $error("acg_sbuf_spec: ready to more than one port");
`endif

endmodule
