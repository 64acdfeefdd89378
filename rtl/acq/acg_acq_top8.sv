// acg_acq_top8: sorted list of the ACQ_TOP largest keys (peak lists of the acquisition search).
// Function: holds up to ACQ_TOP keys of KEY_W bits, compared as unsigned numbers, largest in
//   entry 0, valid entries first. The caller packs its whole tie order into the key (larger
//   key = earlier in the list), so the list is a pure function of the set of inserted keys and
//   does not depend on the insertion order. ins_i inserts key_i before the first entry that
//   is empty or holds a smaller key; later entries move down one place and the last one
//   drops out. A key equal to an entry goes after it. clr_i empties the list (wins over ins_i).
// Latency: key_o and valid_o show the insertion or the clear in the cycle after the request.
//   One insertion a cycle: one compare per entry and a one-place shift, no search loop.
// Handshakes: none.
module acg_acq_top8 #(
    parameter  int unsigned KEY_W = 64,
    localparam int unsigned TOP   = acg_pkg::ACQ_TOP
) (
    // Clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Clear and insert requests
    input  logic                        clr_i,
    input  logic                        ins_i,
    input  logic [KEY_W-1:0]            key_i,
    // Sorted list, entry 0 largest
    output logic [  TOP-1:0]            valid_o,
    output logic [  TOP-1:0][KEY_W-1:0] key_o
);

  if (KEY_W < 1) begin : g_param_check
    $error("acg_acq_top8: KEY_W must be at least 1");
  end

  logic [TOP-1:0]            valid_q;
  logic [TOP-1:0]            valid_d;
  logic [TOP-1:0][KEY_W-1:0] key_q;
  logic [TOP-1:0][KEY_W-1:0] key_d;
  logic [TOP-1:0]            beats;  // the new key goes at or before entry i

  // The list is sorted, so beats is a thermometer code: 0 for the entries that stay in front
  // of the new key and 1 from its place onwards.
  always_comb begin
    for (int i = 0; i < TOP; i++) begin
      beats[i] = !valid_q[i] || (key_i > key_q[i]);
    end
  end

  // Entry 0 takes the new key or keeps its own; entry i >= 1 keeps its own, takes the new key
  // (first place the new key beats) or takes entry i - 1 (behind the new key).
  always_comb begin
    key_d[0]   = beats[0] ? key_i : key_q[0];
    valid_d[0] = beats[0] ? 1'b1 : valid_q[0];
    for (int i = 1; i < TOP; i++) begin
      if (!beats[i]) begin
        key_d[i]   = key_q[i];
        valid_d[i] = valid_q[i];
      end else if (!beats[i-1]) begin
        key_d[i]   = key_i;
        valid_d[i] = 1'b1;
      end else begin
        key_d[i]   = key_q[i-1];
        valid_d[i] = valid_q[i-1];
      end
    end
  end

  // Control state: the valid bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clr_i) begin
      valid_q <= '0;
    end else if (ins_i) begin
      valid_q <= valid_d;
    end
  end

  // Datapath: the keys, written only by an insertion.
  always_ff @(posedge clk_i) begin
    if (ins_i && !clr_i) begin
      key_q <= key_d;
    end
  end

  assign valid_o = valid_q;
  assign key_o   = key_q;

  // Assertions
`ifndef SYNTHESIS
  for (genvar i = 0; i + 1 < TOP; i++) begin : g_chk
    a_valid_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[i+1] |-> valid_q[i])
    else $error("acg_acq_top8: empty entry before a valid entry");

    a_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[i+1] |-> (key_q[i] >= key_q[i+1]))
    else $error("acg_acq_top8: list not sorted");
  end

  a_ins_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({clr_i, ins_i}))
  else $error("acg_acq_top8: unknown request");

  a_key_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_i |-> !$isunknown(key_i))
  else $error("acg_acq_top8: unknown key");
`endif

endmodule
