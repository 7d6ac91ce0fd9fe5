// Two-modem testbench

`ifndef MG_TOP_DUT
`define MG_TOP_DUT mg_modem
`endif

module tb_mg_top;
  import mg_pkg::mg_conv_t;
  import mg_pkg::CLKS_PER_SAMPLE;
  import mg_pkg::SAMPLE_HZ;
  import mg_pkg::CLK_HZ;
  import mg_pkg::SYM_RATE_MAX_HZ;
  import mg_pkg::HAIL_RATE_DIV;
  import mg_pkg::WINDOW_MAX;
  import mg_pkg::LDD_LANES;
  import mg_pkg::NUM_BUFS;
  import mg_pkg::IS_SMALL;
  import mg_pkg::PAYLOAD_BYTES_MAX;
  import mg_top_regs_pkg::*;
  import mg_top_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned CLOCKS_PER_US = 480;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Modems A and B with their ports
  // ---------------------------------------------------------------------------

  logic rst_n[2];
  logic adc_valid[2];
  mg_conv_t adc[2];

  for (genvar m = 0; m < 2; m++) begin : g_modem
    mg_top_axil_if axil (clk);
    mg_top_axi_if axi (clk);
    mg_top_port_if port (clk);

    assign port.rst_n = rst_n[m];
    assign axil.rst_n = rst_n[m];
    assign axi.rst_n = rst_n[m];
    assign port.adc_valid = adc_valid[m];
    assign port.adc = adc[m];

    `MG_TOP_DUT u_modem (
        .clk_i           (clk),
        .rst_ni          (rst_n[m]),
        .adc_valid_i     (port.adc_valid),
        .adc_i           (port.adc),
        .dac_valid_o     (port.dac_valid),
        .dac_o           (port.dac),
        .tx_on_o         (port.tx_on),
        .s_axil_awvalid_i(axil.awvalid),
        .s_axil_awready_o(axil.awready),
        .s_axil_awaddr_i (axil.awaddr),
        .s_axil_wvalid_i (axil.wvalid),
        .s_axil_wready_o (axil.wready),
        .s_axil_wdata_i  (axil.wdata),
        .s_axil_wstrb_i  (axil.wstrb),
        .s_axil_bvalid_o (axil.bvalid),
        .s_axil_bready_i (axil.bready),
        .s_axil_bresp_o  (axil.bresp),
        .s_axil_arvalid_i(axil.arvalid),
        .s_axil_arready_o(axil.arready),
        .s_axil_araddr_i (axil.araddr),
        .s_axil_rvalid_o (axil.rvalid),
        .s_axil_rready_i (axil.rready),
        .s_axil_rdata_o  (axil.rdata),
        .s_axil_rresp_o  (axil.rresp),
        .m_axi_awvalid_o (axi.awvalid),
        .m_axi_awready_i (axi.awready),
        .m_axi_awid_o    (axi.awid),
        .m_axi_awaddr_o  (axi.awaddr),
        .m_axi_awlen_o   (axi.awlen),
        .m_axi_awsize_o  (axi.awsize),
        .m_axi_awburst_o (axi.awburst),
        .m_axi_wvalid_o  (axi.wvalid),
        .m_axi_wready_i  (axi.wready),
        .m_axi_wdata_o   (axi.wdata),
        .m_axi_wstrb_o   (axi.wstrb),
        .m_axi_wlast_o   (axi.wlast),
        .m_axi_bvalid_i  (axi.bvalid),
        .m_axi_bready_o  (axi.bready),
        .m_axi_bid_i     (axi.bid),
        .m_axi_bresp_i   (axi.bresp),
        .m_axi_arvalid_o (axi.arvalid),
        .m_axi_arready_i (axi.arready),
        .m_axi_arid_o    (axi.arid),
        .m_axi_araddr_o  (axi.araddr),
        .m_axi_arlen_o   (axi.arlen),
        .m_axi_arsize_o  (axi.arsize),
        .m_axi_arburst_o (axi.arburst),
        .m_axi_rvalid_i  (axi.rvalid),
        .m_axi_rready_o  (axi.rready),
        .m_axi_rid_i     (axi.rid),
        .m_axi_rdata_i   (axi.rdata),
        .m_axi_rresp_i   (axi.rresp),
        .m_axi_rlast_i   (axi.rlast),
        .irq_o           (port.irq)
    );
  end

  virtual mg_top_axil_if axil_vif[2];
  virtual mg_top_axi_if axi_vif[2];
  virtual mg_top_port_if port_vif[2];

  initial begin
    axil_vif[0] = g_modem[0].axil;
    axil_vif[1] = g_modem[1].axil;
    axi_vif[0] = g_modem[0].axi;
    axi_vif[1] = g_modem[1].axi;
    port_vif[0] = g_modem[0].port;
    port_vif[1] = g_modem[1].port;
  end

  // ---------------------------------------------------------------------------
  // Testbench objects
  // ---------------------------------------------------------------------------

  mg_top_memory memory[2];
  mg_top_axi_sub axi_sub[2];
  mg_top_axil regs[2];
  mg_top_setup setup[2];
  mg_top_host host[2];
  mg_top_link channel[2];
  mg_top_scoreboard board;
  string modem_name[2] = '{"A", "B"};

  string test_name;
  longint unsigned stall_limit = 4_000_000;
  longint unsigned cycle_limit = 200_000_000;
  bit traffic = 1'b0;
  bit started = 1'b0;

  // Objects of one test; the channels count Es/N0 at symbol rate rs
  function automatic void build(real rs, int unsigned delay_samples);
    board = new();
    for (int m = 0; m < 2; m++) begin
      memory[m] = new({"memory ", modem_name[m]});
      axi_sub[m] = new({"AXI ", modem_name[m]}, axi_vif[m], memory[m]);
      regs[m] = new({"registers ", modem_name[m]}, axil_vif[m]);
      channel[m] = new({"channel from ", modem_name[m]}, real'(SAMPLE_HZ), rs, delay_samples,
                       $urandom);
      if (setup[m] == null) setup[m] = new(IS_SMALL);
    end
    setup[1].swap_roles(setup[0]);
    for (int m = 0; m < 2; m++) begin
      host[m] = new(modem_name[m], m, setup[m], regs[m], memory[m], board, port_vif[m]);
    end
    started = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock count, AXI subordinates, converters and channels
  // ---------------------------------------------------------------------------

  int unsigned adc_phase[2];
  int unsigned adc_count[2];

  // Samples that a test queues here go into a channel in place of that
  // modem's transmitter output, one per strobe of the receiver behind it
  mg_conv_t replay[2][$];
  longint unsigned replayed[2] = '{0, 0};

  // A half-duplex radio hears nothing while it transmits. With deafen set,
  // each converter input is blanked while its own modem's tx_on_o is high.
  bit deafen = 1'b0;
  longint unsigned blanked[2] = '{0, 0};
  mg_conv_t last_dac[2];
  bit last_on[2];
  longint unsigned last_dac_cycle[2];

  initial begin
    for (int m = 0; m < 2; m++) begin
      adc_phase[m] = $urandom_range(CLKS_PER_SAMPLE - 1);
      adc_count[m] = 0;
      adc_valid[m] = 1'b0;
      adc[m] = '0;
      last_dac[m] = '0;
      last_on[m] = 1'b0;
      last_dac_cycle[m] = 0;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (started) begin
      axi_sub[0].step();
      axi_sub[1].step();
    end

    // Take each transmitted sample, and check the strobe period
    for (int m = 0; m < 2; m++) begin
      if (port_vif[m].dac_valid === 1'b1) begin
        if (last_dac_cycle[m] != 0 && cycle - last_dac_cycle[m] != CLKS_PER_SAMPLE) begin
          fail($sformatf("modem %s DAC strobe after %0d clocks, expected %0d", modem_name[m],
                         cycle - last_dac_cycle[m], CLKS_PER_SAMPLE));
        end
        last_dac_cycle[m] = cycle;
        last_on[m] = port_vif[m].tx_on === 1'b1;
        last_dac[m] = last_on[m] ? port_vif[m].dac : '0;
      end
      if (rst_n[m] !== 1'b1) begin
        last_dac_cycle[m] = 0;
        last_dac[m] = '0;
        last_on[m] = 1'b0;
      end
    end

    // Each receiver samples the other transmitter through its channel
    for (int m = 0; m < 2; m++) begin
      automatic bit strobe = (adc_count[m] + adc_phase[m]) % CLKS_PER_SAMPLE == 0;
      adc_count[m]++;
      adc_valid[m] <= strobe;
      if (strobe && started) begin
        automatic mg_conv_t sent = last_dac[1-m];
        automatic bit on = last_on[1-m];
        automatic mg_conv_t heard;
        if (replay[1-m].size() != 0) begin
          sent = replay[1-m].pop_front();
          on = 1'b1;
          replayed[1-m]++;
        end
        heard = channel[1-m].step(sent, on);
        if (deafen && port_vif[m].tx_on === 1'b1) begin
          heard = '0;
          blanked[m]++;
        end
        adc[m] <= heard;
      end else if (strobe) begin
        adc[m] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and waiting
  // ---------------------------------------------------------------------------

  task automatic reset_both(int unsigned clocks);
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    regs[0].drive_idle();
    regs[1].drive_idle();
    repeat (clocks) @(posedge clk);
    @(negedge clk);
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  task automatic stall(string why);
    $display("[%0d] STALL: %s", cycle, why);
    board.report();
    for (int m = 0; m < 2; m++) $display("%s", axi_sub[m].summary());
    if (rst_n[0] === 1'b1 && rst_n[1] === 1'b1) print_counters(host[0], host[1]);
    $fatal(1, "test %s stopped making progress: %s", test_name, why);
  endtask

  // Session committed on both sides, seen by the hosts
  task automatic wait_session(longint unsigned limit, int unsigned ups = 1);
    longint unsigned start = cycle;
    while (!(host[0].session_ups >= ups && host[1].session_ups >= ups &&
             (host[0].status & STATUS_COMMITTED) && (host[1].status & STATUS_COMMITTED))) begin
      @(posedge clk);
      if (cycle - start > limit) stall($sformatf("no session within %0d clocks", limit));
    end
    note($sformatf("session up on both sides after %0d clocks", cycle - start));

    // Count stalls from here, because the bring-up has its own limit
    board.last_progress = cycle;
  endtask

  task automatic wait_idle(longint unsigned limit);
    longint unsigned start = cycle;
    while (!(host[0].idle() && host[1].idle())) begin
      @(posedge clk);
      if (cycle - start > limit) stall($sformatf("traffic not done within %0d clocks", limit));
    end

    // Let both hosts collect the last deliveries
    repeat (2 * (setup[0].poll_max + setup[1].poll_max)) @(posedge clk);
    host[0].kick = 1'b1;
    host[1].kick = 1'b1;
    repeat (setup[0].poll_max) @(posedge clk);
  endtask

  // Progress line with simulated time and wall time
  import "DPI-C" function longint mg_wall_seconds();

  longint wall_start;

  initial wall_start = mg_wall_seconds();

  function automatic void progress(string message);
    $display("[%0d] %s (%0.1f us simulated, %0d s wall)", cycle, message,
             real'(cycle) / real'(CLOCKS_PER_US), mg_wall_seconds() - wall_start);
  endfunction

  // Progress marks for long runs
  longint unsigned heartbeat = 0;

  initial void'($value$plusargs("heartbeat=%d", heartbeat));

  always @(posedge clk) begin
    if (heartbeat != 0 && cycle % heartbeat == 0) progress("heartbeat");
  end

  // Stall watchdog while frames are outstanding
  always @(posedge clk) begin
    if (started && traffic && board.open_count() + host[0].open_frames() + host[1].open_frames() > 0 &&
        cycle - board.last_progress > stall_limit) begin
      traffic = 1'b0;
      fork
        stall($sformatf("no completion or delivery for %0d clocks", stall_limit));
      join_none
    end
    if (cycle > cycle_limit) $fatal(1, "test %s ran past %0d clocks", test_name, cycle_limit);
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  mg_top_lengths lengths = new();

  task automatic queue_traffic(int unsigned seq_frames, int unsigned exp_frames);
    for (int m = 0; m < 2; m++) begin
      mg_top_frame frame;
      for (int i = 0; i < seq_frames; i++) begin
        frame = new(1'b0, m, lengths.pick());
        host[m].queue_seq(frame);
      end
      for (int i = 0; i < exp_frames; i++) begin
        frame = new(1'b1, m, lengths.pick());
        host[m].queue_exp(frame);
      end
      host[m].kick = 1'b1;
    end
  endtask

  task automatic start_hosts();
    for (int m = 0; m < 2; m++) begin
      automatic int unsigned index = m;
      fork
        host[index].run();
      join_none
    end
  endtask

  task automatic halt_hosts();
    host[0].halt();
    host[1].halt();
  endtask

  // The interrupt line follows IRQ_STATUS and IRQ_ENABLE, and clearing every bit drops it
  task automatic check_irq_line(int unsigned m);
    logic [31:0] pending;
    logic [31:0] enabled;
    logic [31:0] again;
    bit line;
    regs[m].rd(IRQ_ENABLE, enabled);
    regs[m].rd(IRQ_STATUS, pending);
    repeat (4) @(posedge clk);
    line = port_vif[m].irq;
    regs[m].rd(IRQ_STATUS, again);
    if (again == pending && line != ((pending & enabled) != 0)) begin
      fail($sformatf("%s: irq_o %0b with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", modem_name[m], line,
                     pending, enabled));
    end
    regs[m].wr(IRQ_STATUS, IRQ_ALL);
    repeat (4) @(posedge clk);
    regs[m].rd(IRQ_STATUS, again);
    if (again == 0 && port_vif[m].irq !== 1'b0) begin
      fail($sformatf("%s: irq_o still high after every status bit was cleared", modem_name[m]));
    end
  endtask

  task automatic finish_test();
    traffic = 1'b0;
    halt_hosts();
    check_irq_line(0);
    check_irq_line(1);
    board.final_check();
    board.report();
    for (int m = 0; m < 2; m++) note(axi_sub[m].summary());
    print_counters(host[0], host[1]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  endtask

  `include "tb_mg_top_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "model_loop";
    $display("test %s", test_name);

    // Reset falls before the first clock edge, so it acts on a random start state too
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    #(PERIOD / 4);
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    run_test(test_name);
  end

endmodule
