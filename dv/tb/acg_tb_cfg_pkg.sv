// acg_tb_cfg_pkg: test-only configurations of the loop-engine unit testbench.
// Function: each shipped configuration with the loop engine's datapath form changed
//   (acg_cfg_t.dp_iter bit DPI_TRK), so that a unit test checks each form against the model
//   at the other configuration's size: ACG_CFG_SMALL_TRK_PIPE is ACG_CFG_SMALL with the
//   pipelined form; ACG_CFG_MAIN_TRK_ITER is ACG_CFG_MAIN with the iterative form and 8
//   channels, the most that form's bound allows (the loop-engine chapter's elaboration check
//   NCH x 96 + 155 <= DP_ITER_BOUND refuses 16 channels or more; ACG_CFG_MAIN_TRK_ITER_128
//   is the refused one). Only the loop engine's unit testbench (dv/tests/test_trk.py) builds
//   with them.
// Latency: none (constants only).
// Handshakes: none.
package acg_tb_cfg_pkg;

  // The iterative form's channel count of the main-sized test configuration.
  localparam int unsigned MAIN_TRK_ITER_CHAN = 8;

  // The configuration c with the loop engine's datapath form set to iterative (iter = 1) or
  // pipelined (iter = 0) and num_chan channels; every other field, and the other units'
  // forms, unchanged.
  function automatic acg_pkg::acg_cfg_t with_trk_form(acg_pkg::acg_cfg_t c, bit iter,
                                                      int unsigned num_chan);
    acg_pkg::acg_cfg_t r;
    r                           = c;
    r.dp_iter[acg_pkg::DPI_TRK] = iter;
    r.num_chan                  = num_chan;
    return r;
  endfunction

  // A build selects one of them (ACG_CFG), so the others are unused there.
  /* verilator lint_off UNUSEDPARAM */
  localparam acg_pkg::acg_cfg_t ACG_CFG_MAIN_TRK_ITER = with_trk_form(
      acg_pkg::ACG_CFG_MAIN, 1'b1, MAIN_TRK_ITER_CHAN
  );
  localparam acg_pkg::acg_cfg_t ACG_CFG_SMALL_TRK_PIPE = with_trk_form(
      acg_pkg::ACG_CFG_SMALL, 1'b0, acg_pkg::ACG_CFG_SMALL.num_chan
  );
  // The main configuration with the iterative form at its 128 channels: the form's
  // elaboration check must refuse it (test_trk_iter_main_refused elaborates it and expects
  // that error); never simulated.
  localparam acg_pkg::acg_cfg_t ACG_CFG_MAIN_TRK_ITER_128 = with_trk_form(
      acg_pkg::ACG_CFG_MAIN, 1'b1, acg_pkg::ACG_CFG_MAIN.num_chan
  );
  /* verilator lint_on UNUSEDPARAM */

endpackage
