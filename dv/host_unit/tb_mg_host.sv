// mg_host unit testbench

`timescale 1ns / 1ps

module tb_mg_host;
  import mg_pkg::*;
  import mg_host_tb_pkg::*;

  // Register map, as the interface document gives it
  localparam bit [15:0] ID = 16'h000;
  localparam bit [15:0] BUILD = 16'h004;
  localparam bit [15:0] CMD = 16'h008;
  localparam bit [15:0] STATUS = 16'h00C;
  localparam bit [15:0] IRQ_STATUS = 16'h010;
  localparam bit [15:0] IRQ_ENABLE = 16'h014;
  localparam bit [15:0] CFG_ADDR = 16'h040;
  localparam bit [15:0] CFG_MODE = 16'h044;
  localparam bit [15:0] CFG_RX = 16'h094;
  localparam bit [15:0] CFG_TURN = 16'h078;
  localparam bit [15:0] LIVE = 16'h100;
  localparam bit [15:0] RING[3] = '{16'h200, 16'h220, 16'h240};
  localparam bit [15:0] BASE_LO = 16'h00;
  localparam bit [15:0] BASE_HI = 16'h04;
  localparam bit [15:0] SIZE = 16'h08;
  localparam bit [15:0] HEAD = 16'h0C;
  localparam bit [15:0] TAIL = 16'h10;
  localparam bit [15:0] CTRL = 16'h14;
  localparam bit [15:0] CNT = 16'h400;
  localparam bit [15:0] CNT_PARITY = 16'h46C;
  localparam bit [15:0] SNAP = 16'h800;
  localparam bit [15:0] SNAP_SYM = 16'h900;

  localparam int IRQ_SEQ_DONE = 0;
  localparam int IRQ_EXP_DONE = 1;
  localparam int IRQ_RX_DONE = 2;
  localparam int IRQ_SESSION_UP = 3;
  localparam int IRQ_SESSION_END = 4;
  localparam int IRQ_DMA_ERROR = 5;
  localparam int IRQ_LIVE_PARITY = 6;
  localparam int IRQ_SHADOW_PARITY = 7;
  localparam int IRQ_DOUBLE_ERROR = 8;
  localparam int IRQ_RX_WAITING = 9;
  localparam int IRQ_TMR_UPSET = 10;

  localparam int SEQ = 0;
  localparam int EXP = 1;
  localparam int RX = 2;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  mg_host_tb_if vif (.clk(clk));

  mg_host dut (
      .clk_i               (clk),
      .rst_ni              (vif.rst_n),
      .s_axil_awvalid_i    (vif.s_awvalid),
      .s_axil_awready_o    (vif.s_awready),
      .s_axil_awaddr_i     (vif.s_awaddr),
      .s_axil_wvalid_i     (vif.s_wvalid),
      .s_axil_wready_o     (vif.s_wready),
      .s_axil_wdata_i      (vif.s_wdata),
      .s_axil_wstrb_i      (vif.s_wstrb),
      .s_axil_bvalid_o     (vif.s_bvalid),
      .s_axil_bready_i     (vif.s_bready),
      .s_axil_bresp_o      (vif.s_bresp),
      .s_axil_arvalid_i    (vif.s_arvalid),
      .s_axil_arready_o    (vif.s_arready),
      .s_axil_araddr_i     (vif.s_araddr),
      .s_axil_rvalid_o     (vif.s_rvalid),
      .s_axil_rready_i     (vif.s_rready),
      .s_axil_rdata_o      (vif.s_rdata),
      .s_axil_rresp_o      (vif.s_rresp),
      .m_axi_awvalid_o     (vif.awvalid),
      .m_axi_awready_i     (vif.awready),
      .m_axi_awid_o        (vif.awid),
      .m_axi_awaddr_o      (vif.awaddr),
      .m_axi_awlen_o       (vif.awlen),
      .m_axi_awsize_o      (vif.awsize),
      .m_axi_awburst_o     (vif.awburst),
      .m_axi_wvalid_o      (vif.wvalid),
      .m_axi_wready_i      (vif.wready),
      .m_axi_wdata_o       (vif.wdata),
      .m_axi_wstrb_o       (vif.wstrb),
      .m_axi_wlast_o       (vif.wlast),
      .m_axi_bvalid_i      (vif.bvalid),
      .m_axi_bready_o      (vif.bready),
      .m_axi_bid_i         (vif.bid),
      .m_axi_bresp_i       (vif.bresp),
      .m_axi_arvalid_o     (vif.arvalid),
      .m_axi_arready_i     (vif.arready),
      .m_axi_arid_o        (vif.arid),
      .m_axi_araddr_o      (vif.araddr),
      .m_axi_arlen_o       (vif.arlen),
      .m_axi_arsize_o      (vif.arsize),
      .m_axi_arburst_o     (vif.arburst),
      .m_axi_rvalid_i      (vif.rvalid),
      .m_axi_rready_o      (vif.rready),
      .m_axi_rid_i         (vif.rid),
      .m_axi_rdata_i       (vif.rdata),
      .m_axi_rresp_i       (vif.rresp),
      .m_axi_rlast_i       (vif.rlast),
      .irq_o               (vif.irq),
      .dfe_cfg_o           (vif.dfe_cfg),
      .acq_cfg_o           (vif.acq_cfg),
      .trk_cfg_o           (vif.trk_cfg),
      .dmp_cfg_o           (vif.dmp_cfg),
      .ldd_cfg_o           (vif.ldd_cfg),
      .tx_cfg_o            (vif.tx_cfg),
      .arq_cfg_o           (vif.arq_cfg),
      .mac_cfg_o           (vif.mac_cfg),
      .scrub_enable_o      (vif.scrub_enable),
      .connect_o           (vif.connect),
      .teardown_o          (vif.teardown),
      .frame_boundary_i    (vif.frame_boundary),
      .tx_frame_active_i   (vif.tx_frame_active),
      .session_start_i     (vif.session_start),
      .mem_req_valid_o     (vif.mem_req_valid),
      .mem_req_ready_i     (vif.mem_req_ready),
      .mem_req_o           (vif.mem_req),
      .mem_rsp_valid_i     (vif.mem_rsp_valid),
      .mem_rsp_i           (vif.mem_rsp),
      .xfer_req_valid_o    (vif.xfer_req_valid),
      .xfer_req_ready_i    (vif.xfer_req_ready),
      .xfer_req_o          (vif.xfer_req),
      .xfer_rsp_valid_i    (vif.xfer_rsp_valid),
      .xfer_rsp_i          (vif.xfer_rsp),
      .buf_init_done_i     (vif.buf_init_done),
      .ded_valid_i         (vif.ded_valid),
      .ded_i               (vif.ded),
      .refetch_error_o     (vif.refetch_error),
      .txq_valid_o         (vif.txq_valid),
      .txq_ready_i         (vif.txq_ready),
      .txq_o               (vif.txq),
      .tx_done_valid_i     (vif.tx_done_valid),
      .tx_done_ready_o     (vif.tx_done_ready),
      .tx_done_i           (vif.tx_done),
      .rxq_valid_i         (vif.rxq_valid),
      .rxq_ready_o         (vif.rxq_ready),
      .rxq_i               (vif.rxq),
      .rx_delivered_valid_o(vif.rx_delivered_valid),
      .rx_delivered_o      (vif.rx_delivered),
      .session_i           (vif.session),
      .session_end_i       (vif.session_end),
      .end_cause_i         (vif.end_cause),
      .mac_state_i         (vif.mac_state),
      .acq_state_i         (vif.acq_state),
      .trk_lock_i          (vif.trk_lock),
      .marker_lock_i       (vif.marker_lock),
      .acq_detect_i        (vif.acq_detect),
      .tx_leadin_i         (vif.tx_leadin),
      .esn0_i              (vif.esn0),
      .vs_i                (vif.vs),
      .va_i                (vif.va),
      .vr_i                (vif.vr),
      .nr_i                (vif.nr),
      .tx_phy_i            (vif.tx_phy),
      .rx_phy_i            (vif.rx_phy),
      .ldd_evt_i           (vif.ldd_evt),
      .dmp_evt_i           (vif.dmp_evt),
      .cs_evt_i            (vif.cs_evt),
      .arq_evt_i           (vif.arq_evt),
      .mac_upset_i         (vif.mac_upset),
      .buf_evt_i           (vif.buf_evt),
      .tx_evt_i            (vif.tx_evt),
      .trk_evt_i           (vif.trk_evt),
      .dfe_snap_i          (vif.dfe_snap),
      .trk_snap_i          (vif.trk_snap),
      .sym_valid_i         (vif.sym_valid),
      .sym_i               (vif.sym)
  );

  axi_mem            hm;
  axil_driver        regs;
  buf_model          bm;
  arq_model          arq;

  string             test;
  int                errors;
  longint            cycle;
  longint            limit;
  int                refetch_errors;

  // Host view of each ring
  bit         [47:0] ring_base      [3];
  int                ring_size      [3];
  int                ring_head      [3];
  int                ring_tail      [3];
  int                posted_len     [3] [int];
  bit         [47:0] next_buffer    [3];

  function automatic void fail(string text);
    errors++;
    $display("ERROR: %s", text);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Clock count, watchdog and the outputs around reset
  // ---------------------------------------------------------------------------

  int since_release;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > limit) begin
      $display("FATAL: watchdog after %0d clocks in test %s", cycle, test);
      $fatal(1, "watchdog");
    end
    if (vif.refetch_error) refetch_errors <= refetch_errors + 1;

    // Check the outputs in reset and in the first clock after it
    if (!vif.rst_n) begin
      since_release <= 0;
    end else if (since_release < 4) begin
      since_release <= since_release + 1;
    end
    if (!vif.rst_n && (vif.s_awready || vif.s_wready || vif.s_arready)) begin
      fail("a register port ready is high in reset");
    end
    if (vif.rst_n && since_release == 0 && !(vif.s_awready && vif.s_wready && vif.s_arready)) begin
      fail("the register port is not ready in the first clock after reset");
    end
    if (!vif.rst_n || since_release == 0) begin
      if (vif.s_bvalid || vif.s_rvalid || vif.awvalid || vif.wvalid || vif.arvalid || vif.rready
          || vif.bready || vif.mem_req_valid || vif.xfer_req_valid || vif.txq_valid || vif.irq) begin
        fail("a DMA, memory or response output is high in reset or in the clock after it");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset(int length);
    vif.rst_n <= 1'b0;
    clocks(length);
    @(negedge clk);
    vif.rst_n <= 1'b1;
    clocks(2);
  endtask

  task automatic expect_reg(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    regs.read(addr, value);
    if (value !== expected) begin
      fail($sformatf("%s: register %h reads %h, expected %h", what, addr, value, expected));
    end
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!vif.buf_init_done && waited < 10000) begin
      clocks(1);
      waited++;
    end
  endtask

  // Program a ring at an empty state and enable it
  task automatic setup_ring(int ring, bit [47:0] base, int log_size);
    bit [31:0] tail;
    ring_base[ring] = base;
    ring_size[ring] = 1 << log_size;
    regs.write(RING[ring] + CTRL, 0);
    regs.write(RING[ring] + BASE_LO, base[31:0]);
    regs.write(RING[ring] + BASE_HI, 32'(base[47:32]));
    regs.write(RING[ring] + SIZE, 32'(log_size));
    regs.read(RING[ring] + TAIL, tail);
    ring_tail[ring] = int'(tail);
    ring_head[ring] = int'(tail);
    regs.write(RING[ring] + HEAD, tail);
    regs.write(RING[ring] + CTRL, 1);
  endtask

  function automatic bit [47:0] desc_addr(int ring, int idx);
    return ring_base[ring] + 48'(16 * idx);
  endfunction

  // Buffers are 8-byte aligned, and a quarter of them cross a 4 KiB page
  function automatic bit [47:0] pick_buffer(int ring, int len);
    bit [47:0] addr;
    bit [47:0] page_end;
    addr = next_buffer[ring] + 48'(8 * $urandom_range(40));
    if ($urandom_range(3) == 0 && len > 16) begin
      page_end = (addr + 48'h1000) & ~48'hFFF;
      addr = page_end - 48'(8 * $urandom_range(1, (len - 1) / 8));
      if (addr < next_buffer[ring]) addr = addr + 48'h1000;
    end
    next_buffer[ring] = ((addr + 48'(len) + 48'd64) | 48'h7) + 48'd1;
    if (next_buffer[ring] > 48'h8000_0000 + 48'(ring) * 48'h1000_0000 + 48'h0800_0000) begin
      next_buffer[ring] = 48'h8000_0000 + 48'(ring) * 48'h1000_0000;
    end
    return addr;
  endfunction

  function automatic int random_len();
    int pick;
    pick = $urandom_range(9);
    if (pick == 0) return 0;
    if (pick == 1) return PAYLOAD_BYTES_MAX;
    if (pick < 5) return $urandom_range(64, 1);
    return $urandom_range(PAYLOAD_BYTES_MAX, 1);
  endfunction

  // Post one transmit descriptor and hand it over
  task automatic post_tx(int ring, int len, bit own = 1, bit expect_frame = 1);
    int idx;
    bit [47:0] addr;
    tx_desc_t d;
    idx  = ring_head[ring];
    addr = pick_buffer(ring, len);
    for (int w = 0; w < (len + 7) / 8; w++) begin
      hm.poke(addr + 48'(8 * w), {$urandom(), $urandom()});
    end
    hm.poke(desc_addr(ring, idx), 64'(addr));
    hm.poke(desc_addr(ring, idx) + 8, {32'd0, own, 20'd0, 11'(len)});
    posted_len[ring][idx] = len;
    d.ring = ring;
    d.idx = idx;
    d.addr = addr;
    d.len = len;
    if (expect_frame) arq.expect_q[ring].push_back(d);
    ring_head[ring] = (idx + 1) % ring_size[ring];
    regs.write(RING[ring] + HEAD, 32'(ring_head[ring]));
  endtask

  function automatic int ring_used(int ring);
    return (ring_head[ring] - ring_tail[ring] + ring_size[ring]) % ring_size[ring];
  endfunction

  // Check transmit descriptors completed since the last look
  task automatic collect_tx(int ring, output int completed);
    bit [31:0] tail;
    regs.read(RING[ring] + TAIL, tail);
    completed = 0;
    while (ring_tail[ring] != int'(tail)) begin
      int idx;
      bit [31:0] ctrl;
      bit [31:0] expected;
      idx  = ring_tail[ring];
      ctrl = hm.peek32(desc_addr(ring, idx) + 8);
      if (!arq.done_status[ring].exists(idx)) begin
        fail($sformatf("ring %0d descriptor %0d passed by the tail before it completed", ring, idx
             ));
      end else begin
        expected = {1'b0, 2'(arq.done_status[ring][idx]), 18'd0, 11'(posted_len[ring][idx])};
        if (ctrl !== expected) begin
          fail($sformatf(
               "ring %0d descriptor %0d control %h, expected %h", ring, idx, ctrl, expected));
        end
        arq.done_status[ring].delete(idx);
      end
      ring_tail[ring] = (idx + 1) % ring_size[ring];
      completed++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register reset values and access types, from the interface document
  // ---------------------------------------------------------------------------

  bit [15:0] unmapped[13] = '{
      16'h020,
      16'h03C,
      16'h0A0,
      16'h13C,
      16'h1A0,
      16'h218,
      16'h260,
      16'h3FC,
      16'h470,
      16'h828,
      16'h8FC,
      16'hA00,
      16'hFFFC
  };

  task automatic test_regs();
    int fd;
    int checked;
    string vectors;
    bit [31:0] build;
    bm.init_clocks = 1 << 30;
    apply_reset(5);
    if (!$value$plusargs("vectors=%s", vectors)) begin
      fail("no +vectors= file");
      return;
    end
    fd = $fopen(vectors, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", vectors));
      return;
    end
    build   = {8'(LDD_LANES), 8'(NUM_BUFS), 8'(WINDOW_MAX), 7'd0, IS_SMALL};
    checked = 0;
    while (!$feof(
        fd
    )) begin
      int found;
      bit [31:0] addr;
      bit [31:0] reset_value;
      bit [31:0] mask;
      bit [31:0] value;
      bit [31:0] pattern;
      string access;
      string name;
      found = $fscanf(fd, "%h %s %s %h %h\n", addr, name, access, reset_value, mask);
      if (found != 5) continue;
      if (name == "BUILD") reset_value = build;
      regs.read(16'(addr), value);
      if (value !== reset_value) begin
        fail($sformatf("%s (%h) resets to %h, expected %h", name, addr, value, reset_value));
      end
      pattern = $urandom();
      if (access == "RW") begin
        regs.write(16'(addr), pattern);
        regs.read(16'(addr), value);
        if (value !== (pattern & mask)) begin
          fail($sformatf(
               "%s (%h) reads %h after writing %h, expected %h",
               name,
               addr,
               value,
               pattern,
               pattern & mask
               ));
        end
        regs.write(16'(addr), pattern, 4'b0101);
        regs.read(16'(addr), value);
        regs.write(16'(addr), reset_value);
        regs.read(16'(addr), value);
        if (value !== reset_value) begin
          fail($sformatf("%s (%h) reads %h after restoring %h", name, addr, value, reset_value));
        end
      end else if (access == "RO" || access == "RW1C" || access == "WO") begin
        if (access != "WO") regs.write(16'(addr), pattern);
        regs.read(16'(addr), value);
        if (value !== reset_value) begin
          fail($sformatf("%s (%h) changed to %h by a write", name, addr, value));
        end
      end
      checked++;
    end
    $fclose(fd);
    $display("checked %0d registers", checked);
    if (checked < 100) fail("too few registers in the vector file");

    // Byte strobes on a read-write register
    regs.write(CFG_ADDR, 32'h1122_3344);
    regs.write(CFG_ADDR, 32'hAABB_CCDD, 4'b0101);
    expect_reg(CFG_ADDR, 32'h11BB_33DD, "byte strobes");

    // Unmapped addresses read zero and ignore writes
    foreach (unmapped[k]) begin
      regs.write(unmapped[k], 32'hFFFF_FFFF);
      expect_reg(unmapped[k], 0, "unmapped");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Shadow and live copies, apply points and parity
  // ---------------------------------------------------------------------------

  // Flip one bit of a copy through the backdoor, between clock edges
  bit [31:0] flip_value;

  task automatic flip(int index, bit live, int bit_index);
    @(negedge clk);
    case ({
      index, live
    })
      {
        32'd0, 1'b1
      } : begin
        flip_value = dut.u_cfg.g_reg[0].live_q ^ (32'd1 << bit_index);
        force dut.u_cfg.g_reg[0].live_q = flip_value;
        release dut.u_cfg.g_reg[0].live_q;
      end
      {
        32'd0, 1'b0
      } : begin
        flip_value = dut.u_cfg.g_reg[0].shadow_q ^ (32'd1 << bit_index);
        force dut.u_cfg.g_reg[0].shadow_q = flip_value;
        release dut.u_cfg.g_reg[0].shadow_q;
      end
      {
        32'd21, 1'b1
      } : begin
        flip_value = dut.u_cfg.g_reg[21].live_q ^ (32'd1 << bit_index);
        force dut.u_cfg.g_reg[21].live_q = flip_value;
        release dut.u_cfg.g_reg[21].live_q;
      end
      {
        32'd21, 1'b0
      } : begin
        flip_value = dut.u_cfg.g_reg[21].shadow_q ^ (32'd1 << bit_index);
        force dut.u_cfg.g_reg[21].shadow_q = flip_value;
        release dut.u_cfg.g_reg[21].shadow_q;
      end
      default: fail("no backdoor for that register");
    endcase
  endtask

  task automatic pulse_boundary();
    vif.frame_boundary <= 1'b1;
    clocks(1);
    vif.frame_boundary <= 1'b0;
    clocks(1);
  endtask

  task automatic expect_irq(int irq_bit, bit expected, string what);
    bit [31:0] value;
    regs.read(IRQ_STATUS, value);
    if (value[irq_bit] != expected) begin
      fail($sformatf("%s: interrupt bit %0d is %0d", what, irq_bit, value[irq_bit]));
    end
    regs.write(IRQ_STATUS, 32'd1 << irq_bit);
  endtask

  task automatic test_cfg();
    bit [31:0] value;
    bit [31:0] parity_count;
    apply_reset(5);

    note("no session: a write reaches the live copy at once");
    regs.write(CFG_ADDR, 32'h1234_5678);
    clocks(2);
    expect_reg(CFG_ADDR + LIVE, 32'h1234_5678, "apply without a session");
    if (vif.mac_cfg.local_addr != 16'h5678 || vif.mac_cfg.peer_addr != 16'h1234) begin
      fail("link addresses do not follow the live copy");
    end

    note("in a session with a frame on air: only at a frame boundary or session start");
    vif.session.active <= 1'b1;
    vif.tx_frame_active <= 1'b1;
    clocks(2);
    regs.write(CFG_ADDR, 32'h0000_AAAA);
    clocks(10);
    expect_reg(CFG_ADDR + LIVE, 32'h1234_5678, "no apply inside a frame");
    expect_reg(CFG_ADDR, 32'h0000_AAAA, "shadow read");
    pulse_boundary();
    expect_reg(CFG_ADDR + LIVE, 32'h0000_AAAA, "apply at a frame boundary");
    regs.write(CFG_RX, 32'h0000_0A33);
    clocks(5);
    if (vif.ldd_cfg.max_iter != 5'd30) fail("iteration limit changed inside a frame");
    vif.session_start <= 1'b1;
    clocks(1);
    vif.session_start <= 1'b0;
    clocks(1);
    expect_reg(CFG_RX + LIVE, 32'h0000_0A33, "apply at session start");
    if (vif.ldd_cfg.max_iter != 5'd10 || vif.dmp_cfg.marker_threshold != 6'd12) begin
      fail("receive configuration does not follow the live copy");
    end

    note("a write meeting an apply: the apply takes the old shadow, the new value waits");
    fork
      regs.write(CFG_ADDR, 32'h0000_BBBB);
      begin
        while (!(vif.s_awvalid && vif.s_awready) && !(vif.s_wvalid && vif.s_wready)) clocks(1);
        while (!(dut.u_axil.aw_full_q && dut.u_axil.w_full_q)) begin
          @(negedge clk);
          if (dut.u_axil.aw_full_q && dut.u_axil.w_full_q) break;
          @(posedge clk);
        end
        vif.frame_boundary <= 1'b1;
        @(posedge clk);
        vif.frame_boundary <= 1'b0;
      end
    join
    expect_reg(CFG_ADDR + LIVE, 32'h0000_AAAA, "write in the clock of an apply");
    pulse_boundary();
    expect_reg(CFG_ADDR + LIVE, 32'h0000_BBBB, "the waiting write at the next boundary");
    regs.write(IRQ_STATUS, 32'hFFFF_FFFF);

    note("live parity error with nothing pending: reloaded from the shadow");
    flip(0, 1, 3);
    clocks(4);
    expect_reg(CFG_ADDR + LIVE, 32'h0000_BBBB, "live copy reloaded");
    expect_irq(IRQ_LIVE_PARITY, 1, "live parity");
    expect_reg(CNT_PARITY, 1, "parity count");

    note("live parity error with a write pending: the new value comes at the boundary");
    regs.write(CFG_ADDR, 32'h0000_CCCC);
    flip(0, 1, 7);
    clocks(4);
    expect_reg(CFG_ADDR + LIVE, 32'h0000_BBBB ^ 32'h80,
               "corrupt live copy kept until the boundary");
    pulse_boundary();
    expect_reg(CFG_ADDR + LIVE, 32'h0000_CCCC, "pending value applied");
    expect_irq(IRQ_LIVE_PARITY, 1, "live parity with a write pending");
    expect_reg(CNT_PARITY, 2, "parity count");

    note("shadow parity error: not applied, live kept, until written again");
    regs.write(CFG_RX, 32'h0000_0B44);
    flip(21, 0, 1);
    pulse_boundary();
    expect_reg(CFG_RX + LIVE, 32'h0000_0A33, "shadow in error not applied");
    expect_irq(IRQ_SHADOW_PARITY, 1, "shadow parity");
    pulse_boundary();
    expect_reg(CFG_RX + LIVE, 32'h0000_0A33, "shadow still in error");
    expect_irq(IRQ_SHADOW_PARITY, 0, "shadow parity counted once");
    regs.write(CFG_RX, 32'h0000_0C55);
    pulse_boundary();
    expect_reg(CFG_RX + LIVE, 32'h0000_0C55, "shadow written again");
    expect_reg(CNT_PARITY, 3, "parity count");

    note("both copies in error: nothing is applied and each counts once");
    regs.write(CFG_RX, 32'h0000_0D66);
    pulse_boundary();
    flip(21, 0, 2);
    flip(21, 1, 4);
    clocks(3);
    pulse_boundary();
    regs.read(CFG_RX + LIVE, value);
    if (value !== (32'h0000_0D66 ^ 32'h10))
      fail($sformatf("live copy %h with both in error", value));
    regs.read(CNT_PARITY, parity_count);
    if (parity_count != 5) fail($sformatf("parity count %0d, expected 5", parity_count));

    // Outside a session the apply runs every clock and repairs at once
    vif.session.active <= 1'b0;
    regs.write(CFG_RX, 32'h0000_1E48);
    clocks(3);
    expect_reg(CFG_RX + LIVE, 32'h0000_1E48, "repair outside a session");
    if (vif.ldd_cfg.max_iter != 5'd30) fail("iteration limit not restored");

    note("in a session between frames: a write applies at once, and a pending one when the frame ends");
    vif.session.active <= 1'b1;
    regs.write(CFG_RX, 32'h0000_0A33);
    clocks(10);
    expect_reg(CFG_RX + LIVE, 32'h0000_1E48, "no apply while a frame is on air");
    vif.tx_frame_active <= 1'b0;
    clocks(3);
    expect_reg(CFG_RX + LIVE, 32'h0000_0A33, "pending write applied once the frame has ended");
    regs.write(CFG_RX, 32'h0000_0B44);
    clocks(3);
    expect_reg(CFG_RX + LIVE, 32'h0000_0B44, "write applied at once between frames");
    if (vif.ldd_cfg.max_iter != 5'd11) fail("iteration limit does not follow a write between frames");
    vif.tx_frame_active <= 1'b1;
    regs.write(CFG_RX, 32'h0000_1E48);
    clocks(10);
    expect_reg(CFG_RX + LIVE, 32'h0000_0B44, "no apply once the next frame is on air");
    pulse_boundary();
    expect_reg(CFG_RX + LIVE, 32'h0000_1E48, "apply at the boundary after it");
    vif.session.active <= 1'b0;

    // Turn timeout in microseconds is ten times the register units
    regs.write(CFG_TURN, 32'h0003_0007);
    clocks(3);
    if (vif.mac_cfg.turn_timeout_us != 24'd70 || vif.mac_cfg.burst_blocks != 16'd3) begin
      fail("turn fields do not follow the live copy");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Transmit fetch, hand-over and completion
  // ---------------------------------------------------------------------------

  task automatic run_tx(int seq_frames, int exp_frames);
    int posted[2];
    int done[2];
    int waited;
    posted = '{0, 0};
    done   = '{0, 0};
    waited = 0;
    while ((done[SEQ] < seq_frames || done[EXP] < exp_frames) && waited < 400000) begin
      for (int ring = 0; ring < 2; ring++) begin
        int total;
        int completed;
        total = (ring == SEQ) ? seq_frames : exp_frames;
        if (posted[ring] < total && ring_used(
                ring
            ) < ring_size[ring] - 1 && $urandom_range(
                3
            ) == 0) begin
          post_tx(ring, random_len());
          posted[ring]++;
        end
        collect_tx(ring, completed);
        done[ring] += completed;
      end
      clocks($urandom_range(20));
      waited++;
    end
    if (done[SEQ] != seq_frames || done[EXP] != exp_frames) begin
      fail($sformatf(
           "completed %0d SEQ and %0d EXP of %0d and %0d",
           done[SEQ],
           done[EXP],
           seq_frames,
           exp_frames
           ));
    end
  endtask

  task automatic test_tx();
    bit [31:0] value;
    apply_reset(5);
    bm.quota[CLASS_SEQ] = 3;
    bm.quota[CLASS_EXP] = 1;
    wait_init();

    note("eXP ahead of SEQ: with the pipeline full of SEQ frames, both rings wait");
    bm.quota[CLASS_SEQ] = 8;
    arq.txq_ready_pct   = 0;
    setup_ring(SEQ, 48'h0001_0000, 4);
    setup_ring(EXP, 48'h0002_0F80, 3);
    regs.write(IRQ_ENABLE, (1 << IRQ_SEQ_DONE) | (1 << IRQ_EXP_DONE));
    for (int k = 0; k < 5; k++) post_tx(SEQ, 8 + 100 * k);
    while (bm.alloc_log.size() < 3) clocks(1);
    post_tx(EXP, 24);
    clocks(400);
    if (bm.alloc_log.size() != 3) fail("allocation went past the frames in flight");
    arq.txq_ready_pct = 60;
    while (bm.alloc_log.size() < 4) clocks(1);
    if (bm.alloc_log[3] != CLASS_EXP) fail("the waiting EXP frame was not allocated first");
    settle_tx(SEQ, 5);
    settle_tx(EXP, 1);

    note("several EXP frames in flight complete out of ring order");
    bm.quota[CLASS_SEQ] = 3;
    bm.quota[CLASS_EXP] = 3;

    // Random traffic on both rings, under quotas that refuse
    run_tx(60, 25);
    if (bm.alloc_refusals == 0) fail("no allocation was refused at the quota");
    regs.read(IRQ_STATUS, value);
    if (value[IRQ_SEQ_DONE] != 1 || value[IRQ_EXP_DONE] != 1 || !vif.irq) begin
      fail("completion interrupts not raised");
    end
    regs.write(IRQ_STATUS, (1 << IRQ_SEQ_DONE) | (1 << IRQ_EXP_DONE));
    clocks(3);
    if (vif.irq) fail("interrupt line stays high after clearing");
    if (bm.frees() != NUM_BUFS) fail($sformatf("%0d buffers free at the end", bm.frees()));
    $display("tx: %0d SEQ and %0d EXP frames, %0d refusals", arq.handed[SEQ], arq.handed[EXP],
             bm.alloc_refusals);
  endtask

  // ---------------------------------------------------------------------------
  // Fetching held frames again after a double error
  // ---------------------------------------------------------------------------

  task automatic test_refetch();
    int held_buf;
    int seq_bufs[$];
    int exp_buf;
    int completed;
    bit [31:0] value;
    apply_reset(5);
    wait_init();
    arq.complete = 0;
    setup_ring(SEQ, 48'h0003_0000, 4);
    setup_ring(EXP, 48'h0004_0000, 3);
    for (int k = 0; k < 8; k++) post_tx(SEQ, (k == 0) ? 2040 : $urandom_range(2040, 9));
    post_tx(EXP, 300);
    while (arq.handed[SEQ] < 8 || arq.handed[EXP] < 1) clocks(10);
    clocks(50);
    foreach (arq.seq_q[k]) seq_bufs.push_back(arq.seq_q[k].buf_id);
    exp_buf = arq.exp_q[0].buf_id;

    note("two held frames, one queued, one being sent when the error is found");
    held_buf = seq_bufs[1];
    void'(bm.transfer(seq_bufs[1], OWN_SEQ_QUEUE, OWN_HELD));
    void'(bm.transfer(seq_bufs[2], OWN_SEQ_QUEUE, OWN_HELD));
    bm.sending[seq_bufs[3]] = 1;
    for (int k = 1; k <= 4; k++) begin
      int b;
      int word;
      b = seq_bufs[k];
      word = (k == 4) ? 0 : 5;
      bm.mem[b][word] = ~bm.mem[b][word];
      bm.inject_ded(b, word);
      clocks($urandom_range(3));
    end
    bm.mem[exp_buf][2] = ~bm.mem[exp_buf][2];
    bm.inject_ded(exp_buf, 2);
    clocks(400);
    if (bm.owner[seq_bufs[3]] != OWN_SEQ_QUEUE) fail("frame being sent was taken");
    bm.sending[seq_bufs[3]] = 0;
    clocks(1500);

    // Every SEQ frame is back with its owner and its words, the EXP one untouched
    foreach (arq.seq_q[k]) arq.check_frame(arq.seq_q[k], 0);
    if (bm.owner[seq_bufs[1]] != OWN_HELD || bm.owner[seq_bufs[2]] != OWN_HELD) begin
      fail("held frames did not return to the held owner");
    end
    if (bm.bad[exp_buf][2] != 1 || bm.owner[exp_buf] != OWN_EXP_QUEUE) begin
      fail("an EXP frame was fetched again");
    end
    expect_irq(IRQ_DOUBLE_ERROR, 1, "double error");
    expect_reg(IRQ_STATUS, 0, "nothing else raised");

    note("acknowledgment while the frame is fetched again: released at the end of the fetch");
    hm.lat_min = 400;
    hm.lat_max = 500;
    bm.mem[held_buf][1] = ~bm.mem[held_buf][1];
    bm.inject_ded(held_buf, 1);
    while (bm.owner[held_buf] != OWN_REFETCH) clocks(1);
    arq.complete = 1;
    arq.done_gap_max = 0;
    while (bm.owner[held_buf] == OWN_REFETCH && bm.release_pending[held_buf] == 0) clocks(1);
    while (bm.owner[held_buf] == OWN_REFETCH) clocks(1);
    if (bm.owner[held_buf] != OWN_FREE) fail("acknowledged frame not freed after its fetch");
    hm.lat_min = 2;
    hm.lat_max = 40;
    while (arq.seq_q.size() > 0 || arq.exp_q.size() > 0) clocks(10);
    clocks(300);
    collect_tx(SEQ, completed);
    if (completed != 8) fail($sformatf("%0d SEQ descriptors completed", completed));
    collect_tx(EXP, completed);

    note("a read error while fetching again ends the session");
    arq.complete = 0;
    post_tx(SEQ, 500);
    while (arq.seq_q.size() == 0) clocks(10);
    clocks(20);
    begin
      tx_frame_t f;
      axi_mem::err_win_t win;
      f = arq.seq_q[0];
      win.lo = f.desc.addr;
      win.hi = f.desc.addr + 48'd7;
      win.reads = 1;
      win.writes = 0;
      hm.err_wins.push_back(win);
      bm.inject_ded(f.buf_id, 1);
      clocks(600);
      if (refetch_errors != 1) fail($sformatf("%0d fetch errors reported", refetch_errors));
      if (bm.owner[f.buf_id] != OWN_SEQ_QUEUE) fail("buffer not returned after a failed fetch");
      hm.err_wins.delete();
    end
    regs.read(RING[SEQ] + CTRL, value);
    if (value[8]) fail("a failed fetch of a held frame stopped the ring");
    arq.complete = 1;
    while (arq.seq_q.size() > 0) clocks(10);
    clocks(300);
    collect_tx(SEQ, completed);
  endtask

  // ---------------------------------------------------------------------------
  // Receive delivery
  // ---------------------------------------------------------------------------

  bit [47:0] rx_buffer    [int];
  int        rx_next_good;

  task automatic post_rx(int count);
    for (int k = 0; k < count; k++) begin
      int idx;
      bit [47:0] addr;
      idx = ring_head[RX];
      addr = pick_buffer(RX, PAYLOAD_BYTES_MAX);
      rx_buffer[idx] = addr;
      for (int w = 0; w < PAYLOAD_BYTES_MAX / 8; w++)
      hm.poke(addr + 48'(8 * w), 64'hDEAD_BEEF_0000_0000 | 64'(w));
      hm.poke(desc_addr(RX, idx), 64'(addr));
      hm.poke(desc_addr(RX, idx) + 8, 64'h8000_0000);
      ring_head[RX] = (idx + 1) % ring_size[RX];
    end
    regs.write(RING[RX] + HEAD, 32'(ring_head[RX]));
  endtask

  // Check every frame delivered since the last look against its descriptor
  task automatic collect_rx(output int completed);
    bit [31:0] tail;
    regs.read(RING[RX] + TAIL, tail);
    completed = 0;
    while (ring_tail[RX] != int'(tail)) begin
      int idx;
      bit dirty;
      rx_frame_t f;
      bit [31:0] ctrl;
      bit [31:0] expected;
      idx = ring_tail[RX];
      if (arq.delivered.size() == 0) begin
        fail($sformatf("receive descriptor %0d completed with no frame delivered", idx));
        break;
      end
      // A frame dropped for a double error may have written the buffer it gave back
      dirty = 0;
      while (arq.delivered.size() > 0
             && (arq.delivered[0].ded_word >= 0 || arq.delivered[0].write_error)) begin
        void'(arq.delivered.pop_front());
        dirty = 1;
      end
      if (arq.delivered.size() == 0) begin
        fail($sformatf("receive descriptor %0d completed with no good frame delivered", idx));
        break;
      end
      f = arq.delivered.pop_front();
      ctrl = hm.peek32(desc_addr(RX, idx) + 8);
      expected = {1'b0, 2'b00, f.ftype == FRAME_EXP, 4'(f.session), 8'(f.seq), 5'd0, 11'(f.len)};
      if (ctrl !== expected) begin
        fail($sformatf("receive descriptor %0d control %h, expected %h", idx, ctrl, expected));
      end
      for (int w = 0; w < PAYLOAD_BYTES_MAX / 8; w++) begin
        bit [63:0] word;
        bit [63:0] want;
        word = hm.peek(rx_buffer[idx] + 48'(8 * w));
        want = 64'hDEAD_BEEF_0000_0000 | 64'(w);
        for (int b = 0; b < 8; b++) begin
          if (8 * w + b < f.len) want[8*b+:8] = f.words[w][8*b+:8];
          else if (dirty) want[8*b+:8] = word[8*b+:8];
        end
        if (word !== want) begin
          fail($sformatf("receive descriptor %0d word %0d is %h, expected %h", idx, w, word, want));
          break;
        end
      end
      ring_tail[RX] = (idx + 1) % ring_size[RX];
      completed++;
    end
  endtask

  task automatic test_rx();
    int completed;
    int total;
    int bad;
    apply_reset(5);
    wait_init();
    setup_ring(RX, 48'h0005_0FC0, 3);
    regs.write(IRQ_ENABLE, 1 << IRQ_RX_WAITING);

    note("a frame with no descriptor waits");
    arq.receive(FRAME_SEQ, 8'd0, 4'd3, 100);
    clocks(300);
    if (arq.rx_sent.size() != 0) fail("frame delivered with no receive descriptor");
    expect_irq(IRQ_RX_WAITING, 1, "receive waiting");
    post_rx(4);

    note("random frames, some with a double error in the frame store");
    total = 1;
    bad   = 0;
    for (int k = 1; k < 40; k++) begin
      int len;
      int ded_word;
      len = random_len();
      ded_word = -1;
      if ($urandom_range(7) == 0) begin
        ded_word = $urandom_range((len + 7) / 8);
        bad++;
      end
      arq.receive($urandom_range(1) ? FRAME_EXP : FRAME_SEQ, 8'(k), 4'($urandom_range(15)), len,
                  ded_word);
      total++;
    end
    completed = 0;
    for (
        int waited = 0; waited < 20000 && arq.delivered_ok + arq.delivered_bad < total; waited++
    ) begin
      int done;
      collect_rx(done);
      completed += done;
      if (ring_used(RX) < ring_size[RX] - 2 && $urandom_range(2) == 0) post_rx(1);
      clocks($urandom_range(30));
    end
    clocks(200);
    begin
      int done;
      collect_rx(done);
      completed += done;
    end
    if (arq.delivered_ok + arq.delivered_bad != total || arq.delivered_bad != bad) begin
      fail($sformatf(
           "%0d good and %0d bad deliveries of %0d and %0d",
           arq.delivered_ok,
           arq.delivered_bad,
           total - bad,
           bad
           ));
    end
    if (completed != total - bad) fail($sformatf("%0d receive descriptors completed", completed));
    if (bm.frees() != NUM_BUFS) fail("receive buffers not freed");
    $display("rx: %0d frames delivered, %0d with a double error", completed, bad);
  endtask

  // ---------------------------------------------------------------------------
  // DMA errors stop the ring
  // ---------------------------------------------------------------------------

  task automatic expect_stop(int ring, int cause, string what);
    bit [31:0] value;
    regs.read(RING[ring] + CTRL, value);
    if (value[8] != 1 || value[11:9] != 3'(cause)) begin
      fail($sformatf(
           "%s: ring %0d control %h, expected stopped with cause %0d", what, ring, value, cause));
    end
    expect_irq(IRQ_DMA_ERROR, 1, what);
  endtask

  task automatic settle_tx(int ring, int expected_done);
    int completed;
    int total;
    total = 0;
    for (int k = 0; k < 200 && total < expected_done; k++) begin
      clocks(50);
      collect_tx(ring, completed);
      total += completed;
    end
    if (total != expected_done)
      fail($sformatf("ring %0d completed %0d, expected %0d", ring, total, expected_done));
  endtask

  task automatic test_dma_error();
    axi_mem::err_win_t win;
    int completed;
    bit [31:0] value;
    apply_reset(5);
    wait_init();
    setup_ring(SEQ, 48'h0006_0000, 4);
    setup_ring(EXP, 48'h0007_0000, 3);

    note("payload read error: frames before it go, later ones wait for re-enable");
    arq.complete = 0;
    for (int k = 0; k < 6; k++) post_tx(SEQ, 200 + 8 * k);
    begin
      tx_desc_t bad_desc;
      bad_desc = arq.expect_q[SEQ][3];
      win.lo = bad_desc.addr + 48'd8;
      win.hi = bad_desc.addr + 48'd15;
      win.reads = 1;
      win.writes = 0;
      hm.err_wins.push_back(win);
    end
    clocks(3000);
    if (arq.handed[SEQ] != 3)
      fail($sformatf("%0d frames handed over before the error", arq.handed[SEQ]));
    expect_stop(SEQ, 1, "payload read error");
    if (bm.frees() != NUM_BUFS - 3) fail("buffers of cancelled frames not freed");
    arq.complete = 1;
    settle_tx(SEQ, 3);
    hm.err_wins.delete();
    regs.write(RING[SEQ] + CTRL, 0);
    regs.write(RING[SEQ] + CTRL, 1);
    settle_tx(SEQ, 3);
    regs.read(RING[SEQ] + CTRL, value);
    if (value != 1) fail($sformatf("ring control %h after re-enable", value));

    note("descriptor not owned, then a length past the frame store");
    post_tx(SEQ, 64);
    post_tx(SEQ, 64, 0, 0);
    post_tx(SEQ, 64, 1, 0);
    settle_tx(SEQ, 1);
    expect_stop(SEQ, 3, "descriptor not owned");
    hm.poke32(desc_addr(SEQ, (ring_head[SEQ] + ring_size[SEQ] - 2) % ring_size[SEQ]) + 8,
              32'h8000_07F9);
    regs.write(RING[SEQ] + CTRL, 0);
    regs.write(RING[SEQ] + CTRL, 1);
    clocks(500);
    expect_stop(SEQ, 4, "length past 2,040 bytes");
    if (arq.handed[SEQ] != 7) fail("frames passed a stopped ring");

    note("descriptor read error on the EXP ring");
    win.lo = desc_addr(EXP, 1);
    win.hi = desc_addr(EXP, 1) + 48'd15;
    win.reads = 1;
    win.writes = 0;
    hm.err_wins.push_back(win);
    post_tx(EXP, 40);
    post_tx(EXP, 40, 1, 0);
    settle_tx(EXP, 1);
    expect_stop(EXP, 1, "descriptor read error");
    hm.err_wins.delete();

    note("write error on a completion: the ring stops fetching, the tail still moves");
    regs.write(RING[EXP] + CTRL, 0);
    setup_ring(EXP, 48'h0008_0000, 3);
    win.lo = desc_addr(EXP, ring_head[EXP]);
    win.hi = win.lo + 48'd15;
    win.reads = 0;
    win.writes = 1;
    hm.err_wins.push_back(win);
    post_tx(EXP, 16);
    clocks(1500);
    begin
      bit [31:0] tail;
      regs.read(RING[EXP] + TAIL, tail);
      if (int'(tail) != ring_head[EXP]) fail("tail did not pass a descriptor whose write failed");
      ring_tail[EXP] = int'(tail);
      arq.done_status[EXP].delete();
    end
    expect_stop(EXP, 2, "descriptor write error");
    hm.err_wins.delete();

    note("receive payload write error: not completed, answered as failed, ring stopped");
    setup_ring(RX, 48'h0009_0000, 3);
    post_rx(3);
    win.lo = rx_buffer[ring_tail[RX]+1];
    win.hi = win.lo + 48'd7;
    win.reads = 0;
    win.writes = 1;
    hm.err_wins.push_back(win);
    arq.receive(FRAME_SEQ, 8'd1, 4'd1, 64);
    arq.receive(FRAME_SEQ, 8'd2, 4'd1, 64, -1, 1);
    arq.receive(FRAME_SEQ, 8'd3, 4'd1, 64);
    clocks(3000);
    collect_rx(completed);
    if (completed != 1) fail($sformatf("%0d receive descriptors completed", completed));
    expect_stop(RX, 2, "receive write error");
    // The frame behind is either held back or, when already taken, refused as well
    if (arq.rx_pending.size() + int'(arq.rxq_busy) + arq.delivered_bad != 2) begin
      fail("a frame behind a receive write error was delivered");
    end
    hm.err_wins.delete();
    arq.receive(FRAME_SEQ, 8'd4, 4'd1, 64);
    regs.write(RING[RX] + CTRL, 0);
    regs.write(RING[RX] + CTRL, 1);
    clocks(1500);
    collect_rx(completed);
    if (completed != 3 - arq.delivered_bad) begin
      fail($sformatf("%0d frames delivered after re-enable", completed));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counters and snapshot
  // ---------------------------------------------------------------------------

  localparam int COUNTERS = 31;

  int unsigned expected_count[COUNTERS];

  task automatic drive_events(int length);
    for (int c = 0; c < length; c++) begin
      mg_ldd_evt_t ldd;
      mg_dmp_evt_t dmp;
      mg_cs_evt_t  cs;
      mg_arq_evt_t arq_evt;
      mg_buf_evt_t buf_evt;
      mg_tx_evt_t  tx;
      mg_trk_evt_t trk;
      logic        mac_upset;
      ldd = $urandom();
      dmp = $urandom();
      cs = $urandom();
      arq_evt = $urandom();
      buf_evt = $urandom();
      tx = $urandom();
      trk = $urandom();
      mac_upset = $urandom_range(1);
      vif.ldd_evt <= ldd;
      vif.dmp_evt <= dmp;
      vif.cs_evt  <= cs;
      vif.arq_evt <= arq_evt;
      vif.buf_evt <= buf_evt;
      vif.tx_evt  <= tx;
      vif.trk_evt <= trk;
      vif.mac_upset <= mac_upset;
      expected_count[0] += arq_evt.exp_tx;
      expected_count[1] += arq_evt.seq_tx;
      expected_count[2] += arq_evt.seq_retx;
      expected_count[3] += arq_evt.exp_tx + arq_evt.seq_tx + arq_evt.seq_retx;
      expected_count[4] += arq_evt.exp_rx_ok;
      expected_count[5] += arq_evt.seq_rx_ok;
      expected_count[6] += arq_evt.seq_rx_gap;
      expected_count[7] += arq_evt.seq_rx_rep;
      expected_count[8] += cs.rx_frame_ok;
      expected_count[9] += arq_evt.plcw_tx;
      expected_count[10] += arq_evt.plcw_rx;
      expected_count[11] += ldd.blk_ok;
      expected_count[12] += ldd.blk_uncorrectable;
      expected_count[13] += ldd.blk_dropped_busy;
      expected_count[14] += dmp.hdr_bad;
      expected_count[15] += cs.rx_crc_error;
      expected_count[16] += cs.rx_len_error;
      expected_count[17] += cs.rx_partial_drop;
      expected_count[18] += cs.rx_ctrl_bad;
      expected_count[19] += cs.rx_no_buffer;
      expected_count[20] += cs.rx_addr_mismatch;
      expected_count[21] += ldd.sec_corrected + buf_evt.sec_corrected + tx.cw_sec;
      expected_count[22] += ldd.ded_detected + buf_evt.ded_detected + tx.cw_abort;
      expected_count[23] += cs.tx_frame_abort;
      expected_count[24] += arq_evt.go_back;
      expected_count[25] += arq_evt.timeout;
      expected_count[26] += dmp.marker_lost;
      expected_count[28] += trk.loss;
      expected_count[29] += trk.slip + dmp.slip;
      expected_count[30] += arq_evt.tmr_upset + mac_upset;
      clocks(1);
    end
    vif.ldd_evt <= '0;
    vif.dmp_evt <= '0;
    vif.cs_evt  <= '0;
    vif.arq_evt <= '0;
    vif.buf_evt <= '0;
    vif.tx_evt  <= '0;
    vif.trk_evt <= '0;
    vif.mac_upset <= 1'b0;
    clocks(4);
  endtask

  task automatic check_counters(string what);
    for (int k = 0; k < COUNTERS; k++) begin
      expect_reg(CNT + 16'(4 * k), expected_count[k], $sformatf("%s, counter %0d", what, k));
    end
  endtask

  // Snapshot sources, one history entry per clock
  mg_dfe_snap_t        dfe_history      [$];
  mg_trk_snap_t        trk_history      [$];
  bit           [31:0] sym_history      [$];
  int                  sym_count_history[$];
  bit                  snap_drive;

  always @(posedge clk) begin
    if (snap_drive) begin
      mg_dfe_snap_t dfe;
      mg_trk_snap_t trk;
      mg_cplx_t s;
      dfe_history.push_back(vif.dfe_snap);
      trk_history.push_back(vif.trk_snap);
      if (vif.sym_valid) sym_history.push_back({vif.sym.im, vif.sym.re});
      sym_count_history.push_back(sym_history.size());
      dfe = {$urandom(), $urandom()};
      trk = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      s = $urandom();
      vif.dfe_snap <= dfe;
      vif.trk_snap <= trk;
      vif.sym <= s;
      vif.sym_valid <= $urandom_range(3) == 0;
    end
  end

  task automatic test_counters();
    int at_capture;
    bit [31:0] first[74];
    bit [31:0] value;
    apply_reset(5);
    foreach (expected_count[k]) expected_count[k] = 0;
    drive_events(300);
    check_counters("random events");

    note("clear: every counter reads zero, an event in the same clock is lost");
    fork
      regs.write(CMD, 32'h4);
      begin
        while (!(dut.u_axil.aw_full_q && dut.u_axil.w_full_q)) @(negedge clk);
        vif.arq_evt   <= '1;
        vif.mac_upset <= 1'b1;
        @(posedge clk);
        vif.arq_evt   <= '0;
        vif.mac_upset <= 1'b0;
      end
    join
    foreach (expected_count[k]) expected_count[k] = 0;
    clocks(4);
    check_counters("after clear");
    drive_events(50);
    check_counters("after clear and more events");

    note(
        "upset interrupt: set by either unit's event, raises irq_o when enabled, cleared by a write of one");
    regs.write(IRQ_STATUS, 32'd1 << IRQ_TMR_UPSET);
    expect_irq(IRQ_TMR_UPSET, 0, "upset bit after its clear");
    regs.write(IRQ_ENABLE, 32'd1 << IRQ_TMR_UPSET);
    for (int unit = 0; unit < 2; unit++) begin
      @(negedge clk);
      if (unit == 0) vif.arq_evt.tmr_upset = 1'b1;
      else vif.mac_upset = 1'b1;
      @(negedge clk);
      vif.arq_evt   = '0;
      vif.mac_upset = 1'b0;
      clocks(3);
      if (!vif.irq)
        fail($sformatf("irq_o low after an upset event of %s", unit == 0 ? "mg_arq" : "mg_mac"));
      expected_count[30]++;
      expect_irq(IRQ_TMR_UPSET, 1, unit == 0 ? "upset in mg_arq" : "upset in mg_mac");
      clocks(3);
      if (vif.irq) fail("irq_o high after the upset bit was cleared");
    end
    regs.write(IRQ_ENABLE, 0);
    check_counters("after two upset events");

    note("capture: scalars and symbols of one clock, then frozen until released");
    snap_drive = 1;
    clocks(200);
    fork
      regs.write(CMD, 32'h8);
      begin
        // The write is carried out in the clock after both handshakes, and the window
        // holds the sources of the clock after that
        @(negedge clk);
        while (!(dut.u_axil.aw_full_q && dut.u_axil.w_full_q)) @(negedge clk);
        at_capture = dfe_history.size() + 1;
      end
    join
    clocks(20);
    for (int k = 0; k < 10; k++) regs.read(SNAP + 16'(4 * k), first[k]);
    for (int k = 0; k < 64; k++) regs.read(SNAP_SYM + 16'(4 * k), first[10+k]);
    begin
      mg_dfe_snap_t dfe;
      mg_trk_snap_t trk;
      bit [31:0] expected[10];
      dfe = dfe_history[at_capture];
      trk = trk_history[at_capture];
      expected[0] = 32'(dfe.agc_gain);
      expected[1] = dfe.nco_freq;
      expected[2] = 32'(trk.timing_mu);
      expected[3] = {8'd0, trk.timing_freq};
      expected[4] = {8'd0, trk.carrier_freq};
      for (int t = 0; t < 5; t++) expected[5+t] = {trk.eq_taps[t].im, trk.eq_taps[t].re};
      for (int k = 0; k < 10; k++) begin
        if (first[k] !== expected[k]) begin
          fail($sformatf("snapshot scalar %0d is %h, expected %h", k, first[k], expected[k]));
        end
      end
      for (int k = 0; k < 64; k++) begin
        bit [31:0] want;
        want = sym_history[sym_count_history[at_capture]-64+k];
        if (first[10+k] !== want) begin
          fail($sformatf("snapshot symbol %0d is %h, expected %h", k, first[10+k], want));
        end
      end
    end
    for (int k = 0; k < 10; k++) expect_reg(SNAP + 16'(4 * k), first[k], "frozen scalar");
    expect_reg(SNAP_SYM + 16'(4 * 63), first[73], "frozen symbol");

    note("released: the window follows the sources again");
    regs.write(CMD, 32'h10);
    snap_drive = 0;
    vif.dfe_snap <= '{agc_gain: 16'h1357, nco_freq: 32'h2468_ACE0};
    clocks(5);
    expect_reg(SNAP, 32'h1357, "released AGC gain");
    expect_reg(SNAP + 16'h4, 32'h2468_ACE0, "released frequency");

    note("status, end cause and sequence state");
    vif.session <= '{
        active: 1,
        committed: 1,
        hailing: 0,
        caller: 1,
        session: 4'd9,
        full_duplex: 1,
        tx_turn: 0,
        tx_code_rate: RATE_4_5
    };
    vif.mac_state <= 4'd5;
    vif.acq_state <= 3'd6;
    vif.marker_lock <= 1;
    vif.acq_detect <= 1;
    vif.tx_leadin <= 1;
    vif.esn0 <= 8'hA7;
    vif.vs <= 8'h11;
    vif.va <= 8'h22;
    vif.vr <= 8'h33;
    vif.nr <= 8'h44;
    vif.end_cause <= END_WATCHDOG;
    vif.session_end <= 1;
    clocks(1);
    vif.session_end <= 0;
    clocks(2);
    expect_reg(STATUS, 32'hA7F7_659B, "status");
    expect_reg(16'h018, 32'd3, "end cause");
    expect_reg(16'h01C, 32'h4433_2211, "sequence state");
    regs.read(IRQ_STATUS, value);
    if (value[IRQ_SESSION_END] != 1) fail("session end interrupt not raised");

    note("parameters in use, committed and not");
    vif.tx_phy <= '{
        chan_freq: 32'hFFFF_FFFF,
        rate_div: 8'h32,
        modulation: MOD_QPSK,
        rolloff: ROLLOFF_050
    };
    vif.rx_phy <= '{
        chan_freq: 32'h1234_5678,
        rate_div: 8'hC8,
        modulation: MOD_DBPSK,
        rolloff: ROLLOFF_035
    };
    clocks(2);
    expect_reg(
        16'h020,
        (32'h1 << 28) | (32'(MOD_DBPSK) << 24) | (32'hC8 << 16) | (32'(MOD_QPSK) << 8) | 32'h32,
        "parameters in use, committed");
    vif.session.committed <= 0;
    vif.tx_phy.rate_div   <= 8'hFF;
    vif.tx_phy.modulation <= MOD_DQPSK;
    vif.rx_phy.rate_div   <= 8'h01;
    vif.rx_phy.modulation <= MOD_BPSK;
    clocks(2);
    expect_reg(16'h020, (32'(MOD_BPSK) << 24) | (32'h01 << 16) | (32'(MOD_DQPSK) << 8) | 32'hFF,
               "parameters in use, switching");
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic and an access in the first clock after it
  // ---------------------------------------------------------------------------

  task automatic first_clock_access();
    bit [31:0] value;
    int waited;
    vif.rst_n <= 1'b0;
    clocks(3);
    // Release between edges, with requests already waiting on both ports
    @(negedge clk);
    vif.rst_n <= 1'b1;
    vif.s_arvalid <= 1'b1;
    vif.s_araddr <= ID;
    vif.s_awvalid <= 1'b1;
    vif.s_awaddr <= IRQ_ENABLE;
    vif.s_wvalid <= 1'b1;
    vif.s_wdata <= 32'h0000_0201;
    vif.s_wstrb <= 4'hF;
    @(posedge clk);
    if (!(vif.s_arready && vif.s_awready && vif.s_wready))
      fail("request not taken in the first clock");
    waited = 0;
    while (vif.s_arvalid || vif.s_awvalid || vif.s_wvalid) begin
      if (vif.s_arvalid && vif.s_arready) vif.s_arvalid <= 1'b0;
      if (vif.s_awvalid && vif.s_awready) vif.s_awvalid <= 1'b0;
      if (vif.s_wvalid && vif.s_wready) vif.s_wvalid <= 1'b0;
      @(posedge clk);
      waited++;
      if (waited > 20) begin
        fail("requests after reset not taken");
        break;
      end
    end
    vif.s_rready <= 1'b1;
    vif.s_bready <= 1'b1;
    while (!vif.s_rvalid) @(posedge clk);
    value = vif.s_rdata;
    clocks(2);
    vif.s_rready <= 1'b0;
    vif.s_bready <= 1'b0;
    if (value != 32'h4D47_0100) fail($sformatf("identifier read in the first clock is %h", value));
    expect_reg(IRQ_ENABLE, 32'h0000_0201, "write in the first clock");
  endtask

  task automatic test_reset();
    first_clock_access();
    for (int round = 0; round < 3; round++) begin
      int stop_at;
      wait_init();
      setup_ring(SEQ, 48'h000A_0000, 4);
      setup_ring(EXP, 48'h000B_0000, 3);
      setup_ring(RX, 48'h000C_0000, 3);
      post_rx(6);
      for (int k = 0; k < 12; k++) arq.receive(FRAME_SEQ, 8'(k), 4'd2, random_len());
      // Traffic stops where the reset hits it; the models keep running
      stop_at = $urandom_range(1500, 200);
      fork
        begin
          fork
            begin
              for (int k = 0; k < 12; k++) begin
                if (ring_used(SEQ) < ring_size[SEQ] - 1) post_tx(SEQ, random_len());
                if (k % 3 == 0) post_tx(EXP, random_len());
              end
              clocks(2000);
            end
            clocks(stop_at);
          join_any
          disable fork;
        end
      join
      // Reset at an odd moment between edges
      #0.3;
      vif.rst_n <= 1'b0;
      regs.idle_outputs();
      clocks($urandom_range(6, 1));
      arq.clear();
      @(negedge clk);
      vif.rst_n <= 1'b1;
      clocks(3);
      foreach (ring_head[r]) begin
        ring_head[r] = 0;
        ring_tail[r] = 0;
      end
      foreach (posted_len[r]) posted_len[r].delete();
      foreach (arq.done_status[r]) arq.done_status[r].delete();
      expect_reg(RING[SEQ] + TAIL, 0, "tail after reset");
      expect_reg(RING[RX] + CTRL, 0, "ring control after reset");
      $display("reset %0d after %0d clocks of traffic", round, stop_at);
    end

    note("traffic runs again from a clean state");
    wait_init();
    setup_ring(SEQ, 48'h000D_0000, 4);
    setup_ring(EXP, 48'h000E_0000, 3);
    run_tx(20, 6);
    setup_ring(RX, 48'h000F_0000, 3);
    post_rx(6);
    for (int k = 0; k < 6; k++) arq.receive(FRAME_EXP, 8'(k), 4'd5, random_len());
    clocks(3000);
    begin
      int completed;
      collect_rx(completed);
      if (completed != 6) fail($sformatf("%0d frames delivered after reset", completed));
    end
    if (hm.errors + bm.errors + arq.errors == 0 && !hm.idle()) fail("host memory still busy");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    // Power-on reset falls just after time zero, so every flop sees its edge
    vif.rst_n = 1'b1;
    #0.1 vif.rst_n = 1'b0;
    vif.s_awvalid = 0;
    vif.s_wvalid = 0;
    vif.s_bready = 0;
    vif.s_arvalid = 0;
    vif.s_rready = 0;
    vif.frame_boundary = 0;
    vif.tx_frame_active = 1;
    vif.session_start = 0;
    vif.session = '0;

    // Publish rate 1/2 out of reset, as the link layer does until a commit
    vif.session.tx_code_rate = RATE_1_2;
    vif.session_end = 0;
    vif.end_cause = END_NONE;
    vif.mac_state = 0;
    vif.acq_state = 0;
    vif.trk_lock = 0;
    vif.marker_lock = 0;
    vif.acq_detect = 0;
    vif.tx_leadin = 0;
    vif.esn0 = 0;
    vif.vs = 0;
    vif.va = 0;
    vif.vr = 0;
    vif.nr = 0;
    vif.tx_phy = '0;
    vif.rx_phy = '0;
    vif.ldd_evt = '0;
    vif.dmp_evt = '0;
    vif.cs_evt = '0;
    vif.arq_evt = '0;
    vif.mac_upset = 1'b0;
    vif.buf_evt = '0;
    vif.tx_evt = '0;
    vif.trk_evt = '0;
    vif.dfe_snap = '0;
    vif.trk_snap = '0;
    vif.sym_valid = 0;
    vif.sym = '0;
    snap_drive = 0;
    cycle = 0;
    limit = 2_000_000;
    if ($test$plusargs("short")) limit = 1_600_000;
    refetch_errors = 0;
    foreach (next_buffer[r]) next_buffer[r] = 48'h8000_0000 + 48'(r) * 48'h1000_0000;

    hm   = new(vif);
    regs = new(vif);
    bm   = new(vif);
    arq  = new(vif, bm, hm);
    fork
      hm.run();
      bm.run();
      arq.run();
    join_none

    if (!$value$plusargs("TEST=%s", test)) test = "regs";
    $display("test %s", test);
    clocks(2);
    case (test)
      "regs": test_regs();
      "cfg": test_cfg();
      "tx": test_tx();
      "refetch": test_refetch();
      "rx": test_rx();
      "dma_error": test_dma_error();
      "counters": test_counters();
      "reset": test_reset();
      default: fail($sformatf("no test %s", test));
    endcase
    clocks(20);

    errors += hm.errors + regs.errors + bm.errors + arq.errors;
    $display("test %s: %0d clocks, %0d errors", test, cycle, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
