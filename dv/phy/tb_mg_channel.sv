// Channel class statistics test

`timescale 1ns / 1ps

module tb_mg_channel;
  string directory;
  int errors = 0;

  // settings written by the Python model
  real fs;
  real rs;
  real cfo;
  real drift;
  real ppm;
  longint jump_at;
  real jump;
  longint drop_at;
  longint drop_length;
  int unsigned input_count;
  int unsigned output_count;
  real esn0;
  real signal_power;
  real model_noise;
  real model_measured;
  int unsigned noise_count;

  task automatic check(input bit condition, input string message);
    if (condition) $display("pass: %s", message);
    else begin
      $error("%s", message);
      errors++;
    end
  endtask

  // same impairments as the model, noise off: every sample within 1e-9 of full scale
  task automatic check_waveform();
    mg_channel channel;
    int fd_in;
    int fd_out;
    int code;
    real re;
    real im;
    real expected_re;
    real expected_im;
    real worst = 0.0;
    real peak = 0.0;
    int unsigned produced = 0;
    channel = new(fs, rs, 7);
    channel.cfo_hz = cfo;
    channel.drift_hz_s = drift;
    channel.ppm = ppm;
    channel.reset();
    channel.add_phase_jump(jump_at, jump);
    channel.add_dropout(drop_at, drop_length);
    fd_in = $fopen({directory, "/input.txt"}, "r");
    fd_out = $fopen({directory, "/output.txt"}, "r");
    if (fd_in == 0 || fd_out == 0) $fatal(1, "cannot open the channel reference in %s", directory);
    for (int unsigned n = 0; n < input_count; n++) begin
      code = $fscanf(fd_in, "%f %f", re, im);
      channel.put(re, im);
      while (channel.get(re, im)) begin
        code = $fscanf(fd_out, "%f %f", expected_re, expected_im);
        if (code != 2) $fatal(1, "reference output ends early");
        if ($sqrt(expected_re ** 2 + expected_im ** 2) > peak)
          peak = $sqrt(expected_re ** 2 + expected_im ** 2);
        if ($sqrt((re - expected_re) ** 2 + (im - expected_im) ** 2) > worst)
          worst = $sqrt((re - expected_re) ** 2 + (im - expected_im) ** 2);
        produced++;
      end
    end
    $fclose(fd_in);
    $fclose(fd_out);
    $display("waveform: %0d outputs, worst error %g of peak %g", produced, worst, peak);
    check(produced + 2 >= output_count && produced <= output_count, "output count matches the model");
    check(worst <= 1.0e-9 * peak, "every output within 1e-9 of the model");
  endtask

  // frequency and resampling ratio from a constant input
  task automatic check_frequency();
    mg_channel channel;
    real re;
    real im;
    real last_re = 0.0;
    real last_im = 0.0;
    real turn = 0.0;
    int unsigned produced = 0;
    int unsigned count = 200000;
    real measured;
    channel = new(fs, rs, 9);
    channel.cfo_hz = cfo;
    channel.ppm = ppm;
    channel.reset();
    for (int unsigned n = 0; n < count; n++) begin
      channel.put(1.0, 0.0);
      while (channel.get(re, im)) begin
        if (produced > 0) turn += $atan2(im * last_re - re * last_im, re * last_re + im * last_im);
        last_re = re;
        last_im = im;
        produced++;
      end
    end
    measured = turn / (produced - 1) * fs / (2.0 * 3.14159265358979323846);
    $display("frequency %0.3f Hz (model %0.3f), %0d outputs for %0d inputs", measured, cfo, produced,
             count);
    check(measured - cfo < 1.0 && cfo - measured < 1.0, "carrier frequency within 1 Hz");
    check(produced == longint'($ceil(real'(count - 2) / channel.ratio())),
          "resampling keeps exactly one output per ratio of inputs");
    check(real'(count) / real'(produced) - channel.ratio() < 1.0e-5 &&
              channel.ratio() - real'(count) / real'(produced) < 1.0e-5,
          "resampling ratio within 1e-5");
  endtask

  // AWGN power, balance and mean against the model's noise power
  task automatic check_noise();
    mg_channel channel;
    real re;
    real im;
    real sum_re = 0.0;
    real sum_im = 0.0;
    real power_re = 0.0;
    real power_im = 0.0;
    real power;
    real bound;
    channel = new(fs, rs, 11);
    channel.set_noise(esn0, signal_power);
    for (int unsigned n = 0; n < noise_count + 3; n++) channel.put(0.0, 0.0);
    for (int unsigned n = 0; n < noise_count; n++) begin
      void'(channel.get(re, im));
      sum_re += re;
      sum_im += im;
      power_re += re * re;
      power_im += im * im;
    end
    power = (power_re + power_im) / noise_count;
    bound = 4.0 / $sqrt(real'(noise_count));
    $display("noise power %0.1f, class setting %0.1f, model %0.1f (measured %0.1f), bound %0.4f",
             power, channel.noise_power, model_noise, model_measured, bound);
    check((channel.noise_power - model_noise) / model_noise < 1.0e-12 &&
              (model_noise - channel.noise_power) / model_noise < 1.0e-12,
          "noise power setting equals the model's");
    check((power - model_noise) / model_noise < bound && (model_noise - power) / model_noise < bound,
          "measured noise power within 4 sigma of the model");
    check((power - model_measured) / model_noise < 2.0 * bound &&
              (model_measured - power) / model_noise < 2.0 * bound,
          "measured noise power within 8 sigma of the model's own draw");
    check((power_re - power_im) / (power_re + power_im) < 2.0 * bound &&
              (power_im - power_re) / (power_re + power_im) < 2.0 * bound,
          "I and Q carry equal power");
    check(sum_re * sum_re / noise_count < 16.0 * model_noise / 2.0 &&
              sum_im * sum_im / noise_count < 16.0 * model_noise / 2.0,
          "noise mean within 4 sigma of zero");
  endtask

  initial begin
    int fd;
    int code;
    if (!$value$plusargs("reference=%s", directory)) $fatal(1, "+reference=DIR is required");
    fd = $fopen({directory, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/config.txt", directory);
    code = $fscanf(fd, "%f %f %f %f %f %d %f %d %d %d %d", fs, rs, cfo, drift, ppm, jump_at, jump,
                   drop_at, drop_length, input_count, output_count);
    code = $fscanf(fd, "%f %f %f %f %d", esn0, signal_power, model_noise, model_measured,
                   noise_count);
    $fclose(fd);
    if (code != 5) $fatal(1, "malformed %s/config.txt", directory);
    check_waveform();
    check_frequency();
    check_noise();
    if (errors != 0) $fatal(1, "%0d channel checks failed", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
