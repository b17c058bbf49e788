// Abort check bound into fol_jobq

module fol_jobq_sva
  import fol_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_push,
    input job_entry_t            i_job,
    input logic                  i_abort_valid,
    input logic       [CH_W-1:0] i_abort_ch,
    input logic                  i_res_load,
    input res_t                  i_res
);

  localparam int SLOTS = 256;

  logic        [CH_W-1:0] ch_r         [SLOTS];
  logic                   aborted_r    [SLOTS];
  int unsigned            arrive_r;
  int unsigned            load_r;
  logic                   expect_abort;

  // Mark every waiting entry of an aborted channel, the arriving one included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_r <= 0;
      load_r   <= 0;
    end else begin
      if (i_abort_valid) begin
        for (int unsigned k = 0; k < SLOTS; k++) begin
          if ((k + SLOTS - load_r % SLOTS) % SLOTS < arrive_r - load_r && ch_r[k] == i_abort_ch) begin
            aborted_r[k] <= 1'b1;
          end
        end
      end
      if (i_push) begin
        ch_r[arrive_r%SLOTS]      <= i_job.ch;
        aborted_r[arrive_r%SLOTS] <= i_job.aborted || (i_abort_valid && i_abort_ch == i_job.ch);
        arrive_r                  <= arrive_r + 1;
      end
      if (i_res_load) begin
        load_r <= load_r + 1;
      end
    end
  end

  assign expect_abort = aborted_r[load_r%SLOTS] ||
      (i_abort_valid && ch_r[load_r%SLOTS] == i_abort_ch);

  a_abort_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_load |-> (i_res.status == STATUS_ABORTED) == expect_abort)
  else
    $error(
        "fol_jobq: result of job %0d has status %0d, channel aborted %0d",
        load_r,
        i_res.status,
        expect_abort
    );

endmodule

bind fol_jobq fol_jobq_sva u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push       (push),
    .i_job        (i_job),
    .i_abort_valid(i_abort_valid),
    .i_abort_ch   (i_abort_ch),
    .i_res_load   (u_decode.res_load),
    .i_res        (u_decode.res_nxt)
);
