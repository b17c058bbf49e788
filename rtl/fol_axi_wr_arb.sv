// AXI write arbiter, one burst at a time

module fol_axi_wr_arb
  import fol_pkg::*;
#(
    localparam int NUM_SRC = 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Sources, indexed by AXI ID
    input  logic   [ NUM_SRC-1:0]      i_aw_valid,
    output logic   [ NUM_SRC-1:0]      o_aw_ready,
    input  axi_a_t [ NUM_SRC-1:0]      i_aw,
    input  logic   [ NUM_SRC-1:0]      i_w_valid,
    output logic   [ NUM_SRC-1:0]      o_w_ready,
    input  axi_w_t [ NUM_SRC-1:0]      i_w,
    output logic   [ NUM_SRC-1:0]      o_b_valid,
    input  logic   [ NUM_SRC-1:0]      i_b_ready,
    output logic   [ NUM_SRC-1:0][1:0] o_b_resp,
    // Start no burst of ID 1 while high
    input  logic                       i_hold_out,
    // Manager port
    output logic                       o_m_aw_valid,
    input  logic                       i_m_aw_ready,
    output axi_a_t                     o_m_aw,
    output logic   [AXI_ID_W-1:0]      o_m_aw_id,
    output logic                       o_m_w_valid,
    input  logic                       i_m_w_ready,
    output axi_w_t                     o_m_w,
    input  logic                       i_m_b_valid,
    output logic                       o_m_b_ready,
    input  logic   [AXI_ID_W-1:0]      i_m_b_id,
    input  logic   [         1:0]      i_m_b_resp,
    output logic                       o_idle
);

  logic busy_r;
  logic busy_nxt;
  logic owner_r;
  logic owner_nxt;
  logic aw_done_r;
  logic aw_done_nxt;
  logic w_done_r;
  logic w_done_nxt;
  logic aw_fire;
  logic w_fire;
  logic pick;
  logic [NUM_SRC-1:0] request;

  // Pick the other source first when both request
  assign pick = (i_aw_valid[0] && i_aw_valid[1]) ? !owner_r : i_aw_valid[1];

  // Keep new result bursts back while spill writes have priority
  assign request = {i_aw_valid[1] && !i_hold_out, i_aw_valid[0]};

  // Hold the owner until its address and last beat are sent
  always_comb begin
    busy_nxt    = busy_r;
    owner_nxt   = owner_r;
    aw_done_nxt = aw_done_r;
    w_done_nxt  = w_done_r;
    if (!busy_r) begin
      if (|request) begin
        busy_nxt    = 1'b1;
        owner_nxt   = pick && !i_hold_out;
        aw_done_nxt = 1'b0;
        w_done_nxt  = 1'b0;
      end
    end else begin
      if (aw_fire) begin
        aw_done_nxt = 1'b1;
      end
      if (w_fire && o_m_w.last) begin
        w_done_nxt = 1'b1;
      end
      if ((aw_done_r || aw_fire) && (w_done_r || (w_fire && o_m_w.last))) begin
        busy_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      owner_r   <= 1'b1;
      aw_done_r <= 1'b0;
      w_done_r  <= 1'b0;
    end else begin
      busy_r    <= busy_nxt;
      owner_r   <= owner_nxt;
      aw_done_r <= aw_done_nxt;
      w_done_r  <= w_done_nxt;
    end
  end

  // Route the owner's address and data
  assign o_m_aw_valid = busy_r && !aw_done_r && i_aw_valid[owner_r];
  assign o_m_aw = i_aw[owner_r];
  assign o_m_aw_id = owner_r ? AXI_ID_OUT : AXI_ID_SPILL;
  assign o_m_w_valid = busy_r && !w_done_r && i_w_valid[owner_r];
  assign o_m_w = i_w[owner_r];
  assign aw_fire = o_m_aw_valid && i_m_aw_ready;
  assign w_fire = o_m_w_valid && i_m_w_ready;

  // Pass the ready signals to the owner
  always_comb begin
    o_aw_ready = '0;
    o_w_ready = '0;
    o_aw_ready[owner_r] = busy_r && !aw_done_r && i_m_aw_ready;
    o_w_ready[owner_r] = busy_r && !w_done_r && i_m_w_ready;
  end

  // Return responses by ID
  always_comb begin
    o_b_valid = '0;
    o_b_resp = '0;
    o_b_valid[i_m_b_id[0]] = i_m_b_valid;
    o_b_resp[i_m_b_id[0]] = i_m_b_resp;
  end

  assign o_m_b_ready = i_b_ready[i_m_b_id[0]];
  assign o_idle = !busy_r;

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_aw_valid && !i_m_aw_ready |=> o_m_aw_valid && $stable(
      o_m_aw
  ))
  else $error("fol_axi_wr_arb: AW dropped or changed while stalled");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_w_valid && !i_m_w_ready |=> o_m_w_valid && $stable(
      o_m_w
  ))
  else $error("fol_axi_wr_arb: W dropped or changed while stalled");

  a_hold_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !busy_r && i_hold_out |=> !busy_r || owner_r == AXI_ID_SPILL[0])
  else $error("fol_axi_wr_arb: result burst started while held");

  a_b_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_m_b_valid |-> (i_m_b_id == AXI_ID_SPILL || i_m_b_id == AXI_ID_OUT))
  else $error("fol_axi_wr_arb: B response with unknown ID");

  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_aw_valid |-> ({1'b0, o_m_aw.addr[11:0]} +
                                     13'((32'(o_m_aw.len) + 1) * AXI_STRB_W)) <= 13'd4096)
  else $error("fol_axi_wr_arb: write burst crosses 4 KB");
`endif

endmodule
