// Transmitter symbol-stream testbench

`timescale 1ns / 1ps

module tb_mg_tx;
  import mg_pkg::*;

  localparam int unsigned MAX_BLOCKS = 128;
  localparam int unsigned WATCHDOG_CLOCKS = 4_000_000;
  localparam int unsigned READY_CLOCKS = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mg_phy_cfg_t tx_phy;
  mg_tx_cfg_t cfg;
  logic tx_enable;
  logic restart;
  logic blk_valid;
  logic blk_ready;
  mg_tx_beat_t blk;
  logic dac_valid;
  mg_conv_t dac;
  logic tx_on;
  logic leadin;
  mg_tx_evt_t evt;

  always #1 clk = !clk;

  mg_tx dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .drop_i     (1'b0),
      .tx_phy_i   (tx_phy),
      .cfg_i      (cfg),
      .tx_enable_i(tx_enable),
      .restart_i  (restart),
      .blk_valid_i(blk_valid),
      .blk_ready_o(blk_ready),
      .blk_i      (blk),
      .dac_valid_o(dac_valid),
      .dac_o      (dac),
      .tx_on_o    (tx_on),
      .leadin_o   (leadin),
      .evt_o      (evt)
  );

  // Vectors: marker, idle block, pad sequence, then the blocks
  logic [63:0] marker;
  logic [31:0] idle_hdr;
  logic [511:0] idle_code;
  logic [4095:0] pad_seq;
  int unsigned num_blocks;
  int unsigned v_rate[MAX_BLOCKS];
  int unsigned v_size[MAX_BLOCKS];
  int unsigned v_type[MAX_BLOCKS];
  int unsigned v_kwords[MAX_BLOCKS];
  int unsigned v_ewords[MAX_BLOCKS];
  logic [31:0] v_hdr[MAX_BLOCKS];
  logic [63:0] v_info[MAX_BLOCKS][16];
  logic [2047:0] v_code[MAX_BLOCKS][2];

  task automatic load_vectors();
    string path;
    int fd;
    int n;
    logic [63:0] word;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors given");
    fd = $fopen({path, "/tx_blocks.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/tx_blocks.txt", path);
    n = $fscanf(fd, "%h\n", marker);
    n = $fscanf(fd, "%h\n", idle_hdr);
    for (int w = 0; w < 8; w++) begin
      n = $fscanf(fd, "%h\n", word);
      idle_code[64*w+:64] = word;
    end
    for (int w = 0; w < 64; w++) begin
      n = $fscanf(fd, "%h\n", word);
      pad_seq[64*w+:64] = word;
    end
    n = $fscanf(fd, "%d\n", num_blocks);
    for (int b = 0; b < num_blocks; b++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %h\n",
          v_rate[b],
          v_size[b],
          v_type[b],
          v_kwords[b],
          v_ewords[b],
          v_hdr[b]
      );
      for (int w = 0; w < v_kwords[b]; w++) n = $fscanf(fd, "%h\n", v_info[b][w]);
      for (int q = 0; q < 2; q++) begin
        v_code[b][q] = '0;
        for (int w = 0; w < v_ewords[b]; w++) begin
          n = $fscanf(fd, "%h\n", word);
          v_code[b][q][64*w+:64] = word;
        end
      end
    end
    $fclose(fd);
    $display("tb_mg_tx: %0d blocks loaded", num_blocks);
  endtask

  int unsigned errors = 0;
  int unsigned cycle = 0;
  logic abort = 1'b0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", cycle);
  end

  // Blocks handed to the transmitter, oldest first
  int unsigned queue_block[$];
  int unsigned queue_time[$];
  int unsigned queue_fault[$];
  int unsigned accepted = 0;

  // Fault to put into a block: 0 none, 1 before its scan, 2 while it is sent
  int unsigned fault_for[MAX_BLOCKS];

  task automatic push_block(int unsigned b);
    for (int unsigned w = 0; w < v_kwords[b]; w++) begin
      @(negedge clk);
      blk_valid = 1'b1;
      blk.hdr.rate = mg_rate_e'(v_rate[b]);
      blk.hdr.size = mg_blk_size_e'(v_size[b]);
      blk.hdr.btype = mg_blk_type_e'(v_type[b]);
      blk.data = v_info[b][w];
      blk.last = w == v_kwords[b] - 1;
      do @(posedge clk); while (!blk_ready && !abort);
      if (abort) return;
    end
    @(negedge clk);
    blk_valid = 1'b0;
    queue_block.push_back(b);
    queue_time.push_back(cycle);
    queue_fault.push_back(fault_for[b]);
    accepted++;
  endtask

  task automatic push_blocks(int unsigned first, int unsigned count);
    for (int unsigned i = 0; i < count && !abort; i++) push_block((first + i) % num_blocks);
  endtask

  // Symbol checker: demap, parse blocks, compare with the model's bits
  typedef enum {
    C_BLOCK,
    C_PAD
  } ck_field_e;

  mg_mod_e ck_mod;
  mg_mod_e ck_pending_mod;
  logic ck_restart_pending = 1'b0;
  logic ck_new_burst = 1'b1;
  ck_field_e ck_field;
  int unsigned ck_pos;
  logic [2143:0] ck_bits;
  int ck_kind;  // -1 idle, else the queue entry index taken
  int unsigned ck_fault;
  int unsigned ck_e;
  int unsigned ck_leadin_left;
  logic ck_head_ready;
  logic ck_d;
  int unsigned ck_m;
  int unsigned ck_pads;
  int unsigned n_data = 0;
  int unsigned n_idle = 0;
  int unsigned n_leadin_blocks = 0;
  int unsigned n_faults_seen = 0;
  int unsigned n_symbols = 0;
  int unsigned ev_blk_start = 0;
  int unsigned ev_blk_done = 0;
  int unsigned ev_idle = 0;
  int unsigned ev_abort = 0;
  int unsigned ev_burst_start = 0;
  int unsigned ev_burst_end = 0;
  int unsigned leadin_symbols_cfg;

  function automatic int unsigned leadin_blocks(mg_mod_e mode, int unsigned symbols);
    int unsigned per;
    int unsigned n;
    per = (mode == MOD_QPSK || mode == MOD_DQPSK) ? 304 : 608;
    n   = (symbols + per - 1) / per;
    return (n == 0) ? 1 : n;
  endfunction

  function automatic logic two_bits(mg_mod_e mode);
    return mode == MOD_QPSK || mode == MOD_DQPSK;
  endfunction

  // Symbol-phase step and ramp increment of the burst, from their formulas
  task automatic check_rates();
    longint unsigned r;
    longint unsigned step;
    r = (tx_phy.rate_div == 0) ? 1 : tx_phy.rate_div;
    step = IS_SMALL ? (64'd1 << 32) / (8 * r) : (64'd5 << 32) / (24 * r);
    if (dut.step_q != NCO_W'(step)) fail($sformatf("step %0d, expected %0d", dut.step_q, step));
    if (cfg.ramp_symbols != 0 && dut.delta_q != NCO_W'(step / cfg.ramp_symbols)) begin
      fail($sformatf("ramp increment %0d, expected %0d", dut.delta_q, step / cfg.ramp_symbols));
    end
  endtask

  task automatic ck_block_end();
    int unsigned qi;
    if (ck_kind < 0) begin
      for (int unsigned i = 0; i < 512; i++) begin
        if (ck_bits[96+i] !== idle_code[i]) begin
          fail($sformatf("idle block bit %0d differs", i));
          break;
        end
      end
      n_idle++;
    end else begin
      int unsigned b;
      int unsigned q;
      int first_bad;
      b = ck_kind;
      q = two_bits(ck_mod) ? 1 : 0;
      first_bad = -1;
      for (int unsigned i = 0; i < ck_e; i++) begin
        if (ck_bits[96+i] !== v_code[b][q][i]) begin
          first_bad = i;
          break;
        end
      end
      if (ck_fault == 2) begin
        // The rest after a broken word is the scrambler alone
        if (first_bad < 0) begin
          fail($sformatf("block %0d: sent whole despite the injected fault", b));
        end else begin
          for (int unsigned i = first_bad - first_bad % 64; i < ck_e; i++) begin
            if (ck_bits[96+i] !== pad_seq[i]) begin
              fail($sformatf("block %0d: bit %0d after the break is not zero data", b, i));
              break;
            end
          end
        end
        n_faults_seen++;
      end else if (first_bad >= 0) begin
        fail($sformatf(
             "block %0d (rate %0d size %0d mod %0d): codeblock bit %0d differs",
             b,
             v_rate[b],
             v_size[b],
             ck_mod,
             first_bad
             ));
      end
      n_data++;
    end

    // Boundary: lead-in, restart, stop
    if (ck_leadin_left > 0) begin
      ck_leadin_left--;
      n_leadin_blocks++;
    end
    if (!tx_enable) begin
      ck_field = C_PAD;
      ck_pads = 0;
      ck_restart_pending = 1'b0;
    end else if (ck_restart_pending) begin
      ck_restart_pending = 1'b0;
      ck_mod = ck_pending_mod;
      ck_d = 1'b0;
      ck_m = 0;
      ck_leadin_left = leadin_blocks(ck_mod, leadin_symbols_cfg);
    end
    ck_pos = 0;
  endtask

  task automatic ck_header();
    logic [31:0] hdr;
    hdr = ck_bits[64+:32];
    if (ck_bits[63:0] !== marker) fail($sformatf("marker %h", ck_bits[63:0]));
    ck_fault = 0;
    if (ck_leadin_left > 0) begin
      if (hdr !== idle_hdr) fail("block from a buffer during the lead-in");
      ck_kind = -1;
      ck_e = 512;
    end else if (queue_block.size() > 0 && queue_fault[0] == 1 && hdr === idle_hdr) begin
      void'(queue_block.pop_front());
      void'(queue_time.pop_front());
      void'(queue_fault.pop_front());
      n_faults_seen++;
      ck_kind = -1;
      ck_e = 512;
    end else if (queue_block.size() > 0 && hdr === v_hdr[queue_block[0]]) begin
      ck_kind = queue_block.pop_front();
      void'(queue_time.pop_front());
      ck_fault = queue_fault.pop_front();
      ck_e = 64 * v_ewords[ck_kind];
    end else if (hdr === idle_hdr) begin
      if (ck_head_ready) fail("idle block sent while a finished block waited");
      ck_kind = -1;
      ck_e = 512;
    end else begin
      fail($sformatf("header %h matches neither idle nor the next block", hdr));
      ck_kind = -1;
      ck_e = 512;
    end
  endtask

  task automatic ck_bit(logic value);
    if (ck_field == C_PAD) begin
      if (value !== pad_seq[ck_pads%4096]) fail($sformatf("pad bit %0d differs", ck_pads));
      ck_pads++;
      return;
    end
    if (ck_pos == 0) begin
      ck_head_ready = queue_block.size() > 0 && cycle - queue_time[0] > READY_CLOCKS;
    end
    ck_bits[ck_pos] = value;
    ck_pos++;
    if (ck_pos == 96) ck_header();
    else if (ck_pos > 96 && ck_pos == 96 + ck_e) ck_block_end();
  endtask

  always @(posedge clk) begin
    if (rst_n && dut.take) begin
      logic i_neg;
      logic q_neg;
      logic q_en;
      int unsigned m;
      int unsigned delta;
      i_neg = dut.sym_i_neg;
      q_neg = dut.sym_q_neg;
      q_en  = dut.sym_q_en;
      n_symbols++;
      if (ck_new_burst) begin
        ck_new_burst = 1'b0;
        ck_mod = tx_phy.modulation;
        ck_d = 1'b0;
        ck_m = 0;
        ck_field = C_BLOCK;
        ck_pos = 0;
        ck_restart_pending = 1'b0;
        ck_leadin_left = leadin_blocks(ck_mod, leadin_symbols_cfg);
        check_rates();
      end
      if (ck_field == C_BLOCK && ((ck_leadin_left > 0) !== leadin)) begin
        fail($sformatf("leadin_o %0d while %0d lead-in blocks remain", leadin, ck_leadin_left));
      end
      if (q_en !== two_bits(ck_mod)) fail("Q rail enable does not match the modulation");
      case (ck_mod)
        MOD_BPSK: ck_bit(i_neg);
        MOD_QPSK: begin
          ck_bit(i_neg);
          ck_bit(q_neg);
        end
        MOD_DBPSK: begin
          ck_bit(i_neg ^ ck_d);
          ck_d = i_neg;
        end
        default: begin
          m = q_neg ? (i_neg ? 2 : 3) : (i_neg ? 1 : 0);
          delta = (m + 4 - ck_m) % 4;
          ck_m = m;
          ck_bit(delta == 2 || delta == 3);
          ck_bit(delta == 1 || delta == 2);
        end
      endcase
    end
  end

  // Events and converter output
  int unsigned on_samples = 0;
  int unsigned nonzero_samples = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt.blk_start) ev_blk_start++;
      if (evt.blk_done) ev_blk_done++;
      if (evt.idle_sent) ev_idle++;
      if (evt.cw_abort) ev_abort++;
      if (evt.burst_start) ev_burst_start++;
      if (evt.burst_end) begin
        ev_burst_end++;
        ck_new_burst = 1'b1;
      end
      if (dac_valid && tx_on) begin
        on_samples++;
        if (dac.re != 0 || dac.im != 0) nonzero_samples++;
      end
      if (!tx_on && dac !== '0) fail("converter sample not zero while off");
      if (evt.idle_sent && !evt.blk_done) fail("idle_sent without blk_done");
    end
  end

  // Inject faults into the buffer of a block
  int unsigned commits = 0;
  int unsigned commit_block[$];

  always @(posedge clk) begin
    if (rst_n && dut.u_enc.u_buf.commit_i) begin
      int unsigned slot;
      slot = commits % 2;
      commits++;
      if (commit_block.size() > 0) begin
        int unsigned b;
        b = commit_block.pop_front();
        if (fault_for[b] == 1) begin
          flip(slot, 0, 3, 40);
        end
      end
    end
  end

  task automatic flip(int unsigned slot, int unsigned addr, int unsigned bit_a, int unsigned bit_b);
    if (slot == 0) begin
      dut.u_enc.u_buf.g_ram[0].u_ram.g_flops.mem_q[addr][bit_a] ^= 1'b1;
      dut.u_enc.u_buf.g_ram[0].u_ram.g_flops.mem_q[addr][bit_b] ^= 1'b1;
    end else begin
      dut.u_enc.u_buf.g_ram[1].u_ram.g_flops.mem_q[addr][bit_a] ^= 1'b1;
      dut.u_enc.u_buf.g_ram[1].u_ram.g_flops.mem_q[addr][bit_b] ^= 1'b1;
    end
  endtask

  // Break the last stored word of the block being sent, after its scan
  always @(posedge clk) begin
    if (rst_n && evt.blk_start && queue_fault.size() > 0 && queue_fault[0] == 2) begin
      fork
        begin
          int unsigned head;
          int unsigned words;
          head  = dut.u_enc.u_buf.head_q;
          words = dut.u_enc.u_buf.cw_bits_o / 64;
          repeat (1000) @(posedge clk);
          flip(head, words - 1, 5, 60);
        end
      join_none
    end
  end

  task automatic start_burst(mg_mod_e mode, int unsigned rate_div, int unsigned leadin_sym);
    @(negedge clk);
    tx_phy.modulation = mode;
    tx_phy.rate_div = RATE_DIV_W'(rate_div);
    cfg.ramp_symbols = 8'($urandom_range(40));
    tx_phy.rolloff = mg_rolloff_e'($urandom_range(2));
    tx_phy.chan_freq = $urandom();
    cfg.leadin_symbols = 16'(leadin_sym);
    leadin_symbols_cfg = leadin_sym;
    tx_enable = 1'b1;
  endtask

  task automatic stop_burst();
    // Drop the enable well inside a block
    wait_mid_block();
    @(negedge clk);
    tx_enable = 1'b0;
    do @(negedge clk); while (!evt.burst_end);
    @(negedge clk);
  endtask

  task automatic wait_mid_block();
    do @(posedge clk); while (!(ck_field == C_BLOCK && ck_pos > 100 && ck_pos + 40 < 96 + ck_e));
  endtask

  task automatic restart_to(mg_mod_e mode);
    wait_mid_block();
    @(negedge clk);
    tx_phy.modulation = mode;
    restart = 1'b1;
    ck_pending_mod = mode;
    ck_restart_pending = 1'b1;
    @(negedge clk);
    restart = 1'b0;
  endtask

  task automatic wait_blocks(int unsigned n);
    int unsigned target;
    target = ev_blk_done + n;
    while (ev_blk_done < target) @(posedge clk);
  endtask

  task automatic wait_drained(int unsigned total);
    while (accepted < total || queue_block.size() > 0) @(posedge clk);
  endtask

  task automatic check_counts(string phase);
    if (ev_blk_done != n_data + n_idle) begin
      fail($sformatf("%s: %0d blk_done, %0d blocks parsed", phase, ev_blk_done, n_data + n_idle));
    end
    if (ev_idle != n_idle) fail($sformatf("%s: %0d idle_sent, %0d idle", phase, ev_idle, n_idle));
    if (ev_abort != n_faults_seen) begin
      fail($sformatf("%s: %0d cw_abort, %0d faults", phase, ev_abort, n_faults_seen));
    end
    if (ev_burst_start != ev_burst_end) fail($sformatf("%s: burst events unpaired", phase));
    $display("tb_mg_tx: %s: %0d data, %0d idle (%0d lead-in), %0d faults, %0d symbols, %0d bursts",
             phase, n_data, n_idle, n_leadin_blocks, n_faults_seen, n_symbols, ev_burst_end);
  endtask

  initial begin
    int unsigned next;
    tx_phy = '0;
    cfg = '{leadin_symbols: 16'd700, ramp_symbols: 8'd16, tx_gain: 12'd2896};
    tx_enable = 1'b0;
    restart = 1'b0;
    blk_valid = 1'b0;
    blk = '0;
    for (int b = 0; b < MAX_BLOCKS; b++) fault_for[b] = 0;
    load_vectors();
    if (!$value$plusargs("rate_div=%d", next)) next = 1;
    tx_phy.rate_div = RATE_DIV_W'(next);

    // Burst and blocks in the first clock after reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start_burst(MOD_QPSK, tx_phy.rate_div, 700);
    fork
      push_blocks(0, 8);
    join_none
    wait_blocks(14);
    wait_drained(8);
    wait_blocks(2);
    stop_burst();
    check_counts("QPSK burst");
    if (n_leadin_blocks != 3) fail($sformatf("%0d lead-in blocks, expected 3", n_leadin_blocks));
    if (nonzero_samples < on_samples / 2) fail("converter output mostly zero while on");

    // DQPSK, restart to DBPSK in the middle
    start_burst(MOD_DQPSK, tx_phy.rate_div, 300);
    fork
      push_blocks(8, 6);
    join_none
    wait_blocks(4);
    restart_to(MOD_DBPSK);
    wait_drained(14);
    stop_burst();
    check_counts("DQPSK then DBPSK");

    // BPSK with a double error found by the scan and one found while sending
    fault_for[16] = 1;
    fault_for[18] = 2;
    start_burst(MOD_BPSK, tx_phy.rate_div, 1);
    fork
      begin
        for (int unsigned i = 14; i < 19; i++) begin
          commit_block.push_back(i);
          push_block(i);
        end
      end
    join_none
    wait_drained(19);
    stop_burst();
    check_counts("BPSK with faults");
    if (n_faults_seen != 2) fail($sformatf("%0d faults seen, expected 2", n_faults_seen));

    // An enable too short to reach the first sample sends nothing
    for (int unsigned len = 1; len < 50; len += 7) begin
      int unsigned symbols_before;
      symbols_before = n_symbols;
      @(negedge clk);
      tx_enable = 1'b1;
      repeat (len) @(negedge clk);
      tx_enable = 1'b0;
      repeat (100) @(negedge clk);
      if (len < 36 && n_symbols != symbols_before)
        fail($sformatf("%0d-clock enable sent symbols", len));
      if (n_symbols != symbols_before) begin
        while (tx_on) @(negedge clk);
        repeat (2) @(negedge clk);
        ck_new_burst = 1'b1;
      end
    end
    check_counts("short enables");

    // Reset in the middle of a burst, then a short burst
    start_burst(MOD_QPSK, tx_phy.rate_div, 1);
    fork
      push_blocks(20, 4);
    join_none
    wait_blocks(2);
    wait_mid_block();
    @(negedge clk);
    rst_n = 1'b0;
    abort = 1'b1;
    blk_valid = 1'b0;
    tx_enable = 1'b0;
    repeat (2) @(negedge clk);
    blk_valid = 1'b0;
    abort = 1'b0;
    queue_block.delete();
    queue_time.delete();
    queue_fault.delete();
    commit_block.delete();
    accepted = 0;
    commits = 0;
    ck_new_burst = 1'b1;
    ev_burst_start = ev_burst_end;
    n_idle = 0;
    n_data = 0;
    n_faults_seen = 0;
    ev_blk_done = 0;
    ev_idle = 0;
    ev_abort = 0;
    if (tx_on || dac !== '0) fail("output not quiet in reset");
    rst_n = 1'b1;
    start_burst(MOD_QPSK, tx_phy.rate_div, 1);
    fork
      push_blocks(24, 3);
    join_none
    wait_drained(accepted + 3);
    stop_burst();
    check_counts("after reset");

    $display("tb_mg_tx: %0d symbols checked, %0d errors", n_symbols, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  // Cover points
  covergroup tx_block_cover @(posedge clk iff (rst_n && blk_valid && blk_ready && blk.last));
    rate: coverpoint blk.hdr.rate {bins rates[] = {RATE_UNCODED, RATE_1_2, RATE_2_3, RATE_4_5};}
    size: coverpoint blk.hdr.size {bins sizes[] = {SIZE_512, SIZE_768, SIZE_1024};}
  endgroup

  covergroup tx_air_cover @(posedge clk iff (rst_n && tx_on && dac_valid));
    modulation: coverpoint tx_phy.modulation {bins modes[] = {MOD_BPSK, MOD_QPSK, MOD_DBPSK, MOD_DQPSK};}
  endgroup

  tx_block_cover block_cover = new();
  tx_air_cover air_cover = new();

endmodule
