// Decoder unit testbench

`timescale 1ns / 1ps

module tb_mg_ldd_unit;
  import mg_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  // Decode budget at 30 iterations: 6,759 clocks at 25 Msym/s, scaled to 4 Msym/s
  localparam int unsigned BUDGET = IS_SMALL ? 42_243 : 6_759;

  class block_c;
    int number;
    int rate;
    int size;
    int modulation;
    int max_iter;
    int llrs[$];
    int iterations;
    int uncorrectable;
    logic [63:0] words[$];
    logic [63:0] sent[$];
    bit mem_error;
    bit check_data;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mg_phy_cfg_t rx_phy;
  mg_ldd_cfg_t cfg;
  logic blk_valid;
  mg_rx_blk_t blk;
  logic llr_valid;
  mg_llr_t llr;
  logic llr_last;
  logic blk_abort;
  logic dec_valid;
  logic dec_ready;
  mg_dec_beat_t dec;
  mg_ldd_evt_t evt;

  // A coded block that ran all 30 iterations, timed against the budget
  int unsigned budget_iterations;
  covergroup ldd_budget_cover;
    full_iterations: coverpoint budget_iterations {bins thirty = {30};}
  endgroup

  ldd_budget_cover budget_cover = new();

  mg_ldd dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rx_phy_i   (rx_phy),
      .cfg_i      (cfg),
      .blk_valid_i(blk_valid),
      .blk_i      (blk),
      .llr_valid_i(llr_valid),
      .llr_i      (llr),
      .llr_last_i (llr_last),
      .blk_abort_i(blk_abort),
      .dec_valid_o(dec_valid),
      .dec_ready_i(dec_ready),
      .dec_o      (dec),
      .evt_o      (evt)
  );

  always #1 clk = !clk;

  block_c blocks[$];
  block_c expected[$];
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int beat = 0;
  int sec_count = 0;
  int ded_count = 0;
  int ok_count = 0;
  int unc_count = 0;
  int drop_count = 0;
  longint worst_decode = 0;
  int hold_decode = 0;
  int hold_copy = 0;

  // Options
  string vectors;
  int llr_gap = 0;
  int hdr_gap = 4;
  int ready_pct = 100;
  int reset_block = -1;
  int abort_block = -1;
  int busy_test = 0;
  int inject = 0;
  int check_budget = 0;
  int min_holds = 0;
  int max_outstanding = 2;
  bit after_reset = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

  task automatic read_vectors();
    int fd;
    int count;
    string word;
    fd = $fopen({vectors, "/blocks.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vectors);
    void'($fscanf(fd, "%s %d", word, count));
    for (int index = 0; index < count; index++) begin
      block_c b;
      int n;
      int value;
      int words;
      logic [63:0] data;
      b = new;
      b.number = index;
      void'($fscanf(fd, "%s %d %d %d %d %d", word, b.rate, b.size, b.modulation, b.max_iter, n));
      for (int i = 0; i < n; i++) begin
        void'($fscanf(fd, "%d", value));
        b.llrs.push_back(value);
      end
      void'($fscanf(fd, "%s %d %d %d", word, b.iterations, b.uncorrectable, words));
      for (int i = 0; i < words; i++) begin
        void'($fscanf(fd, "%h", data));
        b.words.push_back(data);
      end
      for (int i = 0; i < words; i++) begin
        void'($fscanf(fd, "%h", data));
        b.sent.push_back(data);
      end
      b.check_data = 1'b1;
      blocks.push_back(b);
    end
    $fclose(fd);
    $display("read %0d blocks from %s", count, vectors);
  endtask

  task automatic idle_inputs();
    blk_valid <= 1'b0;
    llr_valid <= 1'b0;
    llr_last  <= 1'b0;
    blk_abort <= 1'b0;
  endtask

  task automatic wait_gap(int gap, int position);
    int clocks;
    if (gap < 0) begin
      clocks = $urandom_range(3);
    end else if (gap == 9) begin
      // one QPSK LLR every 9.6 clocks at 25 Msym/s
      clocks = (position % 5 < 2) ? 8 : 9;
    end else begin
      clocks = gap;
    end
    // Drive each input once per time step, so the order of updates cannot matter
    if (clocks > 0) begin
      llr_valid <= 1'b0;
      llr_last  <= 1'b0;
      repeat (clocks) @(posedge clk);
    end
  endtask

  // Reset in the middle of a block: everything not yet delivered is lost
  task automatic apply_reset();
    $display("cycle %0d: reset in mid-block", cycle);
    rst_n <= 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    expected.delete();
    beat = 0;
    rst_n <= 1'b1;
    after_reset = 1'b1;
  endtask

  // Stimulus
  int evt_drop_seen = 0;

  task automatic send_block(block_c b);
    bit dropped;
    rx_phy.modulation <= mg_mod_e'(b.modulation);
    cfg.max_iter <= ITER_W'(b.max_iter);
    blk.hdr.rate <= mg_rate_e'(b.rate);
    blk.hdr.size <= mg_blk_size_e'(b.size);
    blk.hdr.btype <= mg_blk_type_e'(b.number % 3);
    blk.esn0 <= ESN0_W'(b.number);
    blk_valid <= 1'b1;
    dropped = evt_drop_seen;
    @(posedge clk);
    blk_valid <= 1'b0;
    @(negedge clk);
    dropped = evt_drop_seen != dropped;
    if (dropped) begin
      $display("cycle %0d: block %0d dropped, both buffers busy", cycle, b.number);
      ready_pct = 100;
    end
    for (int i = 0; i < b.llrs.size(); i++) begin
      wait_gap(llr_gap, i);
      if (b.number == reset_block && i == b.llrs.size() / 2) begin
        apply_reset();
        return;
      end
      if (b.number == abort_block && i == b.llrs.size() / 3) begin
        $display("cycle %0d: block %0d aborted", cycle, b.number);
        llr_valid <= 1'b0;
        blk_abort <= 1'b1;
        @(posedge clk);
        blk_abort <= 1'b0;
        return;
      end
      llr_valid <= 1'b1;
      llr <= mg_llr_t'(b.llrs[i]);
      llr_last <= i == b.llrs.size() - 1;
      @(posedge clk);
    end
    llr_valid <= 1'b0;
    llr_last  <= 1'b0;
    if (!dropped) begin
      expected.push_back(b);
    end
  endtask

  // Inject memory errors through the backdoor. A forced register keeps the
  // flipped value after the release until the design writes it again.
  logic [mg_ldd_pkg::GROUPS-1:0][mg_ldd_pkg::POST_CODE_W-1:0] flip_word;
  logic [mg_ldd_pkg::CW_WORD_W-1:0] flip_mask;

  // Wait until column 3 has had no update in flight for four clocks
  task automatic wait_column_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 4) begin
      @(negedge clk);
      quiet = dut.u_ctrl.pending_q[3] ? 0 : quiet + 1;
    end
  endtask

  task automatic flip_posterior(int bit_a, int bit_b);
    wait_column_quiet();
    flip_word = dut.u_post.g_col[3].word_q;
    flip_word[1][bit_a] = !flip_word[1][bit_a];
    if (bit_b >= 0) flip_word[1][bit_b] = !flip_word[1][bit_b];
    force dut.u_post.g_col[3].word_q = flip_word;
    @(negedge clk);
    release dut.u_post.g_col[3].word_q;
  endtask

  // The codeword buffers sit in macros that the RAM wrapper picks, so errors
  // are put into the word as it is written
  task automatic corrupt_write(int buffer, int addr, int bit_a, int bit_b);
    flip_mask = '0;
    flip_mask[bit_a] = 1'b1;
    if (bit_b >= 0) flip_mask[bit_b] = 1'b1;
    forever begin
      @(negedge clk);
      if (dut.wr_en && dut.wr_buf == 1'(buffer) && dut.wr_col == 5'(addr)) break;
    end
    force dut.u_cw.wdata_i = dut.wr_code ^ flip_mask;
    @(negedge clk);
    release dut.u_cw.wdata_i;
    $display("cycle %0d: codeword buffer %0d column %0d written with bits %0d %0d flipped", cycle,
             buffer, addr, bit_a, bit_b);
  endtask

  // Output backpressure
  always @(posedge clk) begin
    dec_ready <= ($urandom_range(99) < ready_pct);
  end

  // Decoder progress, for the cycle counts. Blocks are decoded in order, so
  // the figures of each block wait in a queue until its last word. Monitors
  // sample on the falling edge, where every value of the clock is settled.
  longint take_cycle;
  longint first_iter_cycle;
  longint last_iter_cycle;
  int iters_seen;
  longint timing_take[$];
  longint timing_step[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      timing_take.delete();
      timing_step.delete();
    end else begin
      if (dut.take) begin
        take_cycle = cycle;
        iters_seen = 0;
      end
      if (dut.iter_done) begin
        if (iters_seen == 0) first_iter_cycle = cycle;
        last_iter_cycle = cycle;
        iters_seen++;
      end
      if (dut.commit) begin
        timing_take.push_back(take_cycle);
        timing_step.push_back(
            (iters_seen > 1) ? (last_iter_cycle - first_iter_cycle) / (iters_seen - 1) : 0);
      end
    end
  end

  // Count codeword reads held for a column write, in decoding and in the
  // read-out of uncoded blocks
  always @(negedge clk) begin
    if (rst_n && dut.u_ctrl.cw_hold) begin
      if (dut.u_ctrl.state_q == 3'd4) hold_copy++;
      else hold_decode++;
    end
  end

  // Scoreboard
  always @(negedge clk) begin
    if (rst_n) begin
      if (evt.sec_corrected) sec_count++;
      if (evt.ded_detected) ded_count++;
      if (evt.blk_ok) ok_count++;
      if (evt.blk_uncorrectable) unc_count++;
      if (evt.blk_dropped_busy) begin
        drop_count++;
        evt_drop_seen++;
      end
      if (dec_valid && dec_ready) begin
        block_c b;
        if (expected.size() == 0) begin
          $display("ERROR: cycle %0d: unexpected beat", cycle);
          errors++;
        end else begin
          b = expected[0];
          if (b.check_data && dec.data !== b.words[beat]) begin
            $display("ERROR: block %0d word %0d: got %016x expected %016x", b.number, beat,
                     dec.data, b.words[beat]);
            errors++;
          end
          if (dec.last !== (beat == b.words.size() - 1)) begin
            $display("ERROR: block %0d word %0d: last %0b", b.number, beat, dec.last);
            errors++;
          end
          if (dec.info.hdr.rate !== mg_rate_e'(b.rate) || dec.info.hdr.size !== mg_blk_size_e'(b.size)
              || dec.info.hdr.btype !== mg_blk_type_e'(b.number % 3)
              || dec.info.esn0 !== ESN0_W'(b.number)) begin
            $display("ERROR: block %0d: header fields differ", b.number);
            errors++;
          end
          if (dec.info.mem_error !== b.mem_error) begin
            $display("ERROR: block %0d: mem_error %0b expected %0b", b.number, dec.info.mem_error,
                     b.mem_error);
            errors++;
          end
          if (!b.mem_error && (dec.info.iterations !== ITER_W'(b.iterations)
              || dec.info.uncorrectable !== 1'(b.uncorrectable))) begin
            $display("ERROR: block %0d: iterations %0d uncorrectable %0b, expected %0d %0d",
                     b.number, dec.info.iterations, dec.info.uncorrectable, b.iterations,
                     b.uncorrectable);
            errors++;
          end
          if (dec.last) begin
            longint decode_time;
            decode_time = cycle - timing_take.pop_front() + 1;
            checked++;
            if (b.rate != 0) begin
              $display(
                  "cycle %0d: block %0d rate %0d size %0d mod %0d: %0d iterations, %0d clocks per iteration, %0d clocks from start to last word",
                  cycle, b.number, b.rate, b.size, b.modulation, dec.info.iterations,
                  timing_step[0], decode_time);
            end else begin
              $display("cycle %0d: block %0d uncoded size %0d: %0d clocks from start to last word",
                       cycle, b.number, b.size, decode_time);
            end
            void'(timing_step.pop_front());
            if (decode_time > worst_decode) worst_decode = decode_time;
            if (check_budget && b.rate != 0) begin
              budget_iterations = dec.info.iterations;
              budget_cover.sample();
            end
            if (check_budget && decode_time > BUDGET) begin
              $display("ERROR: block %0d took %0d clocks, budget %0d", b.number, decode_time,
                       BUDGET);
              errors++;
            end
            void'(expected.pop_front());
            beat = 0;
          end else begin
            beat++;
          end
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors");
    void'($value$plusargs("llr_gap=%d", llr_gap));
    void'($value$plusargs("hdr_gap=%d", hdr_gap));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("reset_block=%d", reset_block));
    void'($value$plusargs("abort_block=%d", abort_block));
    void'($value$plusargs("busy_test=%d", busy_test));
    void'($value$plusargs("inject=%d", inject));
    void'($value$plusargs("check_budget=%d", check_budget));
    void'($value$plusargs("max_outstanding=%d", max_outstanding));
    void'($value$plusargs("min_holds=%d", min_holds));
    read_vectors();
    $display("build %s, %0d lanes, llr gap %0d, header gap %0d, ready %0d%%",
             IS_SMALL ? "small" : "large", LDD_LANES, llr_gap, hdr_gap, ready_pct);
    rx_phy = '0;
    cfg = '0;
    blk = '0;
    llr = '0;
    idle_inputs();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (busy_test) $assertoff(0, tb_mg_ldd_unit.dut.no_busy_drop);

    // The first header comes in the first clock after reset
    for (int index = 0; index < blocks.size(); index++) begin
      block_c b;
      b = blocks[index];
      // Keep within the two buffers unless the test is about running out of them
      while (max_outstanding > 0 && expected.size() >= max_outstanding) @(posedge clk);
      if (index > 0 && !after_reset) repeat (hdr_gap) @(posedge clk);
      if (after_reset) $display("cycle %0d: header in the first clock after reset", cycle);
      after_reset = 1'b0;
      if (inject == 2 && index == 1) begin
        // double error in a column the first iteration writes
        wait (dut.u_ctrl.state_q == 1 && dut.u_ctrl.iss_iter_q == 2);
        flip_posterior(5, 17);
        blocks[0].mem_error  = 1'b1;
        blocks[0].check_data = 1'b0;
        $display("cycle %0d: double error in the posterior memory", cycle);
      end
      if ((inject == 3 || inject == 4) && index == 1) begin
        fork
          corrupt_write(1, 3, 100, (inject == 4) ? 101 : -1);
        join_none
        if (inject == 4) begin
          b.mem_error  = 1'b1;
          b.check_data = 1'b0;
        end
      end
      send_block(b);
      if (inject == 1 && index == 0) begin
        // single error in the posterior memory while block 0 decodes
        wait (dut.u_ctrl.state_q == 1);
        @(posedge clk);
        $display("cycle %0d: single error in the posterior memory", cycle);
        wait (dut.u_ctrl.iss_iter_q == 3);
        flip_posterior(9, -1);
      end
    end

    // Drain
    if (busy_test) ready_pct = 100;
    wait (expected.size() == 0);
    repeat (20) @(posedge clk);

    $display(
        "blocks checked %0d, ok %0d, uncorrectable %0d, corrected %0d, double errors %0d, dropped %0d, longest decode %0d clocks",
        checked, ok_count, unc_count, sec_count, ded_count, drop_count, worst_decode);
    if (checked == 0) begin
      $display("ERROR: no block was checked");
      errors++;
    end
    if (inject == 1 && sec_count == 0) begin
      $display("ERROR: the single error was not corrected");
      errors++;
    end
    if ((inject == 1 || inject == 3) && ded_count != 0) begin
      $display("ERROR: unexpected double error");
      errors++;
    end
    if ((inject == 2 || inject == 4) && ded_count == 0) begin
      $display("ERROR: the double error was not flagged");
      errors++;
    end
    if (inject == 3 && sec_count == 0) begin
      $display("ERROR: the codeword single error was not corrected");
      errors++;
    end
    $display("codeword reads held for a column write: %0d in decoding, %0d in read-out",
             hold_decode, hold_copy);
    if (hold_decode < min_holds || hold_copy < min_holds) begin
      $display("ERROR: fewer than %0d held reads of either kind, the shared port was not exercised",
               min_holds);
      errors++;
    end
    if (busy_test && drop_count != 1) begin
      $display("ERROR: expected one busy drop, counted %0d", drop_count);
      errors++;
    end
    if (!busy_test && drop_count != 0) begin
      $display("ERROR: %0d blocks dropped", drop_count);
      errors++;
    end
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Cover points, sampled on the falling edge as the scoreboard does, because
  // a busy drop that the scoreboard counted was not seen on the rising edge
  block_uncorrectable :
  cover property (@(negedge clk) disable iff (!rst_n) evt.blk_uncorrectable);

  // Cover the busy drop with a covergroup, because the busy test turns
  // assertions off with $assertoff, which stops every cover property of the
  // coverage simulator
  covergroup ldd_drop_cover @(negedge clk iff rst_n);
    dropped: coverpoint evt.blk_dropped_busy {bins dropped = {1'b1};}
  endgroup

  ldd_drop_cover drop_cover = new();

  buffer_single_error :
  cover property (@(negedge clk) disable iff (!rst_n) evt.sec_corrected);
  buffer_double_error :
  cover property (@(negedge clk) disable iff (!rst_n) evt.ded_detected);

endmodule
