// AXI4-Lite manager for the register port

class mg_top_axil;
  virtual mg_top_axil_if vif;
  string name;

  int unsigned delay_max = 3;
  int unsigned timeout = 5000;
  bit write_busy = 1'b0;
  bit read_busy = 1'b0;
  int unsigned writes = 0;
  int unsigned reads = 0;

  function new(string name, virtual mg_top_axil_if vif);
    this.name = name;
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready <= 1'b0;
    vif.awaddr <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.araddr <= '0;
    write_busy = 1'b0;
    read_busy = 1'b0;
  endfunction

  function bit in_reset();
    return vif.rst_n !== 1'b1;
  endfunction

  // Address and data go out together or either one first
  task automatic write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF,
                       output bit ok);
    int unsigned order = $urandom_range(2);
    int unsigned aw_wait = order == 2 ? $urandom_range(delay_max) : 0;
    int unsigned w_wait = order == 1 ? $urandom_range(delay_max) : 0;
    int unsigned b_wait = $urandom_range(delay_max);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int unsigned waited = 0;
    ok = 1'b0;

    while (write_busy) @(posedge vif.clk);
    write_busy = 1'b1;

    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_wait == 0 && !vif.awvalid) begin
        vif.awvalid <= 1'b1;
        vif.awaddr <= addr;
      end
      if (!w_done && w_wait == 0 && !vif.wvalid) begin
        vif.wvalid <= 1'b1;
        vif.wdata <= data;
        vif.wstrb <= strobe;
      end
      @(posedge vif.clk);
      if (in_reset()) begin
        drive_idle();
        return;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
      end
      if (++waited > timeout) begin
        fail($sformatf("%s write of 0x%03h not taken in %0d clocks", name, addr, timeout));
        drive_idle();
        return;
      end
    end

    // Response, with bready late or early
    waited = 0;
    forever begin
      if (b_wait == 0) vif.bready <= 1'b1;
      else b_wait--;
      @(posedge vif.clk);
      if (in_reset()) begin
        drive_idle();
        return;
      end
      if (vif.bvalid && vif.bready) break;
      if (++waited > timeout) begin
        fail($sformatf("%s write of 0x%03h got no response in %0d clocks", name, addr, timeout));
        drive_idle();
        return;
      end
    end
    vif.bready <= 1'b0;
    if (vif.bresp != 2'b00) fail($sformatf("%s write of 0x%03h answered %0d", name, addr, vif.bresp));
    writes++;
    write_busy = 1'b0;
    ok = 1'b1;
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] data, output bit ok);
    int unsigned r_wait = $urandom_range(delay_max);
    int unsigned waited = 0;
    ok = 1'b0;
    data = 'x;

    while (read_busy) @(posedge vif.clk);
    read_busy = 1'b1;

    vif.arvalid <= 1'b1;
    vif.araddr <= addr;
    forever begin
      @(posedge vif.clk);
      if (in_reset()) begin
        drive_idle();
        return;
      end
      if (vif.arready) break;
      if (++waited > timeout) begin
        fail($sformatf("%s read of 0x%03h not taken in %0d clocks", name, addr, timeout));
        drive_idle();
        return;
      end
    end
    vif.arvalid <= 1'b0;

    waited = 0;
    forever begin
      if (r_wait == 0) vif.rready <= 1'b1;
      else r_wait--;
      @(posedge vif.clk);
      if (in_reset()) begin
        drive_idle();
        return;
      end
      if (vif.rvalid && vif.rready) break;
      if (++waited > timeout) begin
        fail($sformatf("%s read of 0x%03h got no data in %0d clocks", name, addr, timeout));
        drive_idle();
        return;
      end
    end
    vif.rready <= 1'b0;
    data = vif.rdata;
    if (vif.rresp != 2'b00) fail($sformatf("%s read of 0x%03h answered %0d", name, addr, vif.rresp));
    reads++;
    read_busy = 1'b0;
    ok = 1'b1;
  endtask

  // Short forms that fail on a lost access
  task automatic wr(logic [15:0] addr, logic [31:0] data);
    bit ok;
    write(addr, data, 4'hF, ok);
    if (!ok && !in_reset()) fail($sformatf("%s write of 0x%03h lost", name, addr));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data);
    bit ok;
    read(addr, data, ok);
    if (!ok && !in_reset()) fail($sformatf("%s read of 0x%03h lost", name, addr));
  endtask
endclass
