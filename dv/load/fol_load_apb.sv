// APB4 driver running a command file

module fol_load_apb
  import fol_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  longint                  cycle,
    input  int                      log_fd,
    input  string                   path,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic   [APB_ADDR_W-1:0] paddr,
    output logic   [APB_DATA_W-1:0] pwdata,
    output logic   [           3:0] pstrb,
    output logic   [           2:0] pprot,
    input  logic                    pready,
    input  logic   [APB_DATA_W-1:0] prdata,
    input  logic                    pslverr,
    // Stream control
    output logic                    stream_start,
    input  longint                  stream_sent,
    input  logic                    stream_done,
    // End of the run
    output logic                    finished,
    output longint                  dump_start,
    output longint                  dump_length,
    output int                      errors
);

  localparam longint POLL_CYCLES = 200;
  localparam longint POLL_LIMIT = 1_000_000;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = 3'b000;
    stream_start = 1'b0;
    finished = 1'b0;
    errors = 0;
  end

  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] rdata);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    if (pslverr) begin
      $fdisplay(log_fd, "E %0d PSLVERR on %s of %h", cycle, write ? "write" : "read", addr);
      errors++;
    end
    // Return to idle for one cycle, because a new setup phase in the same
    // step would race with this deassertion
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_cycles(input longint count);
    for (longint i = 0; i < count; i++) @(posedge clk);
  endtask

  initial begin
    int fd;
    logic [7:0] command;
    logic [63:0] a, b, c;
    logic [APB_DATA_W-1:0] rdata, other;
    longint deadline;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open command file %s", path);
    wait (rst_n === 1'b1);
    @(posedge clk);

    while ($fscanf(
        fd, "%c %h %h %h\n", command, a, b, c
    ) == 4) begin
      case (command)
        // Write, read
        "W": transfer(1'b1, a[APB_ADDR_W-1:0], b[31:0], rdata);
        "R": begin
          transfer(1'b0, a[APB_ADDR_W-1:0], '0, rdata);
          $fdisplay(log_fd, "R %0d %h %h", cycle, a[APB_ADDR_W-1:0], rdata);
        end

        // Poll until the read masked with b equals c
        "P": begin
          deadline = cycle + POLL_LIMIT;
          do begin
            transfer(1'b0, a[APB_ADDR_W-1:0], '0, rdata);
            if ((rdata & b[31:0]) == c[31:0] || cycle > deadline) break;
            wait_cycles(POLL_CYCLES);
          end while (1);
          $fdisplay(log_fd, "R %0d %h %h", cycle, a[APB_ADDR_W-1:0], rdata);
          if ((rdata & b[31:0]) != c[31:0]) begin
            $fdisplay(log_fd, "E %0d poll of %h timed out", cycle, a[APB_ADDR_W-1:0]);
            errors++;
          end
        end

        // Poll until two registers read equal, for at most c cycles
        "Q": begin
          deadline = cycle + longint'(c);
          do begin
            transfer(1'b0, a[APB_ADDR_W-1:0], '0, rdata);
            transfer(1'b0, b[APB_ADDR_W-1:0], '0, other);
            if (rdata == other || cycle > deadline) break;
            wait_cycles(16 * POLL_CYCLES);
          end while (1);
          $fdisplay(log_fd, "R %0d %h %h", cycle, a[APB_ADDR_W-1:0], rdata);
          $fdisplay(log_fd, "R %0d %h %h", cycle, b[APB_ADDR_W-1:0], other);
          if (rdata != other) begin
            $fdisplay(log_fd, "E %0d registers %h and %h still differ", cycle, a[APB_ADDR_W-1:0],
                      b[APB_ADDR_W-1:0]);
            errors++;
          end
        end

        // Stream control and waits
        "S": stream_start <= 1'b1;
        "G": while (stream_sent < longint'(a) && !stream_done) @(posedge clk);
        "F": wait (stream_done);
        "I": wait_cycles(longint'(a));
        "T": $fdisplay(log_fd, "T %0d %0d", cycle, a);

        // End: dump a byte range of memory
        "X": begin
          dump_start  = longint'(a);
          dump_length = longint'(b);
          break;
        end
        default: begin
          $fdisplay(log_fd, "E %0d unknown command %c", cycle, command);
          errors++;
        end
      endcase
    end
    finished = 1'b1;
  end

endmodule
