// Carrier loop, lock and slip detectors

`include "mg_assert.svh"

module mg_trk_carrier
  import mg_pkg::*;
  import mg_trk_tables_pkg::*;
#(
    parameter int unsigned ERR_W = 18
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic        [RATE_DIV_W-1:0] rate_div_i,
    input  logic                         bpsk_i,
    input  logic                         pd_valid_i,
    input  logic signed [     ERR_W-1:0] phase_error_i,
    input  logic                         good_i,
    input  logic        [           3:0] kp_i,
    input  logic        [           3:0] ki_i,
    input  logic        [          15:0] lock_threshold_i,
    input  logic        [          15:0] lock_symbols_i,
    input  logic                         load_valid_i,
    input  mg_carrier_load_t             load_i,
    input  logic                         searching_i,
    input  logic                         refine_valid_i,
    input  logic signed [           31:0] refine_phase_i,
    input  logic signed [           31:0] refine_late_phase_i,
    input  logic signed [           31:0] refine_freq_i,
    output logic                         held_o,
    output logic                         open_start_o,
    output logic        [           1:0] rotation_o,
    output logic signed [          15:0] cos_o,
    output logic signed [          15:0] sin_o,
    output logic                         lock_o,
    output logic                         loss_o,
    output logic                         slip_o,
    output logic                         freq_valid_o,
    output logic signed [     NCO_W-1:0] freq_adj_o,
    output logic signed [          23:0] freq_o
);

  localparam int unsigned PHASE_W = 32;
  localparam int unsigned ERR_SHIFTED_W = ERR_W + 16;
  localparam int unsigned INC_W = 31;
  localparam logic signed [PHASE_W-1:0] FREQ_LIMIT = PHASE_W'(1) <<< 28;
  // An increment beyond this limit saturates the integrator whatever its value
  localparam logic signed [INC_W-1:0] INC_LIMIT = INC_W'(1) <<< 29;
  localparam int unsigned SLIP_LEAK = 6;
  localparam int unsigned HOLDOFF_SYMBOLS = 16;
  // Offloads start above this frequency even where the quantum is smaller,
  // so the noise of the integrator does not toggle the NCO
  localparam logic signed [PHASE_W-1:0] OFFLOAD_FLOOR = PHASE_W'(1) <<< 22;
  // One offload moves QUANTUM_NCO converter-rate NCO units, which equals
  // QUANTUM_NCO * Fs / Rs in carrier-loop units, Fs / Rs being 4.8 R (8 R)
  localparam logic signed [NCO_W-1:0] QUANTUM_NCO = IS_SMALL ? 32'sd2048 : 32'sd2560;

  logic signed [PHASE_W-1:0] phase_q;
  logic signed [PHASE_W-1:0] freq_q;
  logic signed [PHASE_W-1:0] ref_q;
  logic signed [PHASE_W-1:0] quantum_q;
  logic signed [PHASE_W-1:0] threshold_q;
  logic signed [ERR_SHIFTED_W-1:0] err_shifted;
  logic signed [ERR_SHIFTED_W-1:0] inc;
  logic signed [PHASE_W-1:0] prop_q;
  logic signed [INC_W-1:0] inc_q;
  logic signed [INC_W:0] freq_sum;
  logic signed [PHASE_W-1:0] freq_prop_q;
  logic signed [PHASE_W-1:0] dev_q;
  logic signed [PHASE_W-1:0] freq_old_q;
  logic signed [PHASE_W-1:0] correction_q;
  logic signed [PHASE_W-1:0] room_high_q;
  logic signed [PHASE_W-1:0] room_low_q;
  logic [3:0] pipe_q;
  logic [RATE_DIV_W-1:0] rate_div;

  typedef enum logic [1:0] {
    HELD,
    OPEN,
    DIRECTED
  } mode_e;

  // Symbols of the open mode after the load: W = 252 (QPSK) or 508 (BPSK)
  // known symbols, then two more while the second estimate finishes
  localparam int unsigned OPEN_W = 10;
  localparam logic [OPEN_W-1:0] OPEN_LAST_QPSK = OPEN_W'(252 + 1);
  localparam logic [OPEN_W-1:0] OPEN_LAST_BPSK = OPEN_W'(508 + 1);

  mode_e mode_q;
  logic [LOAD_SYMBOL_W-1:0] next_q;
  logic pending_q;
  mg_carrier_load_t pending_load_q;
  logic [OPEN_W-1:0] open_left_q;
  logic load_due;
  logic apply;
  logic hold;
  logic open_end;
  logic directed;
  logic waiting_q;
  logic extra_q;
  logic ready_q;
  logic signed [PHASE_W-1:0] refine_phase_q;
  logic signed [PHASE_W-1:0] refine_late_q;
  logic signed [PHASE_W-1:0] refine_freq_q;
  logic refine_apply;
  logic refine_stale;

  // Apply a load between the update of symbol n_L - 1 and the derotation of
  // symbol n_L, outside the two clocks that write f and theta
  assign load_due = pending_q && pending_load_q.symbol == next_q;
  assign apply = load_due && !pd_valid_i && !pipe_q[0] && !pipe_q[1];
  assign hold = start_i || (searching_i && !lock_o);
  assign open_end = mode_q == OPEN && open_left_q == '0 && !waiting_q;
  assign directed = mode_q == DIRECTED;
  assign held_o = mode_q == HELD;
  assign open_start_o = apply && pending_load_q.refine;
  assign rotation_o = pending_load_q.rotation;

  // Count symbols from the start and keep the load until its symbol
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      pending_q <= 1'b0;
      pending_load_q <= '0;
    end else if (start_i) begin
      next_q <= '0;
      pending_q <= 1'b0;
      pending_load_q <= '0;
    end else begin
      if (pd_valid_i) begin
        next_q <= next_q + 1'b1;
      end
      if (apply || hold || (pd_valid_i && load_due)) begin
        pending_q <= 1'b0;
      end
      if (load_valid_i && !hold) begin
        pending_q <= 1'b1;
        pending_load_q <= load_i;
      end
    end
  end

  // Take the second estimate after the update of symbol n_L + W + 1, or if it
  // comes later, after the next symbol, which then stays open too. A symbol is
  // then either wholly open or wholly directed.
  assign refine_apply = waiting_q && pipe_q[2] && ready_q;
  assign refine_stale = waiting_q && pd_valid_i && extra_q;

  // Add both estimates before the choice, because the late flag can settle in
  // the clock of the update and would otherwise lead the carry chain
  logic signed [PHASE_W-1:0] phase_refined;
  logic signed [PHASE_W-1:0] phase_refined_late;

  assign phase_refined = phase_q + refine_phase_q;
  assign phase_refined_late = phase_q + refine_late_q;

  always_ff @(posedge clk_i) begin
    if (refine_valid_i) begin
      refine_phase_q <= refine_phase_i;
      refine_late_q  <= refine_late_phase_i;
      refine_freq_q  <= refine_freq_i;
    end
  end

  // Mode, with the open mode counted down over its symbols
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= HELD;
      open_left_q <= '0;
      waiting_q <= 1'b0;
      extra_q <= 1'b0;
      ready_q <= 1'b0;
    end else if (hold) begin
      mode_q <= HELD;
      open_left_q <= '0;
      waiting_q <= 1'b0;
      extra_q <= 1'b0;
      ready_q <= 1'b0;
    end else if (apply) begin
      mode_q <= pending_load_q.refine ? OPEN : DIRECTED;
      open_left_q <= bpsk_i ? OPEN_LAST_BPSK : OPEN_LAST_QPSK;
      waiting_q <= 1'b0;
      extra_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      if (refine_valid_i) begin
        ready_q <= 1'b1;
      end
      if (pd_valid_i && mode_q == OPEN) begin
        if (open_end) begin
          waiting_q <= 1'b1;
        end else if (waiting_q) begin
          extra_q <= 1'b1;
        end else begin
          open_left_q <= open_left_q - 1'b1;
        end
      end

      // No estimate two symbols late: run decision directed without it
      if (refine_apply || refine_stale) begin
        mode_q <= DIRECTED;
        waiting_q <= 1'b0;
        ready_q <= 1'b0;
      end
    end
  end

  // The update takes four clocks: shift the error, add the frequency and the
  // proportional term, move the phase, then check for a slip or an offload.
  assign err_shifted = ERR_SHIFTED_W'(phase_error_i) <<< 16;
  assign inc = err_shifted >>> ki_i;
  assign freq_sum = (INC_W + 1)'(freq_q) + (INC_W + 1)'(inc_q);
  assign rate_div = (rate_div_i == '0) ? RATE_DIV_W'(1) : rate_div_i;

  // Offload quantum in loop units
  logic signed [PHASE_W-1:0] quantum;

  always_comb begin
    if (IS_SMALL) begin
      quantum = PHASE_W'(rate_div) <<< 14;
    end else begin
      quantum = (PHASE_W'(rate_div) <<< 13) + (PHASE_W'(rate_div) <<< 12);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_q   <= '0;
      threshold_q <= OFFLOAD_FLOOR;
    end else if (start_i) begin
      quantum_q   <= quantum;
      threshold_q <= ((quantum <<< 1) > OFFLOAD_FLOOR) ? quantum <<< 1 : OFFLOAD_FLOOR;
    end
  end

  // Second-order loop
  logic offload;
  logic offload_up;
  logic [4:0] holdoff_q;
  logic signed [PHASE_W-1:0] freq_abs;
  logic offload_due_q;

  assign freq_abs = freq_q[PHASE_W-1] ? -freq_q : freq_q;
  assign offload = pipe_q[2] && lock_o && holdoff_q == '0 && offload_due_q;
  assign offload_up = !freq_q[PHASE_W-1];

  // Data registers of the update. The offload test reads f a clock early,
  // and so does the limit of the integrator, which compares the increment
  // with the room left to the limits (assertion room_current).
  always_ff @(posedge clk_i) begin
    offload_due_q <= freq_abs >= threshold_q;
    room_high_q   <= FREQ_LIMIT - freq_q;
    room_low_q    <= -FREQ_LIMIT - freq_q;
    if (pd_valid_i && !directed) begin
      // Open and held loops take no error
      prop_q <= '0;
      inc_q  <= '0;
    end else if (pd_valid_i) begin
      prop_q <= PHASE_W'(err_shifted >>> kp_i);
      if (inc > ERR_SHIFTED_W'(INC_LIMIT)) begin
        inc_q <= INC_LIMIT;
      end else if (inc < -ERR_SHIFTED_W'(INC_LIMIT)) begin
        inc_q <= -INC_LIMIT;
      end else begin
        inc_q <= INC_W'(inc);
      end
    end
    if (pipe_q[0]) begin
      freq_prop_q <= freq_q + prop_q;
      freq_old_q  <= freq_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      freq_q <= '0;
      holdoff_q <= '0;
      freq_valid_o <= 1'b0;
      freq_adj_o <= '0;
    end else if (start_i) begin
      phase_q <= '0;
      freq_q <= '0;
      holdoff_q <= '0;
      freq_valid_o <= 1'b0;
      freq_adj_o <= '0;
    end else begin
      freq_valid_o <= offload;

      // Integrate
      if (pipe_q[0] && !held_o) begin
        if (PHASE_W'(inc_q) > room_high_q) begin
          freq_q <= FREQ_LIMIT;
        end else if (PHASE_W'(inc_q) < room_low_q) begin
          freq_q <= -FREQ_LIMIT;
        end else begin
          freq_q <= PHASE_W'(freq_sum);
        end
        if (holdoff_q != '0) begin
          holdoff_q <= holdoff_q - 5'd1;
        end
      end

      // Move the phase
      if (pipe_q[1] && !held_o) begin
        phase_q <= phase_q + freq_prop_q;
      end

      if (offload) begin
        freq_q <= offload_up ? freq_q - quantum_q : freq_q + quantum_q;
        freq_adj_o <= offload_up ? QUANTUM_NCO : -QUANTUM_NCO;
        holdoff_q <= 5'(HOLDOFF_SYMBOLS);
      end

      // Second estimate
      if (refine_apply) begin
        phase_q <= extra_q ? phase_refined_late : phase_refined;
        if (refine_freq_q > room_high_q) begin
          freq_q <= FREQ_LIMIT;
        end else if (refine_freq_q < room_low_q) begin
          freq_q <= -FREQ_LIMIT;
        end else begin
          freq_q <= freq_q + refine_freq_q;
        end
      end

      // Load or hold
      if (apply) begin
        phase_q <= pending_load_q.phase;
        if (pending_load_q.freq > FREQ_LIMIT) begin
          freq_q <= FREQ_LIMIT;
        end else if (pending_load_q.freq < -FREQ_LIMIT) begin
          freq_q <= -FREQ_LIMIT;
        end else begin
          freq_q <= pending_load_q.freq;
        end
      end
      if (hold) begin
        phase_q <= '0;
        freq_q  <= '0;
      end
    end
  end

  // Look up cosine and sine of the phase
  logic [9:0] phase_index;
  logic [7:0] sin_addr;
  logic [7:0] cos_addr;
  logic [SINE_W-1:0] sin_mag;
  logic [SINE_W-1:0] cos_mag;

  assign phase_index = phase_q[PHASE_W-1-:10];
  assign sin_addr = phase_index[8] ? ~phase_index[7:0] : phase_index[7:0];
  assign cos_addr = phase_index[8] ? phase_index[7:0] : ~phase_index[7:0];
  assign sin_mag = SINE_TABLE[sin_addr];
  assign cos_mag = SINE_TABLE[cos_addr];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cos_o <= '0;
      sin_o <= '0;
    end else begin
      sin_o <= phase_index[9] ? -16'(sin_mag) : 16'(sin_mag);
      cos_o <= (phase_index[9] ^ phase_index[8]) ? -16'(cos_mag) : 16'(cos_mag);
    end
  end

  // Lock detector
  logic [15:0] window_len;
  logic [15:0] count_q;
  logic [15:0] good_q;
  logic [16:0] good_total;
  logic bad_window_q;
  logic window_end;
  logic pass;

  assign window_len = (lock_symbols_i == '0) ? 16'd1 : lock_symbols_i;
  assign window_end = pipe_q[0] && directed && count_q >= window_len - 16'd1;
  assign good_total = 17'(good_q) + 17'(good_i);
  assign pass = good_total >= 17'(lock_threshold_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      good_q <= '0;
      lock_o <= 1'b0;
      bad_window_q <= 1'b0;
      loss_o <= 1'b0;
    end else if (start_i) begin
      count_q <= '0;
      good_q <= '0;
      lock_o <= 1'b0;
      bad_window_q <= 1'b0;
      loss_o <= 1'b0;
    end else begin
      loss_o <= 1'b0;
      if (apply || hold) begin
        count_q <= '0;
        good_q <= '0;
        bad_window_q <= 1'b0;
      end else if (window_end) begin
        count_q <= '0;
        good_q  <= '0;
        if (pass) begin
          lock_o <= 1'b1;
          bad_window_q <= 1'b0;
        end else if (lock_o && bad_window_q) begin
          lock_o <= 1'b0;
          bad_window_q <= 1'b0;
          loss_o <= 1'b1;
        end else if (lock_o) begin
          bad_window_q <= 1'b1;
        end
      end else if (pipe_q[0] && directed) begin
        count_q <= count_q + 16'd1;
        good_q  <= 16'(good_total);
      end
    end
  end

  // Cycle-slip detector on the phase trend
  logic signed [PHASE_W-1:0] half_step;
  logic slip;
  logic track_q;

  assign half_step = bpsk_i ? (PHASE_W'(1) <<< 30) : (PHASE_W'(1) <<< 29);
  assign slip = pipe_q[2] && lock_o && (dev_q > half_step || dev_q < -half_step);

  // Deviation of theta(k+1) from r + f, and the correction of r. The
  // deviation is formed from theta + p - r in two halves, the low one beside
  // theta + p and the high one a clock later.
  localparam int unsigned DEV_LO_W = PHASE_W / 2;
  logic [DEV_LO_W-1:0] dev_low_q;
  logic signed [1:0] dev_carry_q;

  always_ff @(posedge clk_i) begin
    if (pipe_q[0]) begin
      logic signed [DEV_LO_W+1:0] low_sum;
      low_sum = $signed((DEV_LO_W + 2)'(phase_q[DEV_LO_W-1:0])) + $signed(
          (DEV_LO_W + 2)'(prop_q[DEV_LO_W-1:0])) - $signed((DEV_LO_W + 2)'(ref_q[DEV_LO_W-1:0]));
      dev_low_q   <= low_sum[DEV_LO_W-1:0];
      dev_carry_q <= low_sum[DEV_LO_W+1:DEV_LO_W];
    end
    if (pipe_q[1]) begin
      dev_q <= {
        phase_q[PHASE_W-1:DEV_LO_W] + prop_q[PHASE_W-1:DEV_LO_W] - ref_q[PHASE_W-1:DEV_LO_W]
            + (PHASE_W - DEV_LO_W)'(dev_carry_q),
        dev_low_q
      };
    end
    if (pipe_q[2]) begin
      track_q <= lock_o;
      if (slip) begin
        correction_q <= dev_q[PHASE_W-1] ? -(half_step <<< 1) : (half_step <<< 1);
      end else begin
        correction_q <= dev_q >>> SLIP_LEAK;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
      ref_q  <= '0;
      slip_o <= 1'b0;
    end else if (start_i) begin
      pipe_q <= '0;
      ref_q  <= '0;
      slip_o <= 1'b0;
    end else begin
      pipe_q <= {pipe_q[2:0], pd_valid_i};
      slip_o <= slip;

      // Follow theta while unlocked, else advance by f, then correct
      if (pipe_q[2]) begin
        if (!lock_o) begin
          ref_q <= phase_q;
        end else begin
          ref_q <= ref_q + freq_old_q;
        end
      end
      if (pipe_q[3] && track_q) begin
        ref_q <= ref_q + correction_q;
      end
      if (apply) begin
        ref_q <= pending_load_q.phase;
      end
      if (hold) begin
        ref_q <= '0;
      end
    end
  end

  assign freq_o = 24'(freq_q >>> 8);

  `MG_ASSERT(freq_bounded, freq_q <= FREQ_LIMIT && freq_q >= -FREQ_LIMIT, clk_i, rst_ni)
  `MG_ASSERT(room_current, pipe_q[0] && !held_o |-> $stable(freq_q), clk_i, rst_ni)
  `MG_ASSERT_NEVER(offload_during_update, offload && (pd_valid_i || pipe_q[0]), clk_i, rst_ni)
  `MG_ASSERT_NEVER(loss_while_unlocked, loss_o && lock_o, clk_i, rst_ni)
  `MG_ASSERT_NEVER(load_late, pending_q && pd_valid_i && load_due, clk_i, rst_ni)
  `MG_ASSERT_NEVER(refine_missing, refine_stale, clk_i, rst_ni)
  `MG_ASSERT_NEVER(load_while_locked, load_valid_i && lock_o, clk_i, rst_ni)
  `MG_ASSERT_NEVER(lock_undirected, lock_o && !directed, clk_i, rst_ni)
  `MG_ASSERT(held_at_zero, held_o |-> phase_q == '0 && freq_q == '0, clk_i, rst_ni)

endmodule
