// APB4 register file

module fol_regs
  import fol_pkg::*;
#(
    parameter bit FADE_EN = 1'b1,
    parameter bit MAXSTAR_EN = 1'b1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // APB4
    input  logic                   i_apb_psel,
    input  logic                   i_apb_penable,
    input  logic                   i_apb_pwrite,
    input  logic  [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic  [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic  [           3:0] i_apb_pstrb,
    input  logic  [           2:0] i_apb_pprot,
    output logic                   o_apb_pready,
    output logic  [APB_DATA_W-1:0] o_apb_prdata,
    output logic                   o_apb_pslverr,
    // Configuration
    output cfg_t                   o_cfg,
    output logic  [    NUM_CH-1:0] o_ch_reset,
    // Profile copy holders
    input  logic                   i_hold_acq_valid,
    input  logic  [    PROF_W-1:0] i_hold_acq_prof,
    input  logic                   i_hold_acq_copy,
    input  logic                   i_hold_rel_valid,
    input  logic  [    PROF_W-1:0] i_hold_rel_prof,
    input  logic                   i_hold_rel_copy,
    // Profile checker in fol_ilv
    output logic                   o_chk_start,
    output prof_t                  o_chk_prof,
    input  logic                   i_chk_done,
    input  logic                   i_chk_ok,
    // Status and counters
    input  logic                   i_init_done,
    input  logic                   i_idle,
    input  evt_t                   i_evt,
    input  logic  [      CH_W-1:0] i_overflow_ch,
    input  logic  [COMP_IDX_W-1:0] i_comp_head,
    input  logic                   i_stat_busy,
    input  logic                   i_stat_iter_done,
    input  logic  [       K_W-1:0] i_stat_k,
    // Interrupt
    output logic                   o_irq
);

  // Stub body
  assign o_apb_pready = 1'b1;
  assign o_apb_prdata = '0;
  assign o_apb_pslverr = 1'b0;
  assign o_cfg = '0;
  assign o_ch_reset = '0;
  assign o_chk_start = 1'b0;
  assign o_chk_prof = '0;
  assign o_irq = 1'b0;

endmodule
