// Testbench harness with plain port names for the bus drivers

module fol_tb_top
  import fol_pkg::*;
#(
    parameter bit FADE_EN = 1'b1,
    parameter bit MAXSTAR_EN = 1'b1,
    parameter int M_AXI_ADDR_W = 40
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic [            31:0] s_axis_tdata,
    input  logic [        CH_W-1:0] s_axis_tuser,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [M_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [   AXI_LEN_W-1:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [  AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [    AXI_ID_W-1:0] m_axi_arid,
    output logic [M_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [   AXI_LEN_W-1:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [    AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [             3:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic                    apb_pready,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pslverr,
    output logic                    irq
);

  fol_top #(
      .FADE_EN     (FADE_EN),
      .MAXSTAR_EN  (MAXSTAR_EN),
      .M_AXI_ADDR_W(M_AXI_ADDR_W)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_s_axis_tvalid(s_axis_tvalid),
      .o_s_axis_tready(s_axis_tready),
      .i_s_axis_tdata(s_axis_tdata),
      .i_s_axis_tuser(s_axis_tuser),
      .o_m_axi_awid(m_axi_awid),
      .o_m_axi_awaddr(m_axi_awaddr),
      .o_m_axi_awlen(m_axi_awlen),
      .o_m_axi_awsize(m_axi_awsize),
      .o_m_axi_awburst(m_axi_awburst),
      .o_m_axi_awcache(m_axi_awcache),
      .o_m_axi_awprot(m_axi_awprot),
      .o_m_axi_awvalid(m_axi_awvalid),
      .i_m_axi_awready(m_axi_awready),
      .o_m_axi_wdata(m_axi_wdata),
      .o_m_axi_wstrb(m_axi_wstrb),
      .o_m_axi_wlast(m_axi_wlast),
      .o_m_axi_wvalid(m_axi_wvalid),
      .i_m_axi_wready(m_axi_wready),
      .i_m_axi_bid(m_axi_bid),
      .i_m_axi_bresp(m_axi_bresp),
      .i_m_axi_bvalid(m_axi_bvalid),
      .o_m_axi_bready(m_axi_bready),
      .o_m_axi_arid(m_axi_arid),
      .o_m_axi_araddr(m_axi_araddr),
      .o_m_axi_arlen(m_axi_arlen),
      .o_m_axi_arsize(m_axi_arsize),
      .o_m_axi_arburst(m_axi_arburst),
      .o_m_axi_arcache(m_axi_arcache),
      .o_m_axi_arprot(m_axi_arprot),
      .o_m_axi_arvalid(m_axi_arvalid),
      .i_m_axi_arready(m_axi_arready),
      .i_m_axi_rid(m_axi_rid),
      .i_m_axi_rdata(m_axi_rdata),
      .i_m_axi_rresp(m_axi_rresp),
      .i_m_axi_rlast(m_axi_rlast),
      .i_m_axi_rvalid(m_axi_rvalid),
      .o_m_axi_rready(m_axi_rready),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pstrb(apb_pstrb),
      .i_apb_pprot(apb_pprot),
      .o_apb_pready(apb_pready),
      .o_apb_prdata(apb_prdata),
      .o_apb_pslverr(apb_pslverr),
      .o_irq(irq)
  );

`ifdef VERILATOR
  // Restart the coverage counts on the second clock edge of the first reset.
  // The random initial state of the block otherwise counts as a toggle of
  // every port bit that it sets and that reset clears.
  import "DPI-C" function void fol_tb_reset_snapshot();

  // verilator coverage_off
  bit reset_seen = 1'b0;
  bit reset_settled = 1'b0;
  // verilator coverage_on

  always @(posedge clk) begin
    if (!rst_n && reset_seen && !reset_settled) begin
      fol_tb_reset_snapshot();
      reset_settled <= 1'b1;
    end
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
`endif

endmodule
