// Load test bench of the whole receiver

module fol_load_tb
  import fol_pkg::*;
#(
    parameter bit FADE_EN = 1'b1,
    parameter bit MAXSTAR_EN = 1'b1
);

  localparam int ADDR_W = 40;
  localparam longint RESET_CYCLES = 16;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles;
  int     log_fd;
  string stim_path, apb_path, log_path, dump_path;
  int spacing, read_latency, write_latency;

  // Stream
  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic   [          31:0] s_axis_tdata;
  logic   [      CH_W-1:0] s_axis_tuser;
  logic                    stream_start;
  longint                  stream_sent;
  longint                  stream_stalls;
  logic                    stream_done;

  // AXI manager
  logic   [  AXI_ID_W-1:0] awid;
  logic   [    ADDR_W-1:0] awaddr;
  logic   [ AXI_LEN_W-1:0] awlen;
  logic   [           2:0] awsize;
  logic   [           1:0] awburst;
  logic   [           3:0] awcache;
  logic   [           2:0] awprot;
  logic                    awvalid;
  logic                    awready;
  logic   [AXI_DATA_W-1:0] wdata;
  logic   [AXI_STRB_W-1:0] wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    wready;
  logic   [  AXI_ID_W-1:0] bid;
  logic   [           1:0] bresp;
  logic                    bvalid;
  logic                    bready;
  logic   [  AXI_ID_W-1:0] arid;
  logic   [    ADDR_W-1:0] araddr;
  logic   [ AXI_LEN_W-1:0] arlen;
  logic   [           2:0] arsize;
  logic   [           1:0] arburst;
  logic   [           3:0] arcache;
  logic   [           2:0] arprot;
  logic                    arvalid;
  logic                    arready;
  logic   [  AXI_ID_W-1:0] rid;
  logic   [AXI_DATA_W-1:0] rdata;
  logic   [           1:0] rresp;
  logic                    rlast;
  logic                    rvalid;
  logic                    rready;
  int                      mem_errors;

  // APB
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic   [APB_ADDR_W-1:0] paddr;
  logic   [APB_DATA_W-1:0] pwdata;
  logic   [           3:0] pstrb;
  logic   [           2:0] pprot;
  logic                    pready;
  logic   [APB_DATA_W-1:0] prdata;
  logic                    pslverr;
  logic                    irq;
  logic                    finished;
  longint                  dump_start;
  longint                  dump_length;
  int                      apb_errors;

  // Read the run's files and settings
  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "+stim=<sample file> missing");
    if (!$value$plusargs("apb=%s", apb_path)) $fatal(1, "+apb=<command file> missing");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "+log=<event log> missing");
    if (!$value$plusargs("dump=%s", dump_path)) $fatal(1, "+dump=<memory dump> missing");
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 25;
    if (!$value$plusargs("read_latency=%d", read_latency)) read_latency = 24;
    if (!$value$plusargs("write_latency=%d", write_latency)) write_latency = 16;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 100_000_000;
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_path);
  end

  // Clock, cycle count and reset
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_CYCLES) rst_n <= 1'b1;
  end

  fol_load_source u_source (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .log_fd(log_fd),
      .path  (stim_path),
      .spacing(spacing),
      .start (stream_start),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (s_axis_tdata),
      .tuser (s_axis_tuser),
      .sent  (stream_sent),
      .stalls(stream_stalls),
      .done  (stream_done)
  );

  fol_load_mem #(
      .ADDR_W(ADDR_W)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .log_fd       (log_fd),
      .read_latency (read_latency),
      .write_latency(write_latency),
      .awid         (awid),
      .awaddr       (awaddr),
      .awlen        (awlen),
      .awsize       (awsize),
      .awburst      (awburst),
      .awcache      (awcache),
      .awprot       (awprot),
      .awvalid      (awvalid),
      .awready      (awready),
      .wdata        (wdata),
      .wstrb        (wstrb),
      .wlast        (wlast),
      .wvalid       (wvalid),
      .wready       (wready),
      .bid          (bid),
      .bresp        (bresp),
      .bvalid       (bvalid),
      .bready       (bready),
      .arid         (arid),
      .araddr       (araddr),
      .arlen        (arlen),
      .arsize       (arsize),
      .arburst      (arburst),
      .arcache      (arcache),
      .arprot       (arprot),
      .arvalid      (arvalid),
      .arready      (arready),
      .rid          (rid),
      .rdata        (rdata),
      .rresp        (rresp),
      .rlast        (rlast),
      .rvalid       (rvalid),
      .rready       (rready),
      .errors       (mem_errors)
  );

  fol_load_apb u_apb (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .log_fd      (log_fd),
      .path        (apb_path),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .pready      (pready),
      .prdata      (prdata),
      .pslverr     (pslverr),
      .stream_start(stream_start),
      .stream_sent (stream_sent),
      .stream_done (stream_done),
      .finished    (finished),
      .dump_start  (dump_start),
      .dump_length (dump_length),
      .errors      (apb_errors)
  );

  fol_top #(
      .FADE_EN     (FADE_EN),
      .MAXSTAR_EN  (MAXSTAR_EN),
      .M_AXI_ADDR_W(ADDR_W)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(s_axis_tvalid),
      .o_s_axis_tready(s_axis_tready),
      .i_s_axis_tdata (s_axis_tdata),
      .i_s_axis_tuser (s_axis_tuser),
      .o_m_axi_awid   (awid),
      .o_m_axi_awaddr (awaddr),
      .o_m_axi_awlen  (awlen),
      .o_m_axi_awsize (awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_awcache(awcache),
      .o_m_axi_awprot (awprot),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(awready),
      .o_m_axi_wdata  (wdata),
      .o_m_axi_wstrb  (wstrb),
      .o_m_axi_wlast  (wlast),
      .o_m_axi_wvalid (wvalid),
      .i_m_axi_wready (wready),
      .i_m_axi_bid    (bid),
      .i_m_axi_bresp  (bresp),
      .i_m_axi_bvalid (bvalid),
      .o_m_axi_bready (bready),
      .o_m_axi_arid   (arid),
      .o_m_axi_araddr (araddr),
      .o_m_axi_arlen  (arlen),
      .o_m_axi_arsize (arsize),
      .o_m_axi_arburst(arburst),
      .o_m_axi_arcache(arcache),
      .o_m_axi_arprot (arprot),
      .o_m_axi_arvalid(arvalid),
      .i_m_axi_arready(arready),
      .i_m_axi_rid    (rid),
      .i_m_axi_rdata  (rdata),
      .i_m_axi_rresp  (rresp),
      .i_m_axi_rlast  (rlast),
      .i_m_axi_rvalid (rvalid),
      .o_m_axi_rready (rready),
      .i_apb_psel     (psel),
      .i_apb_penable  (penable),
      .i_apb_pwrite   (pwrite),
      .i_apb_paddr    (paddr),
      .i_apb_pwdata   (pwdata),
      .i_apb_pstrb    (pstrb),
      .i_apb_pprot    (pprot),
      .o_apb_pready   (pready),
      .o_apb_prdata   (prdata),
      .o_apb_pslverr  (pslverr),
      .o_irq          (irq)
  );

  // Report progress
  always @(posedge clk) begin
    if (cycle % 4_000_000 == 0 && cycle > 0) begin
      $display("load: cycle %0d, %0d samples sent", cycle, stream_sent);
      $fflush();
    end
  end

  // Finish with a summary and the memory dump
  always @(posedge clk) begin
    if (finished || cycle >= max_cycles) begin
      int fd;
      if (!finished) begin
        $fdisplay(log_fd, "E %0d run stopped at the cycle limit", cycle);
      end
      fd = $fopen(dump_path, "w");
      u_mem.dump(fd, dump_start, finished ? dump_length : 0);
      $fclose(fd);
      $fdisplay(log_fd, "Z %0d %0d %0d %0d %0d", cycle, stream_sent, stream_stalls, mem_errors,
                apb_errors);
      $fclose(log_fd);
      $display("load: finished at cycle %0d, %0d samples sent, %0d stall cycles", cycle,
               stream_sent, stream_stalls);
      $finish;
    end
  end

endmodule
