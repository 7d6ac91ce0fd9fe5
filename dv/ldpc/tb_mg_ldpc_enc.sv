// LDPC encoder testbench

interface tb_ldpc_enc_if (
    input logic clk
);
  import mg_pkg::*;

  logic                     rst_n;
  mg_mod_e                  modulation;
  logic                     blk_valid;
  logic                     blk_ready;
  mg_tx_beat_t              blk;
  logic                     cw_valid;
  mg_blk_hdr_t              cw_hdr;
  logic        [   E_W-1:0] cw_bits;
  logic                     cw_rd_en;
  logic        [       4:0] cw_rd_addr;
  logic                     cw_rd_valid;
  logic        [WORD_W-1:0] cw_rd_data;
  logic                     cw_rd_ded;
  logic                     cw_release;
  logic                     sec;
endinterface

package tb_ldpc_enc_pkg;
  import mg_pkg::*;

  localparam int ReadLatency = 4;
  localparam int ClearClocks = 32;
  localparam int MaxErrors = 10;

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= MaxErrors) $fatal(1, "too many mismatches");
  endfunction

  class EncBlock;
    int id;
    int rate;
    int size;
    int qm;
    int e;
    int circulants;
    mg_blk_hdr_t hdr;
    logic [WORD_W-1:0] info[$];
    logic [WORD_W-1:0] coded[$];

    function string describe();
      return $sformatf("block %0d (rate %0d, size %0d, Qm %0d, E %0d)", id, rate, size, qm, e);
    endfunction

    // Spec encode time from the last beat to cw_valid_o
    function int encode_clocks();
      return rate == 0 ? e / 64 + 3 : circulants + e / 64 + 8;
    endfunction
  endclass

  // Read blocks.txt, info.hex and coded.hex written by gen_vectors.py
  function automatic void load(string dir, ref EncBlock blocks[$]);
    int list, info, coded, iterations, uncorrectable, max_iter, fields;
    list  = $fopen({dir, "/blocks.txt"}, "r");
    info  = $fopen({dir, "/info.hex"}, "r");
    coded = $fopen({dir, "/coded.hex"}, "r");
    if (list == 0 || info == 0 || coded == 0) $fatal(1, "cannot open the vectors in %s", dir);
    forever begin
      EncBlock block = new();
      logic [WORD_W-1:0] word;
      fields = $fscanf(
          list,
          "%d %d %d %d %d %d %d %d\n",
          block.rate,
          block.size,
          block.qm,
          block.e,
          iterations,
          uncorrectable,
          block.circulants,
          max_iter
      );
      if (fields != 8) break;
      block.id = blocks.size();
      block.hdr.rate = mg_rate_e'(block.rate);
      block.hdr.size = mg_blk_size_e'(block.size);
      block.hdr.btype = mg_blk_type_e'($urandom_range(2, 0));
      repeat ((block.size + 2) * 4) begin
        if ($fscanf(info, "%h\n", word) != 1) $fatal(1, "info.hex ends early");
        block.info.push_back(word);
      end
      repeat (block.e / 64) begin
        if ($fscanf(coded, "%h\n", word) != 1) $fatal(1, "coded.hex ends early");
        block.coded.push_back(word);
      end
      blocks.push_back(block);
    end
    $fclose(list);
    $fclose(info);
    $fclose(coded);
  endfunction

  class Scoreboard;
    EncBlock taken[$];
    EncBlock lost[$];
    int checked[4][3][2];
    int timed_blocks[4][3];
    int done = 0;
    int outstanding = 0;
    int most_outstanding = 0;
    longint idle_since = 0;
    longint taken_cycle[$];
    bit timed[$];

    function void take(EncBlock block, longint cycle);
      taken.push_back(block);
      taken_cycle.push_back(cycle);
      timed.push_back(outstanding == 0 && cycle > idle_since + 2);
      outstanding++;
      if (outstanding > most_outstanding) most_outstanding = outstanding;

      // Allow two full buffers and one block held at the input
      if (outstanding > 3)
        fail($sformatf(
             "%s taken at cycle %0d with %0d blocks unreleased",
             block.describe(),
             cycle,
             outstanding - 1
             ));
    endfunction
  endclass

  class EncDriver;
    virtual tb_ldpc_enc_if vif;
    Scoreboard board;
    EncBlock pending[$];
    EncBlock current;
    int beat;
    int gap;
    bit drain;

    function new(virtual tb_ldpc_enc_if vif, Scoreboard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    function void step(longint cycle);
      // Count the beat taken at this edge
      if (vif.blk_valid && vif.blk_ready) begin
        beat++;
        if (beat == current.info.size()) begin
          board.take(current, cycle);
          current = null;
          gap = $urandom_range(9, 0) < 7 ? 0 : $urandom_range(40, 1);
        end else begin
          gap = $urandom_range(9, 0) < 8 ? 0 : $urandom_range(3, 1);
        end
      end

      // Hold a beat that was not taken
      if (vif.blk_valid && !vif.blk_ready) return;

      if (current == null && pending.size() > 0) begin
        current = pending.pop_front();
        beat = 0;
        drain = board.timed_blocks[current.rate][current.size] == 0 || $urandom_range(4, 0) < 2;
      end

      // Let the encoder drain first where the encode time is to be measured
      if (current != null && beat == 0 && drain && (board.outstanding > 0 || cycle <= board.idle_since + 2)) begin
        vif.blk_valid <= 1'b0;
        return;
      end
      if (current == null || gap > 0) begin
        if (gap > 0) gap--;
        vif.blk_valid <= 1'b0;
        vif.blk <= mg_tx_beat_t'($bits(mg_tx_beat_t)'({$urandom(), $urandom(), $urandom()}));
        return;
      end
      vif.blk_valid <= 1'b1;
      vif.blk.hdr   <= current.hdr;
      vif.blk.data  <= current.info[beat];
      vif.blk.last  <= beat == current.info.size() - 1;
    endfunction

    // Drop the block in flight and present the next one at once
    function void flush();
      if (current != null) board.lost.push_back(current);
      current = null;
      gap = 0;
      vif.blk_valid <= 1'b0;
    endfunction

    function bit mid_block();
      return current != null && beat > 0 && beat < current.info.size() - 1;
    endfunction
  endclass

  typedef enum int {
    ReadIdle,
    ReadWords,
    ReadHold,
    ReadGap
  } read_state_e;

  class EncReader;
    virtual tb_ldpc_enc_if vif;
    Scoreboard board;
    read_state_e state = ReadIdle;
    EncBlock block;
    int order[$];
    int wait_clocks;
    longint due_cycle[$];
    int due_word[$];
    int latency_seen[4][3];

    function new(virtual tb_ldpc_enc_if vif, Scoreboard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    function void step(longint cycle);
      vif.cw_rd_en   <= 1'b0;
      vif.cw_release <= 1'b0;
      check_read_data(cycle);
      if (vif.sec) fail($sformatf("sec_o pulsed at cycle %0d with no error injected", cycle));
      if (wait_clocks > 0) begin
        wait_clocks--;
        return;
      end

      case (state)
        ReadIdle: begin
          if (!vif.cw_valid) begin
            if ($urandom_range(15, 0) == 0) vif.modulation <= mg_mod_e'($urandom_range(3, 0));
            return;
          end
          start_block(cycle);
        end
        ReadWords: begin
          if (order.size() > 0) begin
            vif.cw_rd_en   <= 1'b1;
            vif.cw_rd_addr <= 5'(order[0]);
            due_cycle.push_back(cycle + 1 + ReadLatency);
            due_word.push_back(order.pop_front());
            wait_clocks = $urandom_range(9, 0) < 6 ? 1 : $urandom_range(4, 2);
          end else if (due_cycle.size() == 0) begin
            state = ReadHold;
            wait_clocks = $urandom_range(9, 0) < 7 ? $urandom_range(20, 0) :
                $urandom_range(3000, 200);
          end
        end
        ReadHold: begin
          vif.cw_release <= 1'b1;
          board.done++;
          board.outstanding--;
          board.idle_since = cycle;
          board.checked[block.rate][block.size][block.qm-1]++;
          if (board.done % 16 == 0) $display("[%0d] %0d blocks checked", cycle, board.done);
          block = null;
          state = ReadGap;
          wait_clocks = $urandom_range(3, 0) == 0 ? $urandom_range(5, 2) : 1;
        end
        ReadGap: state = ReadIdle;
        default: state = ReadIdle;
      endcase
    endfunction

    function void start_block(longint cycle);
      longint taken_at;
      bit timed;
      int latency;
      if (board.taken.size() == 0) begin
        fail($sformatf("cw_valid_o high at cycle %0d with no block taken", cycle));
        return;
      end
      block = board.taken.pop_front();
      taken_at = board.taken_cycle.pop_front();
      timed = board.timed.pop_front();
      if (vif.cw_hdr !== block.hdr || vif.cw_bits !== E_W'(block.e))
        fail($sformatf(
             "%s: cw_hdr_o %h cw_bits_o %0d, expected %h and %0d",
             block.describe(),
             vif.cw_hdr,
             vif.cw_bits,
             block.hdr,
             block.e
             ));

      // Check the encode time when both buffers were free
      if (timed) begin
        latency = int'(cycle - taken_at);
        latency_seen[block.rate][block.size] = latency;
        board.timed_blocks[block.rate][block.size]++;
        if (latency != block.encode_clocks())
          fail($sformatf(
               "%s: cw_valid_o %0d clocks after the last beat, expected %0d",
               block.describe(),
               latency,
               block.encode_clocks()
               ));
      end

      // Read every word in random order, one twice, under the block's modulation
      for (int w = 0; w < block.e / 64; w++) order.push_back(w);
      order.shuffle();
      order.push_back($urandom_range(block.e / 64 - 1, 0));
      if (block.qm == 1) vif.modulation <= $urandom_range(1, 0) ? MOD_BPSK : MOD_DBPSK;
      else vif.modulation <= $urandom_range(1, 0) ? MOD_QPSK : MOD_DQPSK;
      state = ReadWords;
      wait_clocks = $urandom_range(3, 1);
    endfunction

    function void check_read_data(longint cycle);
      bit due = due_cycle.size() > 0 && due_cycle[0] == cycle;
      int word;
      if (vif.cw_rd_valid !== due) begin
        fail($sformatf("cw_rd_valid_o is %b at cycle %0d, expected %b", vif.cw_rd_valid, cycle, due
             ));
      end
      if (!due) return;
      void'(due_cycle.pop_front());
      word = due_word.pop_front();
      if (vif.cw_rd_ded !== 1'b0)
        fail($sformatf("%s word %0d: cw_rd_ded_o set", block.describe(), word));
      if (vif.cw_rd_data !== block.coded[word])
        fail($sformatf(
             "%s word %0d: read %h, expected %h (py3gpp)",
             block.describe(),
             word,
             vif.cw_rd_data,
             block.coded[word]
             ));
    endfunction

    // Forget the block being read, which reset has cleared
    function void flush();
      if (block != null) board.lost.push_back(block);
      block = null;
      order.delete();
      due_cycle.delete();
      due_word.delete();
      state = ReadIdle;
      wait_clocks = 0;
      vif.cw_rd_en   <= 1'b0;
      vif.cw_release <= 1'b0;
    endfunction
  endclass
endpackage

module tb_mg_ldpc_enc;
  import mg_pkg::*;
  import tb_ldpc_enc_pkg::*;

  localparam longint WatchdogClocks = 3_000_000;
  localparam int StallClocks = 40_000;

  logic clk = 1'b0;
  always #1.0415 clk = ~clk;

  tb_ldpc_enc_if vif (.clk(clk));

  mg_ldpc_enc dut (
      .clk_i        (clk),
      .rst_ni       (vif.rst_n),
      .modulation_i (vif.modulation),
      .blk_valid_i  (vif.blk_valid),
      .blk_ready_o  (vif.blk_ready),
      .blk_i        (vif.blk),
      .cw_valid_o   (vif.cw_valid),
      .cw_hdr_o     (vif.cw_hdr),
      .cw_bits_o    (vif.cw_bits),
      .cw_rd_en_i   (vif.cw_rd_en),
      .cw_rd_addr_i (vif.cw_rd_addr),
      .cw_rd_valid_o(vif.cw_rd_valid),
      .cw_rd_data_o (vif.cw_rd_data),
      .cw_rd_ded_o  (vif.cw_rd_ded),
      .cw_release_i (vif.cw_release),
      .sec_o        (vif.sec)
  );

  Scoreboard board;
  EncDriver driver;
  EncReader reader;
  EncBlock blocks[$];
  longint cycle = 0;
  longint since_reset = 0;
  longint last_progress = 0;
  int resets = 0;

  // Reset asynchronously between edges and release after an edge
  task automatic apply_reset(int clocks);
    #0.3 vif.rst_n = 1'b0;

    // Wait once more between edges, so that Verilator applies the asynchronous reset before the next edge
    #0.1;
    driver.flush();
    reader.flush();
    board.outstanding = 0;
    while (board.taken.size() > 0) begin
      board.lost.push_back(board.taken.pop_front());
      void'(board.taken_cycle.pop_front());
      void'(board.timed.pop_front());
    end
    repeat (clocks) begin
      @(posedge clk);
      cycle++;
      if (vif.blk_ready !== 1'b0 || vif.cw_valid !== 1'b0)
        fail($sformatf("blk_ready_o %b cw_valid_o %b during reset", vif.blk_ready, vif.cw_valid));
    end
    vif.rst_n <= 1'b1;
    since_reset = 0;
    resets++;

    // Send the lost blocks again first
    while (board.lost.size() > 0) driver.pending.push_front(board.lost.pop_back());
    $display("[%0d] reset %0d released, %0d blocks to send", cycle, resets, driver.pending.size());
  endtask

  initial begin
    string dir;
    int total;
    bit mid_block_reset;
    bit mid_read_reset;

    mid_block_reset = 0;
    mid_read_reset  = 0;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "no +vectors=DIR");
    load(dir, blocks);
    total = blocks.size();
    $display("tb_mg_ldpc_enc: %0d blocks from %s", total, dir);

    board  = new();
    driver = new(vif, board);
    reader = new(vif, board);
    foreach (blocks[i]) driver.pending.push_back(blocks[i]);

    vif.rst_n = 1'b1;
    vif.modulation = MOD_QPSK;
    vif.blk_valid = 1'b0;
    vif.blk = '0;
    vif.cw_rd_en = 1'b0;
    vif.cw_rd_addr = '0;
    vif.cw_release = 1'b0;
    apply_reset(4);

    forever begin
      @(posedge clk);
      cycle++;
      since_reset++;

      // Keep the input closed while the buffers are cleared
      if (since_reset <= ClearClocks && vif.blk_ready !== 1'b0)
        fail($sformatf("blk_ready_o high %0d clocks after reset", since_reset));

      driver.step(cycle);
      reader.step(cycle);
      if (reader.state == ReadGap) last_progress = cycle;

      // Reset once in the middle of a block's beats and once in the middle of a read
      if (!mid_block_reset && board.done >= total / 4 && driver.mid_block()) begin
        mid_block_reset = 1;
        $display("[%0d] reset in mid-block: %s beat %0d", cycle, driver.current.describe(),
                 driver.beat);
        apply_reset($urandom_range(6, 1));
      end else if (!mid_read_reset && board.done >= total / 2 && reader.state == ReadWords
                   && reader.due_cycle.size() > 0) begin
        mid_read_reset = 1;
        $display("[%0d] reset in mid-read: %s", cycle, reader.block.describe());
        apply_reset($urandom_range(6, 1));
      end

      if (cycle > WatchdogClocks || cycle - last_progress > StallClocks)
        $fatal(
            1,
            "watchdog: cycle %0d, %0d of %0d blocks checked, last progress at %0d",
            cycle,
            board.done,
            total,
            last_progress
        );
      if (board.done >= total && driver.pending.size() == 0 && driver.current == null
          && board.taken.size() == 0 && reader.state == ReadIdle)
        break;
    end

    $display("tb_mg_ldpc_enc: %0d blocks checked, %0d resets, up to %0d blocks inside", board.done,
             resets, board.most_outstanding);
    for (int rate = 0; rate < 4; rate++)
    for (int size = 0; size < 3; size++)
    $display(
        "  rate %0d size %0d: checked BPSK %0d QPSK %0d, encode time %0d clocks in %0d blocks",
        rate,
        size,
        board.checked[rate][size][0],
        board.checked[rate][size][1],
        reader.latency_seen[rate][size],
        board.timed_blocks[rate][size]
    );
    for (int rate = 0; rate < 4; rate++)
    for (int size = 0; size < 3; size++)
    for (int qm = 0; qm < 2; qm++)
    if (board.checked[rate][size][qm] == 0)
      fail($sformatf("rate %0d size %0d Qm %0d never checked", rate, size, qm + 1));
    for (int rate = 0; rate < 4; rate++)
    for (int size = 0; size < 3; size++)
    if (board.timed_blocks[rate][size] == 0)
      fail($sformatf("rate %0d size %0d: encode time never measured", rate, size));
    if (!mid_block_reset || !mid_read_reset) fail("a planned reset did not happen");
    if (board.most_outstanding != 3)
      fail($sformatf(
           "at most %0d blocks were inside the encoder, never three", board.most_outstanding));
    if (errors > 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
