// acg_skid: registered valid/ready pipeline slice (skid buffer), full throughput.
// Function: cuts the combinational paths of valid/data (forward) and ready (backward). A
//   main register drives the output; a skid register catches the word that arrives in the
//   cycle the output stalls. One word a cycle passes with no bubble.
// Latency: 1 cycle from in_valid_i/in_data_i to out_valid_o/out_data_o.
// Handshakes: valid/ready on both sides; a word moves when valid and ready are both high.
//   in_ready_o and out_valid_o are registers. out_valid_o, once high, stays high and
//   out_data_o stays stable until out_ready_i. Order is preserved.
// Reset: valid flags are reset; data registers are not.
module acg_skid #(
    parameter type data_t = logic
) (
    // Clock and reset
    input  logic  clk_i,
    input  logic  rst_ni,
    // Input stream
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    // Output stream
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  logic  main_valid_q;
  data_t main_data_q;
  logic  skid_valid_q;
  data_t skid_data_q;
  logic  in_fire;
  logic  main_free;
  logic  main_load_in;
  logic  main_load_skid;
  logic  skid_load;
  logic  main_valid_d;
  logic  skid_valid_d;

  assign in_ready_o = ~skid_valid_q;
  assign in_fire    = in_valid_i & ~skid_valid_q;
  // The main register can take a new word when it is empty or is being read this cycle.
  assign main_free  = ~main_valid_q | out_ready_i;

  // Load selection: the skid word has priority (it is older); while the skid register is
  // full in_ready_o is low, so both never compete.
  always_comb begin
    main_load_skid = skid_valid_q & out_ready_i;
    main_load_in   = in_fire & main_free;
    skid_load      = in_fire & ~main_free;
  end

  always_comb begin
    main_valid_d = main_valid_q;
    if (main_load_skid || main_load_in) begin
      main_valid_d = 1'b1;
    end else if (out_ready_i) begin
      main_valid_d = 1'b0;
    end
  end

  always_comb begin
    skid_valid_d = skid_valid_q;
    if (main_load_skid) begin
      skid_valid_d = 1'b0;
    end else if (skid_load) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_load_skid) begin
      main_data_q <= skid_data_q;
    end else if (main_load_in) begin
      main_data_q <= in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;

  // Assertions
  // Each property is one expression, so that the same text runs in simulation and in the
  // formal proof (dv/formal/skid.sby).
`ifndef SYNTHESIS
  // The skid register is only used behind a full main register.
  a_skid_implies_main :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(skid_valid_q && !main_valid_q))
  else $error("acg_skid: skid register full with the main register empty");

  // Previous-cycle copies, so that the hold check is one expression.
  logic  out_stall_q;
  data_t out_data_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_stall_q <= 1'b0;
    end else begin
      out_stall_q <= out_valid_o & ~out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_prev_q <= out_data_o;
  end

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !out_stall_q || (out_valid_o && (out_data_o == out_data_prev_q)))
  else $error("acg_skid: output word changed before it was taken");

  a_no_load_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(main_load_skid && main_load_in))
  else $error("acg_skid: skid and input words loaded together");

  // Tracked-word scoreboard: one accepted word is followed to the output with the number of
  // words ahead of it (0 or 1); it must leave after exactly those words (no loss, no
  // duplication, in order) and with its value. A proof picks the word freely (sb_pick is a
  // free input); a simulation follows each word accepted while none is followed.
  logic sb_pick;
`ifdef FORMAL
  (* anyseq *) logic sb_pick_free;
  assign sb_pick = sb_pick_free;
`else
  assign sb_pick = 1'b1;
`endif
  logic        sb_valid_q;
  logic  [1:0] sb_ahead_q;
  data_t       sb_data_q;
  logic        sb_start;
  logic        sb_out;
  logic        out_fire;
  logic  [1:0] held;

  assign out_fire = out_valid_o & out_ready_i;
  assign held     = 2'(main_valid_q) + 2'(skid_valid_q);
  assign sb_start = in_fire & ~sb_valid_q & sb_pick;
  assign sb_out   = sb_valid_q & out_fire & (sb_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_valid_q <= 1'b0;
      sb_ahead_q <= '0;
    end else if (sb_start) begin
      sb_valid_q <= 1'b1;
      sb_ahead_q <= held - 2'(out_fire);
    end else if (sb_out) begin
      sb_valid_q <= 1'b0;
    end else if (sb_valid_q && out_fire) begin
      sb_ahead_q <= sb_ahead_q - 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_start) begin
      sb_data_q <= in_data_i;
    end
  end

  // The followed word is still held: fewer words ahead of it than words held.
  a_sb_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sb_valid_q || (sb_ahead_q < held))
  else $error("acg_skid: a word was lost");

  // The followed word is at out_data_o in the cycle it is taken.
  a_sb_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sb_out || (out_data_o == sb_data_q))
  else $error("acg_skid: word out of order or corrupted");

  // Full throughput: the input is refused only in the cycle after an output stall.
  a_no_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !skid_valid_q || out_stall_q)
  else $error("acg_skid: input refused without an output stall");
`endif

endmodule
