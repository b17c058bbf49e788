// Interleaver and decision bank types

package fol_ilv_pkg;

  import fol_pkg::*;

  // Store sizes
  localparam int EXT_DEPTH = MAX_CODED;
  localparam int DEC_BYTES = (MAX_K + CRC_BITS) / 8;
  localparam int DEC_ADDR_W = $clog2(DEC_BYTES);
  localparam int MAP_DEPTH = 2112;
  localparam int SNAP_DEPTH = 4;

  // Decision windows of 32 information bits
  localparam int WIN_W = K_W - $clog2(WIN);
  localparam int WIN_BYTES = WIN / 8;

  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  // Profile check states
  typedef enum logic [2:0] {
    CHK_IDLE,
    CHK_RANGE,
    CHK_SWEEP,
    CHK_GEN,
    CHK_DRAIN,
    CHK_DONE
  } chk_state_e;

  // Profile fields held by the check
  typedef struct packed {
    logic [K_W-1:0]    k;
    logic [7:0]        d;
    logic [4:0]        p;
    logic [5:0]        lead_len;
    logic [QPP_W-1:0]  f1;
    logic [QPP_W-1:0]  f2;
    logic [ITER_W-1:0] iter_limit;
  } chk_prof_t;

  // Window snapshot of the forward generator, taken at a window's top index
  typedef struct packed {
    logic [CODED_W-1:0] idx;
    logic [QPP_W-1:0]   pi;
    logic [QPP_W-1:0]   g_prev;
  } qpp_snap_t;

  // Sum of two residues below n, reduced by one subtraction
  function automatic logic [QPP_W-1:0] mod_add(input logic [QPP_W-1:0] a, input logic [QPP_W-1:0] b,
                                               input logic [QPP_W-1:0] n);
    logic [QPP_W:0] sum;
    logic [QPP_W:0] diff;
    sum  = {1'b0, a} + {1'b0, b};
    diff = sum - {1'b0, n};
    return diff[QPP_W] ? sum[QPP_W-1:0] : diff[QPP_W-1:0];
  endfunction

  // Difference of two residues below n, corrected by one addition
  function automatic logic [QPP_W-1:0] mod_sub(input logic [QPP_W-1:0] a, input logic [QPP_W-1:0] b,
                                               input logic [QPP_W-1:0] n);
    logic [QPP_W:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    return diff[QPP_W] ? diff[QPP_W-1:0] + n : diff[QPP_W-1:0];
  endfunction

  // CRC-16 over one byte, bit 0 first
  function automatic logic [15:0] crc16_byte(input logic [15:0] crc, input logic [7:0] data);
    logic [15:0] c;
    logic        feedback;
    c = crc;
    for (int i = 0; i < 8; i++) begin
      feedback = c[15] ^ data[i];
      c = {c[14:0], 1'b0};
      if (feedback) begin
        c = c ^ CRC_POLY;
      end
    end
    return c;
  endfunction

  // Coded bits of a block of K information bits
  function automatic logic [CODED_W-1:0] coded_len(input logic [K_W-1:0] k);
    return CODED_W'({k, 1'b0}) + CODED_W'(2 * (CRC_BITS + TAIL_BITS));
  endfunction

endpackage
