// Spill types

package fol_spill_pkg;

  import fol_pkg::*;

  localparam int HALF_SYMS = 16;
  localparam int STAGE_SYMS = 2 * HALF_SYMS;
  localparam int STAGE_W = HALF_SYMS * LLR_W;
  localparam int STAGE_WORDS = NUM_CH * 2;
  localparam int STAGE_ADDR_W = CH_W + 1;
  localparam int REQ_DEPTH = 16;
  localparam int HDR_DEPTH = 8;
  localparam int TRK_DEPTH = 24;
  localparam int HDR_TRK_DEPTH = 10;
  // Queued or engine writes at which result writes of fol_out wait
  localparam int PRIORITY_REQS = 4;
  localparam int HDR_BODY_W = 224;
  localparam int RING_PAGE_UNITS_LOG2 = 7;

  // Slot phases shared by the token path and the ring-state port
  localparam logic [SLOT_CNT_W-1:0] PHASE_LAST = SLOT_CNT_W'(SLOT_CYCLES - 1);
  localparam logic [SLOT_CNT_W-1:0] PH_READ = SLOT_CNT_W'(14);
  localparam logic [SLOT_CNT_W-1:0] PH_COMMIT = SLOT_CNT_W'(18);
  // Other ring-state accesses take three cycles and must end before PH_READ
  localparam logic [SLOT_CNT_W-1:0] PH_OP_LAST = PH_READ - SLOT_CNT_W'(3);

  // Per-channel ring state, one RAM word
  typedef struct packed {
    logic [RING_OFF_W-1:0] wr_pos;
    logic [RING_OFF_W-1:0] used;
    logic [RSV_W-1:0]      cur_size;
    logic [RING_OFF_W-1:0] pend_off;
    logic [RSV_W-1:0]      pend_size;
    logic [SEQ_W-1:0]      pend_seq;
    logic                  pend_err;
    logic                  pend_aborted;
  } ring_state_t;

  // Queued write: a half of symbols or a header
  typedef struct packed {
    logic [CH_W-1:0]       ch;
    logic                  is_hdr;
    logic                  aborted;
    logic [RING_OFF_W-1:0] pos;
    logic                  sub;
  } wr_req_t;

  // Header buffer entry
  typedef struct packed {
    logic [HDR_BODY_W-1:0] body;
    logic [RSV_W-1:0]      size;
  } hdr_buf_t;

  // Write waiting for its response
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic            is_hdr;
  } wr_sent_t;

  // Header write waiting for its response, and the burst it finishes
  typedef struct packed {
    logic [CH_W-1:0]       ch;
    logic                  is_hdr;
    logic                  aborted;
    logic [RING_OFF_W-1:0] hdr_off;
    logic [RSV_W-1:0]      size;
    logic [SEQ_W-1:0]      seq;
  } wr_trk_t;

  // Job placement states
  typedef enum logic [1:0] {
    JOB_IDLE  = 2'd0,
    JOB_OFFER = 2'd1,
    JOB_OP    = 2'd2,
    JOB_WAIT  = 2'd3
  } job_state_e;

  // Pending-slot admission states
  typedef enum logic [1:0] {
    ADM_IDLE  = 2'd0,
    ADM_OP    = 2'd1,
    ADM_WAIT  = 2'd2,
    ADM_OFFER = 2'd3
  } adm_state_e;

  // Ring-state accesses other than the token's
  typedef enum logic [1:0] {
    OP_PEND   = 2'd0,
    OP_REWIND = 2'd1,
    OP_FREE   = 2'd2,
    OP_ADMIT  = 2'd3
  } op_kind_e;

  // Steps of one such access
  typedef enum logic [1:0] {
    OP_STEP_IDLE  = 2'd0,
    OP_STEP_TAKE  = 2'd1,
    OP_STEP_WRITE = 2'd2
  } op_step_e;

  // Write engine states
  typedef enum logic [1:0] {
    ENG_IDLE = 2'd0,
    ENG_DATA = 2'd1,
    ENG_ADDR = 2'd2,
    ENG_SEND = 2'd3
  } eng_state_e;

  // Configuration fields read by fol_spill
  typedef struct packed {
    logic [K_W-1:0]       k;
    logic [7:0]           d;
    logic [4:0]           p;
    logic [5:0]           lead_len;
    logic [LEAD_MAX-1:0]  lead_pat;
    logic [PILOT_MAX-1:0] pilot_pat;
    logic [GEN_W-1:0]     gen0;
    logic [GEN_W-1:0]     gen1;
    logic [QPP_W-1:0]     f1;
    logic [QPP_W-1:0]     f2;
    logic [ITER_W-1:0]    iter_limit;
  } spill_prof_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]               ring_base;
    logic [RING_SIZE_W-1:0]              ring_size;
    spill_prof_t [NUM_PROFILES-1:0][1:0] prof;
  } spill_cfg_t;

endpackage
