// LDPC decoder testbench

interface tb_ldd_if (
    input logic clk
);
  import mg_pkg::*;

  logic         rst_n;
  mg_phy_cfg_t  rx_phy;
  mg_ldd_cfg_t  cfg;
  logic         blk_valid;
  mg_rx_blk_t   blk;
  logic         llr_valid;
  mg_llr_t      llr;
  logic         llr_last;
  logic         blk_abort;
  logic         dec_valid;
  logic         dec_ready;
  mg_dec_beat_t dec;
  mg_ldd_evt_t  evt;
endinterface

package tb_ldd_pkg;
  import mg_pkg::*;

  localparam int MaxErrors = 10;
  localparam int BudgetClocks = IS_SMALL ? 42_243 : 6_759;

  // Symbol period at the highest rate in clocks, as a fraction
  localparam int SymbolNum = IS_SMALL ? 120 : 96;
  localparam int SymbolDen = IS_SMALL ? 1 : 5;

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= MaxErrors) $fatal(1, "too many mismatches");
  endfunction

  typedef enum int {
    EndNone,
    EndAbort,
    EndEarlyLast,
    EndNewHeader
  } early_end_e;

  class LddBlock;
    int id;
    int rate;
    int size;
    int qm;
    int e;
    int iterations;
    bit uncorrectable;
    int max_iter;
    mg_rx_blk_t header;
    mg_llr_t llr[$];
    logic [WORD_W-1:0] info[$];
    logic [WORD_W-1:0] decoded[$];
    bit model_wrong;
    bit rtl_wrong;
    bit mem_error;
    bit expect_drop;
    longint last_llr_cycle;

    function int beats();
      return (size + 2) * 4;
    endfunction

    function string describe();
      return $sformatf("block %0d (rate %0d, size %0d, Qm %0d, max_iter %0d)", id, rate, size, qm,
                       max_iter);
    endfunction
  endclass

  // Read blocks.txt, llr.hex, info.hex and decoded.hex written by gen_vectors.py
  function automatic void load(string dir, ref LddBlock blocks[$]);
    int list, llr_file, info_file, decoded_file, fields, uncorrectable, circulants;
    list = $fopen({dir, "/blocks.txt"}, "r");
    llr_file = $fopen({dir, "/llr.hex"}, "r");
    info_file = $fopen({dir, "/info.hex"}, "r");
    decoded_file = $fopen({dir, "/decoded.hex"}, "r");
    if (list == 0 || llr_file == 0 || info_file == 0 || decoded_file == 0)
      $fatal(1, "cannot open the vectors in %s", dir);
    forever begin
      LddBlock block;
      logic [7:0] code;
      logic [WORD_W-1:0] word;
      block = new();
      fields = $fscanf(
          list,
          "%d %d %d %d %d %d %d %d\n",
          block.rate,
          block.size,
          block.qm,
          block.e,
          block.iterations,
          uncorrectable,
          circulants,
          block.max_iter
      );
      if (fields != 8) break;
      block.id = blocks.size();
      block.uncorrectable = uncorrectable != 0;
      block.header.hdr.rate = mg_rate_e'(block.rate);
      block.header.hdr.size = mg_blk_size_e'(block.size);
      block.header.hdr.btype = mg_blk_type_e'($urandom_range(2, 0));
      block.header.esn0 = ESN0_W'($urandom());
      repeat (block.e) begin
        if ($fscanf(llr_file, "%h\n", code) != 1) $fatal(1, "llr.hex ends early");
        block.llr.push_back(mg_llr_t'(code[LLR_W-1:0]));
      end
      repeat (block.beats()) begin
        if ($fscanf(info_file, "%h\n", word) != 1) $fatal(1, "info.hex ends early");
        block.info.push_back(word);
        if ($fscanf(decoded_file, "%h\n", word) != 1) $fatal(1, "decoded.hex ends early");
        block.decoded.push_back(word);
        if (block.decoded[$] != block.info[$]) block.model_wrong = 1;
      end
      blocks.push_back(block);
    end
    $fclose(list);
    $fclose(llr_file);
    $fclose(info_file);
    $fclose(decoded_file);
  endfunction

  class LddBoard;
    LddBlock expected[$];
    LddBlock lost[$];
    int accepted;
    int completed;
    longint last_accept_cycle;
    int outputs;
    int ok_blocks;
    int uncorrectable_blocks;
    int mem_error_blocks;
    int rtl_failed;
    int model_failed;
    int sent_bits_checked;
    int ok_events;
    int uncorrectable_events;
    int busy_events;
    int sec_events;
    int ded_events;
    int expected_busy;
    int lost_uncorrectable;
    int block_clocks[4][3];
  endclass

  class LddDriver;
    virtual tb_ldd_if vif;
    LddBoard board;
    LddBlock pending[$];
    LddBlock current;
    bit sending;
    bit air;
    int p;
    longint origin;
    longint next_at;
    longint idle_until;
    string timing = "burst";
    bit pace = 1;
    bit tight;
    bit early_ends;
    bit strays;
    early_end_e early;
    int early_at;
    int stray;
    int headers;

    function new(virtual tb_ldd_if vif, LddBoard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    function bit idle();
      return current == null && pending.size() == 0 && stray == 0;
    endfunction

    function void step(longint cycle);
      vif.blk_valid <= 1'b0;
      vif.llr_valid <= 1'b0;
      vif.llr_last <= 1'b0;
      vif.blk_abort <= 1'b0;
      vif.llr <= mg_llr_t'($urandom());

      // Change the settings that only the header may sample
      if ($urandom_range(7, 0) == 0) vif.rx_phy.modulation <= mg_mod_e'($urandom_range(3, 0));
      if ($urandom_range(7, 0) == 0) vif.cfg.max_iter <= ITER_W'($urandom());

      if (stray > 0) begin
        if ($urandom_range(1, 0) == 1) begin
          vif.llr_valid <= 1'b1;
          stray--;
        end
        return;
      end
      if (!sending) begin
        start(cycle);
        return;
      end
      if (cycle < next_at) return;

      // End the block early where planned, and send it again later
      if (early != EndNone && p == early_at) begin
        $display("[%0d] %s ends early (%s) at LLR %0d", cycle, current.describe(), early.name(), p);
        if (early == EndAbort) vif.blk_abort <= 1'b1;
        if (early == EndEarlyLast) begin
          vif.llr_valid <= 1'b1;
          vif.llr <= current.llr[p];
          vif.llr_last <= 1'b1;
        end
        pending.push_back(current);
        current = null;
        sending = 0;
        idle_until = cycle + 2;
        if (early == EndNewHeader) start(cycle);
        early = EndNone;
        return;
      end

      vif.llr_valid <= 1'b1;
      vif.llr <= current.llr[p];
      vif.llr_last <= p == current.e - 1;
      p++;
      if (p == current.e) finish(cycle);
      else if (air) next_at = origin + 1 + air_offset(p);
      else if (tight || $urandom_range(9, 0) < 9) next_at = cycle + 1;
      else next_at = cycle + $urandom_range(4, 2);
    endfunction

    // Place LLR p at its symbol time, both LLRs of a QPSK symbol in one burst
    function longint air_offset(int p);
      longint symbol = p / current.qm;
      return symbol * SymbolNum / SymbolDen + p % current.qm;
    endfunction

    function void start(longint cycle);
      if (current == null) begin
        if (pending.size() == 0 || cycle < idle_until) return;
        if (pace && board.accepted - board.completed > 1) return;
        current = pending.pop_front();
      end
      vif.blk_valid <= 1'b1;
      vif.blk <= current.header;
      if (current.qm == 1) vif.rx_phy.modulation <= $urandom_range(1, 0) ? MOD_BPSK : MOD_DBPSK;
      else vif.rx_phy.modulation <= $urandom_range(1, 0) ? MOD_QPSK : MOD_DQPSK;
      vif.cfg.max_iter <= ITER_W'(current.max_iter);
      sending = 1;
      p = 0;
      origin = cycle;
      air = timing == "air" || (timing == "mixed" && $urandom_range(1, 0) == 1);
      next_at = cycle + 1 + (air || tight ? 0 : $urandom_range(2, 0));
      headers++;
      early = EndNone;
      if (early_ends && headers % 6 == 5) begin
        early = early_end_e'(1 + (headers / 6) % 3);
        early_at = $urandom_range(current.e - 2, 1);
      end
    endfunction

    function void finish(longint cycle);
      current.last_llr_cycle = cycle + 1;
      if (current.expect_drop) begin
        board.expected_busy++;
      end else begin
        board.expected.push_back(current);
        board.accepted++;
      end
      board.last_accept_cycle = cycle + 1;

      // Leave the marker and header time at the symbol rate, or a short gap
      if (air) idle_until = cycle + (MARKER_BITS + HDR_BITS) / current.qm * SymbolNum / SymbolDen;
      else if (tight) idle_until = cycle + 1;
      else idle_until = cycle + 1 + $urandom_range(20, 0);
      if (strays && $urandom_range(9, 0) == 0) stray = $urandom_range(3, 1);
      current = null;
      sending = 0;
    endfunction

    function void flush();
      if (current != null) board.lost.push_back(current);
      current = null;
      sending = 0;
      stray = 0;
      early = EndNone;
      idle_until = 0;
      vif.blk_valid <= 1'b0;
      vif.llr_valid <= 1'b0;
      vif.llr_last  <= 1'b0;
      vif.blk_abort <= 1'b0;
    endfunction
  endclass

  class LddMonitor;
    virtual tb_ldd_if vif;
    LddBoard board;
    LddBlock block;
    int beat;
    bit stalled;
    mg_dec_beat_t held;
    mg_dec_info_t first_info;
    longint ok_cycle = -10;
    bit ready_random;
    bit sent_bits;
    int hold;

    function new(virtual tb_ldd_if vif, LddBoard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    function void step(longint cycle);
      bit starting = 0;

      // Count the event pulses
      if (vif.evt.blk_ok) board.ok_events++;
      if (vif.evt.blk_uncorrectable) board.uncorrectable_events++;
      if (vif.evt.blk_dropped_busy) board.busy_events++;
      if (vif.evt.sec_corrected) board.sec_events++;
      if (vif.evt.ded_detected) board.ded_events++;

      // Hold a stalled beat unchanged
      if (stalled && (vif.dec_valid !== 1'b1 || vif.dec !== held))
        fail($sformatf("[%0d] dec_o changed or dec_valid_o fell before dec_ready_i", cycle));
      stalled = vif.dec_valid === 1'b1 && vif.dec_ready !== 1'b1;
      held = vif.dec;

      // Start the next expected block at its first word
      if (vif.dec_valid === 1'b1 && block == null) begin
        if (board.expected.size() == 0) begin
          fail($sformatf("[%0d] dec_valid_o high with no block expected", cycle));
          return;
        end
        block = board.expected.pop_front();
        beat = 0;
        starting = 1;
        if ((ok_cycle == cycle - 1) != (!block.uncorrectable && !block.mem_error))
          fail($sformatf(
               "[%0d] %s: blk_ok %s in the clock before the first word",
               cycle,
               block.describe(),
               ok_cycle == cycle - 1 ? "pulsed" : "did not pulse"
               ));
      end
      if (ok_cycle == cycle - 1 && !starting)
        fail($sformatf("[%0d] blk_ok pulsed but no block starts", cycle - 1));
      if (vif.evt.blk_ok) ok_cycle = cycle;

      if (vif.dec_valid === 1'b1 && vif.dec_ready === 1'b1) check_beat(cycle);
      drive_ready();
    endfunction

    function void check_beat(longint cycle);
      mg_dec_info_t info = vif.dec.info;

      // Check the block fields on the first beat and hold them over the block
      if (beat == 0) begin
        first_info = info;
        if (info.hdr !== block.header.hdr || info.esn0 !== block.header.esn0)
          fail($sformatf(
               "%s: header %h esn0 %0d, expected %h and %0d",
               block.describe(),
               info.hdr,
               info.esn0,
               block.header.hdr,
               block.header.esn0
               ));
        if (info.mem_error !== block.mem_error)
          fail($sformatf(
               "%s: mem_error %b, expected %b", block.describe(), info.mem_error, block.mem_error));
        if (!block.mem_error && (info.uncorrectable !== block.uncorrectable
                                 || info.iterations !== ITER_W'(block.iterations)))
          fail($sformatf(
               "%s: uncorrectable %b after %0d iterations, model %b after %0d",
               block.describe(),
               info.uncorrectable,
               info.iterations,
               block.uncorrectable,
               block.iterations
               ));
      end else if (info !== first_info) begin
        fail($sformatf(
             "%s beat %0d: dec_o.info %h changed from %h", block.describe(), beat, info, first_info
             ));
      end

      if (vif.dec.last !== (beat == block.beats() - 1))
        fail($sformatf("%s beat %0d: last %b", block.describe(), beat, vif.dec.last));
      if (!block.mem_error && vif.dec.data !== block.decoded[beat])
        fail($sformatf(
             "%s beat %0d: data %h, model %h",
             block.describe(),
             beat,
             vif.dec.data,
             block.decoded[beat]
             ));
      if (sent_bits && !block.mem_error && block.rate > 0 && !block.uncorrectable
          && vif.dec.data !== block.info[beat])
        fail($sformatf(
             "%s beat %0d: data %h, sent %h", block.describe(), beat, vif.dec.data, block.info[beat]
             ));
      if (vif.dec.data !== block.info[beat] || info.uncorrectable || info.mem_error)
        block.rtl_wrong = 1;
      beat++;
      if (beat == block.beats()) complete(cycle);
    endfunction

    function void complete(longint cycle);
      board.outputs++;
      board.completed++;
      if (block.rtl_wrong) board.rtl_failed++;
      if (block.model_wrong || block.uncorrectable || block.mem_error) board.model_failed++;
      if (block.uncorrectable) board.uncorrectable_blocks++;
      if (block.mem_error) board.mem_error_blocks++;
      if (!block.uncorrectable && !block.mem_error) board.ok_blocks++;
      if (sent_bits && block.rate > 0 && !block.uncorrectable) board.sent_bits_checked++;
      if (block.rate > 0 && block.iterations == 30)
        board.block_clocks[block.rate][block.size] = int'(cycle - block.last_llr_cycle);
      if (board.outputs % 16 == 0) $display("[%0d] %0d blocks out", cycle, board.outputs);
      block = null;
    endfunction

    function void drive_ready();
      if (hold > 0) begin
        hold--;
        vif.dec_ready <= 1'b0;
      end else if (!ready_random) begin
        vif.dec_ready <= 1'b1;
      end else begin
        if ($urandom_range(199, 0) == 0) hold = $urandom_range(400, 50);
        vif.dec_ready <= $urandom_range(9, 0) < 7;
      end
    endfunction

    function void flush();
      if (block != null) begin
        block.rtl_wrong = 0;
        board.lost.push_back(block);
      end
      block = null;
      stalled = 0;
      ok_cycle = -10;
      hold = 0;
    endfunction
  endclass
endpackage

module tb_mg_ldd;
  import mg_pkg::*;
  import tb_ldd_pkg::*;

  localparam longint WatchdogClocks = 20_000_000;
  localparam int StallClocks = 200_000;

  // Spec clocks from decode start to the last word at 30 iterations
  localparam int SpecBlockClocks[3][3] = IS_SMALL ?
  '{'{10715, 16669, 20447}, '{8345, 11539, 14695}, '{6141, 9084, 13305}}
  : '{'{2963, 4351, 5201}, '{2213, 2881, 3487}, '{2766, 3882, 5431}};

  logic clk = 1'b0;
  always #1.0415 clk = ~clk;

  tb_ldd_if vif (.clk(clk));

  mg_ldd dut (
      .clk_i      (clk),
      .rst_ni     (vif.rst_n),
      .rx_phy_i   (vif.rx_phy),
      .cfg_i      (vif.cfg),
      .blk_valid_i(vif.blk_valid),
      .blk_i      (vif.blk),
      .llr_valid_i(vif.llr_valid),
      .llr_i      (vif.llr),
      .llr_last_i (vif.llr_last),
      .blk_abort_i(vif.blk_abort),
      .dec_valid_o(vif.dec_valid),
      .dec_ready_i(vif.dec_ready),
      .dec_o      (vif.dec),
      .evt_o      (vif.evt)
  );

  LddBoard board;
  LddDriver driver;
  LddMonitor monitor;
  LddBlock blocks[$];
  longint cycle = 0;
  longint last_progress = 0;
  int reset_left = 0;
  int resets = 0;
  int last_outputs = 0;

  // Step the testbench on every edge; release reset together with the next header
  always @(posedge clk) begin
    cycle++;
    if (vif.rst_n !== 1'b1) begin
      if (vif.dec_valid !== 1'b0 || vif.evt !== '0)
        fail($sformatf("[%0d] dec_valid_o %b evt_o %b during reset", cycle, vif.dec_valid, vif.evt
             ));
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          vif.rst_n <= 1'b1;
          resets++;
          driver.step(cycle);
          monitor.step(cycle);
        end
      end
    end else if (driver != null) begin
      driver.step(cycle);
      monitor.step(cycle);
    end

    if (board != null && board.outputs != last_outputs) begin
      last_outputs  = board.outputs;
      last_progress = cycle;
    end
    if (cycle > WatchdogClocks || cycle - last_progress > StallClocks)
      $fatal(
          1, "watchdog: cycle %0d, %0d blocks out, last at %0d", cycle, last_outputs, last_progress
      );
  end

  // Assert reset between edges, drop everything in flight, and send it again
  task automatic apply_reset(int clocks);
    if (cycle > 0) @(posedge clk);
    #0.3 vif.rst_n = 1'b0;

    // Wait once more between edges, so that Verilator applies the asynchronous reset before the next edge
    #0.1;
    $display("[%0d] reset with %0d blocks expected", cycle, board.expected.size());

    // Count the pulses that lost blocks may already have given
    if (monitor.block != null && !monitor.block.uncorrectable) board.ok_blocks++;
    if (monitor.block != null && monitor.block.uncorrectable) board.lost_uncorrectable++;
    foreach (board.expected[i]) if (board.expected[i].uncorrectable) board.lost_uncorrectable++;
    driver.flush();
    monitor.flush();
    while (board.expected.size() > 0) board.lost.push_back(board.expected.pop_front());
    board.accepted  = 0;
    board.completed = 0;
    while (board.lost.size() > 0) driver.pending.push_front(board.lost.pop_back());
    reset_left = clocks;
    wait (vif.rst_n === 1'b1);
  endtask

  task automatic wait_idle();
    while (!driver.idle() || board.expected.size() > 0 || monitor.block != null) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_for(string what, int limit);
    repeat (limit) begin
      @(posedge clk);
      case (what)
        "mid_block": if (driver.sending && driver.p > 8 && driver.p < driver.current.e - 8) return;
        "mid_decode":
        if (board.expected.size() > 0 && monitor.block == null && vif.dec_valid !== 1'b1
            && board.expected[0].rate > 0 && cycle - board.last_accept_cycle > 20)
          return;
        "mid_output": if (monitor.block != null && monitor.beat > 0) return;
        default: $fatal(1, "unknown condition %s", what);
      endcase
    end
    fail($sformatf("no %s reset point within %0d clocks", what, limit));
  endtask

  task automatic run_clean();
    string points[3] = '{"mid_block", "mid_decode", "mid_output"};
    foreach (blocks[i]) driver.pending.push_back(blocks[i]);
    foreach (points[i]) begin
      while (board.outputs < (i + 1) * blocks.size() / 4) @(posedge clk);
      wait_for(points[i], 400_000);

      // Hold the output for a few clocks, so reset meets a stalled beat
      if (points[i] == "mid_output") begin
        monitor.hold = 50;
        repeat (5) @(posedge clk);
      end
      $display("[%0d] reset in %s", cycle, points[i]);
      apply_reset($urandom_range(6, 1));
    end
    wait_idle();
  endtask

  task automatic run_throughput();
    int count = blocks.size() - 5;
    LddBlock late;

    // Send each coded class at 30 iterations, then an uncoded block, at the highest symbol rate
    driver.timing = "air";
    driver.pace   = 0;
    for (int i = 0; i < count; i++) driver.pending.push_back(blocks[i]);
    wait_idle();
    if (board.busy_events != 0) fail("a block was dropped at the specified block timing");
    $display("Clocks from the last LLR to the last word at 30 iterations (budget %0d):",
             BudgetClocks);
    for (int rate = 1; rate < 4; rate++)
      for (int size = 0; size < 3; size++) begin
        int clocks = board.block_clocks[rate][size];
        $display("  rate %0d K' %0d: %0d clocks (spec %0d from decode start)", rate,
                 512 + 256 * size, clocks, SpecBlockClocks[rate-1][size]);
        if (clocks == 0) fail($sformatf("rate %0d size %0d was not measured", rate, size));
        if (clocks > BudgetClocks)
          fail($sformatf("rate %0d size %0d misses the budget", rate, size));
      end

    // Overrun the buffers on purpose, so the fourth header finds none free
    $display("[%0d] four blocks back to back, the fourth must be dropped", cycle);
    $assertoff(0, tb_mg_ldd.dut.no_busy_drop);
    driver.timing = "burst";
    driver.tight = 1;
    blocks[count+3].expect_drop = 1;
    for (int i = count; i < count + 4; i++) driver.pending.push_back(blocks[i]);
    while (!driver.idle()) @(posedge clk);
    repeat (4) @(posedge clk);
    $asserton(0, tb_mg_ldd.dut.no_busy_drop);
    driver.tight = 0;
    driver.pace = 1;
    late = blocks[count+4];
    driver.pending.push_back(late);
    wait_idle();
    if (board.busy_events != 1 || board.expected_busy != 1)
      fail($sformatf("%0d busy drops seen, %0d expected", board.busy_events, board.expected_busy));
  endtask

  // Compile the backdoor paths for the memory test alone, so that a renamed instance fails only that test
`ifdef LDD_BACKDOOR
  // Flip one or two bits of column 3 in both codeword buffers, group 4, LLR 1.
  // Buffer 1 starts at word 32 of the shared array.
  task automatic flip_codeword(bit both);
    dut.u_cw.g_macro.g_row[0].g_col[0].g_64x256.u_macro.u_model.mem[3][226] ^= 1'b1;
    dut.u_cw.g_macro.g_row[0].g_col[0].g_64x256.u_macro.u_model.mem[35][226] ^= 1'b1;
    if (both) begin
      dut.u_cw.g_macro.g_row[0].g_col[0].g_64x256.u_macro.u_model.mem[3][227] ^= 1'b1;
      dut.u_cw.g_macro.g_row[0].g_col[0].g_64x256.u_macro.u_model.mem[35][227] ^= 1'b1;
    end
  endtask

  // Flip posterior bits of column 3 (word 4) or column 25 (word 2) between its updates
  logic [12:0][71:0] wide_copy;
  logic [5:0][71:0] narrow_copy;

  task automatic flip_posterior(bit narrow, bit both);
    for (int quiet = 0; quiet < 4;) begin
      @(negedge clk);
      quiet = (narrow ? dut.u_ctrl.pending_q[25] : dut.u_ctrl.pending_q[3]) ? 0 : quiet + 1;
    end
    if (narrow) begin
      narrow_copy = dut.u_post.g_col[25].word_q;
      narrow_copy[2][17] ^= 1'b1;
      if (both) narrow_copy[2][18] ^= 1'b1;
      force dut.u_post.g_col[25].word_q = narrow_copy;
      #0.1 release dut.u_post.g_col[25].word_q;
    end else begin
      wide_copy = dut.u_post.g_col[3].word_q;
      wide_copy[4][17] ^= 1'b1;
      if (both) wide_copy[4][18] ^= 1'b1;
      force dut.u_post.g_col[3].word_q = wide_copy;
      #0.1 release dut.u_post.g_col[3].word_q;
    end
  endtask
`else
  task automatic flip_codeword(bit both);
    $fatal(1, "memory errors need +define+LDD_BACKDOOR");
  endtask

  task automatic flip_posterior(bit narrow, bit both);
    $fatal(1, "memory errors need +define+LDD_BACKDOOR");
  endtask
`endif

  task automatic run_memory_errors();
    string names[6] = '{
        "codeword single",
        "codeword double",
        "posterior single",
        "posterior double",
        "narrow posterior single",
        "narrow posterior double"
    };
    int sec_before;
    int ded_before;
    int next = 0;
    driver.timing = "burst";
    driver.tight  = 1;
    driver.pace   = 0;
    foreach (names[i]) begin
      bit double_error = i % 2 == 1;
      LddBlock target;
      sec_before = board.sec_events;
      ded_before = board.ded_events;
      $display("[%0d] memory error case: %s", cycle, names[i]);

      if (i < 2) begin
        // Let the second block wait in its buffer while the first decodes
        target = blocks[next+1];
        if (blocks[next].iterations != 30) $fatal(1, "%s is too short", blocks[next].describe());
        driver.pending.push_back(blocks[next]);
        driver.pending.push_back(target);
        next += 2;
        while (target.last_llr_cycle == 0) @(posedge clk);
        repeat (8) @(posedge clk);
        if (board.expected.size() != 2)
          fail($sformatf("%s: the first block finished too early", names[i]));
        target.mem_error = double_error;
        flip_codeword(double_error);
      end else begin
        // Flip while the block is in its iterations
        target = blocks[next++];
        if (target.iterations != 30) $fatal(1, "%s is too short", target.describe());
        driver.pending.push_back(target);
        while (target.last_llr_cycle == 0) @(posedge clk);
        repeat (1500) @(posedge clk);
        if (board.expected.size() != 1)
          fail($sformatf("%s: the block finished too early", names[i]));
        target.mem_error = double_error;
        flip_posterior(i >= 4, double_error);
      end
      wait_idle();
      $display("[%0d] %s: %0d single and %0d double error pulses", cycle, names[i],
               board.sec_events - sec_before, board.ded_events - ded_before);

      if (double_error && board.ded_events == ded_before)
        fail($sformatf("%s: ded_detected never pulsed", names[i]));
      if (!double_error && board.sec_events == sec_before)
        fail($sformatf("%s: sec_corrected never pulsed", names[i]));
      if (!double_error && board.ded_events != ded_before)
        fail($sformatf("%s: ded_detected pulsed", names[i]));
    end
  endtask

  initial begin
    string dir;
    string scenario;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "no +vectors=DIR");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "clean";
    load(dir, blocks);
    $display("tb_mg_ldd: %0d blocks from %s, scenario %s, %0d lanes", blocks.size(), dir, scenario,
             LDD_LANES);

    board   = new();
    driver  = new(vif, board);
    monitor = new(vif, board);
    void'($value$plusargs("timing=%s", driver.timing));
    driver.early_ends = $test$plusargs("early");
    driver.strays = $test$plusargs("strays");
    monitor.ready_random = $test$plusargs("backpressure");
    monitor.sent_bits = $test$plusargs("sent_bits");

    vif.rst_n = 1'b1;
    vif.rx_phy = '0;
    vif.cfg = '0;
    vif.blk_valid = 1'b0;
    vif.blk = '0;
    vif.llr_valid = 1'b0;
    vif.llr = '0;
    vif.llr_last = 1'b0;
    vif.blk_abort = 1'b0;
    vif.dec_ready = 1'b1;
    apply_reset(5);

    case (scenario)
      "clean": run_clean();
      "throughput": run_throughput();
      "memory": run_memory_errors();
      default: begin
        foreach (blocks[i]) driver.pending.push_back(blocks[i]);
        wait_idle();
      end
    endcase

    // Compare the event counts with the blocks that came out
    if (board.ok_events != board.ok_blocks)
      fail($sformatf("blk_ok pulsed %0d times for %0d good blocks", board.ok_events, board.ok_blocks
           ));
    if (board.uncorrectable_events < board.uncorrectable_blocks
        || board.uncorrectable_events > board.uncorrectable_blocks + board.mem_error_blocks
           + board.lost_uncorrectable)
      fail($sformatf(
           "blk_uncorrectable pulsed %0d times for %0d uncorrectable blocks",
           board.uncorrectable_events,
           board.uncorrectable_blocks
           ));
    if (scenario != "memory" && board.sec_events + board.ded_events != 0)
      fail($sformatf(
           "%0d single and %0d double errors reported with none injected",
           board.sec_events,
           board.ded_events
           ));
    if (scenario != "throughput" && board.busy_events != 0)
      fail("a block was dropped for lack of a buffer");
    if (driver.pending.size() != 0) fail("blocks left unsent");

    $display(
        "tb_mg_ldd: %0d blocks out, %0d failed against the sent bits (model %0d), %0d uncorrectable, %0d with a memory error, %0d checked against the sent bits, %0d resets",
        board.outputs, board.rtl_failed, board.model_failed, board.uncorrectable_blocks,
        board.mem_error_blocks, board.sent_bits_checked, resets - 1);
    if (board.rtl_failed != board.model_failed)
      fail(
          $sformatf(
          "block error count %0d differs from the model's %0d", board.rtl_failed, board.model_failed
          ));
    if (errors > 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
