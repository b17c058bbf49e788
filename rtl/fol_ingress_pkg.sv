// Sample intake types

package fol_ingress_pkg;

  import fol_pkg::*;

  // Configuration fields read by fol_ingress
  typedef struct packed {
    logic                          enable;
    logic                          quiesce;
    logic [NUM_CH-1:0]             ch_enable;
    logic [NUM_CH-1:0][PROF_W-1:0] ch_profile;
  } ingress_cfg_t;

endpackage
