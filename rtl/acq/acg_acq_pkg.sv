// acg_acq_pkg: internal interfaces of the group-correlator acquisition engine.
// Function: widths of the correlator and post-integrator values (formats chapter, section
//   Acquisition engine), the pass command from the control to the datapath, the
//   post-integrator stream from the datapath, and the search's entry type with its key order
//   and result form (shared by the peak-list inserter and the group and job bests); inside
//   the input reader its stage-2 word tag, inside the control its job state.
// Latency: none (package).
// Handshakes: acg_acq_pass_t valid/ready (ready only while the datapath is idle);
//   acg_acq_pi_t valid only, N consecutive valid cycles per block, a block starting only in
//   a cycle of parity 0 of the datapath's free-running toggle.
package acg_acq_pkg;

  import acg_pkg::*;

  localparam int unsigned MAX_SEC = 16;  // sections, largest configuration
  localparam int unsigned MAX_BINS = 8;  // Doppler bins, largest configuration
  localparam int unsigned MAX_TAPS = 128;  // taps per section, largest configuration
  localparam int unsigned ZQ_W = 4;  // decimated sample component, -7 .. +7
  localparam int unsigned Y_W = 13;  // carrier-mixed input sample component
  localparam int unsigned R_W = 12;  // rotated partial correlation component
  localparam int unsigned COH_W = 16;  // coherent sum component
  localparam int unsigned AMP_W = 17;  // amplitude of a coherent sum
  localparam int unsigned NC_W = 32;  // non-coherent sum
  localparam int unsigned CELL_W = 2 * COH_W + NC_W;  // one cell of the integration memory
  localparam int unsigned SEC_CODE_W = 128;  // secondary code bits (ACQ_SEC_CODE 0 .. 3)
  localparam int unsigned SL_W = 8;  // secondary code length SL, 1 .. 128

  // Secondary code of a pass: the sign of chip code[grp][idx] is applied to every replica
  // sample of a primary period of a section; idx steps (modulo len) when the section's replica
  // sample wraps past LC. The code rows are the job's latched codes of its code groups: they
  // hold from the job's start to its result, so the datapath reads them during the pass.
  typedef struct packed {
    logic                               en;
    logic [MAX_SEC-1:0][SEC_CODE_W-1:0] code;  // per code group g: SEC_CODE of group g
    logic [MAX_SEC-1:0][3:0]            grp;   // per section: code group of its code
    logic [MAX_SEC-1:0][SL_W-1:0]       len;   // per section: SL of its group (1 without SEC_EN)
    logic [MAX_SEC-1:0][SEC_IDX_W-1:0]  idx;   // per section: index of the first sample
  } acg_acq_sec_t;

  // Pass command, control -> datapath.
  typedef struct packed {
    logic [PORT_ID_W-1:0]                          band;
    logic [SIDX_W-1:0]                             start_sidx;  // first input sample
    logic [NCO_W-1:0]                              res0;        // decimation residue at start
    logic [NCO_W-1:0]                              ds;          // CODE_STEP << LOG2_SPC
    logic [NCO_W-1:0]                              fw;          // pass carrier word
    logic [NCO_W-1:0]                              dop_step;    // bin step
    logic [3:0]                                    rq_shift;
    logic [7:0]                                    coh;         // blocks per coherent interval
    logic [15:0]                                   noncoh;      // intervals per pass
    logic                                          pbuf;        // pass buffer
    acg_codegen_pkg::acg_feed_init_t [MAX_SEC-1:0] feed;        // per section
    acg_acq_sec_t                                  sec;         // secondary code
  } acg_acq_pass_t;

  // Reader end state after a pass's last dump, datapath -> control (with pass_done).
  typedef struct packed {
    logic [SIDX_W-1:0] next_sidx;  // input sample after the last dump
    logic [NCO_W-1:0]  res;        // residue after the last dump
  } acg_acq_rd_end_t;

  // Inside the input reader (acg_acq_rd): a word of SMP_PER_WORD input samples after its
  // carrier removal, with its dumps, from the code-rate NCO to the integrate and dump. The
  // mixed samples travel beside it as logic signed [SMP_PER_WORD][2][Y_W] ([.][0] I, [1] Q).
  localparam int unsigned RD_RK_W = $clog2(SMP_PER_WORD);  // rank of a dump within a word

  typedef struct packed {
    logic [SMP_PER_WORD-1:0]              dump;   // the sample ends a decimated sample
    logic [SMP_PER_WORD-1:0][RD_RK_W-1:0] rank;   // of each dump within the word, from 0
    logic                                 bnd;    // a block ends in the word
    logic [NCO_W-1:0]                     theta;  // theta1 of the next block
  } acg_acq_rd_tag_t;

  // x k modulo 2^w for k = 0 .. 8 with one adder at most (the reader's multiples of its pass
  // words, formed at the pass start).
  function automatic logic [NCO_W+2:0] rd_mul_small(logic [NCO_W+2:0] x, int unsigned k);
    unique case (k)
      0:       return '0;
      1:       return x;
      2:       return x << 1;
      3:       return (x << 1) + x;
      4:       return x << 2;
      5:       return (x << 2) + x;
      6:       return (x << 2) + (x << 1);
      7:       return (x << 3) - x;
      default: return x << 3;
    endcase
  endfunction

  // Post-integrator stream control, datapath -> post-integrator (valid only). The rotated
  // values travel beside it as logic signed [S][B][2][R_W] ([.][.][0] I, [1] Q).
  typedef struct packed {
    logic                        valid;
    logic [$clog2(MAX_TAPS)-1:0] j;          // cycle within the block (phase of the cell)
    logic                        coh_first;  // first block of a coherent interval
    logic                        coh_last;   // last block of a coherent interval
    logic                        nc_first;   // first coherent interval of the pass
    logic                        nc_last;    // last coherent interval of the pass
    logic                        pbuf;       // pass buffer
  } acg_acq_pi_t;

  // Job state of the acquisition control (acg_acq_jseq), read by the control's other parts.
  typedef enum logic [4:0] {
    ACQ_J_IDLE    = 5'd0,   // no job
    ACQ_J_CHECK   = 5'd1,   // descriptor checks, derived sizes
    ACQ_J_CHECK2  = 5'd2,   // pass count check
    ACQ_J_MOD     = 5'd3,   // N mod LC and G N mod LC
    ACQ_J_RUN     = 5'd4,   // search passes and their searches
    ACQ_J_NOISE   = 5'd5,   // NOISE = SUM / CNT
    ACQ_J_RATIO   = 5'd6,   // RATIO of the best entry
    ACQ_J_DECIDE  = 5'd7,   // detection
    ACQ_J_VPREP   = 5'd8,   // verification start phases
    ACQ_J_VRUN    = 5'd9,   // verification pass and its search
    ACQ_J_VRATIO  = 5'd10,  // RATIO of the verification winner
    ACQ_J_VDECIDE = 5'd11,  // confirmation
    ACQ_J_HOWAIT  = 5'd12,  // trackers reach the writer index, HO_STEP product
    ACQ_J_HOSEL   = 5'd13,  // winner's tracker
    ACQ_J_HOCHK   = 5'd14,  // handover values still in the buffer
    ACQ_J_DRAIN   = 5'd15,  // abort or overrun: datapath, post-integrator and divider empty
    ACQ_J_RESULT  = 5'd16,  // result, one cycle
    ACQ_J_VWAIT   = 5'd17   // MP mod LC count done
  } acg_acq_jst_e;

  // Search command, control -> post-integrator search (valid/ready).
  typedef struct packed {
    logic                pbuf;         // pass buffer to search
    logic [7:0]          pass;         // pass number p
    logic [ACQ_PH_W-1:0] win;          // cell phase of rank 0, j = 0 (W, or ph - 1 to verify)
    logic [2:0]          group;        // log2 G of the pass (log2 S for the verification)
    logic [ACQ_PH_W:0]   phase_count;  // valid cells have ph < phase_count (search passes)
    logic                verify;       // candidates only: section 0, j 0 .. 2, beta -1 .. 1
    logic                first;        // first search pass of the job: clear list, sums, flags
    logic [7:0]          dpass;        // Doppler pass d = p div NW (absolute bin x = d B + b)
    logic [2:0]          zc;           // exclusion zone: code cells (ACQ_PEAK_CFG, per job)
    logic [1:0]          zb;           // exclusion zone: bins
    logic [NC_W-1:0]     floor;        // FLOOR (ACQ_PEAK_FLOOR, per job)
    logic                map_dump;     // send the pass's MAG values to ring 2
    logic [7:0]          job_id;
  } acg_acq_srch_t;

  // Entry of the distinct peak list and of the group and job bests (formats chapter, section
  // Acquisition engine, cell key and order): the cell and its key fields. x is the absolute
  // bin {d, b}, zero-extended to the widest configuration's 8 + log2 MAX_BINS bits.
  localparam int unsigned ENT_G_W = 4;  // code group
  localparam int unsigned ENT_X_W = 8 + $clog2(MAX_BINS);  // absolute bin x = {d, b}

  typedef struct packed {
    logic [NC_W-1:0]     mag;
    logic [7:0]          pass;
    logic [ENT_G_W-1:0]  grp;
    logic [ACQ_PH_W-1:0] ph;
    logic [ENT_X_W-1:0]  x;
  } acg_acq_ent_t;

  // Key order K(c) > K(e): larger MAG, then lower pass, group, phase and bin (one compare of
  // the MAG with the tie fields appended, inverted).
  function automatic logic ent_key_gt(acg_acq_ent_t c, acg_acq_ent_t e);
    return {c.mag, ~c.pass, ~c.grp, ~c.ph, ~c.x} > {e.mag, ~e.pass, ~e.grp, ~e.ph, ~e.x};
  endfunction

  // Result form of an entry (0 when not valid); num_bins is the configuration's B, a power of
  // two, so that b is the low log2 B bits of x and the bin index is b - B / 2.
  function automatic acg_acq_peak_t ent_to_peak(acg_acq_ent_t e, logic v, int num_bins);
    acg_acq_peak_t p;
    p = '0;
    if (v) begin
      p.mag     = e.mag;
      p.pass    = e.pass;
      p.section = e.grp;
      p.phase   = e.ph;
      p.bin     = (8'(e.x) & 8'(num_bins - 1)) - 8'(num_bins / 2);
    end
    return p;
  endfunction

  // Integration memory organization: with more than two sections each pass buffer has its own
  // parity banks per section, so a pass buffer is searched while the other one computes;
  // otherwise both pass buffers share each bank and a search never overlaps a computation.
  // The rule needs one field of the configuration; the others are unused by design.
  // verilator lint_off UNUSEDSIGNAL
  function automatic bit split_pbuf(acg_cfg_t c);
    return c.acq_sections > 2;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
