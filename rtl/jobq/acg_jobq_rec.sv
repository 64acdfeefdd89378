// acg_jobq_rec: acquisition result record formatter (ring 1).
// Function: beat beat_i (0 .. 7 + ceil(S / 2)) of the acquisition result record (formats
//   chapter, section Acquisition result record) from the engine's result, the job's JOB_ID,
//   the final STATUS and the handover answer; beats 8 and up hold the group bests. HO_CHAN
//   and HO_GEN are given only with STATUS 3; the handover start values (beat 6, HO_CP_FRAC in
//   beat 7) only when the engine reported them valid with a confirmed peak (STATUS 2 to 4),
//   else those fields are 0. SRCH_STALL (beat 6) saturates at 2^15 - 1.
// Latency: combinational.
// Handshakes: none.
module acg_jobq_rec #(
    parameter int unsigned S     = 16,
    parameter type         res_t = acg_pkg::acg_acq_res_t
) (
    // Record contents
    input  res_t                                res_i,
    input  logic [                         7:0] job_id_i,
    input  logic [                         3:0] status_i,
    input  logic [      acg_pkg::CHAN_ID_W-1:0] ho_chan_i,
    input  logic [          acg_pkg::GEN_W-1:0] ho_gen_i,
    // Beat number and its data
    input  logic [acg_jobq_pkg::REC_BEAT_W-1:0] beat_i,
    output logic [     acg_pkg::DMA_BEAT_W-1:0] data_o
);

  import acg_pkg::*;
  import acg_jobq_pkg::*;

  localparam int unsigned BEATS = rec_beats(S);
  localparam logic [3:0] REC_LEN_M1 = 4'(BEATS - 1);

  if ((S < 1) || (S > ACQ_MAX_GRP) || (BEATS > REC_MAX_BEATS)) begin : g_param_check
    $error("acg_jobq_rec: S must be 1 .. 16");
  end

  logic ho_vld;
  logic handed;

  // Start values exist only for a confirmed peak; statuses 3 and 4 come from status 2.
  assign ho_vld = res_i.ho_valid && (res_i.status == ACQ_ST_CONFIRMED);
  assign handed = (status_i == 4'(ACQ_ST_HANDED));

  // Peak q of the top-eight list as 64 bits: PHASE, BIN, SECTION, PASS (low 4 bits), MAG.
  function automatic logic [63:0] peak_bits(acg_acq_peak_t p);
    logic [63:0] b;
    b        = '0;
    b[15:0]  = p.phase;
    b[23:16] = p.bin;
    b[27:24] = p.section;
    b[31:28] = p.pass[3:0];
    b[63:32] = p.mag;
    return b;
  endfunction

  always_comb begin : p_beat
    data_o = '0;
    case (beat_i)
      4'd0: begin
        data_o[7:0]    = REC_TYPE_ACQ;
        data_o[11:8]   = REC_LEN_M1;
        data_o[15:12]  = res_i.peaks;
        data_o[23:16]  = job_id_i;
        data_o[27:24]  = status_i;
        data_o[28]     = res_i.sat;
        data_o[29]     = res_i.nc_sat;
        data_o[38:32]  = handed ? ho_chan_i : '0;
        data_o[42:39]  = handed ? ho_gen_i : '0;
        data_o[95:48]  = res_i.start_sidx;
        data_o[127:96] = res_i.noise;
      end
      4'd1: begin
        data_o[15:0]   = res_i.best.phase;
        data_o[23:16]  = res_i.best.bin;
        data_o[31:24]  = res_i.best.pass;
        data_o[63:32]  = res_i.best_fw;
        data_o[95:64]  = res_i.best.mag;
        data_o[127:96] = res_i.best_ratio;
      end
      4'd2: data_o = {peak_bits(res_i.top[1]), peak_bits(res_i.top[0])};
      4'd3: data_o = {peak_bits(res_i.top[3]), peak_bits(res_i.top[2])};
      4'd4: data_o = {peak_bits(res_i.top[5]), peak_bits(res_i.top[4])};
      4'd5: data_o = {peak_bits(res_i.top[7]), peak_bits(res_i.top[6])};
      4'd6: begin
        if (ho_vld) begin
          data_o[47:0]   = res_i.ho_sidx;
          data_o[79:48]  = res_i.ho_step;
          data_o[111:80] = res_i.ho_fw;
          data_o[112]    = 1'b1;
        end
        data_o[127:113] = (res_i.srch_stall > 32'h7FFF) ? 15'h7FFF : res_i.srch_stall[14:0];
      end
      4'd7: begin
        data_o[31:0]  = res_i.cyc_busy;
        data_o[63:32] = res_i.cyc_job;
        data_o[95:64] = res_i.blocks;
        if (ho_vld) begin
          data_o[127:96] = res_i.ho_cp_frac;
        end
      end
      default: begin
        // Group bests g = 2 (beat - 8) and g + 1; groups g >= S are 0.
        for (int unsigned g = 0; g < S; g++) begin
          if ((g >> 1) == 32'(beat_i) - REC_FIX_BEATS) begin
            data_o[64*(g&1)+:64] = peak_bits(res_i.gbest[g]);
          end
        end
      end
    endcase
  end

  // The best peak's section and the top entries' high pass bits are not in the record; the
  // group's code fields serve the handover request only.
  logic unused_fields;
  always_comb begin : p_unused
    unused_fields = ^{res_i.valid, res_i.best.section, res_i.ho_mem_slot, res_i.ho_l2_init,
                      res_i.ho_l2_out};
    for (int unsigned q = 0; q < ACQ_TOP; q++) begin
      unused_fields ^= ^res_i.top[q].pass[7:4];
    end
    for (int unsigned g = 0; g < ACQ_MAX_GRP; g++) begin
      unused_fields ^= ^res_i.gbest[g].pass[7:4];
      if (g >= S) begin
        unused_fields ^= ^res_i.gbest[g];
      end
    end
  end

endmodule
