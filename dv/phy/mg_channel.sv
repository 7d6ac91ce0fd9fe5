// Converter-rate channel model

class mg_channel;
  real fs;
  real rs;
  real cfo_hz;
  real drift_hz_s;
  real ppm;
  real gain;
  real noise_power;

  protected longint jump_sample[$];
  protected real jump_radians[$];
  protected longint drop_start[$];
  protected longint drop_length[$];

  // resampler state: history[k] is input sample history_base + k
  protected real history_re[$];
  protected real history_im[$];
  protected longint history_base;
  protected longint inputs;
  protected longint outputs;

  // carrier state for the next output
  protected real phase;
  protected real frequency;
  protected real jump_total;

  protected longint unsigned rng_state;
  protected bit spare_valid;
  protected real spare;

  function new(real fs, real rs, longint unsigned seed = 1);
    this.fs = fs;
    this.rs = rs;
    cfo_hz = 0.0;
    drift_hz_s = 0.0;
    ppm = 0.0;
    gain = 1.0;
    noise_power = 0.0;
    rng_state = seed;
    reset();
  endfunction

  // restart the streams, keep the settings
  function void reset();
    history_re.delete();
    history_im.delete();
    history_base = 0;
    inputs = 0;
    outputs = 0;
    phase = 0.0;
    frequency = cfo_hz;
    jump_total = 0.0;
    spare_valid = 1'b0;
  endfunction

  // AWGN for Es/N0 in the symbol bandwidth, relative to the given signal power
  function void set_noise(real esn0_db, real signal_power);
    noise_power = signal_power * (fs / rs) / (10.0 ** (esn0_db / 10.0));
  endfunction

  function void add_phase_jump(longint sample, real radians);
    jump_sample.push_back(sample);
    jump_radians.push_back(radians);
  endfunction

  function void add_dropout(longint start, longint length);
    drop_start.push_back(start);
    drop_length.push_back(length);
  endfunction

  function real ratio();
    return 1.0 + ppm * 1.0e-6;
  endfunction

  // one transmitter sample in
  function void put(real re, real im);
    history_re.push_back(re);
    history_im.push_back(im);
    inputs++;
  endfunction

  // one receiver sample out, when the inputs around it have arrived
  function bit get(output real re, output real im);
    real position;
    longint base;
    real mu;
    real x_re[4];
    real x_im[4];
    real angle;
    real rotated_re;
    real rotated_im;
    position = real'(outputs) * ratio();
    base = longint'($floor(position));
    mu = position - real'(base);
    if (base + 2 >= inputs) return 1'b0;

    // take x(base-1) to x(base+2), zero before the first input
    for (int k = 0; k < 4; k++) begin
      longint index = base - 1 + k - history_base;
      x_re[k] = (index < 0) ? 0.0 : history_re[index];
      x_im[k] = (index < 0) ? 0.0 : history_im[index];
    end
    re = lagrange(x_re, mu);
    im = lagrange(x_im, mu);

    // drop history no later output can need
    while (history_base < base - 1 && history_re.size() > 4) begin
      void'(history_re.pop_front());
      void'(history_im.pop_front());
      history_base++;
    end

    // carrier offset, drift and phase jumps
    for (int j = 0; j < jump_sample.size(); j++) begin
      if (jump_sample[j] == outputs) jump_total += jump_radians[j];
    end
    angle = phase + jump_total;
    rotated_re = re * $cos(angle) - im * $sin(angle);
    rotated_im = re * $sin(angle) + im * $cos(angle);
    re = rotated_re;
    im = rotated_im;
    phase += 2.0 * 3.14159265358979323846 * frequency / fs;
    if (phase > 3.14159265358979323846) phase -= 2.0 * 3.14159265358979323846;
    if (phase < -3.14159265358979323846) phase += 2.0 * 3.14159265358979323846;
    frequency += drift_hz_s / fs;

    // dropouts remove the signal, the noise stays
    for (int j = 0; j < drop_start.size(); j++) begin
      if (outputs >= drop_start[j] && outputs < drop_start[j] + drop_length[j]) begin
        re = 0.0;
        im = 0.0;
      end
    end

    if (noise_power > 0.0) begin
      re += $sqrt(noise_power / 2.0) * normal();
      im += $sqrt(noise_power / 2.0) * normal();
    end
    re *= gain;
    im *= gain;
    outputs++;
    return 1'b1;
  endfunction

  // 12-bit converter code, rounded and clipped
  static function int quantize(real value);
    real rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
    if (rounded > 2047.0) return 2047;
    if (rounded < -2047.0) return -2047;
    return int'(rounded);
  endfunction

  static function real lagrange(real x[4], real mu);
    real c1 = -x[0] / 3.0 - x[1] / 2.0 + x[2] - x[3] / 6.0;
    real c2 = x[0] / 2.0 - x[1] + x[2] / 2.0;
    real c3 = -x[0] / 6.0 + x[1] / 2.0 - x[2] / 2.0 + x[3] / 6.0;
    return ((c3 * mu + c2) * mu + c1) * mu + x[1];
  endfunction

  // uniform in (0, 1] from splitmix64, so the stream is the same in every simulator
  protected function real uniform();
    longint unsigned z;
    rng_state += 64'h9E37_79B9_7F4A_7C15;
    z = rng_state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return (real'(z >> 11) + 1.0) / 9007199254740992.0;
  endfunction

  // standard normal by Box-Muller, two values per draw
  protected function real normal();
    real radius;
    real angle;
    if (spare_valid) begin
      spare_valid = 1'b0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 2.0 * 3.14159265358979323846 * uniform();
    spare = radius * $sin(angle);
    spare_valid = 1'b1;
    return radius * $cos(angle);
  endfunction
endclass
