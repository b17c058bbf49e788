// Register map and result layout

package fol_regs_pkg;

  import fol_pkg::*;

  // Identification
  localparam logic [31:0] ID_VALUE = 32'h464F_4C52;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;

  // Control block
  localparam int REG_ID = 'h000;
  localparam int REG_FEATURE = 'h004;
  localparam int REG_CTRL = 'h008;
  localparam int REG_STATUS = 'h00C;
  localparam int REG_COMMIT = 'h010;
  localparam int REG_INT_STATUS = 'h014;
  localparam int REG_INT_ENABLE = 'h018;
  localparam int REG_OUT_ERR_IDX = 'h01C;

  // Front-end settings
  localparam int REG_ACQ_THR = 'h044;
  localparam int REG_NOISE_SHIFT = 'h048;
  localparam int REG_LOOP_GAIN = 'h04C;
  localparam int REG_DOPPLER_RATE_MAX = 'h050;
  localparam int REG_FADE_SHIFT = 'h054;
  localparam int REG_FADE_SLOPE_MAX = 'h058;
  localparam int REG_SNR_SHIFT = 'h05C;
  localparam int REG_LLR_SCALE_MAX = 'h060;
  localparam int REG_MAXSTAR = 'h064;

  // Memory layout
  localparam int REG_RING_BASE_LO = 'h080;
  localparam int REG_RING_BASE_HI = 'h084;
  localparam int REG_RING_SIZE = 'h088;
  localparam int REG_PAYLOAD_BASE_LO = 'h090;
  localparam int REG_PAYLOAD_BASE_HI = 'h094;
  localparam int REG_STATUS_BASE_LO = 'h098;
  localparam int REG_STATUS_BASE_HI = 'h09C;
  localparam int REG_COMP_BASE_LO = 'h0A0;
  localparam int REG_COMP_BASE_HI = 'h0A4;
  localparam int REG_COMP_LOG2 = 'h0A8;
  localparam int REG_COMP_HEAD = 'h0AC;
  localparam int REG_COMP_TAIL = 'h0B0;

  // Channel arrays, one word per 32 channels or per 8 profile selects
  localparam int REG_CH_ENABLE = 'h0C0;
  localparam int REG_CH_RESET = 'h0D0;
  localparam int REG_CH_OVERFLOW = 'h0E0;
  localparam int REG_CH_PROFILE = 'h100;
  localparam int CH_WORDS = NUM_CH / 32;
  localparam int CH_PROFILE_WORDS = NUM_CH / 8;

  // Profile shadow, holder counts and copies
  localparam int REG_PROF_SHADOW = 'h140;
  localparam int REG_PROF_HOLD = 'h160;
  localparam int REG_PROF_COPY = 'h400;
  localparam int PROF_WORDS = 7;
  localparam int PROF_HOLD_WORDS = NUM_PROFILES / 2;

  // Word index inside a profile block
  localparam int PW_K = 0;
  localparam int PW_FRAME = 1;
  localparam int PW_LEAD = 2;
  localparam int PW_PILOT = 3;
  localparam int PW_CODE = 4;
  localparam int PW_QPP = 5;
  localparam int PW_VERIFY = 6;

  // Coefficient tables
  localparam int REG_MF_COEF = 'h180;
  localparam int REG_ACQ_REF = 'h200;
  localparam int ACQ_REF_WORDS = ACQ_HIST * 2 * ACQ_REF_W / 32;

  // Counters, event counters in evt_t order from the first field
  localparam int REG_CNT_EVT = 'h300;
  localparam int NUM_EVT = $bits(evt_t);
  localparam int REG_CNT_BUSY_LO = 'h340;
  localparam int REG_CNT_BUSY_HI = 'h344;
  localparam int REG_CNT_ITER_BITS_LO = 'h348;
  localparam int REG_CNT_ITER_BITS_HI = 'h34C;
  localparam int WIDE_CNT_W = 48;

  // CTRL and STATUS fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_QUIESCE = 1;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_INIT_DONE = 1;
  localparam int STATUS_COMMIT_PENDING = 4;
  localparam int STATUS_COMMIT_RESULT = 5;
  localparam int STATUS_COMMIT_PROF = 8;

  // Commit outcome
  typedef enum logic [1:0] {
    COMMIT_NONE    = 2'd0,
    COMMIT_DONE    = 2'd1,
    COMMIT_BUSY    = 2'd2,
    COMMIT_INVALID = 2'd3
  } commit_e;

  // Interrupt sources
  localparam int INT_JOB_DONE = 0;
  localparam int INT_OVERFLOW = 1;
  localparam int INT_RING_FULL = 2;
  localparam int INT_PEND_DROP = 3;
  localparam int INT_SPILL_ERR = 4;
  localparam int INT_OUT_ERR = 5;
  localparam int INT_FETCH_ERR = 6;
  localparam int INT_COMMIT = 7;
  localparam int INT_JOB_ABORTED = 8;
  localparam int NUM_INT = 9;

  // Register limits
  localparam int RING_SIZE_MAX = 256;
  localparam int HOLD_W = 8;

  // Default profile: K = 64 gives N = 168, and (101, 42) is a QPP bijection on it
  localparam prof_t PROF_DEFAULT = '{
      k: K_W'(64),
      d: 8'd32,
      p: 5'd4,
      lead_len: 6'd24,
      lead_pat: LEAD_MAX'(32'h00B5_A6C3),
      pilot_pat: PILOT_MAX'(16'h0006),
      gen0: GEN_W'(5'o23),
      gen1: GEN_W'(5'o35),
      f1: QPP_W'(101),
      f2: QPP_W'(42),
      iter_limit: ITER_W'(6),
      verify_thr: 16'h4000
  };

  // Completion entry flag inside comp_entry_t.reserved_flags
  localparam int COMP_FLAG_WRITE_ERR = 0;

  // Software-written fields, in one flop group
  typedef struct packed {
    logic                                      enable;
    logic                                      quiesce;
    logic [NUM_INT-1:0]                        int_enable;
    logic [15:0]                               acq_thr;
    logic [3:0]                                noise_shift;
    logic [3:0]                                carrier_kp;
    logic [3:0]                                carrier_ki;
    logic [3:0]                                carrier_kr;
    logic [3:0]                                timing_kp;
    logic [3:0]                                timing_ki;
    logic [15:0]                               doppler_rate_max;
    logic [3:0]                                fade_shift;
    logic [15:0]                               fade_slope_max;
    logic [3:0]                                snr_shift;
    logic [7:0]                                llr_scale_max;
    logic [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] maxstar;
    logic [AXI_ADDR_W-1:0]                     ring_base;
    logic [RING_SIZE_W-1:0]                    ring_size;
    logic [AXI_ADDR_W-1:0]                     payload_base;
    logic [AXI_ADDR_W-1:0]                     status_base;
    logic [AXI_ADDR_W-1:0]                     comp_base;
    logic [COMP_LOG2_W-1:0]                    comp_log2;
    logic [COMP_IDX_W-1:0]                     comp_tail;
    logic [NUM_CH-1:0]                         ch_enable;
    logic [NUM_CH-1:0][PROF_W-1:0]             ch_profile;
    logic [MF_TAPS-1:0][COEF_W-1:0]            mf_coef;
    logic [ACQ_HIST-1:0][1:0][ACQ_REF_W-1:0]   acq_ref;
    prof_t                                     shadow;
  } rw_regs_t;

  // Low address bits that read as zero
  localparam int RING_BASE_ALIGN = 12;
  localparam int PAYLOAD_BASE_ALIGN = 7;
  localparam int STATUS_BASE_ALIGN = 5;
  localparam int COMP_BASE_ALIGN = 3;

  // Merge written bytes into a word
  function automatic logic [31:0] apb_merge(logic [31:0] old_value, logic [31:0] wdata,
                                            logic [3:0] strb);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strb[b] ? wdata[8*b+:8] : old_value[8*b+:8];
    end
    return value;
  endfunction

  // Read one word of a profile block
  function automatic logic [31:0] prof_read(prof_t prof, logic [2:0] word);
    logic [31:0] value;
    value = '0;
    case (word)
      3'(PW_K):      value[K_W-1:0] = prof.k;
      3'(PW_FRAME): begin
        value[7:0]   = prof.d;
        value[12:8]  = prof.p;
        value[21:16] = prof.lead_len;
      end
      3'(PW_LEAD):   value = prof.lead_pat;
      3'(PW_PILOT):  value[PILOT_MAX-1:0] = prof.pilot_pat;
      3'(PW_CODE): begin
        value[GEN_W-1:0]  = prof.gen0;
        value[8+:GEN_W]   = prof.gen1;
        value[16+:ITER_W] = prof.iter_limit;
      end
      3'(PW_QPP): begin
        value[QPP_W-1:0] = prof.f1;
        value[16+:QPP_W] = prof.f2;
      end
      3'(PW_VERIFY): value[15:0] = prof.verify_thr;
      default:       value = '0;
    endcase
    return value;
  endfunction

  // Write one word of a profile block
  function automatic prof_t prof_write(prof_t prof, logic [2:0] word, logic [31:0] value);
    prof_t result;
    result = prof;
    case (word)
      3'(PW_K):      result.k = value[K_W-1:0];
      3'(PW_FRAME): begin
        result.d        = value[7:0];
        result.p        = value[12:8];
        result.lead_len = value[21:16];
      end
      3'(PW_LEAD):   result.lead_pat = value;
      3'(PW_PILOT):  result.pilot_pat = value[PILOT_MAX-1:0];
      3'(PW_CODE): begin
        result.gen0       = value[GEN_W-1:0];
        result.gen1       = value[8+:GEN_W];
        result.iter_limit = value[16+:ITER_W];
      end
      3'(PW_QPP): begin
        result.f1 = value[QPP_W-1:0];
        result.f2 = value[16+:QPP_W];
      end
      3'(PW_VERIFY): result.verify_thr = value[15:0];
      default:       result = prof;
    endcase
    return result;
  endfunction

endpackage
