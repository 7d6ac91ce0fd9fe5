// Netlist control outputs after reset

`timescale 1ns / 1ps

module tb_mg_modem_xstart;

  localparam realtime HALF_PERIOD = 1.0415ns;
  localparam int unsigned RESET_CLOCKS = 16;
  localparam int unsigned DEFAULT_CLOCKS = 10_000;
  localparam int unsigned DEFAULT_SAMPLE_CLOCKS = 4;
  localparam int unsigned REPORT_EVERY = 1_000;
  localparam int unsigned CONV_W = 24;
  localparam int unsigned CONTROLS = 14;

  logic clk = 1'b0;
  logic rst_n;

  logic adc_valid;
  logic [CONV_W-1:0] adc;
  logic dac_valid;
  logic [CONV_W-1:0] dac;
  logic tx_on;

  logic s_axil_awvalid;
  logic s_axil_awready;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  logic m_axi_awvalid;
  logic [3:0] m_axi_awid;
  logic [47:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic [3:0] m_axi_arid;
  logic [47:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rready;
  logic irq;

  logic [CONTROLS-1:0] controls;
  int unsigned unknown_count[CONTROLS];
  int unsigned first_unknown[CONTROLS];
  int unsigned clocks;
  int unsigned sample_clocks;
  int unsigned errors;

  // Name each control output by its bit in the vector below, from bit 0
  string control_names[CONTROLS] = '{
      "irq_o",
      "m_axi_rready_o",
      "m_axi_arvalid_o",
      "m_axi_bready_o",
      "m_axi_wlast_o",
      "m_axi_wvalid_o",
      "m_axi_awvalid_o",
      "s_axil_rvalid_o",
      "s_axil_arready_o",
      "s_axil_bvalid_o",
      "s_axil_wready_o",
      "s_axil_awready_o",
      "tx_on_o",
      "dac_valid_o"
  };

  assign controls = {
    dac_valid,
    tx_on,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  always #(HALF_PERIOD) clk = ~clk;

  mg_modem dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .adc_valid_i     (adc_valid),
      .adc_i           (adc),
      .dac_valid_o     (dac_valid),
      .dac_o           (dac),
      .tx_on_o         (tx_on),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_awaddr_i (16'h0),
      .s_axil_wvalid_i (s_axil_wvalid),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_wdata_i  (32'h0),
      .s_axil_wstrb_i  (4'h0),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_araddr_i (16'h0),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (1'b1),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (1'b1),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (1'b1),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_bid_i     (4'h0),
      .m_axi_bresp_i   (2'b00),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (1'b1),
      .m_axi_arid_o    (m_axi_arid),
      .m_axi_araddr_o  (m_axi_araddr),
      .m_axi_arlen_o   (m_axi_arlen),
      .m_axi_arsize_o  (m_axi_arsize),
      .m_axi_arburst_o (m_axi_arburst),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (m_axi_rready),
      .m_axi_rid_i     (4'h0),
      .m_axi_rdata_i   (64'h0),
      .m_axi_rresp_i   (2'b00),
      .m_axi_rlast_i   (1'b0),
      .irq_o           (irq)
  );

  initial begin
    if (!$value$plusargs("clocks=%d", clocks)) begin
      clocks = DEFAULT_CLOCKS;
    end
    if (!$value$plusargs("sample_clocks=%d", sample_clocks)) begin
      sample_clocks = DEFAULT_SAMPLE_CLOCKS;
    end
    errors = 0;
    foreach (unknown_count[index]) begin
      unknown_count[index] = 0;
    end

    // Hold reset with the host idle and the converter quiet
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("xstart: reset released at %0t, checking %0d clocks", $realtime, clocks);

    // Check every control output in each clock, and feed noise samples at
    // the build's converter rate (one sample in four clocks in the large build)
    for (int unsigned clock = 0; clock < clocks; clock++) begin
      @(posedge clk);
      #(HALF_PERIOD / 2);
      for (int unsigned index = 0; index < CONTROLS; index++) begin
        if ($isunknown(controls[index])) begin
          if (unknown_count[index] == 0) begin
            first_unknown[index] = clock;
          end
          unknown_count[index]++;
        end
      end
      adc_valid = (clock % sample_clocks == 0);
      adc = adc_valid ? CONV_W'($urandom) : adc;
      if ((clock + 1) % REPORT_EVERY == 0) begin
        $display("xstart: %0d clocks checked, outputs now %b", clock + 1, controls);
      end
    end

    // Name each output that was ever unknown
    for (int unsigned index = 0; index < CONTROLS; index++) begin
      if (unknown_count[index] != 0) begin
        $error("xstart: %s unknown in %0d clocks, first %0d clocks after reset",
               control_names[index], unknown_count[index], first_unknown[index]);
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "xstart: %0d control outputs were unknown after reset", errors);
    end
    $display("xstart: every control output known in %0d clocks after reset", clocks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
