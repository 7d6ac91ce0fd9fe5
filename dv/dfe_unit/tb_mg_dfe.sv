// Receive front-end testbench

`timescale 1ns / 1ps

module tb_mg_dfe;
  import mg_pkg::*;

  localparam int unsigned MAX_INPUTS = 1 << 17;
  localparam int unsigned MAX_OUTPUTS = 1 << 14;
  localparam int unsigned MAX_CASES = 16;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int AGC_BLOCK = 32;
  // The settled flag of block b is compared at the matched-filter outputs of
  // block b + 1, except the first and last SETTLED_MARGIN of them. Its change
  // may therefore fall up to SETTLED_MARGIN outputs either side of the block
  // boundary, at least 16 clocks in the large build and 60 in the small one.
  localparam int SETTLED_MARGIN = 2;

  localparam int START_RESET = 0;
  localparam int START_RESTART = 1;
  localparam int END_DRAIN = 0;
  localparam int END_KILL = 1;
  localparam int END_CUT = 2;
  localparam int END_RESET = 3;

  logic                     clk;
  logic                     rst_n;
  logic                     adc_valid;
  mg_conv_t                 adc;
  mg_phy_cfg_t              rx_phy;
  mg_dfe_cfg_t              cfg;
  logic                     restart;
  logic signed  [NCO_W-1:0] freq_offset;
  logic                     cic_valid;
  mg_cplx_t                 cic_sample;
  logic                     mf_valid;
  mg_cplx_t                 mf_sample;
  mg_dfe_snap_t             snap;

  logic         [     23:0] inputs          [ MAX_INPUTS];
  logic         [     31:0] cic_expect      [MAX_OUTPUTS];
  logic         [     31:0] mf_expect       [MAX_OUTPUTS];
  logic                     settled_expect  [MAX_OUTPUTS];

  int                       case_start      [  MAX_CASES];
  int                       case_end        [  MAX_CASES];
  int                       case_rate       [  MAX_CASES];
  int                       case_roll       [  MAX_CASES];
  longint                   case_chan       [  MAX_CASES];
  longint                   case_offset     [  MAX_CASES];
  int                       case_dc         [  MAX_CASES];
  int                       case_target     [  MAX_CASES];
  int                       case_step       [  MAX_CASES];
  int                       case_inputs     [  MAX_CASES];
  int                       case_cic        [  MAX_CASES];
  int                       case_mf         [  MAX_CASES];
  int                       case_gain       [  MAX_CASES];
  int                       case_blocks     [  MAX_CASES];
  int                       cases;

  // monitor state, owned by the driver between cases
  int                       current;
  int                       cic_base;
  int                       mf_base;
  int                       settled_base;
  int                       cic_seen;
  int                       mf_seen;
  bit                       monitor_on;
  int                       errors;
  longint                   cycles;

  logic                     agc_settled;
  logic                     blank;
  logic                     settled_last;
  bit                       flushed;
  int                       settled_checked;
  int                       settled_changes;
  int                       change_first;
  int                       change_last;

  mg_dfe dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_valid_i  (adc_valid),
      .adc_i        (adc),
      .rx_phy_i     (rx_phy),
      .cfg_i        (cfg),
      .restart_i    (restart),
      .freq_offset_i(freq_offset),
      .cic_valid_o  (cic_valid),
      .cic_sample_o (cic_sample),
      .mf_valid_o   (mf_valid),
      .mf_sample_o  (mf_sample),
      .snap_o       (snap),
      .agc_settled_o(agc_settled),
      .blank_o      (blank)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG);
    end
  end

  // Blank flag two clocks after each converter sample, from the zeros in a row
  localparam int BLANK_SAMPLES = 32;

  int blank_run = 0;
  int blank_due = 0;
  bit blank_expect = 1'b0;
  int blank_checked = 0;
  int blank_rises = 0;
  int blank_falls = 0;
  bit blank_last = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      blank_run = 0;
      blank_due = 0;
      blank_expect = 1'b0;
      blank_last = 1'b0;
    end else begin
      if (blank_due == 1) begin
        if (blank !== blank_expect) begin
          $error("blank flag %b after %0d zero samples in a row, expected %b", blank, blank_run,
                 blank_expect);
          errors++;
        end
        if (blank_expect && !blank_last) blank_rises++;
        if (!blank_expect && blank_last) blank_falls++;
        blank_last = blank_expect;
        blank_checked++;
      end
      if (blank_due > 0) blank_due--;
      if (adc_valid) begin
        blank_run = (adc == '0) ? ((blank_run < BLANK_SAMPLES) ? blank_run + 1 : blank_run) : 0;
        blank_expect = blank_run >= BLANK_SAMPLES;
        blank_due = 2;
      end
    end
  end

  // Expected settled flag at a matched-filter output, or -1 near a block boundary
  function automatic int settled_at(input int index);
    int block = index / AGC_BLOCK;
    int offset = index % AGC_BLOCK;
    if (offset < SETTLED_MARGIN || offset >= AGC_BLOCK - SETTLED_MARGIN) return -1;
    if (block == 0) return 0;
    return int'(settled_expect[settled_base+block-1]);
  endfunction

  // Compare every output with the model, in order
  always @(posedge clk) begin
    // Note where the settled flag changes, in outputs from the block boundary
    if (rst_n && monitor_on && restart) flushed = 1'b1;
    if (rst_n && monitor_on && !flushed && agc_settled !== settled_last) begin
      int offset = (mf_seen + AGC_BLOCK / 2) % AGC_BLOCK - AGC_BLOCK / 2;
      if (settled_changes == 0 || offset < change_first) change_first = offset;
      if (settled_changes == 0 || offset > change_last) change_last = offset;
      settled_changes++;
    end
    settled_last = agc_settled;

    if (!rst_n) begin
      if (cic_valid || mf_valid) begin
        $error("output valid during reset");
        errors++;
      end
      if (agc_settled !== 1'b0) begin
        $error("AGC settled during reset");
        errors++;
      end
    end else if (monitor_on) begin
      if (cic_valid) begin
        if (cic_seen >= case_cic[current]) begin
          $error("case %0d: extra CIC output", current);
          errors++;
        end else if ({cic_sample.re, cic_sample.im} !== cic_expect[cic_base+cic_seen]) begin
          $error("case %0d: CIC output %0d is %h, expected %h", current, cic_seen, {
                 cic_sample.re, cic_sample.im}, cic_expect[cic_base+cic_seen]);
          errors++;
        end
        cic_seen++;
      end
      if (mf_valid) begin
        if (mf_seen >= case_mf[current]) begin
          $error("case %0d: extra matched-filter output", current);
          errors++;
        end else begin
          if ({mf_sample.re, mf_sample.im} !== mf_expect[mf_base+mf_seen]) begin
            $error("case %0d: matched-filter output %0d is %h, expected %h", current, mf_seen, {
                   mf_sample.re, mf_sample.im}, mf_expect[mf_base+mf_seen]);
            errors++;
          end
          if (settled_at(mf_seen) >= 0) begin
            if (agc_settled !== 1'(settled_at(mf_seen))) begin
              $error("case %0d: AGC settled %b at matched-filter output %0d, expected %0d",
                     current, agc_settled, mf_seen, settled_at(mf_seen));
              errors++;
            end
            settled_checked++;
          end
        end
        mf_seen++;
      end
    end else if (cic_valid || mf_valid) begin
      $error("output while no case is active");
      errors++;
    end
    if (errors > 10) $fatal(1, "too many mismatches");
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
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          case_start[c],
          case_end[c],
          case_rate[c],
          case_roll[c],
          case_chan[c],
          case_offset[c],
          case_dc[c],
          case_target[c],
          case_step[c],
          case_inputs[c],
          case_cic[c],
          case_mf[c],
          case_gain[c],
          case_blocks[c]
      );
      if (code != 14) $fatal(1, "bad line %0d in cases.txt", c);
    end
    $fclose(fd);
    $readmemh({dir, "/inputs.hex"}, inputs);
    $readmemh({dir, "/cic.hex"}, cic_expect);
    $readmemh({dir, "/mf.hex"}, mf_expect);
    $readmemb({dir, "/settled.mem"}, settled_expect);
  endtask

  task automatic drive_sample(input logic [23:0] word);
    adc_valid <= 1'b1;
    adc.re    <= word[23:12];
    adc.im    <= word[11:0];
    @(posedge clk);
    adc_valid <= 1'b0;
    adc       <= mg_conv_t'($urandom);
  endtask

  task automatic gap(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic wait_drained(input int c);
    int idle;
    idle = 0;
    while ((cic_seen < case_cic[c] || mf_seen < case_mf[c]) && idle < 20000) begin
      @(posedge clk);
      idle++;
    end
    gap(100);
    if (cic_seen != case_cic[c] || mf_seen != case_mf[c]) begin
      $error("case %0d: %0d CIC and %0d matched-filter outputs, expected %0d and %0d", c, cic_seen,
             mf_seen, case_cic[c], case_mf[c]);
      errors++;
    end
  endtask

  initial begin
    string dir;
    int next_input;
    int spacing;
    cycles          = 0;
    errors          = 0;
    settled_checked = 0;
    settled_changes = 0;
    change_first    = 0;
    change_last     = 0;
    flushed         = 1'b0;
    monitor_on      = 1'b0;
    rst_n           = 1'b1;
    adc_valid       = 1'b0;
    adc             = '0;
    restart         = 1'b0;
    freq_offset     = '0;
    rx_phy          = '0;
    cfg             = '0;
    #0.2 rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "no +vectors=DIR");
    read_cases(dir);
    $display("tb_mg_dfe: %0d cases, %0d clocks per converter sample", cases, CLKS_PER_SAMPLE);

    next_input = 0;
    cic_base   = 0;
    mf_base    = 0;
    settled_base = 0;
    for (int c = 0; c < cases; c++) begin
      // Parameters of the case
      rx_phy.rate_div   <= RATE_DIV_W'(case_rate[c]);
      rx_phy.rolloff    <= mg_rolloff_e'(case_roll[c]);
      rx_phy.chan_freq  <= NCO_W'(case_chan[c]);
      rx_phy.modulation <= MOD_QPSK;
      freq_offset       <= NCO_W'(case_offset[c]);
      cfg.dc_shift      <= 4'(case_dc[c]);
      cfg.agc_target    <= 16'(case_target[c]);
      cfg.agc_step      <= 4'(case_step[c]);

      if (case_start[c] == START_RESET) begin
        // Reset with samples arriving, then a sample in the first clock after
        rst_n <= 1'b0;
        for (int i = 0; i < 6; i++) begin
          adc_valid <= (i % 2 == 0);
          adc       <= mg_conv_t'($urandom);
          @(posedge clk);
        end
        adc_valid <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end else if (case_start[c] == START_RESTART) begin
        @(posedge clk);
        restart <= 1'b1;
        @(posedge clk);
        restart <= 1'b0;
        gap(2);
      end else begin
        gap(3);
      end

      // Check that the flush or reset has cleared the settled flag
      if (agc_settled !== 1'b0) begin
        $error("case %0d: AGC settled at the start, expected low until the first block", c);
        errors++;
      end

      current    = c;
      cic_seen   = 0;
      mf_seen    = 0;
      flushed    = 1'b0;
      monitor_on = 1'b1;
      $display("case %0d: R=%0d roll-off code %0d, %0d inputs, start %0d, end %0d", c,
               case_rate[c], case_roll[c], case_inputs[c], case_start[c], case_end[c]);

      for (int i = 0; i < case_inputs[c]; i++) begin
        if (i == case_inputs[c] - 1 && case_end[c] == END_KILL) begin
          // Drain, then send the last sample with a restart so it is dropped
          wait_drained(c);
          restart <= 1'b1;
          drive_sample(inputs[next_input+i]);
          restart <= 1'b0;
          gap(60);
        end else if (i == case_inputs[c] - 1 && case_end[c] == END_CUT) begin
          // Restart while samples are still in flight
          restart <= 1'b1;
          drive_sample(inputs[next_input+i]);
          restart <= 1'b0;
          @(posedge clk);
        end else begin
          drive_sample(inputs[next_input+i]);
        end
        spacing = CLKS_PER_SAMPLE - 1 + (($urandom % 4 == 0) ? int'($urandom % 4) : 0);
        if (i != case_inputs[c] - 1) gap(spacing);
      end

      if (case_end[c] == END_DRAIN) begin
        wait_drained(c);
        if (snap.agc_gain !== AGC_GAIN_W'(case_gain[c])) begin
          $error("case %0d: AGC gain %0d, expected %0d", c, snap.agc_gain, case_gain[c]);
          errors++;
        end
        if (snap.nco_freq !== NCO_W'(case_chan[c] + case_offset[c])) begin
          $error("case %0d: NCO word %h, expected %h", c, snap.nco_freq,
                 NCO_W'(case_chan[c] + case_offset[c]));
          errors++;
        end
        if (case_blocks[c] > 0
            && agc_settled !== settled_expect[settled_base+case_blocks[c]-1]) begin
          $error("case %0d: AGC settled %b after the last block, expected %b", c, agc_settled,
                 settled_expect[settled_base+case_blocks[c]-1]);
          errors++;
        end
      end else if (case_end[c] == END_RESET) begin
        gap(7);
        rst_n <= 1'b0;
        @(posedge clk);
      end
      monitor_on = 1'b0;
      $display("case %0d: %0d of %0d CIC and %0d of %0d matched-filter outputs checked", c,
               cic_seen, case_cic[c], mf_seen, case_mf[c]);
      if ((case_end[c] == END_CUT || case_end[c] == END_RESET) && mf_seen == 0) begin
        $error("case %0d: no output before the cut", c);
        errors++;
      end
      next_input += case_inputs[c];
      cic_base += case_cic[c];
      mf_base += case_mf[c];
      settled_base += case_blocks[c];
    end

    $display(
        "AGC settled flag: %0d outputs compared, %0d changes, at %0d to %0d outputs from a block boundary",
        settled_checked, settled_changes, change_first, change_last);
    if (settled_checked == 0 || settled_changes == 0) begin
      $error("AGC settled flag never compared or never changed");
      errors++;
    end
    $display("blank flag: %0d samples checked, %0d rises, %0d falls", blank_checked, blank_rises,
             blank_falls);
    if (blank_rises == 0 || blank_falls == 0) begin
      $error("blank flag never rose and fell");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Cover points
  covergroup dfe_shape_cover @(posedge clk iff (rst_n && mf_valid));
    rolloff: coverpoint rx_phy.rolloff {bins factors[] = {ROLLOFF_025, ROLLOFF_035, ROLLOFF_050};}
  endgroup

  dfe_shape_cover shape_cover = new();

endmodule
