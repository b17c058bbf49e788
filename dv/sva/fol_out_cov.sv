// Result and write-response cover points bound into fol_out

module fol_out_cov
  import fol_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_res_valid,
    input logic       i_res_ready,
    input res_t       i_res,
    input logic       i_b_valid,
    input logic       i_b_ready,
    input logic [1:0] i_b_resp
);

  logic res_fire;
  logic b_fire;

  assign res_fire = i_res_valid && i_res_ready;
  assign b_fire   = i_b_valid && i_b_ready;

  // Result status
  c_status_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) res_fire && i_res.status == STATUS_OK);
  c_status_crc_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) res_fire && i_res.status == STATUS_CRC_FAIL);
  c_status_spill_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) res_fire && i_res.status == STATUS_SPILL_ERROR);
  c_status_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) res_fire && i_res.status == STATUS_ABORTED);
  c_status_fetch_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) res_fire && i_res.status == STATUS_FETCH_ERROR);

  // Early stop against a run to the iteration limit
  c_early_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) res_fire && i_res.decoded && i_res.early_stop);
  c_iteration_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) res_fire && i_res.decoded && !i_res.early_stop);

  // Write responses of the result writes
  c_out_b_okay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && i_b_resp == 2'b00);
  c_out_b_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && i_b_resp == 2'b10);
  c_out_b_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && i_b_resp == 2'b11);

endmodule

bind fol_out fol_out_cov u_cov (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_res_valid(i_res_valid),
    .i_res_ready(o_res_ready),
    .i_res      (i_res),
    .i_b_valid  (i_b_valid),
    .i_b_ready  (o_b_ready),
    .i_b_resp   (i_b_resp)
);
