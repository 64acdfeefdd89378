// acg_cov_sched: cover points of the channel scheduler's park (test plan, scheduler chapter),
//   bound into acg_sched by the bind statement below; coverage builds only.
// Function: cp_park counts a park request (park_i) while a slot is open on some channel;
//   cp_park_open_epochs a park request while some channel is in the middle of an epoch (it
//   is still granted up to its boundary).
// Latency: none (observer).
// Handshakes: none.
module acg_cov_sched (
    // Core clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Park request and channel state
    input logic park_i,
    input logic slot_open_i,
    input logic epoch_open_i
);

  cp_park :
  cover property (@(posedge clk_i) disable iff (!rst_ni) park_i && slot_open_i);

  cp_park_open_epochs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) park_i && epoch_open_i);

endmodule

bind acg_sched acg_cov_sched u_cov_sched (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .park_i      (park_i),
    .slot_open_i (slot_open_q != '0),
    .epoch_open_i(open_q != '0)
);
