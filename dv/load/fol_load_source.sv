// Channelizer stream from a sample file

module fol_load_source
  import fol_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  longint            cycle,
    input  int                log_fd,
    input  string             path,
    input  int                spacing,
    input  logic              start,
    output logic              tvalid,
    input  logic              tready,
    output logic   [    31:0] tdata,
    output logic   [CH_W-1:0] tuser,
    output longint            sent,
    output longint            stalls,
    output logic              done
);

  int            fd;
  logic          marked;
  longint        due;
  logic   [ 7:0] tag;
  logic   [31:0] data;

  initial begin
    tvalid = 1'b0;
    sent   = 0;
    stalls = 0;
    done   = 1'b0;
    fd     = 0;
    marked = 1'b0;
  end

  // Read the next sample, bit 7 of the tag marking a burst end
  function automatic logic next_sample(output logic [7:0] tag, output logic [31:0] data);
    return $fscanf(fd, "%h %h\n", tag, data) == 2;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
    end else if (start && !done) begin
      if (fd == 0) begin
        fd = $fopen(path, "r");
        if (fd == 0) $fatal(1, "cannot open sample file %s", path);
        due = cycle;
      end

      // Hand over one sample every spacing cycles
      if (tvalid && tready) begin
        if (marked) $fdisplay(log_fd, "M %0d %0d %0d", cycle, tuser, sent);
        sent++;
        tvalid <= 1'b0;
      end else if (tvalid) begin
        stalls++;
      end
      if ((!tvalid || tready) && cycle + 1 >= due) begin
        if (next_sample(tag, data)) begin
          tvalid <= 1'b1;
          tuser  <= tag[CH_W-1:0];
          tdata  <= data;
          marked <= tag[7];
          due += longint'(spacing);
        end else begin
          done = 1'b1;
          $fclose(fd);
        end
      end
    end
  end

endmodule
