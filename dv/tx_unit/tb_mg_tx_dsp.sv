// Transmit pulse shaper and output testbench

`timescale 1ns / 1ps

module tb_mg_tx_dsp;
  import mg_pkg::*;

  localparam int unsigned SUM_W = 18;
  localparam int unsigned FRAC_W = 10;
  localparam int unsigned MAX_SYMBOLS = 1024;
  localparam int unsigned MAX_SAMPLES = 8192;
  localparam real BOUND_LSB = 3.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Case parameters
  int unsigned rate_div;
  int unsigned rolloff;
  int unsigned qpsk;
  int unsigned gain;
  longint unsigned freq;
  int unsigned ramp;
  int unsigned nsym;
  int unsigned down_at;
  longint unsigned step;
  longint unsigned delta;
  int unsigned nsamples;
  logic sym_i_neg[MAX_SYMBOLS];
  logic sym_q_neg[MAX_SYMBOLS];
  int exp_re[MAX_SAMPLES];
  int exp_im[MAX_SAMPLES];
  real ideal_re[MAX_SAMPLES];
  real ideal_im[MAX_SAMPLES];

  // Sample slots and burst control, as the transmitter drives them
  int unsigned slot_count = 0;
  logic slot;
  logic running = 1'b0;
  logic arming = 1'b0;
  logic take;
  int unsigned taken = 0;
  logic ramp_done;
  logic dac_valid;
  mg_conv_t dac;
  logic on;
  logic signed [1:0][SUM_W-1:0] y0;
  logic signed [1:0][SUM_W-1:0] diff;
  logic [FRAC_W-1:0] frac;

  assign slot = slot_count == 0;

  always @(posedge clk) begin
    slot_count <= (slot_count == CLKS_PER_SAMPLE - 1) ? 0 : slot_count + 1;
    if (take) taken <= taken + 1;
  end

  mg_tx_shaper #(
      .SUM_W (SUM_W),
      .FRAC_W(FRAC_W)
  ) u_shaper (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_i     (arming && !slot),
      .tick_i     (slot && (running || arming)),
      .step_i     (NCO_W'(step)),
      .rolloff_i  (mg_rolloff_e'(rolloff)),
      .sym_valid_i(1'b1),
      .sym_i_neg_i(sym_i_neg[taken]),
      .sym_q_neg_i(qpsk ? sym_q_neg[taken] : 1'b0),
      .sym_q_en_i (qpsk != 0),
      .take_o     (take),
      .y0_o       (y0),
      .diff_o     (diff),
      .frac_o     (frac)
  );

  mg_tx_upconv #(
      .SUM_W (SUM_W),
      .FRAC_W(FRAC_W)
  ) u_upconv (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_i       (slot),
      .burst_start_i(arming && slot),
      .ramp_down_i  (take && taken == down_at),
      .delta_i      (NCO_W'(delta)),
      .no_ramp_i    (ramp == 0),
      .freq_i       (NCO_W'(freq)),
      .gain_i       (12'(gain)),
      .half_power_i (qpsk != 0),
      .y0_i         (y0),
      .diff_i       (diff),
      .frac_i       (frac),
      .ramp_done_o  (ramp_done),
      .dac_valid_o  (dac_valid),
      .dac_o        (dac),
      .on_o         (on)
  );

  int unsigned errors = 0;
  int unsigned exact_mismatch = 0;
  real worst = 0.0;
  int unsigned sample_idx;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2_000_000) $fatal(1, "watchdog");
  end

  // Compare every sample of the burst
  always @(posedge clk) begin
    if (rst_n && dac_valid && on) begin
      real err_re;
      real err_im;
      if (sample_idx >= nsamples) begin
        errors++;
        $error("sample %0d beyond the %0d expected", sample_idx, nsamples);
      end else begin
        if (dac.re != exp_re[sample_idx] || dac.im != exp_im[sample_idx]) begin
          exact_mismatch++;
          if (exact_mismatch <= 5) begin
            $error("sample %0d: (%0d, %0d), integer model (%0d, %0d)", sample_idx, dac.re, dac.im,
                   exp_re[sample_idx], exp_im[sample_idx]);
          end
        end
        err_re = $itor(dac.re) - ideal_re[sample_idx];
        err_im = $itor(dac.im) - ideal_im[sample_idx];
        if (err_re < 0) err_re = -err_re;
        if (err_im < 0) err_im = -err_im;
        if (err_re > worst) worst = err_re;
        if (err_im > worst) worst = err_im;
        if (err_re > BOUND_LSB || err_im > BOUND_LSB) begin
          errors++;
          if (errors <= 5) begin
            $error("sample %0d: (%0d, %0d) off the ideal (%f, %f)", sample_idx, dac.re, dac.im,
                   ideal_re[sample_idx], ideal_im[sample_idx]);
          end
        end
      end
      sample_idx++;
    end
    if (rst_n && !on && dac !== '0) begin
      errors++;
      $error("sample not zero while off");
    end
  end

  initial begin
    string path;
    int fd;
    int n;
    int unsigned cases;
    int unsigned a;
    int unsigned b;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors given");
    fd = $fopen({path, "/dsp_cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/dsp_cases.txt", path);
    n = $fscanf(fd, "%d\n", cases);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned c = 0; c < cases; c++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          rate_div,
          rolloff,
          qpsk,
          gain,
          freq,
          ramp,
          nsym,
          down_at,
          step,
          delta,
          nsamples
      );
      for (int unsigned s = 0; s < nsym; s++) begin
        n = $fscanf(fd, "%d %d\n", a, b);
        sym_i_neg[s] = a[0];
        sym_q_neg[s] = b[0];
      end
      for (int unsigned s = 0; s < nsamples; s++) begin
        n = $fscanf(fd, "%d %d %f %f\n", exp_re[s], exp_im[s], ideal_re[s], ideal_im[s]);
      end

      // Arm, start at a slot, run until the ramp-down ends
      sample_idx = 0;
      taken = 0;
      do @(negedge clk); while (slot);
      arming = 1'b1;
      do @(negedge clk); while (!slot);
      @(negedge clk);
      arming  = 1'b0;
      running = 1'b1;
      do @(negedge clk); while (!ramp_done);
      @(negedge clk);
      running = 1'b0;
      repeat (30 + 2 * CLKS_PER_SAMPLE) @(negedge clk);
      if (sample_idx != nsamples) begin
        errors++;
        $error("case %0d: %0d samples on, expected %0d", c, sample_idx, nsamples);
      end
      $display(
          "tb_mg_tx_dsp: case %0d (R %0d, roll-off code %0d, %s, gain %0d, ramp %0d): %0d samples, worst %f LSB",
          c, rate_div, rolloff, qpsk ? "QPSK" : "BPSK", gain, ramp, sample_idx, worst);
    end
    $fclose(fd);
    $display(
        "tb_mg_tx_dsp: worst error against the ideal chain %f LSB (bound %f), %0d samples off the integer model",
        worst, BOUND_LSB, exact_mismatch);
    if (errors == 0 && exact_mismatch == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
