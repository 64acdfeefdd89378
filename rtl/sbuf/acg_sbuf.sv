// acg_sbuf: sample buffer, core clock (specification: doc/units/sbuf.rst).
// Function: one circular band buffer per front-end port, CFG.sbuf_words words of eight
//   samples at CFG.smp_bits per component, in CFG.sbuf_banks single-port banks interleaved
//   by word address (a write has absolute priority on its bank). NUM_RD read ports (lanes,
//   then the acquisition reader, then the snapshot reader), each able to read any band at
//   any sample offset, with per-port alignment, prefetch and overrun detection. Read
//   priorities: lanes first; the two background ports (acquisition, snapshot) alternate
//   below them and one refused AGE consecutive cycles (15 with two or more banks, 255 with
//   one) is served before the lanes. Registers for write index, segment base index and
//   time, discontinuity count, time mapping, per-reader overrun counters and status; seg_o
//   gives the segment base and time mapping of every band to snapshot capture.
// Latency: word on wr_valid_i in cycle t -> written in t + 1, in wstat_o from t + 2, on a
//   waiting read port's data_o from t + 5. Read command accepted in cycle A -> first word
//   in A + 7 (aligned start) or A + 8, then one word a cycle per port; with two or more
//   banks a port may read two entries a cycle to refill its prefetch after a lost cycle.
// Handshakes: wr_ready_o is always 1 (no back-pressure). Read commands and data are
//   valid/ready (protocol in acg_pkg); cmd_cancel_i[r] ends every stream of port r. Register
//   port as in acg_pkg, response registered.
module acg_sbuf #(
    parameter  acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type                                         req_t     = acg_pkg::acg_reg_req_t,
    parameter  type                                         rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter  type                                         word_t    = acg_pkg::acg_sword_t,
    parameter  type                                         cmd_t     = acg_pkg::acg_sbuf_cmd_t,
    parameter  type                                         data_t    = acg_pkg::acg_sbuf_data_t,
    parameter  logic              [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h2_0000,
    localparam int unsigned                                 NP        = CFG.num_ports,
    localparam int unsigned                                 NUM_RD    = CFG.num_lanes + 2
) (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Write ports, one per band (conditioner FIFO outputs)
    input  logic                     [    NP-1:0] wr_valid_i,
    output logic                     [    NP-1:0] wr_ready_o,
    input  word_t                    [    NP-1:0] wr_word_i,
    // Writer status, one per band, every cycle
    output acg_pkg::acg_sbuf_wstat_t [    NP-1:0] wstat_o,
    // Read ports: lanes 0 .. num_lanes - 1, acquisition, snapshot
    input  logic                     [NUM_RD-1:0] cmd_valid_i,
    output logic                     [NUM_RD-1:0] cmd_ready_o,
    input  cmd_t                     [NUM_RD-1:0] cmd_i,
    input  logic                     [NUM_RD-1:0] cmd_cancel_i,
    output logic                     [NUM_RD-1:0] data_valid_o,
    input  logic                     [NUM_RD-1:0] data_ready_i,
    output data_t                    [NUM_RD-1:0] data_o,
    // Register port (core domain)
    input  req_t                                  reg_req_i,
    output rsp_t                                  reg_rsp_o,
    // Segment base and time mapping of every band (to snapshot capture)
    output acg_sbuf_pkg::sbuf_seg_t  [    NP-1:0] seg_o,
    // Event: a read port delivered an overrun word (one-cycle pulse)
    output logic                                  overrun_evt_o
);

  import acg_pkg::*;

  localparam int unsigned NB = CFG.sbuf_banks;
  localparam int unsigned RAM_W = 16 * CFG.smp_bits + 1;
  localparam int unsigned BANK_BITS = $clog2(NB);
  localparam int unsigned BANK_W = (BANK_BITS > 0) ? BANK_BITS : 1;
  localparam int unsigned ROWS = CFG.sbuf_words / NB;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned WIDX_W = acg_sbuf_pkg::SBUF_WIDX_W;
  // Bank requests: two slots per read port (first entry, next entry), port r at 2r, 2r + 1.
  localparam int unsigned NUM_REQ = 2 * NUM_RD;
  localparam int unsigned NL = CFG.num_lanes;
  localparam int unsigned PORT_W = $clog2(NUM_RD);
  // Background ports: the acquisition reader (port NL) and the snapshot reader (port NL + 1).
  localparam int unsigned NUM_BG = 2;
  // Ageing limit and wait-count width (sbuf.rst, read priorities).
  localparam int unsigned AGE = acg_sbuf_pkg::sbuf_age(CFG.sbuf_banks);
  localparam int unsigned AGE_W = $clog2(AGE + 1);
  localparam int unsigned WR_GAP = acg_sbuf_pkg::SBUF_WR_GAP_MIN;
  localparam int unsigned LANE_PCT = acg_sbuf_pkg::SBUF_LANE_MIN_PCT;

  if (!acg_pkg::cfg_ok(CFG) || (ROWS < 2)) begin : g_cfg_check
    $error("acg_sbuf: invalid configuration");
  end

  if ((AGE < 1) || (AGE > 255)) begin : g_age_check
    $error("acg_sbuf: ageing limit out of range");
  end

  // Two or more banks: the background guarantee (1 - 1/WR_GAP) / (AGE + 2) is above the
  // fastest write rate 1/WR_GAP.
  if ((NB >= 2) && (AGE + 3 >= WR_GAP)) begin : g_age_bg_check
    $error("acg_sbuf: ageing limit too long for the background read rate");
  end

  // One bank: the lane keeps 1 - 1/WR_GAP - 2/(AGE + 1) of the cycles, at least LANE_PCT %.
  if ((NB == 1) &&
      ((AGE + 1) * ((100 - LANE_PCT) * WR_GAP - 100) < 200 * WR_GAP)) begin : g_age_lane_check
    $error("acg_sbuf: ageing limit too short for the single-bank lane rate");
  end

  // Writers
  logic [     NP-1:0]                             wr_we;
  logic [     NP-1:0][   BANK_W-1:0]              wr_bank;
  logic [     NP-1:0][    ROW_W-1:0]              wr_row;
  logic [     NP-1:0][    RAM_W-1:0]              wr_data;
  logic [     NP-1:0][   WIDX_W-1:0]              widx;
  logic [     NP-1:0][   SIDX_W-1:0]              seg_sidx;
  logic [     NP-1:0][   TIME_W-1:0]              seg_time;
  logic [     NP-1:0][         31:0]              disc_count;
  logic [     NP-1:0]                             disc_evt;

  // Read ports
  logic [ NUM_RD-1:0][          1:0]              rd_req;
  logic [ NUM_RD-1:0][PORT_ID_W-1:0]              rd_band;
  logic [ NUM_RD-1:0][          1:0][ BANK_W-1:0] rd_bank;
  logic [ NUM_RD-1:0][          1:0][  ROW_W-1:0] rd_row;
  logic [ NUM_RD-1:0][          1:0]              rd_gnt;
  logic [ NUM_RD-1:0]                             rd_first_wr;
  logic [NUM_REQ-1:0]                             req_vld;
  logic [NUM_REQ-1:0][   BANK_W-1:0]              req_bank;
  logic [NUM_REQ-1:0][    ROW_W-1:0]              req_row;
  logic [NUM_REQ-1:0]                             req_gnt;
  logic [ NUM_RD-1:0]                             rd_busy;
  logic [ NUM_RD-1:0]                             rd_ovr_evt;

  // Read priorities
  logic                                           bg_swap_q;
  logic [ NUM_BG-1:0][    AGE_W-1:0]              age_q;
  logic [ NUM_BG-1:0]                             aged;
  logic [ NUM_RD-1:0][   PORT_W-1:0]              port_ord;
  logic [ NUM_RD-1:0][   PORT_W-1:0]              port_pos;
  logic [     NP-1:0][         31:0]              tmap;

  // Banks
  logic [     NP-1:0][       NB-1:0][NUM_REQ-1:0] bank_rd_req;
  logic [     NP-1:0][       NB-1:0][NUM_REQ-1:0] bank_rd_gnt;
  logic [     NP-1:0][       NB-1:0][  RAM_W-1:0] bank_rdata;

  assign wr_ready_o = '1;

  // ------------------------------------------------------------------------------------------
  // Read priorities. Port order of a cycle: aged background ports, lanes in index order, the
  // other background ports; the two background ports in the order bg_swap_q gives, which
  // inverts every cycle. Formed from registers only (bg_swap_q, age_q).
  // ------------------------------------------------------------------------------------------
  for (genvar g = 0; g < NUM_BG; g++) begin : g_age
    assign aged[g] = (age_q[g] == AGE_W'(AGE));

    // Consecutive cycles with the first request refused, saturating; a grant or a cycle
    // without a request clears the count.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[g] <= '0;
      end else if (rd_req[NL+g][0] && !rd_gnt[NL+g][0]) begin
        if (!aged[g]) begin
          age_q[g] <= age_q[g] + AGE_W'(1);
        end
      end else begin
        age_q[g] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_swap_q <= 1'b0;
    end else begin
      bg_swap_q <= ~bg_swap_q;
    end
  end

  always_comb begin
    int unsigned k;
    int unsigned g;
    port_ord = '0;
    port_pos = '0;
    k        = 0;
    for (int unsigned i = 0; i < NUM_BG; i++) begin
      g = i ^ 32'(bg_swap_q);
      if (aged[g]) begin
        port_ord[k]    = PORT_W'(NL + g);
        port_pos[NL+g] = PORT_W'(k);
        k              = k + 1;
      end
    end
    for (int unsigned l = 0; l < NL; l++) begin
      port_ord[k] = PORT_W'(l);
      port_pos[l] = PORT_W'(k);
      k           = k + 1;
    end
    for (int unsigned i = 0; i < NUM_BG; i++) begin
      g = i ^ 32'(bg_swap_q);
      if (!aged[g]) begin
        port_ord[k]    = PORT_W'(NL + g);
        port_pos[NL+g] = PORT_W'(k);
        k              = k + 1;
      end
    end
  end

  // A port's second request is withdrawn when its first one cannot win: the writer takes
  // that bank, or a port earlier in the cycle's order asks for it. The second entry cannot be
  // used without the first, and the bank it asks for stays free for the other ports. All
  // terms come from registers (writer input register, port state, priority state), not from
  // other grants.
  always_comb begin
    rd_first_wr = '0;
    for (int unsigned r = 0; r < NUM_RD; r++) begin
      for (int unsigned b = 0; b < NP; b++) begin
        if ((32'(rd_band[r]) == b) && wr_we[b] && (wr_bank[b] == rd_bank[r][0])) begin
          rd_first_wr[r] = 1'b1;
        end
      end
      for (int unsigned h = 0; h < NUM_RD; h++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if ((port_pos[h] < port_pos[r]) && rd_req[h][s] && (rd_band[h] == rd_band[r]) &&
              (rd_bank[h][s] == rd_bank[r][0])) begin
            rd_first_wr[r] = 1'b1;
          end
        end
      end
    end
  end

  // Flat request slots, slot s of port r at index 2r + s (the arbiters' priority order).
  for (genvar r = 0; r < NUM_RD; r++) begin : g_slot
    assign req_vld[2*r]    = rd_req[r][0];
    assign req_vld[2*r+1]  = rd_req[r][1] & ~rd_first_wr[r];
    assign req_bank[2*r]   = rd_bank[r][0];
    assign req_bank[2*r+1] = rd_bank[r][1];
    assign req_row[2*r]    = rd_row[r][0];
    assign req_row[2*r+1]  = rd_row[r][1];
    assign rd_gnt[r][0]    = req_gnt[2*r];
    assign rd_gnt[r][1]    = req_gnt[2*r+1];
  end

  // ------------------------------------------------------------------------------------------
  // Write side and band RAMs
  // ------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NP; b++) begin : g_band
    acg_sbuf_writer #(
        .CFG   (CFG),
        .word_t(word_t)
    ) u_writer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_valid_i  (wr_valid_i[b]),
        .wr_word_i   (wr_word_i[b]),
        .ram_we_o    (wr_we[b]),
        .ram_bank_o  (wr_bank[b]),
        .ram_row_o   (wr_row[b]),
        .ram_wdata_o (wr_data[b]),
        .widx_o      (widx[b]),
        .wstat_o     (wstat_o[b]),
        .seg_sidx_o  (seg_sidx[b]),
        .seg_time_o  (seg_time[b]),
        .disc_count_o(disc_count[b]),
        .disc_evt_o  (disc_evt[b])
    );

    for (genvar k = 0; k < NB; k++) begin : g_bank
      logic             bank_wr;
      logic             ram_req;
      logic             ram_we;
      logic [ROW_W-1:0] ram_addr;
      logic [RAM_W-1:0] ram_wdata;

      assign bank_wr = wr_we[b] & (32'(wr_bank[b]) == k);

      // A request slot asks for this bank when its entry is in band b, bank k.
      for (genvar q = 0; q < NUM_REQ; q++) begin : g_req
        assign bank_rd_req[b][k][q] = req_vld[q] & (32'(rd_band[q/2]) == b) &
            (32'(req_bank[q]) == k);
      end

      acg_sbuf_bank_arb #(
          .NUM_PORT(NUM_RD),
          .ROW_W   (ROW_W),
          .DATA_W  (RAM_W)
      ) u_arb (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .wr_req_i   (bank_wr),
          .wr_row_i   (wr_row[b]),
          .wr_data_i  (wr_data[b]),
          .ord_i      (port_ord),
          .rd_req_i   (bank_rd_req[b][k]),
          .rd_row_i   (req_row),
          .rd_gnt_o   (bank_rd_gnt[b][k]),
          .ram_req_o  (ram_req),
          .ram_we_o   (ram_we),
          .ram_addr_o (ram_addr),
          .ram_wdata_o(ram_wdata)
      );

      acg_ram_sp #(
          .WORDS(ROWS),
          .WIDTH(RAM_W)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (ram_req),
          .we_i   (ram_we),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata),
          .rdata_o(bank_rdata[b][k])
      );
    end
  end

  // Each request slot asks for one bank at a time: its grant is the OR over all banks.
  always_comb begin
    req_gnt = '0;
    for (int unsigned b = 0; b < NP; b++) begin
      for (int unsigned k = 0; k < NB; k++) begin
        req_gnt = req_gnt | bank_rd_gnt[b][k];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read ports
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
    acg_sbuf_reader #(
        .CFG   (CFG),
        .cmd_t (cmd_t),
        .data_t(data_t)
    ) u_reader (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cmd_valid_i (cmd_valid_i[r]),
        .cmd_ready_o (cmd_ready_o[r]),
        .cmd_i       (cmd_i[r]),
        .cancel_i    (cmd_cancel_i[r]),
        .data_valid_o(data_valid_o[r]),
        .data_ready_i(data_ready_i[r]),
        .data_o      (data_o[r]),
        .widx_i      (widx),
        .wr_strobe_i (wr_we),
        .ram_req_o   (rd_req[r]),
        .ram_band_o  (rd_band[r]),
        .ram_bank_o  (rd_bank[r]),
        .ram_row_o   (rd_row[r]),
        .ram_gnt_i   (rd_gnt[r]),
        .ram_rdata_i (bank_rdata),
        .busy_o      (rd_busy[r]),
        .ovr_evt_o   (rd_ovr_evt[r])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  acg_sbuf_regs #(
      .CFG      (CFG),
      .req_t    (req_t),
      .rsp_t    (rsp_t),
      .BASE_ADDR(BASE_ADDR)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .wstat_i      (wstat_o),
      .seg_sidx_i   (seg_sidx),
      .seg_time_i   (seg_time),
      .disc_count_i (disc_count),
      .disc_evt_i   (disc_evt),
      .rd_busy_i    (rd_busy),
      .ovr_evt_i    (rd_ovr_evt),
      .tmap_o       (tmap),
      .overrun_evt_o(overrun_evt_o)
  );

  for (genvar b = 0; b < NP; b++) begin : g_seg
    assign seg_o[b].seg_sidx = seg_sidx[b];
    assign seg_o[b].seg_time = seg_time[b];
    assign seg_o[b].decim    = tmap[b][15:0];
    assign seg_o[b].gdelay   = tmap[b][31:16];
  end

  // Assertions
`ifndef SYNTHESIS
  // A request slot decodes to exactly one bank, so at most one bank grants it.
  logic [NUM_REQ-1:0] gnt_multi;

  always_comb begin
    gnt_multi = '0;
    for (int unsigned q = 0; q < NUM_REQ; q++) begin
      int unsigned n;
      n = 0;
      for (int unsigned b = 0; b < NP; b++) begin
        for (int unsigned k = 0; k < NB; k++) begin
          n += 32'(bank_rd_gnt[b][k][q]);
        end
      end
      gnt_multi[q] = (n > 1);
    end
  end

  a_one_bank_per_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_multi == '0)
  else $error("acg_sbuf: a read request granted by more than one bank");

  // An aged background port whose first request no earlier port and no write contends with
  // is granted.
  for (genvar g = 0; g < NUM_BG; g++) begin : g_chk_age
    a_aged_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (aged[g] && rd_req[NL+g][0] && !rd_first_wr[NL+g]) |-> rd_gnt[NL+g][0])
    else $error("acg_sbuf: an aged background port was not served");
  end

  // The two slots of a port ask for different banks (consecutive entries).
  for (genvar r = 0; r < NUM_RD; r++) begin : g_chk_slot
    a_slot_banks_differ :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req[r][1] |-> (rd_req[r][0] && (rd_bank[r][1] != rd_bank[r][0])))
    else $error("acg_sbuf: second request of a port without the first or in the same bank");
  end
`endif

endmodule
