// Sample intake and channel context

module fol_ingress
  import fol_pkg::*;
#(
    parameter int FE_STAGES = 5
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  cfg_t                 i_cfg,
    // Sample stream
    input  logic                 i_s_axis_tvalid,
    output logic                 o_s_axis_tready,
    input  logic    [      31:0] i_s_axis_tdata,
    input  logic    [  CH_W-1:0] i_s_axis_tuser,
    // Channel reset requests
    input  logic    [NUM_CH-1:0] i_ch_reset,
    // Slot pipeline
    output logic                 o_slot,
    output fe_tok_t              o_tok,
    input  fe_tok_t              i_wb_tok,
    // Profile copy releases
    output logic                 o_hold_rel_valid,
    output logic    [PROF_W-1:0] o_hold_rel_prof,
    output logic                 o_hold_rel_copy,
    // Overflow
    output logic                 o_evt_overflow,
    output logic    [  CH_W-1:0] o_evt_overflow_ch,
    output logic                 o_init_done
);

  // Stub body
  assign o_s_axis_tready = 1'b0;
  assign o_slot = 1'b0;
  assign o_tok = '0;
  assign o_hold_rel_valid = 1'b0;
  assign o_hold_rel_prof = '0;
  assign o_hold_rel_copy = 1'b0;
  assign o_evt_overflow = 1'b0;
  assign o_evt_overflow_ch = '0;
  assign o_init_done = 1'b0;

endmodule
