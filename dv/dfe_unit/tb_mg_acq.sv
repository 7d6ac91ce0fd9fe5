// Acquisition testbench, with the receive front end in the loop

`timescale 1ns / 1ps

module tb_mg_acq;
  import mg_pkg::*;

  localparam int unsigned MAX_INPUTS = 1 << 22;
  localparam int unsigned MAX_CASES = 8;
  localparam longint WATCHDOG = 64'd80_000_000;

  logic                     clk;
  logic                     rst_n;
  logic                     adc_valid;
  mg_conv_t                 adc;
  mg_phy_cfg_t              rx_phy;
  mg_dfe_cfg_t              dfe_cfg;
  mg_acq_cfg_t              acq_cfg;
  logic                     restart;
  logic signed  [NCO_W-1:0] freq_offset;
  logic                     cic_valid;
  mg_cplx_t                 cic_sample;
  logic                     mf_valid;
  mg_cplx_t                 mf_sample;
  mg_dfe_snap_t             snap;
  logic                     trk_lock;
  logic                     trk_loss;
  logic                     trk_freq_valid;
  logic signed  [NCO_W-1:0] trk_freq_adj;
  logic                     trk_start;
  logic                     dmp_found;
  logic                     detect;
  logic         [      2:0] state;

  logic         [     23:0] inputs         [MAX_INPUTS];
  int                       case_rate      [ MAX_CASES];
  int                       case_roll      [ MAX_CASES];
  int                       case_word      [ MAX_CASES];
  int                       case_pre       [ MAX_CASES];
  int                       case_samples   [ MAX_CASES];
  int                       case_tolerance [ MAX_CASES];
  int                       case_limit     [ MAX_CASES];
  int                       cases;
  int                       early;
  int                       carry;
  logic signed  [NCO_W-1:0] carried;
  int                       errors;
  longint                   cycles;

  logic agc_settled;
  logic adc_blank;

  mg_dfe u_dfe (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_valid_i  (adc_valid),
      .adc_i        (adc),
      .rx_phy_i     (rx_phy),
      .cfg_i        (dfe_cfg),
      .restart_i    (restart),
      .freq_offset_i(freq_offset),
      .cic_valid_o  (cic_valid),
      .cic_sample_o (cic_sample),
      .mf_valid_o   (mf_valid),
      .mf_sample_o  (mf_sample),
      .snap_o       (snap),
      .agc_settled_o(agc_settled),
      .blank_o      (adc_blank)
  );

  mg_acq u_acq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rx_phy_i        (rx_phy),
      .cfg_i           (acq_cfg),
      .restart_i       (restart),
      .cic_valid_i     (cic_valid),
      .cic_sample_i    (cic_sample),
      .agc_settled_i   (agc_settled),
      .blank_i         (adc_blank),
      .trk_lock_i      (trk_lock),
      .trk_loss_i      (trk_loss),
      .marker_lock_i   (1'b0),
      .dmp_found_i     (dmp_found),
      .trk_freq_valid_i(trk_freq_valid),
      .trk_freq_adj_i  (trk_freq_adj),
      .freq_offset_o   (freq_offset),
      .trk_start_o     (trk_start),
      .detect_o        (detect),
      .state_o         (state)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG);
  end

  task automatic read_cases(input string dir);
    int fd;
    int code;
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cases.txt", dir);
    code = $fscanf(fd, "%d\n", cases);
    for (int c = 0; c < cases; c++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d\n",
          case_rate[c],
          case_roll[c],
          case_word[c],
          case_pre[c],
          case_samples[c],
          case_tolerance[c],
          case_limit[c]
      );
      if (code != 7) $fatal(1, "bad line %0d in cases.txt", c);
    end
    $fclose(fd);
    $readmemh({dir, "/inputs.hex"}, inputs);
  endtask

  // Play the role of the tracking unit and the framer after the first hand-off of case 0
  task automatic check_tracking(int rate);
    bit rejoin;
    logic signed [NCO_W-1:0] start_freq;
    logic signed [NCO_W-1:0] good;
    bit restarted;

    // The FLL runs on after the start until the framer finds a marker, except
    // where tracking starts without it
    if (early != 0 && state !== 3'd3) begin
      $error("after the start: state %0d, expected 3 without the FLL", state);
      errors++;
    end
    if (early == 0 && state !== 3'd1 && state !== 3'd2) begin
      $error("after the start: state %0d, expected the pull to go on", state);
      errors++;
    end
    dmp_found <= 1'b1;
    @(posedge clk);
    dmp_found <= 1'b0;
    @(posedge clk);
    if (state !== 3'd3) begin
      $error("after a marker was found: state %0d, expected 3", state);
      errors++;
    end
    start_freq = freq_offset;
    for (int i = 0; i < 3; i++) begin
      trk_freq_valid <= 1'b1;
      trk_freq_adj   <= NCO_W'(1000 * (i + 1));
      @(posedge clk);
      trk_freq_valid <= 1'b0;
      @(posedge clk);
    end
    @(posedge clk);
    if (freq_offset !== start_freq + NCO_W'(6000)) begin
      $error("tracking corrections: frequency %0d, expected %0d", freq_offset, start_freq + 6000);
      errors++;
    end
    trk_lock <= 1'b1;
    repeat (3) @(posedge clk);
    good = freq_offset;
    carried = good;
    trk_lock       <= 1'b0;
    trk_freq_valid <= 1'b1;
    trk_freq_adj   <= NCO_W'(-50000);
    @(posedge clk);
    trk_freq_valid <= 1'b0;
    if (detect !== 1'b1) begin
      $error("testbench: the burst is not detected at the loss of lock");
      errors++;
    end

    // With the burst still detected at a divisor up to the hailing one, start
    // again at once, else search from the last good frequency
    rejoin = rate <= HAIL_RATE_DIV;
    trk_loss <= 1'b1;
    @(posedge clk);
    trk_loss  <= 1'b0;
    restarted = 1'b0;
    repeat (2) begin
      @(posedge clk);
      restarted |= trk_start;
    end
    if (state !== (rejoin ? 3'd3 : 3'd0) || freq_offset !== good || restarted !== rejoin) begin
      $error("after loss of lock: state %0d frequency %0d start %0b, expected %0d, %0d and start %0b",
             state, freq_offset, restarted, rejoin ? 3 : 0, good, rejoin);
      errors++;
    end
    $display("tracking corrections and loss of lock checked");
  endtask

  initial begin
    string dir;
    int base;
    cycles = 0;
    errors = 0;
    rst_n = 1'b1;
    adc_valid = 1'b0;
    adc = '0;
    restart = 1'b0;
    rx_phy = '0;
    trk_lock = 1'b0;
    trk_loss = 1'b0;
    trk_freq_valid = 1'b0;
    trk_freq_adj = '0;
    dmp_found = 1'b0;
    dfe_cfg = '{agc_target: 16'd4096, agc_step: 4'd2, dc_shift: 4'd12};
    acq_cfg = '{
        detect_ratio: 16'd5120,
        fll_gain: 16'd9830,
        settle_symbols: 16'd150,
        leadin_symbols: 16'd1500
    };
    #0.2 rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "no +vectors=DIR");
    if (!$value$plusargs("early=%d", early)) early = 0;
    if (!$value$plusargs("carry=%d", carry)) carry = 0;
    read_cases(dir);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_mg_acq: %0d cases", cases);

    base = 0;
    for (int c = 0; c < cases; c++) begin
      int detect_at;
      int start_at;
      longint error_word;
      logic signed [NCO_W-1:0] detect_freq;
      detect_at = -1;
      start_at  = -1;
      rx_phy.rate_div   <= RATE_DIV_W'(case_rate[c]);
      rx_phy.rolloff    <= mg_rolloff_e'(case_roll[c]);
      rx_phy.chan_freq  <= '0;
      rx_phy.modulation <= MOD_BPSK;
      @(posedge clk);
      if (c == 1 && carry == 0) begin
        // Reset, since case 0 left a last good frequency behind
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end else begin
        restart <= 1'b1;
        @(posedge clk);
        restart <= 1'b0;
        repeat (3) @(posedge clk);
      end

      // Write adc_valid once per clock. The coverage simulator commits two
      // nonblocking writes of one time step in source order, not in the order
      // they ran, so the low of the last clock would win over the next high.
      for (int i = 0; i < case_samples[c]; i++) begin
        adc.re <= inputs[base+i][23:12];
        adc.im <= inputs[base+i][11:0];
        for (int k = 0; k < CLKS_PER_SAMPLE; k++) begin
          adc_valid <= k == 0;
          @(posedge clk);
          if (detect && detect_at < 0) begin
            detect_at = i;
            detect_freq = freq_offset;
            if (i < case_pre[c]) begin
              $error("case %0d: detection at sample %0d, before the burst at %0d", c, i,
                     case_pre[c]);
              errors++;
            end
          end
          if (trk_start && start_at < 0) begin
            start_at   = i;
            error_word = longint'(freq_offset) - longint'(case_word[c]);
            $display(
                "case %0d: hand-off %0d samples after the burst start, frequency error %0d (limit %0d)",
                c, i - case_pre[c], error_word, case_tolerance[c]);
            if (carry != 0 && c > 0) begin
              // Carried hand-off from the last good frequency of case 0
              $display("case %0d: carried hand-off at frequency %0d", c, freq_offset);
              if (freq_offset !== carried) begin
                $error("case %0d: frequency %0d at the carried hand-off, expected %0d", c,
                       freq_offset, carried);
                errors++;
              end
            end else if (error_word > case_tolerance[c] || error_word < -case_tolerance[c]) begin
              $error("case %0d: frequency error %0d beyond %0d", c, error_word, case_tolerance[c]);
              errors++;
            end
            if (i - case_pre[c] > case_limit[c]) begin
              $error("case %0d: hand-off after %0d samples, limit %0d", c, i - case_pre[c],
                     case_limit[c]);
              errors++;
            end
            // Without the FLL, the start comes 16 power blocks after the detection
            // at the frequency of the detection
            if (early != 0) begin
              $display("case %0d: start %0d samples after the detection, frequency %0d at both",
                       c, i - detect_at, freq_offset);
              if (freq_offset !== detect_freq) begin
                $error("case %0d: frequency %0d at the start, %0d at the detection", c,
                       freq_offset, detect_freq);
                errors++;
              end
              if (i - detect_at < 16 * 32 * case_rate[c] - 2 || i - detect_at > 16 * 32 * case_rate[c] + 2)
              begin
                $error("case %0d: start %0d samples after the detection, expected %0d", c,
                       i - detect_at, 16 * 32 * case_rate[c]);
                errors++;
              end
            end
            if (c == 0) begin
              adc_valid <= 1'b0;
              check_tracking(case_rate[c]);
            end
          end
        end
      end
      if (start_at < 0) begin
        $error("case %0d: no hand-off, state %0d, detect %0b, frequency %0d", c, state, detect,
               freq_offset);
        errors++;
      end
      $display("case %0d: detection %0d samples after the burst start", c, detect_at - case_pre[c]);
      base += case_samples[c];
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Cover points, on the state codes of the acquisition unit (search 0, track 3)
  int unsigned handed_count = 0;
  int unsigned search_again_count = 0;

  handed_to_tracking :
  cover property (@(posedge clk) disable iff (!rst_n) state != 3'd3 ##1 state == 3'd3) handed_count++;
  search_again_after_tracking :
  cover property (@(posedge clk) disable iff (!rst_n) state == 3'd3 ##1 state == 3'd0)
    search_again_count++;

  // Print the cover points for the coverage report
  final begin
    $display("cover point tb_mg_acq.handed_to_tracking %0.1f", handed_count > 0 ? 100.0 : 0.0);
    $display("cover point tb_mg_acq.search_again_after_tracking %0.1f",
             search_again_count > 0 ? 100.0 : 0.0);
  end

endmodule
