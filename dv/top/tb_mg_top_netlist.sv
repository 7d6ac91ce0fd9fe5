// Netlist modem for the two-modem testbench

// Compile this file ahead of tb_mg_top.sv. Modem A is the synthesized netlist,
// whose top is renamed mg_modem_gate in its copy so that it can sit beside
// the RTL of modem B.
`define MG_TOP_NETLIST_A
`define MG_TOP_DUT mg_top_netlist_dut #(.GATE(m == 0))

// Choose the modem by a generate branch. A configuration that bound the one
// instance to the netlist made the simulator grow past 16 GB.
module mg_top_netlist_dut
  import mg_pkg::*;
#(
    parameter bit GATE = 1'b1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        adc_valid_i,
    input  mg_conv_t    adc_i,
    output logic        dac_valid_o,
    output mg_conv_t    dac_o,
    output logic        tx_on_o,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [15:0] s_axil_araddr_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        m_axi_awvalid_o,
    input  logic        m_axi_awready_i,
    output logic [ 3:0] m_axi_awid_o,
    output logic [47:0] m_axi_awaddr_o,
    output logic [ 7:0] m_axi_awlen_o,
    output logic [ 2:0] m_axi_awsize_o,
    output logic [ 1:0] m_axi_awburst_o,
    output logic        m_axi_wvalid_o,
    input  logic        m_axi_wready_i,
    output logic [63:0] m_axi_wdata_o,
    output logic [ 7:0] m_axi_wstrb_o,
    output logic        m_axi_wlast_o,
    input  logic        m_axi_bvalid_i,
    output logic        m_axi_bready_o,
    input  logic [ 3:0] m_axi_bid_i,
    input  logic [ 1:0] m_axi_bresp_i,
    output logic        m_axi_arvalid_o,
    input  logic        m_axi_arready_i,
    output logic [ 3:0] m_axi_arid_o,
    output logic [47:0] m_axi_araddr_o,
    output logic [ 7:0] m_axi_arlen_o,
    output logic [ 2:0] m_axi_arsize_o,
    output logic [ 1:0] m_axi_arburst_o,
    input  logic        m_axi_rvalid_i,
    output logic        m_axi_rready_o,
    input  logic [ 3:0] m_axi_rid_i,
    input  logic [63:0] m_axi_rdata_i,
    input  logic [ 1:0] m_axi_rresp_i,
    input  logic        m_axi_rlast_i,
    output logic        irq_o
);

  if (GATE) begin : g_gate
    mg_modem_gate u_modem (.*);
  end else begin : g_rtl
    mg_modem u_modem (.*);
  end

endmodule
