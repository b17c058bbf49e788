// Acquisition and synchronization chain

module fol_front_tb
  import fol_pkg::*;
  import fol_acq_pkg::*;
  import fol_sync_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  acq_cfg_t               i_acq_cfg,
    input  sync_cfg_t              i_sync_cfg,
    input  logic                   i_slot,
    input  fe_tok_t                i_tok,
    output fe_tok_t                o_tok,
    output logic                   o_evt_detect,
    output logic                   o_hold_acq_valid,
    output logic      [PROF_W-1:0] o_hold_acq_prof,
    output logic                   o_hold_acq_copy
);

  fe_tok_t tok_acq;

  fol_acq u_acq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_acq_cfg),
      .i_slot          (i_slot),
      .i_tok           (i_tok),
      .o_tok           (tok_acq),
      .o_hold_acq_valid(o_hold_acq_valid),
      .o_hold_acq_prof (o_hold_acq_prof),
      .o_hold_acq_copy (o_hold_acq_copy),
      .o_evt_detect    (o_evt_detect)
  );

  fol_sync u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (i_sync_cfg),
      .i_slot (i_slot),
      .i_tok  (tok_acq),
      .o_tok  (o_tok)
  );

endmodule
