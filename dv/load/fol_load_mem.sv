// AXI4 memory for the load test

module fol_load_mem
  import fol_pkg::*;
#(
    parameter int ADDR_W = 40,
    parameter int MEM_BYTES = 1 << 22,
    parameter int MAX_READS = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  longint                  cycle,
    input  int                      log_fd,
    input  int                      read_latency,
    input  int                      write_latency,
    // Write address
    input  logic   [  AXI_ID_W-1:0] awid,
    input  logic   [    ADDR_W-1:0] awaddr,
    input  logic   [ AXI_LEN_W-1:0] awlen,
    input  logic   [           2:0] awsize,
    input  logic   [           1:0] awburst,
    input  logic   [           3:0] awcache,
    input  logic   [           2:0] awprot,
    input  logic                    awvalid,
    output logic                    awready,
    // Write data
    input  logic   [AXI_DATA_W-1:0] wdata,
    input  logic   [AXI_STRB_W-1:0] wstrb,
    input  logic                    wlast,
    input  logic                    wvalid,
    output logic                    wready,
    // Write response
    output logic   [  AXI_ID_W-1:0] bid,
    output logic   [           1:0] bresp,
    output logic                    bvalid,
    input  logic                    bready,
    // Read address
    input  logic   [  AXI_ID_W-1:0] arid,
    input  logic   [    ADDR_W-1:0] araddr,
    input  logic   [ AXI_LEN_W-1:0] arlen,
    input  logic   [           2:0] arsize,
    input  logic   [           1:0] arburst,
    input  logic   [           3:0] arcache,
    input  logic   [           2:0] arprot,
    input  logic                    arvalid,
    output logic                    arready,
    // Read data
    output logic   [  AXI_ID_W-1:0] rid,
    output logic   [AXI_DATA_W-1:0] rdata,
    output logic   [           1:0] rresp,
    output logic                    rlast,
    output logic                    rvalid,
    input  logic                    rready,
    // Checks
    output int                      errors
);

  localparam int WORDS = MEM_BYTES / 8;
  localparam logic [63:0] FILL = 64'hA5A5_A5A5_A5A5_A5A5;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    int                  beats;
    longint              due;
  } burst_t;

  logic   [AXI_DATA_W-1:0] mem       [WORDS];

  burst_t                  aw_queue  [    $];
  burst_t                  b_queue   [    $];
  burst_t                  ar_queue  [    $];
  logic   [AXI_DATA_W-1:0] w_data    [    $];
  logic   [AXI_STRB_W-1:0] w_strb    [    $];
  logic                    w_last    [    $];
  int                      read_beat;
  burst_t                  done;

  initial begin
    for (int i = 0; i < WORDS; i++) mem[i] = FILL;
  end

  // Check attributes and the 4 KB rule
  function automatic void check_address(string kind, logic [ADDR_W-1:0] addr, int beats,
                                        logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                        logic [2:0] prot);
    if (addr[2:0] != 0 || size != 3'd3 || burst != 2'b01 || cache != 4'b0011 || prot != 0) begin
      $fdisplay(log_fd, "E %0d %s attributes addr %h size %0d burst %0d cache %b prot %0d", cycle,
                kind, addr, size, burst, cache, prot);
      errors++;
    end
    if (int'(addr[11:0]) + 8 * beats > 4096) begin
      $fdisplay(log_fd, "E %0d %s burst at %h of %0d beats crosses 4 KB", cycle, kind, addr, beats);
      errors++;
    end
    if (addr + ADDR_W'(8 * beats) > ADDR_W'(MEM_BYTES)) begin
      $fdisplay(log_fd, "E %0d %s burst at %h of %0d beats is outside the memory", cycle, kind,
                addr, beats);
      errors++;
    end
  endfunction

  function automatic int word_index(logic [ADDR_W-1:0] addr);
    return int'((addr >> 3) % ADDR_W'(WORDS));
  endfunction

  // Write a burst once its address and every beat are in
  task automatic retire_writes();
    while (aw_queue.size() > 0 && w_data.size() >= aw_queue[0].beats) begin
      burst_t aw = aw_queue.pop_front();
      for (int beat = 0; beat < aw.beats; beat++) begin
        logic [AXI_DATA_W-1:0] data = w_data.pop_front();
        logic [AXI_STRB_W-1:0] strb = w_strb.pop_front();
        logic last = w_last.pop_front();
        int index = word_index(aw.addr + ADDR_W'(8 * beat));
        for (int lane = 0; lane < AXI_STRB_W; lane++) begin
          if (strb[lane]) mem[index][8*lane+:8] = data[8*lane+:8];
        end
        if (last != (beat == aw.beats - 1)) begin
          $fdisplay(log_fd, "E %0d WLAST %0d on beat %0d of %0d at %h", cycle, last, beat,
                    aw.beats, aw.addr);
          errors++;
        end
      end
      aw.due = cycle + longint'(write_latency);
      b_queue.push_back(aw);
    end
  endtask

  // Accept and answer
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      ar_queue.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      read_beat = 0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast  <= 1'b0;
    end else begin
      // Take addresses and data
      if (awvalid && awready) begin
        check_address("AW", awaddr, int'(awlen) + 1, awsize, awburst, awcache, awprot);
        aw_queue.push_back('{awid, awaddr, int'(awlen) + 1, 0});
      end
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
        w_last.push_back(wlast);
      end
      if (arvalid && arready) begin
        check_address("AR", araddr, int'(arlen) + 1, arsize, arburst, arcache, arprot);
        ar_queue.push_back('{arid, araddr, int'(arlen) + 1, cycle + longint'(read_latency)});
        $fdisplay(log_fd, "A %0d %0d %h %0d", cycle, arid, araddr, int'(arlen) + 1);
      end
      retire_writes();

      // Answer writes in order
      if (bvalid && bready) begin
        done = b_queue.pop_front();
        $fdisplay(log_fd, "B %0d %0d %h %0d", cycle, done.id, done.addr, done.beats);
      end
      if (b_queue.size() > 0 && b_queue[0].due <= cycle) begin
        bvalid <= 1'b1;
        bid    <= b_queue[0].id;
        bresp  <= 2'b00;
      end else begin
        bvalid <= 1'b0;
      end

      // Return read data in order, one beat a cycle
      if (rvalid && rready) begin
        read_beat++;
        if (read_beat == ar_queue[0].beats) begin
          void'(ar_queue.pop_front());
          read_beat = 0;
        end
      end
      if (ar_queue.size() > 0 && ar_queue[0].due <= cycle) begin
        rvalid <= 1'b1;
        rid    <= ar_queue[0].id;
        rdata  <= mem[word_index(ar_queue[0].addr+ADDR_W'(8*read_beat))];
        rresp  <= 2'b00;
        rlast  <= read_beat == ar_queue[0].beats - 1;
      end else begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end
    end
  end

  assign awready = rst_n;
  assign wready  = rst_n;
  assign arready = rst_n && ar_queue.size() < MAX_READS;

  // Dump a byte range as words
  function automatic void dump(int fd, longint start, longint length);
    for (longint addr = start; addr < start + length; addr += 8) begin
      $fdisplay(fd, "%h %h", addr, mem[word_index(ADDR_W'(addr))]);
    end
  endfunction

endmodule
