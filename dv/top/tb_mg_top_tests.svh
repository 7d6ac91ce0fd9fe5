// Tests of the two-modem testbench

// Plusarg with a default
function automatic longint unsigned arg(string name, longint unsigned default_value);
  longint unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return default_value;
endfunction

// Register port right after reset: quiet for two clocks, then a read and a
// write offered in the first clock after must both be taken in that clock
task automatic first_access(int unsigned m);
  virtual mg_top_axil_if vif = axil_vif[m];
  logic [31:0] pattern = $urandom;
  logic [31:0] value;
  bit ar_taken, aw_taken, w_taken;

  rst_n[m] = 1'b0;
  regs[m].drive_idle();
  repeat ($urandom_range(20, 3)) @(posedge clk);
  #(PERIOD / 3);
  rst_n[m] = 1'b1;
  @(posedge clk);
  @(posedge clk);
  vif.arvalid <= 1'b1;
  vif.araddr <= ID;
  vif.awvalid <= 1'b1;
  vif.awaddr <= CFG_ADDR;
  vif.wvalid <= 1'b1;
  vif.wdata <= pattern;
  vif.wstrb <= 4'hF;
  @(posedge clk);
  ar_taken = vif.arready;
  aw_taken = vif.awready;
  w_taken = vif.wready;
  if (!ar_taken || !aw_taken || !w_taken) begin
    fail($sformatf("modem %s: access in the first clock after reset not taken (AR %0b AW %0b W %0b)",
                   modem_name[m], ar_taken, aw_taken, w_taken));
  end

  // Finish both accesses whatever happened
  vif.rready <= 1'b1;
  vif.bready <= 1'b1;
  fork
    begin
      int unsigned late = 0;
      while (!ar_taken) begin
        @(posedge clk);
        late++;
        ar_taken = vif.arready;
      end
      if (late > 0) note($sformatf("modem %s: read address taken %0d clocks late", modem_name[m], late));
      vif.arvalid <= 1'b0;
      while (!(vif.rvalid && vif.rready)) @(posedge clk);
      if (vif.rdata !== ID_VALUE) begin
        fail($sformatf("modem %s: ID read 0x%08h after reset", modem_name[m], vif.rdata));
      end
      vif.rready <= 1'b0;
    end
    begin
      int unsigned late = 0;
      while (!aw_taken || !w_taken) begin
        if (aw_taken) vif.awvalid <= 1'b0;
        if (w_taken) vif.wvalid <= 1'b0;
        @(posedge clk);
        late++;
        aw_taken |= vif.awready;
        w_taken |= vif.wready;
      end
      if (late > 0) note($sformatf("modem %s: write taken %0d clocks late", modem_name[m], late));
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      while (!(vif.bvalid && vif.bready)) @(posedge clk);
      vif.bready <= 1'b0;
    end
  join
  regs[m].drive_idle();
  @(posedge clk);
  regs[m].rd(CFG_ADDR, value);
  if (value !== pattern) begin
    fail($sformatf("modem %s: CFG_ADDR written in the first clock reads 0x%08h, wrote 0x%08h",
                   modem_name[m], value, pattern));
  end
  note($sformatf("modem %s: access in the first clock after reset checked", modem_name[m]));
endtask

// Dropouts at random times while traffic runs
task automatic dropouts(int unsigned count, int unsigned min_samples, int unsigned max_samples,
                        longint unsigned spacing);
  for (int i = 0; i < count && traffic; i++) begin
    int unsigned m = $urandom_range(1);
    int unsigned length = $urandom_range(max_samples, min_samples);
    repeat ($urandom_range(spacing, spacing / 2)) @(posedge clk);
    if (!traffic) break;
    channel[m].drop_now(length);
    note($sformatf("dropout of %0d samples from %s", length, modem_name[m]));
  end
endtask

`ifdef MG_TOP_SELFTEST
`include "tb_mg_top_selftest.svh"
`else
// The netlist and model builds have no on-air monitor
`ifdef MG_TOP_NETLIST_A
`define MG_TOP_NO_AIR
`elsif MG_TOP_E2E_MODEL
`define MG_TOP_NO_AIR
`endif
`include "tb_mg_top_modem.svh"
`include "tb_mg_top_e2e.svh"
`ifndef MG_TOP_E2E_MODEL
// These groups read signals inside modem A, which a netlist does not have
`ifndef MG_TOP_NETLIST_A
`include "tb_mg_top_session.svh"
`include "tb_mg_top_air.svh"
`include "tb_mg_top_ends.svh"
`include "tb_mg_top_periphery.svh"
`include "tb_mg_top_reneg.svh"
`include "tb_mg_top_turns.svh"
`include "tb_mg_top_lost.svh"
`include "tb_mg_top_acq.svh"
`endif
`endif
`endif

task automatic run_test(string name);
  case (name)
`ifdef MG_TOP_SELFTEST
    "model_loop": model_loop();
    "model_faults": model_faults();
    "model_reset": model_reset();
    "model_axi_error": model_axi_error();
    "model_copies": model_copies();
`else
    "session": session_test();
    "hail_reply": hail_reply_test();
    "reset": reset_test();
    "registers": register_test();
    "double_error": double_error_test();
    "dma_error": dma_error_test();
    "speed": speed_test();
`endif
    default: begin
      bit found = 1'b0;
`ifndef MG_TOP_SELFTEST
      e2e_group(name, found);
`ifndef MG_TOP_E2E_MODEL
`ifndef MG_TOP_NETLIST_A
      if (!found) session_group(name, found);
      if (!found) ends_group(name, found);
      if (!found) periphery_group(name, found);
      if (!found) reneg_group(name, found);
      if (!found) turns_group(name, found);
      if (!found) lost_group(name, found);
      if (!found) acq_group(name, found);
`endif
`endif
`endif
      if (!found) $fatal(1, "no test %s", name);
    end
  endcase
endtask
