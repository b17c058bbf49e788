// Bijection and range of the checked interleaver

module ilv_bij_fv
  import fol_pkg::*;
  import fol_ilv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input prof_t i_prof,
    input logic [CODED_W-1:0] j1,
    input logic [CODED_W-1:0] j2
);

  localparam logic [2:0] ST_SWEEP = 3'd2;
  localparam logic [2:0] ST_GEN = 3'd3;
  localparam logic [2:0] ST_DRAIN = 3'd4;
  localparam logic [2:0] ST_DONE = 3'd5;

  logic               done;
  logic               ok;
  logic               started_r = 1'b0;
  logic [CODED_W-1:0] j1_r;
  logic [CODED_W-1:0] j2_r;
  logic               seen1_r;
  logic               seen2_r;
  logic [  QPP_W-1:0] p1_r;
  logic [  QPP_W-1:0] p2_r;
  logic [        2:0] state;
  logic               late;
  logic               same;
  logic               map_p1;

  fol_ilv_chk u_chk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_prof (i_prof),
      .o_done (done),
      .o_ok   (ok)
  );

  // Hold reset in the first cycle and pick two indexes in order
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb if (!started_r) assume (!i_rst_n);
  always_comb assume (j1 < j2);

  // Keep the two indexes constant
  always_ff @(posedge i_clk) begin
    j1_r <= j1;
    j2_r <= j2;
  end
  always_comb if (started_r) assume (j1 == j1_r && j2 == j2_r);

  // Record the positions emitted for the two indexes
  assign state = u_chk.state_r;
  assign late  = (state == ST_GEN) || (state == ST_DRAIN) || (state == ST_DONE && u_chk.ok_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state == ST_SWEEP) begin
      seen1_r <= 1'b0;
      seen2_r <= 1'b0;
      p1_r    <= '0;
      p2_r    <= '0;
    end else if (u_chk.gen_rd) begin
      if (u_chk.gen_idx_r == j1) begin
        seen1_r <= 1'b1;
        p1_r    <= u_chk.pi_r;
      end
      if (u_chk.gen_idx_r == j2) begin
        seen2_r <= 1'b1;
        p2_r    <= u_chk.pi_r;
      end
    end
  end

  assign same   = seen1_r && seen2_r && (p1_r == p2_r);
  assign map_p1 = u_chk.u_map_ram.g_flops.mem[p1_r[11:0]];

  // Check the range of every emitted position
  a_range :
  assert property (@(posedge i_clk) !i_rst_n || !u_chk.gen_rd || u_chk.pi_r < u_chk.n_r);

  // Check that an accepted set visits both indexes at distinct positions
  a_bijection :
  assert property (@(posedge i_clk) !i_rst_n || !ok || j2 >= u_chk.n_r ||
                   (seen1_r && seen2_r && p1_r != p2_r));

`ifndef FOL_BMC
  // Induction lemmas
  l_state :
  assert property (@(posedge i_clk) !i_rst_n || state <= ST_DONE);

  l_ranges :
  assert property (@(posedge i_clk) !i_rst_n || !late || (u_chk.range_ok &&
                   u_chk.pi_r < u_chk.n_r && u_chk.g_r < u_chk.n_r &&
                   u_chk.two_f2_r < u_chk.n_r && u_chk.gen_idx_r <= u_chk.n_r));

  l_sweep_ok :
  assert property (@(posedge i_clk) !i_rst_n || state != ST_SWEEP ||
                   (u_chk.range_ok && u_chk.two_f2_r < u_chk.n_r));

  l_length :
  assert property (@(posedge i_clk) !i_rst_n || state == 3'd0 || u_chk.n_r == coded_len(
      u_chk.prof_r.k
  ));

  l_seen1 :
  assert property (@(posedge i_clk) !i_rst_n || !late || seen1_r == (j1 < u_chk.gen_idx_r));

  l_seen2 :
  assert property (@(posedge i_clk) !i_rst_n || !late || seen2_r == (j2 < u_chk.gen_idx_r));

  l_end :
  assert property (@(posedge i_clk) !i_rst_n || state != ST_DONE || !u_chk.ok_r ||
                   u_chk.gen_idx_r == u_chk.n_r);

  l_drain :
  assert property (@(posedge i_clk) !i_rst_n || state != ST_DRAIN || u_chk.dup || !u_chk.ok_r ||
                   u_chk.gen_idx_r == u_chk.n_r);

  l_check1 :
  assert property (@(posedge i_clk) !i_rst_n || !late || !u_chk.chk_r ||
                   u_chk.gen_idx_r != j1 + 1'b1 || u_chk.chk_addr_r == p1_r[11:0]);

  l_check2 :
  assert property (@(posedge i_clk) !i_rst_n || !late || !u_chk.chk_r ||
                   u_chk.gen_idx_r != j2 + 1'b1 || u_chk.chk_addr_r == p2_r[11:0]);

  l_prev1 :
  assert property (@(posedge i_clk) !i_rst_n || !late || !u_chk.chk_r ||
                   u_chk.gen_idx_r != j1 + 2'd2 ||
                   (u_chk.chk_prev_r && u_chk.chk_prev_addr_r == p1_r[11:0]));

  l_mark1 :
  assert property (@(posedge i_clk) !i_rst_n || !late || !seen1_r ||
                   (u_chk.chk_r && u_chk.gen_idx_r == j1 + 1'b1) || map_p1);

  l_verdict :
  assert property (@(posedge i_clk) !i_rst_n || !late || !same ||
                   (u_chk.chk_r && u_chk.gen_idx_r == j2 + 1'b1) || !u_chk.ok_r);
`endif

endmodule
