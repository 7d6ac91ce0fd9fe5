// One direction of the converter link

class mg_top_link;
  string name;
  mg_channel channel;
  real esn0_db = 0.0;
  bit noisy = 1'b0;

  // Transmit power, averaged over the samples sent while the transmitter is on
  real power_sum = 0.0;
  longint unsigned power_count = 0;
  real power = 0.0;

  longint unsigned outputs = 0;
  longint unsigned underruns = 0;

  // The whole link is silent while cut, noise included
  bit cut = 1'b0;

  // Transmitter samples put into the channel since it was tuned, delay included
  longint unsigned inputs = 0;

  function new(string name, real fs, real rs, int unsigned delay_samples, longint unsigned seed);
    this.name = name;
    channel = new(fs, rs, seed);
    tune(0.0, 0.0, delay_samples);
  endfunction

  // The channel starts with delay_samples of silence. It also covers a
  // receiver clock that runs slow, which takes inputs faster than they come.
  function void tune(real cfo_hz, real ppm, int unsigned delay_samples);
    channel.cfo_hz = cfo_hz;
    channel.ppm = ppm;
    channel.reset();
    repeat (delay_samples) channel.put(0.0, 0.0);
    inputs = delay_samples;
  endfunction

  // Noise is present from the first sample, set from the expected transmit
  // power until the measured power takes over
  function void set_noise(real esn0_db, real expected_power);
    this.esn0_db = esn0_db;
    noisy = 1'b1;
    if (power_count < 1024) begin
      power = expected_power;
      channel.set_noise(esn0_db, power);
    end
  endfunction

  // Silence from the next output on
  function void drop_now(longint unsigned length);
    channel.add_dropout(outputs, length);
  endfunction

  // Phase jump of every sample from the next output on
  function void jump_now(real radians);
    channel.add_phase_jump(outputs, radians);
  endfunction

  // Receiver output that carries the transmitter sample sent the given
  // number of samples after the one put last. Outputs are counted from the
  // tune, as in drop_now, so the link must be tuned before it first steps.
  function longint unsigned output_of(longint unsigned later);
    return longint'($floor(real'(inputs - 1 + later) / channel.ratio()));
  endfunction

  // Dropout or phase jump that meets the signal sent some samples from now
  function void drop_sent(longint unsigned later, longint unsigned length);
    channel.add_dropout(output_of(later), length);
  endfunction

  function void jump_sent(longint unsigned later, real radians);
    channel.add_phase_jump(output_of(later), radians);
  endfunction

  function mg_pkg::mg_conv_t step(mg_pkg::mg_conv_t sample, bit on);
    mg_pkg::mg_conv_t out;
    real re;
    real im;
    channel.put(real'(sample.re), real'(sample.im));
    inputs++;

    // Follow the transmit power, so Es/N0 holds whatever the gain
    if (on) begin
      power_sum += real'(sample.re) * real'(sample.re) + real'(sample.im) * real'(sample.im);
      power_count++;
      if (power_count % 1024 == 0) begin
        power = power_sum / real'(power_count);
        if (noisy) channel.set_noise(esn0_db, power);
      end
    end

    if (!channel.get(re, im)) begin
      underruns++;
      re = 0.0;
      im = 0.0;
    end
    outputs++;
    if (cut) begin
      re = 0.0;
      im = 0.0;
    end
    out.re = 12'(mg_channel::quantize(re));
    out.im = 12'(mg_channel::quantize(im));
    return out;
  endfunction

  function string summary();
    return $sformatf("%s: %0d samples, mean transmit power %0.1f, Es/N0 %0.1f dB, %0.0f Hz, %0.1f ppm, %0d underruns",
                     name, outputs, power, noisy ? esn0_db : 99.0, channel.cfo_hz, channel.ppm,
                     underruns);
  endfunction
endclass
