// Result writer types

package fol_out_pkg;

  import fol_pkg::*;

  typedef enum logic [2:0] {
    OUT_IDLE    = 3'd0,
    OUT_ADDR    = 3'd1,
    OUT_PAYLOAD = 3'd2,
    OUT_STATUS  = 3'd3,
    OUT_DATA_B  = 3'd4,
    OUT_COMP    = 3'd5,
    OUT_DONE    = 3'd6
  } out_state_e;

  localparam int PAYLOAD_BYTES_W = 8;
  localparam int STATUS_BEATS = 4;

  // Configuration fields read by fol_out
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  payload_base;
    logic [AXI_ADDR_W-1:0]  status_base;
    logic [AXI_ADDR_W-1:0]  comp_base;
    logic [COMP_LOG2_W-1:0] comp_log2;
    logic [COMP_IDX_W-1:0]  comp_tail;
  } out_cfg_t;

endpackage
