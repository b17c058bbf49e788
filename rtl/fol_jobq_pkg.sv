// Job queue types

package fol_jobq_pkg;

  import fol_pkg::*;

  // Working banks, eight LLRs per word
  localparam int NUM_BANKS = 2;
  localparam int BANK_LANES = AXI_DATA_W / 8;
  localparam int BANK_WORDS = MAX_SYMS / BANK_LANES;
  localparam int BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int BANK_W = BANK_LANES * LLR_W;
  localparam int LANE_W = $clog2(BANK_LANES);

  // Fetch reads
  localparam int HDR_BEATS = HDR_BYTES / AXI_STRB_W;
  localparam int UNIT_BEATS = RING_UNIT_BYTES / AXI_STRB_W;
  localparam int MAX_BURST = 16;
  localparam int MAX_OUTSTANDING = 4;
  localparam int OUTST_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int BURST_W = $clog2(MAX_BURST + 1);
  localparam int JOB_BEATS_W = RSV_W + $clog2(UNIT_BEATS);
  localparam int RING_BEATS_W = RING_SIZE_W + 12 - $clog2(AXI_STRB_W);
  localparam int PAGE_BEATS_W = 12 - $clog2(AXI_STRB_W);

  // Result order queue
  localparam int ORD_DEPTH = 4;
  localparam int ORD_PTR_W = $clog2(ORD_DEPTH);
  localparam int ORD_CNT_W = $clog2(ORD_DEPTH + 1);

  // Queue head states
  typedef enum logic [3:0] {
    HEAD_IDLE,
    HEAD_READ,
    HEAD_WAIT_BANK,
    HEAD_BASE,
    HEAD_ADDR,
    HEAD_FETCH,
    HEAD_RETURN,
    HEAD_ORDER
  } head_state_e;

  // Decode states
  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_INNER_START,
    DEC_INNER,
    DEC_WAIT_BANK,
    DEC_OUTER,
    DEC_FINISH
  } dec_state_e;

  // Queue entry fields kept in RAM. The channel and aborted flag stay in flops.
  typedef struct packed {
    logic [RING_OFF_W-1:0] hdr_off;
    logic [RSV_W-1:0]      size;
    logic                  err;
    logic [SEQ_W-1:0]      seq;
  } qent_t;

  // Header fields that go into the result
  typedef struct packed {
    logic [15:0] snr;
    logic [15:0] freq;
    logic [15:0] timing;
  } res_info_t;

  // Decoder and result fields of a fetched job
  typedef struct packed {
    dec_job_t  dec;
    res_info_t info;
  } bank_job_t;

  // Job in the result order queue: a fetched job in a bank, or a finished one
  typedef struct packed {
    logic             in_bank;
    logic             bank;
    logic [CH_W-1:0]  ch;
    logic [SEQ_W-1:0] seq;
    status_e          status;
  } ord_tok_t;

  // Header bits that fol_jobq reads. The fetch passes on only these, so the
  // flops of the other header bits have no load and are removed. The bits
  // above K, the spilled-symbol count, f1 and f2 are ignored, also by the
  // header check.
  localparam hdr_t HDR_READ_MASK = '{
      timing: '1,
      freq: '1,
      isi_w: '1,
      snr: '1,
      pilot_pat: '1,
      f2: 16'(2 ** QPP_W - 1),
      f1: 16'(2 ** QPP_W - 1),
      gen1: 8'(2 ** GEN_W - 1),
      gen0: 8'(2 ** GEN_W - 1),
      iter_state: 8'h3F,
      p: 8'h1F,
      d: '1,
      k: 16'(2 ** K_W - 1),
      num_syms: 16'(2 ** SYM_W - 1),
      default: '0
  };

  // Header fields to decoder and result fields. The flags, channel, sequence,
  // lead length, LLR scale and reserved bytes are not used by the decoder.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_job_t parse_header(input hdr_t hdr);
    bank_job_t job;
    job.dec.k           = hdr.k[K_W-1:0];
    job.dec.num_syms    = hdr.num_syms[SYM_W-1:0];
    job.dec.d           = hdr.d;
    job.dec.p           = hdr.p[4:0];
    job.dec.pilot_pat   = hdr.pilot_pat;
    job.dec.start_state = hdr.iter_state[5:4];
    job.dec.gen0        = hdr.gen0[GEN_W-1:0];
    job.dec.gen1        = hdr.gen1[GEN_W-1:0];
    job.dec.f1          = hdr.f1[QPP_W-1:0];
    job.dec.f2          = hdr.f2[QPP_W-1:0];
    job.dec.iter_limit  = hdr.iter_state[ITER_W-1:0];
    job.dec.isi_w       = hdr.isi_w;
    job.info.snr        = hdr.snr;
    job.info.freq       = hdr.freq;
    job.info.timing     = hdr.timing;
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Abort match on a channel
  function automatic logic abort_hit(input logic valid, input logic [CH_W-1:0] abort_ch,
                                     input logic [CH_W-1:0] ch);
    return valid && (abort_ch == ch);
  endfunction

  // Configuration fields read by fol_jobq
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  ring_base;
    logic [RING_SIZE_W-1:0] ring_size;
  } jobq_cfg_t;

endpackage
