// Encoder unit testbench

`timescale 1ns / 1ps

module tb_mg_tx_enc;
  import mg_pkg::*;

  localparam int unsigned MAX_BLOCKS = 256;
  localparam int unsigned WATCHDOG_CLOCKS = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mg_mod_e modulation;
  logic blk_valid;
  logic blk_ready;
  mg_tx_beat_t blk;
  logic cw_valid;
  mg_blk_hdr_t cw_hdr;
  logic [E_W-1:0] cw_bits;
  logic cw_rd_en;
  logic [4:0] cw_rd_addr;
  logic cw_rd_valid;
  logic [WORD_W-1:0] cw_rd_data;
  logic cw_rd_ded;
  logic cw_release;
  logic sec;

  always #1 clk = !clk;

  mg_ldpc_enc dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .modulation_i (modulation),
      .blk_valid_i  (blk_valid),
      .blk_ready_o  (blk_ready),
      .blk_i        (blk),
      .cw_valid_o   (cw_valid),
      .cw_hdr_o     (cw_hdr),
      .cw_bits_o    (cw_bits),
      .cw_rd_en_i   (cw_rd_en),
      .cw_rd_addr_i (cw_rd_addr),
      .cw_rd_valid_o(cw_rd_valid),
      .cw_rd_data_o (cw_rd_data),
      .cw_rd_ded_o  (cw_rd_ded),
      .cw_release_i (cw_release),
      .sec_o        (sec)
  );

  // Vectors
  int unsigned num_blocks;
  int unsigned blk_rate[MAX_BLOCKS];
  int unsigned blk_size[MAX_BLOCKS];
  int unsigned blk_qm[MAX_BLOCKS];
  int unsigned blk_kwords[MAX_BLOCKS];
  int unsigned blk_ewords[MAX_BLOCKS];
  logic [WORD_W-1:0] blk_info[MAX_BLOCKS][16];
  logic [WORD_W-1:0] blk_coded[MAX_BLOCKS][32];

  task automatic load_vectors();
    string path;
    int fd;
    int unsigned n;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors given");
    end
    fd = $fopen({path, "/enc_blocks.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/enc_blocks.txt", path);
    end
    n = $fscanf(fd, "%d\n", num_blocks);
    for (int unsigned b = 0; b < num_blocks; b++) begin
      n = $fscanf(fd, "%d %d %d %d %d\n", blk_rate[b], blk_size[b], blk_qm[b], blk_kwords[b],
                  blk_ewords[b]);
      for (int unsigned w = 0; w < blk_kwords[b]; w++) begin
        n = $fscanf(fd, "%h\n", blk_info[b][w]);
      end
      for (int unsigned w = 0; w < blk_ewords[b]; w++) begin
        n = $fscanf(fd, "%h\n", blk_coded[b][w]);
      end
    end
    $fclose(fd);
    $display("tb_mg_tx_enc: %0d blocks loaded", num_blocks);
  endtask

  // Bookkeeping
  int unsigned errors = 0;
  int unsigned blocks_checked = 0;
  int unsigned words_checked = 0;
  int unsigned sec_seen = 0;
  int unsigned ded_seen = 0;
  int unsigned expect_queue[$];
  int unsigned cycle = 0;
  logic abort = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && sec) sec_seen++;
    if (cycle > WATCHDOG_CLOCKS) begin
      $fatal(1, "watchdog: no progress after %0d clocks", cycle);
    end
  end

  task automatic fail(string what);
    errors++;
    $error("%s", what);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Drive one block, with random gaps between beats
  task automatic send_block(int unsigned b, int unsigned gap_percent);
    for (int unsigned w = 0; w < blk_kwords[b]; w++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        @(negedge clk);
        blk_valid = 1'b0;
        blk = mg_tx_beat_t'({$urandom(), $urandom(), $urandom()});
      end
      @(negedge clk);
      blk_valid = 1'b1;
      blk.hdr.rate = mg_rate_e'(blk_rate[b]);
      blk.hdr.size = mg_blk_size_e'(blk_size[b]);
      blk.hdr.btype = mg_blk_type_e'(b % 4);
      blk.data = blk_info[b][w];
      blk.last = w == blk_kwords[b] - 1;
      do @(posedge clk); while (!blk_ready && !abort);
      if (abort) begin
        @(negedge clk);
        blk_valid = 1'b0;
        return;
      end
      if (w == 0) expect_queue.push_back(b);
    end
    @(negedge clk);
    blk_valid = 1'b0;
  endtask

  task automatic drive(int unsigned first, int unsigned count, int unsigned gap_percent);
    for (int unsigned i = 0; i < count && !abort; i++) begin
      send_block((first + i) % num_blocks, gap_percent);
    end
  endtask

  // Flip bits in the stored words of the buffer at the head
  task automatic corrupt(int unsigned addr, int unsigned bit_a, int unsigned bit_b, bit two);
    if (dut.u_buf.head_q == 1'b0) begin
      dut.u_buf.g_ram[0].u_ram.g_flops.mem_q[addr][bit_a] ^= 1'b1;
      if (two) dut.u_buf.g_ram[0].u_ram.g_flops.mem_q[addr][bit_b] ^= 1'b1;
    end else begin
      dut.u_buf.g_ram[1].u_ram.g_flops.mem_q[addr][bit_a] ^= 1'b1;
      if (two) dut.u_buf.g_ram[1].u_ram.g_flops.mem_q[addr][bit_b] ^= 1'b1;
    end
  endtask

  // Read back every finished block and compare with py3gpp
  task automatic read_block(int unsigned fault_percent);
    int unsigned b;
    int unsigned inject;
    int unsigned bad_addr;
    int unsigned sec_before;
    int unsigned ded_words;
    logic [WORD_W-1:0] word;
    logic flagged;
    while (!cw_valid && !abort) @(negedge clk);
    if (abort) return;
    if (expect_queue.size() == 0) begin
      fail("buffer valid with no block outstanding");
      return;
    end
    b = expect_queue.pop_front();
    if (cw_hdr.rate != mg_rate_e'(blk_rate[b]) || cw_hdr.size != mg_blk_size_e'(blk_size[b]) ||
        cw_hdr.btype != mg_blk_type_e'(b % 4)) begin
      fail($sformatf("block %0d: header %p", b, cw_hdr));
    end
    if (cw_bits != E_W'(64 * blk_ewords[b])) begin
      fail($sformatf("block %0d: E %0d, expected %0d", b, cw_bits, 64 * blk_ewords[b]));
    end

    // Differential modulations interleave like their coherent ones
    @(negedge clk);
    if (blk_qm[b] == 2) modulation = $urandom_range(1) ? MOD_QPSK : MOD_DQPSK;
    else modulation = $urandom_range(1) ? MOD_BPSK : MOD_DBPSK;

    // One stored word gets one or two flipped bits now and then
    inject   = ($urandom_range(99) < fault_percent) ? $urandom_range(2, 1) : 0;
    bad_addr = $urandom_range(blk_ewords[b] - 1);
    if (inject != 0) begin
      int unsigned bit_a = $urandom_range(71);
      int unsigned bit_b = (bit_a + $urandom_range(70, 1)) % 72;
      corrupt(bad_addr, bit_a, bit_b, inject == 2);
    end
    sec_before = sec_seen;
    ded_words  = 0;

    for (int unsigned w = 0; w < blk_ewords[b]; w++) begin
      repeat ($urandom_range(3)) @(negedge clk);
      @(negedge clk);
      cw_rd_en   = 1'b1;
      cw_rd_addr = 5'(w);
      @(negedge clk);
      cw_rd_en = 1'b0;
      repeat (3) @(negedge clk);
      if (abort) return;
      if (!cw_rd_valid) fail($sformatf("block %0d word %0d: no data after 4 clocks", b, w));
      word = cw_rd_data;
      flagged = cw_rd_ded;
      words_checked++;
      if (flagged) begin
        ded_words++;
        if (inject != 2) fail($sformatf("block %0d word %0d: double error flagged", b, w));
      end else if (word !== blk_coded[b][w]) begin
        fail($sformatf(
             "block %0d (rate %0d size %0d qm %0d) word %0d: %h, expected %h",
             b,
             blk_rate[b],
             blk_size[b],
             blk_qm[b],
             w,
             word,
             blk_coded[b][w]
             ));
      end
    end
    repeat ($urandom_range(40, 2)) @(negedge clk);
    if (inject == 2 && ded_words == 0) fail($sformatf("block %0d: double error missed", b));
    if (inject == 1 && sec_seen == sec_before) fail($sformatf("block %0d: single error unseen", b));
    if (inject == 0 && sec_seen != sec_before) fail($sformatf("block %0d: spurious correction", b));
    if (inject == 2) ded_seen++;

    cw_release = 1'b1;
    @(negedge clk);
    cw_release = 1'b0;
    blocks_checked++;
  endtask

  task automatic check(int unsigned count, int unsigned fault_percent);
    for (int unsigned i = 0; i < count && !abort; i++) begin
      read_block(fault_percent);
    end
  endtask

  task automatic reset_dut(int unsigned clocks);
    @(negedge clk);
    rst_n = 1'b0;
    blk_valid = 1'b0;
    cw_rd_en = 1'b0;
    cw_release = 1'b0;
    repeat (clocks) @(negedge clk);
    expect_queue.delete();
    rst_n = 1'b1;
  endtask

  // Encode latency from the last beat to a finished buffer, buffers free
  task automatic measure_latency(int unsigned b);
    int unsigned start;
    send_block(b, 0);
    start = cycle;
    while (!cw_valid) @(negedge clk);
    $display("tb_mg_tx_enc: latency rate %0d K' %0d: %0d clocks from the last beat", blk_rate[b],
             64 * blk_kwords[b], cycle - start);
    read_block(0);
  endtask

  initial begin
    int unsigned seen[4][3];
    blk_valid = 1'b0;
    blk = '0;
    cw_rd_en = 1'b0;
    cw_rd_addr = '0;
    cw_release = 1'b0;
    modulation = MOD_BPSK;
    load_vectors();

    // Valid high in the first clock after reset
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    fork
      drive(0, num_blocks, 30);
      check(num_blocks, 0);
    join
    $display("tb_mg_tx_enc: clean pass done, %0d blocks", blocks_checked);

    // Slow reader, so both buffers fill and the input stalls
    fork
      drive(0, 12, 0);
      begin
        repeat (2000) @(negedge clk);
        check(12, 0);
      end
    join
    $display("tb_mg_tx_enc: backpressure pass done");

    // Single and double errors in the buffers
    fork
      drive(0, num_blocks, 10);
      check(num_blocks, 60);
    join
    $display("tb_mg_tx_enc: fault pass done, %0d corrections, %0d blocks with double errors",
             sec_seen, ded_seen);
    if (ded_seen == 0) fail("no double error was injected");

    // Reset in the middle of a block and of an encode
    for (int unsigned trial = 0; trial < 6; trial++) begin
      fork
        drive(trial * 5, 8, 20);
        check(8, 0);
        begin
          repeat ($urandom_range(40 + 100 * trial, 5)) @(negedge clk);
          rst_n = 1'b0;
          abort = 1'b1;
        end
      join
      abort = 1'b0;
      reset_dut($urandom_range(3, 1));
      fork
        drive(trial * 7, 4, 20);
        check(4, 0);
      join
    end
    $display("tb_mg_tx_enc: reset pass done");

    // Latency of every rate and size class
    for (int unsigned i = 0; i < 4; i++) for (int unsigned j = 0; j < 3; j++) seen[i][j] = 0;
    for (int unsigned b = 0; b < num_blocks; b++) begin
      if (seen[blk_rate[b]][blk_size[b]] == 0) begin
        seen[blk_rate[b]][blk_size[b]] = 1;
        measure_latency(b);
      end
    end

    $display("tb_mg_tx_enc: %0d blocks, %0d words checked, %0d errors", blocks_checked,
             words_checked, errors);
    if (errors == 0 && blocks_checked > num_blocks) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
