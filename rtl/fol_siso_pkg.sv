// Decoder engine types

package fol_siso_pkg;

  import fol_pkg::*;

  // Metric widths
  localparam int MET_W = 10;
  localparam int COR_W = MAXSTAR_W;
  localparam int BR_W = 10;
  localparam int SUM_W = 13;
  localparam int OUT_W = 14;
  localparam logic signed [OUT_W-1:0] EMPTY_MAX = -2048;
  localparam int EXT_MAX = 31;

  // Trellis and window sizes
  localparam int INNER_STATES = 4;
  localparam int INNER_STATE_W = $clog2(INNER_STATES);
  localparam int OUTER_STATE_W = $clog2(OUTER_STATES);
  localparam int NUM_ACS = 8;
  localparam int NUM_LANES = 2;
  localparam int STEP_W = $clog2(WIN);
  localparam int WIN_IDX_W = 7;
  localparam int NUM_BANKS = 3;
  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BUF_HALVES = 2;
  localparam int ROW_W = STEP_W + 1;

  // Window memory layout. Each RAM holds half the outer states, or two
  // inner banks (low RAM) or one (high RAM) in the low bits.
  localparam int ALPHA_W = OUTER_STATES * MET_W;
  localparam int ALPHA_RAMS = 2;
  localparam int ALPHA_RAM_W = ALPHA_W / ALPHA_RAMS;

  // Input buffer entry. Inner steps hold the channel LLR in llr and the a
  // priori LLR or, at pilot steps, the known sign bit in aux. Outer steps
  // hold A0 in llr and A1 in aux.
  typedef struct packed {
    logic                    pilot;
    logic signed [LLR_W-1:0] llr;
    logic signed [LLR_W-1:0] aux;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  typedef logic signed [MET_W-1:0] met_t;
  typedef logic [COR_W-1:0] cor_t;
  typedef logic signed [BR_W-1:0] br_t;
  typedef logic signed [OUT_W-1:0] out_t;

  typedef enum logic [1:0] {
    REC_IDLE = 2'd0,
    REC_FWD  = 2'd1,
    REC_WARM = 2'd2,
    REC_BWD  = 2'd3
  } rec_e;

  // Half-iteration states
  typedef enum logic [1:0] {
    HALF_IDLE = 2'd0,
    HALF_RUN  = 2'd1,
    HALF_DONE = 2'd2
  } half_e;

  // One issued step of a lane
  typedef struct packed {
    logic                  valid;
    rec_e                  rec;
    logic [WIN_IDX_W-1:0]  win;
    logic [STEP_W-1:0]     step;
    logic                  first;
    logic                  last;
    logic                  beat;
    logic                  buf_sel;
    logic [BANK_IDX_W-1:0] bank;
    logic                  end_init;
    logic                  chain;
  } tag_t;

  // Job fields held for one half
  typedef struct packed {
    logic                    outer;
    logic                    iter0;
    logic [K_W-1:0]          k;
    logic [CODED_W-1:0]      coded;
    logic [WIN_IDX_W-1:0]    last_win;
    logic [STEP_W-1:0]       last_step;
    logic [GEN_W-1:0]        gen0;
    logic [GEN_W-1:0]        gen1;
    logic signed [ISI_W-1:0] isi_w;
    logic [1:0]              start_state;
  } half_cfg_t;

  // Coded bit of a generator for input u and state (u(k-1), ..., u(k-4))
  function automatic logic parity_bit(input logic [GEN_W-1:0] gen, input logic in_bit,
                                      input logic [OUTER_STATE_W-1:0] state);
    return ^(gen &{in_bit, state});
  endfunction

  function automatic out_t max2(input out_t a, input out_t b);
    return (a > b) ? a : b;
  endfunction

  // Round half up and saturate to the extrinsic range
  function automatic logic [EXT_W-1:0] ext_of(input out_t diff);
    out_t half;
    half = (diff + out_t'(1)) >>> 1;
    if (half > out_t'(EXT_MAX)) begin
      return EXT_W'(EXT_MAX);
    end else if (half < out_t'(-EXT_MAX)) begin
      return EXT_W'(-EXT_MAX);
    end
    return half[EXT_W-1:0];
  endfunction

  // Configuration fields read by fol_siso
  typedef struct packed {logic [MAXSTAR_ENTRIES-1:0][MAXSTAR_W-1:0] maxstar;} siso_cfg_t;

endpackage
