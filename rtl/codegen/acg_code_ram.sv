// acg_code_ram: memory-code RAM shared by the lane code generators and the acquisition port.
// Function: CFG.code_slots slots of CFG.code_chips chips in one acg_ram_sp of 64-bit words
//   (word slot * code_chips / 64 + chip / 64, bit chip mod 64). One access a cycle, fixed
//   priority: read clients in index order (lanes, then the acquisition port), then the host
//   window. Host window (register port, BASE_ADDR .. BASE_ADDR + 0xFFFF): the register at
//   offset 4 v holds chips 32 v .. 32 v + 31 (bit b = chip 32 v + b); offsets past the code
//   memory answer err = 1. A write is a read-modify-write of the 64-bit word honouring wstrb.
// Latency: a read granted in cycle t returns rd_rdata_o with rd_rvalid_o[i] in t + 1. Host:
//   request seen in cycle 0, RAM read requested from cycle 1; ready 2 cycles after the read
//   grant for a read and 1 cycle after the write grant for a write (cycles 3 and 4 without
//   waiting); an unmapped offset answers err = 1 in cycle 1.
// Handshakes: rd_req_i held until rd_gnt_o; acg_pkg register port (requester holds valid
//   until ready; ready is high for one cycle).
module acg_code_ram
  import acg_codegen_pkg::*;
#(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    parameter int unsigned NUM_RD = CFG.num_lanes + 1,
    parameter type req_t = acg_pkg::acg_reg_req_t,
    parameter type rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = CODE_RAM_BASE,
    localparam int unsigned WORDS = CFG.code_slots * CFG.code_chips / MEM_WORD_W,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    // Clock and reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Host window (core-domain register port)
    input  req_t                              reg_req_i,
    output rsp_t                              reg_rsp_o,
    // Read clients
    input  logic [    NUM_RD-1:0]             rd_req_i,
    input  logic [    NUM_RD-1:0][ADDR_W-1:0] rd_addr_i,
    output logic [    NUM_RD-1:0]             rd_gnt_o,
    output logic [    NUM_RD-1:0]             rd_rvalid_o,
    output logic [MEM_WORD_W-1:0]             rd_rdata_o
);

  import acg_pkg::*;

  localparam int unsigned SW = CODE_RAM_SPAN_W;
  localparam int unsigned NREQ = NUM_RD + 1;  // read clients and the host
  localparam int unsigned IDX_W = $clog2(NREQ);
  localparam int unsigned HALF_W = MEM_WORD_W / 2;
  localparam int unsigned REG_WORDS = 2 * WORDS;  // 32-bit registers in the window

  if (!acg_pkg::cfg_ok(
          CFG
      ) || (CFG.code_chips < MEM_WORD_W) ||
          ((CFG.code_chips % MEM_WORD_W) != 0)) begin : g_cfg_check
    $error("acg_code_ram: invalid configuration");
  end
  if ((NUM_RD < 1) || (4 * REG_WORDS > (1 << SW))) begin : g_param_check
    $error("acg_code_ram: NUM_RD below 1 or code memory larger than the host window");
  end
  if (BASE_ADDR[SW-1:0] != '0) begin : g_base_check
    $error("acg_code_ram: BASE_ADDR must be aligned to the 64 KiB window");
  end

  typedef enum logic [1:0] {
    H_IDLE  = 2'd0,  // waiting for a request
    H_READ  = 2'd1,  // RAM read requested
    H_DATA  = 2'd2,  // RAM read data valid
    H_WRITE = 2'd3   // RAM write of the merged word requested
  } host_e;

  host_e                  host_q;
  host_e                  host_d;
  logic                   access;
  logic                   in_range;
  logic                   mapped;
  logic  [        SW-1:0] offset;
  logic  [    ADDR_W-1:0] host_word;
  logic                   host_half;
  logic                   host_req;
  logic                   host_gnt;
  logic  [MEM_WORD_W-1:0] merged;
  logic  [    HALF_W-1:0] wmask;
  logic  [MEM_WORD_W-1:0] merged_q;
  logic                   resp_valid;
  logic                   resp_mapped;
  logic  [    HALF_W-1:0] resp_value;
  logic                   resp_access;
  logic                   unused_addr;

  logic  [      NREQ-1:0] req;
  logic  [      NREQ-1:0] gnt;
  logic  [     IDX_W-1:0] gnt_idx;
  logic  [    NUM_RD-1:0] rvalid_q;
  logic                   ram_req;
  logic                   ram_we;
  logic  [    ADDR_W-1:0] ram_addr;
  logic  [MEM_WORD_W-1:0] ram_rdata;

  // ------------------------------------------------------------------------------------------
  // Arbitration: lowest index first; the host is the last requester.
  // ------------------------------------------------------------------------------------------
  assign req = {host_req, rd_req_i};

  acg_arb_fixed #(
      .N(NREQ)
  ) u_arb (
      .req_i    (req),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign rd_gnt_o = gnt[NUM_RD-1:0];
  assign host_gnt = gnt[NUM_RD];
  assign ram_req  = |req;
  assign ram_we   = host_gnt && (host_q == H_WRITE);
  assign ram_addr = host_gnt ? host_word : rd_addr_i[gnt_idx[IDX_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= '0;
    end else begin
      rvalid_q <= rd_gnt_o;
    end
  end

  acg_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(MEM_WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(merged_q),
      .rdata_o(ram_rdata)
  );

  assign rd_rvalid_o = rvalid_q;
  assign rd_rdata_o  = ram_rdata;

  // ------------------------------------------------------------------------------------------
  // Host window
  // ------------------------------------------------------------------------------------------
  // The requester holds the request through the ready cycle: that cycle starts nothing.
  assign access      = reg_req_i.valid && (host_q == H_IDLE) && !reg_rsp_o.ready;
  assign in_range    = (reg_req_i.addr[REG_ADDR_W-1:SW] == BASE_ADDR[REG_ADDR_W-1:SW]);
  assign offset      = reg_req_i.addr[SW-1:0];
  assign mapped      = in_range && (32'(offset[SW-1:2]) < REG_WORDS);
  assign host_word   = ADDR_W'(offset[SW-1:3]);
  assign host_half   = offset[2];
  assign host_req    = (host_q == H_READ) || (host_q == H_WRITE);
  // Unused: the byte offset, and the response stage's access strobe (the host sequencer
  // starts accesses itself).
  assign unused_addr = ^{offset[1:0], resp_access};

  for (genvar i = 0; i < 4; i++) begin : g_wmask
    assign wmask[8*i+:8] = {8{reg_req_i.wstrb[i]}};
  end

  // Merge the written bytes into the addressed half of the word read in H_DATA.
  always_comb begin
    merged = ram_rdata;
    if (host_half) begin
      merged[HALF_W+:HALF_W] = (ram_rdata[HALF_W+:HALF_W] & ~wmask) | (reg_req_i.wdata & wmask);
    end else begin
      merged[0+:HALF_W] = (ram_rdata[0+:HALF_W] & ~wmask) | (reg_req_i.wdata & wmask);
    end
  end

  always_comb begin
    host_d = host_q;
    unique case (host_q)
      H_IDLE: begin
        if (access && mapped) begin
          host_d = H_READ;
        end
      end
      H_READ: begin
        if (host_gnt) begin
          host_d = H_DATA;
        end
      end
      H_DATA: begin
        host_d = reg_req_i.write ? H_WRITE : H_IDLE;
      end
      H_WRITE: begin
        if (host_gnt) begin
          host_d = H_IDLE;
        end
      end
      default: host_d = H_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_q <= H_IDLE;
    end else begin
      host_q <= host_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_q == H_DATA) begin
      merged_q <= merged;
    end
  end

  // Response (ready in the next cycle): an unmapped offset at once (err), a read with its
  // data in H_DATA, a write at its grant.
  assign resp_valid = (access && !mapped) || ((host_q == H_DATA) && !reg_req_i.write) ||
      ((host_q == H_WRITE) && host_gnt);
  assign resp_mapped = (host_q != H_IDLE);
  assign resp_value = host_half ? ram_rdata[HALF_W+:HALF_W] : ram_rdata[0+:HALF_W];

  acg_reg_resp #(
      .rsp_t(rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(resp_valid),
      .req_write_i(reg_req_i.write),
      .reg_rsp_o  (reg_rsp_o),
      .mapped_i   (resp_mapped),
      .rd_value_i (resp_value),
      .access_o   (resp_access)
  );

  // Assertions
`ifndef SYNTHESIS
  // Cover points
  cp_mem_rd_collision :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(rd_req_i) > 1);

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("acg_code_ram: RAM grants not one-hot");

  a_rvalid_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rvalid_q))
  else $error("acg_code_ram: read data for more than one client");

  a_rvalid_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|rd_gnt_o) |=> (rd_rvalid_o == $past(
      rd_gnt_o
  )))
  else $error("acg_code_ram: granted read did not return one word");

  // Register port protocol (request held until ready, ready a one-cycle pulse)
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_reg_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_i (reg_rsp_o)
  );
`endif

endmodule
