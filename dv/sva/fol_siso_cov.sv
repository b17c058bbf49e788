// Burst-format cover points bound into fol_siso

module fol_siso_cov
  import fol_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input dec_job_t i_job,
    input logic     i_half_start,
    input logic     i_half_outer
);

  logic inner_start;

  assign inner_start = i_half_start && !i_half_outer;

  // Information length at its limits
  c_k_min :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inner_start && i_job.k == K_W'(MIN_K));
  c_k_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inner_start && i_job.k == K_W'(MAX_K));

  // Pilot layouts at their limits: no pilots, the longest group, the
  // densest groups (D = 8P) and the longest data segment
  c_pilots_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inner_start && i_job.p == '0);
  c_pilots_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inner_start && i_job.p == 5'(PILOT_MAX));
  c_pilots_densest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                                     inner_start && i_job.p != '0 && i_job.d == {i_job.p, 3'b000});
  c_segment_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inner_start && i_job.d == '1);

  // An inner trellis that ends in a window shorter than 32 steps
  c_short_last_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inner_start && i_job.num_syms[$clog2(
      WIN
  )-1:0] != '0);

endmodule

bind fol_siso fol_siso_cov u_cov (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_job       (i_job),
    .i_half_start(i_half_start),
    .i_half_outer(i_half_outer)
);
