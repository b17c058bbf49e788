// Completions of the result writer, once each and in order

module out_once_fv
  import fol_pkg::*;
  import fol_out_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [ AXI_ADDR_W-1:0] i_payload_base,
    input logic [ AXI_ADDR_W-1:0] i_status_base,
    input logic [ AXI_ADDR_W-1:0] i_comp_base,
    input logic [COMP_LOG2_W-1:0] i_comp_log2,
    input logic [ COMP_IDX_W-1:0] i_comp_tail,
    input logic                   i_res_valid,
    input res_t                   i_res,
    input logic                   i_dec_rd_valid,
    input logic [            7:0] i_dec_rd_data,
    input logic                   i_aw_ready,
    input logic                   i_w_ready,
    input logic                   i_b_valid,
    input logic [            1:0] i_b_resp,
    input logic                   i_quiesce
);

  localparam logic [2:0] ST_IDLE = 3'd0;

  out_cfg_t                  cfg;
  logic                      res_ready;
  logic                      started_r = 1'b0;
  logic                      held_r;
  res_t                      res_r;
  logic     [     SEQ_W-1:0] take_cnt_r;
  logic     [     SEQ_W-1:0] done_cnt_r;
  logic                      take;
  logic                      job_done;

  // Unused outputs of the unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      dec_rd_en;
  logic     [           6:0] dec_rd_addr;
  logic                      bank_released;
  logic                      aw_valid;
  axi_a_t                    aw;
  logic                      w_valid;
  axi_w_t                    w;
  logic                      b_ready;
  logic     [COMP_IDX_W-1:0] comp_head;
  logic                      idle;
  logic                      evt_out_err;
  logic                      evt_early_stop;
  logic                      evt_crc_fail;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cfg              = '0;
    cfg.payload_base = i_payload_base;
    cfg.status_base  = i_status_base;
    cfg.comp_base    = i_comp_base;
    cfg.comp_log2    = i_comp_log2;
    cfg.comp_tail    = i_comp_tail;
  end

  fol_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_res_valid     (i_res_valid),
      .o_res_ready     (res_ready),
      .i_res           (i_res),
      .o_dec_rd_en     (dec_rd_en),
      .o_dec_rd_addr   (dec_rd_addr),
      .i_dec_rd_valid  (i_dec_rd_valid),
      .i_dec_rd_data   (i_dec_rd_data),
      .o_bank_released (bank_released),
      .o_aw_valid      (aw_valid),
      .i_aw_ready      (i_aw_ready),
      .o_aw            (aw),
      .o_w_valid       (w_valid),
      .i_w_ready       (i_w_ready),
      .o_w             (w),
      .i_b_valid       (i_b_valid),
      .o_b_ready       (b_ready),
      .i_b_resp        (i_b_resp),
      .o_comp_head     (comp_head),
      .i_quiesce       (i_quiesce),
      .o_idle          (idle),
      .o_evt_job_done  (job_done),
      .o_evt_out_err   (evt_out_err),
      .o_evt_early_stop(evt_early_stop),
      .o_evt_crc_fail  (evt_crc_fail)
  );

  // Reset in the first cycle only
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (i_rst_n == started_r);

  // Offer results numbered in order and hold each one until it is taken
  assign take = i_res_valid && res_ready;
  always_comb assume (!i_res_valid || i_res.seq == take_cnt_r);
  always_comb if (held_r) assume (i_res_valid && i_res == res_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= 1'b0;
      take_cnt_r <= '0;
      done_cnt_r <= '0;
    end else begin
      held_r <= i_res_valid && !res_ready;
      res_r  <= i_res;
      if (take) begin
        take_cnt_r <= take_cnt_r + 1'b1;
      end
      if (job_done) begin
        done_cnt_r <= done_cnt_r + 1'b1;
      end
    end
  end

  // Check that a result is taken only after the previous one is published
  a_one_at_a_time :
  assert property (@(posedge i_clk) !i_rst_n || !take || done_cnt_r == take_cnt_r);

  // Check that each publish is of the latest result taken, once
  a_publish_once :
  assert property (@(posedge i_clk) !i_rst_n || !job_done ||
                   (done_cnt_r + 1'b1 == take_cnt_r && u_out.res_r.seq == done_cnt_r));

`ifndef FOL_BMC
  // Induction lemmas
  l_busy :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_out.state_r == ST_IDLE ? done_cnt_r == take_cnt_r :
                    done_cnt_r + 1'b1 == take_cnt_r));

  l_held :
  assert property (@(posedge i_clk) !i_rst_n || u_out.state_r == ST_IDLE ||
                   u_out.res_r.seq == done_cnt_r);

  l_state :
  assert property (@(posedge i_clk) !i_rst_n || u_out.state_r <= 3'd6);
`endif

endmodule
