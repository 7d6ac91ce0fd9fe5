// Top-level testbench interfaces

interface mg_top_axil_if (
    input logic clk
);
  logic        rst_n;
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  // Clocks since reset rose, saturating
  int unsigned since_reset;
  always @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 3) since_reset <= since_reset + 1;
  end

  // Skip the first clock edge after a random start. An internal reset that
  // starts asserted has no falling edge, so the registers behind it take
  // reset only at that clock edge, where hardware would have taken it at once.
  bit random_start;
  bit first_edge = 1'b1;
  initial random_start = $test$plusargs("random_start");
  always @(posedge clk) first_edge <= 1'b0;

  // Subordinate outputs in reset and two clocks after
  axil_quiet_in_reset : assert property (@(posedge clk)
    !(random_start && first_edge) && (!rst_n || since_reset < 2)
    |-> !awready && !wready && !bvalid && !arready && !rvalid)
  else $error("AXI4-Lite output active in reset");

  axil_b_stable : assert property (@(posedge clk) disable iff (!rst_n)
    bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("AXI4-Lite B changed before it was taken");

  axil_r_stable : assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
  else $error("AXI4-Lite R changed before it was taken");
endinterface

interface mg_top_axi_if (
    input logic clk
);
  logic        rst_n;
  logic        awvalid;
  logic        awready;
  logic [ 3:0] awid;
  logic [47:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        wvalid;
  logic        wready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        bvalid;
  logic        bready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [ 3:0] arid;
  logic [47:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        rvalid;
  logic        rready;
  logic [ 3:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;

  // Clocks since reset rose, saturating
  int unsigned since_reset;
  always @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 3) since_reset <= since_reset + 1;
  end

  // Skip the first clock edge after a random start. An internal reset that
  // starts asserted has no falling edge, so the registers behind it take
  // reset only at that clock edge, where hardware would have taken it at once.
  bit random_start;
  bit first_edge = 1'b1;
  initial random_start = $test$plusargs("random_start");
  always @(posedge clk) first_edge <= 1'b0;

  // Manager outputs in reset and two clocks after
  axi_quiet_in_reset : assert property (@(posedge clk)
    !(random_start && first_edge) && (!rst_n || since_reset < 2)
    |-> !awvalid && !wvalid && !arvalid && !bready && !rready)
  else $error("AXI4 manager output active in reset");

  // Manager holds a request until it is taken
  axi_aw_stable : assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst}))
  else $error("AXI4 AW changed before it was taken");

  axi_w_stable : assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $error("AXI4 W changed before it was taken");

  axi_ar_stable : assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst}))
  else $error("AXI4 AR changed before it was taken");

  axi_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({awvalid, wvalid, arvalid, bready, rready}))
  else $error("AXI4 manager handshake unknown");
endinterface

// Converter, interrupt and reset of one modem
interface mg_top_port_if (
    input logic clk
);
  import mg_pkg::*;

  logic     rst_n;
  logic     adc_valid;
  mg_conv_t adc;
  logic     dac_valid;
  mg_conv_t dac;
  logic     tx_on;
  logic     irq;

  // Clocks since reset rose, saturating
  int unsigned since_reset;
  always @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 3) since_reset <= since_reset + 1;
  end

  // Skip the first clock edge after a random start. An internal reset that
  // starts asserted has no falling edge, so the registers behind it take
  // reset only at that clock edge, where hardware would have taken it at once.
  bit random_start;
  bit first_edge = 1'b1;
  initial random_start = $test$plusargs("random_start");
  always @(posedge clk) first_edge <= 1'b0;

  // Converter outputs while off, in reset and two clocks after
  dac_zero_when_off : assert property (@(posedge clk) !tx_on |-> dac == '0)
  else $error("DAC sample not zero while tx_on is low");

  dac_quiet_in_reset : assert property (@(posedge clk)
    !(random_start && first_edge) && (!rst_n || since_reset < 2)
    |-> !dac_valid && !tx_on)
  else $error("converter output active in reset");

  port_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({dac_valid, tx_on, irq}))
  else $error("converter strobe, tx_on or irq unknown");
endinterface
