// Job fetch reads

module fol_jobq_fetch
  import fol_pkg::*;
  import fol_jobq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Fetch request
    input  logic                      i_start,
    input  logic   [  AXI_ADDR_W-1:0] i_ring_addr,
    input  logic   [RING_BEATS_W-1:0] i_ring_beats,
    input  logic   [RING_BEATS_W-1:0] i_off_beats,
    input  logic   [ JOB_BEATS_W-1:0] i_job_beats,
    input  logic                      i_stop,
    input  logic                      i_quiesce,
    output logic                      o_done,
    output logic                      o_err,
    output hdr_t                      o_hdr,
    // AXI read
    output logic                      o_ar_valid,
    input  logic                      i_ar_ready,
    output axi_a_t                    o_ar,
    input  logic                      i_r_valid,
    output logic                      o_r_ready,
    input  axi_r_t                    i_r,
    // Working bank writes
    output logic                      o_bank_wr_en,
    output logic   [ BANK_ADDR_W-1:0] o_bank_wr_addr,
    output logic   [      BANK_W-1:0] o_bank_wr_data,
    output logic                      o_idle
);

  // Request state
  logic                      busy_r;
  logic                      err_r;
  logic   [RING_BEATS_W-1:0] ring_beats_r;
  logic   [  AXI_ADDR_W-1:0] addr_r;
  logic   [ JOB_BEATS_W-1:0] left_r;
  logic   [RING_BEATS_W-1:0] end_left_r;

  // Burst issue
  logic   [  PAGE_BEATS_W:0] page_left;
  logic   [     BURST_W-1:0] len;
  logic   [     BURST_W-1:0] len_r;
  logic                      len_valid_r;
  logic                      issue;
  logic                      ar_valid_r;
  axi_a_t                    ar_r;
  logic   [     OUTST_W-1:0] outst_r;

  // Read data
  logic                      r_take;
  logic                      r_err;
  logic   [ JOB_BEATS_W-1:0] beat_r;
  logic   [ JOB_BEATS_W-1:0] sym_word;
  logic   [  AXI_DATA_W-1:0] hdr_r        [HDR_BEATS];
  logic                      done;

  // Cap a beat count at one burst
  function automatic logic [BURST_W-1:0] cap_burst(input logic [RING_BEATS_W-1:0] beats);
    return (beats >= RING_BEATS_W'(MAX_BURST)) ? BURST_W'(MAX_BURST) : beats[BURST_W-1:0];
  endfunction

  // Pick the burst length
  always_comb begin
    page_left = (PAGE_BEATS_W + 1)'(1 << PAGE_BEATS_W) - (PAGE_BEATS_W + 1)'(addr_r[11:3]);
    len = BURST_W'(MAX_BURST);
    if (cap_burst(RING_BEATS_W'(left_r)) < len) begin
      len = cap_burst(RING_BEATS_W'(left_r));
    end
    if (cap_burst(RING_BEATS_W'(page_left)) < len) begin
      len = cap_burst(RING_BEATS_W'(page_left));
    end
    if (cap_burst(end_left_r) < len) begin
      len = cap_burst(end_left_r);
    end
  end

  // Register the length, so a burst goes out at most every other cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_valid_r <= 1'b0;
      len_r       <= '0;
    end else if (i_start || issue) begin
      len_valid_r <= 1'b0;
    end else if (busy_r && (left_r != '0)) begin
      len_valid_r <= 1'b1;
      len_r       <= len;
    end
  end

  assign issue = busy_r && len_valid_r && !i_stop && !err_r && !r_err && !i_quiesce &&
      (outst_r != OUTST_W'(MAX_OUTSTANDING)) && (!ar_valid_r || i_ar_ready);

  // Advance the ring position one burst at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_beats_r <= '0;
      addr_r       <= '0;
      left_r       <= '0;
      end_left_r   <= '0;
    end else if (i_start) begin
      ring_beats_r <= i_ring_beats;
      addr_r       <= i_ring_addr + AXI_ADDR_W'({i_off_beats, 3'b000});
      left_r       <= i_job_beats;
      end_left_r   <= i_ring_beats - i_off_beats;
    end else if (issue) begin
      left_r <= left_r - JOB_BEATS_W'(len_r);
      if (RING_BEATS_W'(len_r) == end_left_r) begin
        addr_r     <= i_ring_addr;
        end_left_r <= ring_beats_r;
      end else begin
        addr_r     <= addr_r + AXI_ADDR_W'({len_r, 3'b000});
        end_left_r <= end_left_r - RING_BEATS_W'(len_r);
      end
    end
  end

  // Hold the address until accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_r       <= '0;
    end else if (issue) begin
      ar_valid_r <= 1'b1;
      ar_r.addr  <= addr_r;
      ar_r.len   <= AXI_LEN_W'(len_r - 1'b1);
    end else if (i_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  // Count bursts from issue to last beat
  assign r_take = i_r_valid;
  assign r_err = r_take && i_r.resp[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outst_r <= '0;
    end else if (issue && !(r_take && i_r.last)) begin
      outst_r <= outst_r + 1'b1;
    end else if (!issue && r_take && i_r.last) begin
      outst_r <= outst_r - 1'b1;
    end
  end

  // Track the request until its last response
  assign done = busy_r && (outst_r == '0) && !ar_valid_r && ((left_r == '0) || i_stop || err_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      err_r  <= 1'b0;
      beat_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      err_r  <= 1'b0;
      beat_r <= '0;
    end else begin
      if (done) begin
        busy_r <= 1'b0;
      end
      if (r_err) begin
        err_r <= 1'b1;
      end
      if (r_take) begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  assign o_done = done;
  assign o_err = err_r;
  assign o_r_ready = 1'b1;
  assign o_idle = (outst_r == '0) && !ar_valid_r;

  // Keep the header beats
  always_ff @(posedge i_clk) begin
    if (r_take && (beat_r < JOB_BEATS_W'(HDR_BEATS))) begin
      hdr_r[beat_r[$clog2(HDR_BEATS)-1:0]] <= i_r.data;
    end
  end

  assign o_hdr = {hdr_r[3], hdr_r[2], hdr_r[1], hdr_r[0]} & HDR_READ_MASK;

  // Store the low six bits of each symbol byte
  assign sym_word = beat_r - JOB_BEATS_W'(HDR_BEATS);
  assign o_bank_wr_en = r_take && (beat_r >= JOB_BEATS_W'(HDR_BEATS)) &&
      (sym_word < JOB_BEATS_W'(BANK_WORDS));
  assign o_bank_wr_addr = sym_word[BANK_ADDR_W-1:0];

  always_comb begin
    for (int lane = 0; lane < BANK_LANES; lane++) begin
      o_bank_wr_data[lane*LLR_W+:LLR_W] = i_r.data[lane*8+:LLR_W];
    end
  end

`ifndef SYNTHESIS
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ar_valid_r |-> (13'(ar_r.addr[11:0]) + 13'((32'(ar_r.len) + 1) * AXI_STRB_W)) <= 13'd4096)
  else $error("fol_jobq_fetch: read at %h of %0d beats crosses 4 KB", ar_r.addr, ar_r.len + 1);

  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_valid_r |-> ar_r.len < AXI_LEN_W'(MAX_BURST))
  else $error("fol_jobq_fetch: burst longer than %0d beats", MAX_BURST);

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outst_r <= OUTST_W'(MAX_OUTSTANDING))
  else $error("fol_jobq_fetch: %0d reads outstanding", outst_r);

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_valid_r && !i_ar_ready |=> ar_valid_r && $stable(
      ar_r
  ))
  else $error("fol_jobq_fetch: read address changed while offered");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> outst_r != '0)
  else $error("fol_jobq_fetch: read data with no read outstanding");

  a_ring_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && !i_start |-> $stable(
      i_ring_addr
  ))
  else $error("fol_jobq_fetch: ring address changed during a fetch");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("fol_jobq_fetch: start while busy");
`endif

endmodule
