// Demapper, marker search and block framer

`include "mg_assert.svh"

module mg_dmp
  import mg_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Only the modulation is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mg_phy_cfg_t                   rx_phy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mg_dmp_cfg_t                   cfg_i,
    input  logic                          restart_i,
    input  logic                          trk_lock_i,
    input  logic                          trk_slip_i,
    input  logic                          sym_valid_i,
    input  mg_cplx_t                      sym_i,
    output logic                          blk_valid_o,
    output mg_rx_blk_t                    blk_o,
    output logic                          llr_valid_o,
    output mg_llr_t                       llr_o,
    output logic                          llr_last_o,
    output logic                          blk_abort_o,
    output logic                          hdr_valid_o,
    output mg_rx_blk_t                    hdr_o,
    output logic                          marker_lock_o,
    output logic             [ESN0_W-1:0] esn0_o,
    output mg_dmp_evt_t                   evt_o,
    // Carrier hand-over with mg_trk and mg_acq
    input  logic                          trk_held_i,
    input  logic                          trk_start_i,
    output logic                          found_o,
    output logic                          searching_o,
    output logic                          load_valid_o,
    output mg_carrier_load_t              load_o
);

  localparam int unsigned TAG_W = 2;
  localparam int unsigned COUNT_W = 12;

  typedef enum logic [1:0] {
    SEARCH,
    HEADER,
    BODY,
    MARKER_CHECK
  } state_e;

  logic qpsk;
  logic differential;
  logic trk_lock_q;
  logic lock_drop;
  logic clear;

  mg_mod_e modulation_q;

  assign qpsk = modulation_q == MOD_QPSK || modulation_q == MOD_DQPSK;
  assign differential = modulation_q == MOD_DBPSK || modulation_q == MOD_DQPSK;
  assign lock_drop = trk_lock_q && !trk_lock_i;
  assign clear = restart_i || trk_start_i || lock_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_lock_q   <= 1'b0;
      modulation_q <= MOD_BPSK;
    end else begin
      trk_lock_q   <= trk_lock_i;
      modulation_q <= rx_phy_i.modulation;
    end
  end

  // Soft values of each symbol
  logic front_valid;
  logic front_out_valid;
  logic turned_valid_q;
  mg_cplx_t turned_sym_q;
  logic [7:0] prime_pipe_q;
  logic signed [15:0] comp_re;
  logic signed [15:0] comp_im;
  logic signed [15:0] diff0;
  logic signed [15:0] diff1;

  mg_dmp_front u_front (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (restart_i),
      .qpsk_i     (qpsk),
      .sym_valid_i(turned_valid_q),
      .sym_i      (turned_sym_q),
      .valid_o    (front_out_valid),
      .comp_re_o  (comp_re),
      .comp_im_o  (comp_im),
      .diff0_o    (diff0),
      .diff1_o    (diff1)
  );

  // The primed last marker symbol only sets the previous symbol
  assign front_valid = front_out_valid && !prime_pipe_q[7];

  // Marker search on the symbols as they arrive
  logic corr_done;
  logic marker_hit;
  logic [1:0] best_rotation;
  logic [1:0] search_bin;
  logic [LOAD_SYMBOL_W-1:0] search_symbol;
  logic [LOAD_SYMBOL_W-1:0] search_count;
  logic [1:0] read_bin;
  logic [5:0] read_pos;
  logic signed [15:0] read_re;
  logic signed [15:0] read_im;
  logic [5:0] feed_pos;
  mg_cplx_t feed_sym;

  // Count symbols from each start of mg_trk, as mg_trk does, so that a
  // carrier load names the symbol that mg_trk counts
  logic search_clear;

  assign search_clear = restart_i || trk_start_i;

  mg_dmp_search #(
      .THRESHOLD_W($bits(cfg_i.marker_threshold))
  ) u_search (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (search_clear),
      .modulation_i     (modulation_q),
      .modulation_next_i(rx_phy_i.modulation),
      .threshold_i      (cfg_i.marker_threshold),
      .sym_valid_i      (sym_valid_i),
      .sym_i            (sym_i),
      .done_o           (corr_done),
      .found_o          (marker_hit),
      .rotation_o       (best_rotation),
      .bin_o            (search_bin),
      .symbol_o         (search_symbol),
      .count_o          (search_count),
      .read_bin_i       (read_bin),
      .read_pos_i       (read_pos),
      .read_re_o        (read_re),
      .read_im_o        (read_im),
      .feed_pos_i       (feed_pos),
      .feed_o           (feed_sym)
  );

  // Frequency and phase over a marker found while the carrier loop is held
  state_e state_q;
  logic carrier_start;
  logic carrier_done;
  logic signed [31:0] carrier_freq;
  logic signed [31:0] carrier_fine;
  logic [1:0] carrier_rotation;

  assign carrier_start = corr_done && marker_hit && state_q == SEARCH && trk_held_i && !clear;

  mg_dmp_carrier u_carrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .start_i     (carrier_start),
      .modulation_i(modulation_q),
      .bin_i       (search_bin),
      .origin_i    (search_symbol[4:0]),
      .shift_i     (sym_valid_i && !search_clear),
      .read_bin_o  (read_bin),
      .read_pos_o  (read_pos),
      .read_re_i   (read_re),
      .read_im_i   (read_im),
      .done_o      (carrier_done),
      .freq_o      (carrier_freq),
      .fine_o      (carrier_fine),
      .rotation_o  (carrier_rotation)
  );

  // Pass the symbols on from window 0, one every four clocks at most. After a
  // marker found with the loop held they wait for the estimate, then the last
  // marker symbol goes again to set the previous symbol, and each symbol up to
  // the load is turned back by the estimated phase.
  logic [LOAD_SYMBOL_W-1:0] feed_next_q;
  logic [LOAD_SYMBOL_W-1:0] marker_symbol_q;
  logic [LOAD_SYMBOL_W-1:0] load_symbol_q;
  logic [1:0] feed_gap_q;
  logic hold_q;
  logic prime_q;
  logic correcting_q;
  logic [31:0] turn_phase_q;
  logic [2:0] feed_pipe_q;
  logic feed;
  logic turn_valid;
  logic signed [32:0] turn_re[2];
  logic signed [32:0] turn_im[2];
  logic signed [33:0] sum_re_q;
  logic signed [33:0] sum_im_q;
  logic sum_valid_q;
  logic leave_search;

  assign feed_pos = 6'(search_count - feed_next_q - 1'b1);
  assign feed = feed_next_q != search_count && !hold_q && feed_gap_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_next_q <= '0;
      feed_gap_q <= '0;
      feed_pipe_q <= '0;
      prime_pipe_q <= '0;
      hold_q <= 1'b0;
      prime_q <= 1'b0;
      correcting_q <= 1'b0;
      turn_phase_q <= '0;
      marker_symbol_q <= '0;
      load_symbol_q <= '0;
    end else if (search_clear) begin
      feed_next_q <= '0;
      feed_gap_q <= '0;
      feed_pipe_q <= '0;
      prime_pipe_q <= '0;
      hold_q <= 1'b0;
      prime_q <= 1'b0;
      correcting_q <= 1'b0;
    end else begin
      feed_pipe_q  <= {feed_pipe_q[1:0], feed};
      prime_pipe_q <= {prime_pipe_q[6:0], feed && prime_q};
      if (feed_gap_q != '0) feed_gap_q <= feed_gap_q - 2'd1;
      if (feed) begin
        feed_next_q <= feed_next_q + 1'b1;
        feed_gap_q <= 2'd3;
        prime_q <= 1'b0;
        if (correcting_q) begin
          turn_phase_q <= turn_phase_q + carrier_freq;
          if (feed_next_q == load_symbol_q - 1'b1) correcting_q <= 1'b0;
        end
      end
      if (carrier_start) begin
        hold_q <= 1'b1;
        marker_symbol_q <= search_symbol;
        load_symbol_q <= search_symbol + (qpsk ? LOAD_SYMBOL_W'(21) : LOAD_SYMBOL_W'(37));
      end
      if (carrier_done && hold_q) begin
        hold_q <= 1'b0;
        prime_q <= 1'b1;
        correcting_q <= 1'b1;
        feed_next_q <= marker_symbol_q;
        turn_phase_q <= carrier_fine;
      end
      if (lock_drop || leave_search) begin
        hold_q <= 1'b0;
        prime_q <= 1'b0;
        correcting_q <= 1'b0;
      end
    end
  end

  mg_dmp_turn #(
      .IN_W(16)
  ) u_turn (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(feed),
      .re_i   (feed_sym.re),
      .im_i   (feed_sym.im),
      .phase_i(correcting_q ? turn_phase_q : 32'd0),
      .valid_o(turn_valid),
      .re_terms_o(turn_re),
      .im_terms_o(turn_im)
  );

  function automatic logic signed [15:0] round_turned(logic signed [33:0] value);
    logic signed [33:0] shifted;
    shifted = value >>> 14;
    if (shifted > 34'sd32767) return 16'sd32767;
    if (shifted < -34'sd32768) return -16'sd32768;
    return 16'(shifted);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      turned_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= turn_valid && feed_pipe_q[2] && !restart_i;
      turned_valid_q <= sum_valid_q && !restart_i;
    end
  end

  // Add the products with the rounding constant, then shift and saturate
  always_ff @(posedge clk_i) begin
    if (turn_valid) begin
      sum_re_q <= 34'(turn_re[0]) + 34'(turn_re[1]) + 34'sd8192;
      sum_im_q <= 34'(turn_im[0]) + 34'(turn_im[1]) + 34'sd8192;
    end
    if (sum_valid_q) begin
      turned_sym_q.re <= round_turned(sum_re_q);
      turned_sym_q.im <= round_turned(sum_im_q);
    end
  end

  // Resolve the phase ambiguity of the coherent values
  logic [1:0] rotation_q;
  logic signed [15:0] value0;
  logic signed [15:0] value1;

  function automatic logic signed [15:0] negate(logic signed [15:0] value);
    return (value == -16'sd32768) ? 16'sd32767 : -value;
  endfunction

  always_comb begin
    if (differential) begin
      value0 = diff0;
      value1 = diff1;
    end else if (qpsk) begin
      unique case (rotation_q)
        2'd0: begin
          value0 = comp_re;
          value1 = comp_im;
        end
        2'd1: begin
          value0 = comp_im;
          value1 = negate(comp_re);
        end
        2'd2: begin
          value0 = negate(comp_re);
          value1 = negate(comp_im);
        end
        default: begin
          value0 = negate(comp_im);
          value1 = comp_re;
        end
      endcase
    end else begin
      value0 = rotation_q[0] ? negate(comp_re) : comp_re;
      value1 = '0;
    end
  end

  // Header decoder
  logic hdr_done;
  logic hdr_readable;
  mg_blk_hdr_t hdr_decoded;
  logic signed [13:0] hdr_value0;
  logic signed [13:0] hdr_value1;

  function automatic logic signed [13:0] header_soft(logic signed [15:0] value);
    logic signed [15:0] quarter;
    quarter = value >>> 2;
    if (quarter > 16'sd8191) begin
      return 14'sd8191;
    end else if (quarter < -16'sd8191) begin
      return -14'sd8191;
    end
    return 14'(quarter);
  endfunction

  assign hdr_value0 = header_soft(value0);
  assign hdr_value1 = header_soft(value1);

  mg_dmp_hdr u_hdr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear || state_q == SEARCH),
      .valid_i   (front_valid && state_q == HEADER),
      .pair_i    (qpsk),
      .value0_i  (hdr_value0),
      .value1_i  (hdr_value1),
      .done_o    (hdr_done),
      .readable_o(hdr_readable),
      .hdr_o     (hdr_decoded)
  );

  // Estimator over the header and the first 480 body bits
  logic est_clear;
  logic est_done;
  logic est_full;
  logic [ESN0_W-1:0] est_esn0;
  logic [15:0] est_scale;
  logic [5:0] est_shift;

  mg_dmp_est u_est (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(est_clear),
      .bpsk_i (!qpsk),
      .valid_i(front_valid && (state_q == HEADER || state_q == BODY)),
      .pair_i (qpsk),
      .comp0_i(comp_re),
      .comp1_i(comp_im),
      .done_o (est_done),
      .full_o (est_full),
      .esn0_o (est_esn0),
      .scale_o(est_scale),
      .shift_o(est_shift)
  );

  // Framer state
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] length_q;
  logic length_known_q;
  logic push_body_q;
  logic [3:0] misses_q;
  logic [TAG_W-1:0] tag_q;
  logic in_block_q;
  logic prev_valid_q;
  logic [ESN0_W-1:0] use_esn0_q;
  logic [15:0] use_scale_q;
  logic [5:0] use_shift_q;
  logic [COUNT_W-1:0] bits_per_symbol;
  logic [COUNT_W-1:0] count_next;
  logic [3:0] miss_limit;
  logic hdr_pending_q;
  logic queued_q;
  logic info_held_q;
  logic header_end;
  logic trk_slipped_q;
  logic rotation_changed;

  assign bits_per_symbol = qpsk ? COUNT_W'(2) : COUNT_W'(1);
  assign count_next = count_q + bits_per_symbol;
  assign miss_limit = (cfg_i.flywheel_misses == '0) ? 4'd1 : cfg_i.flywheel_misses;
  assign header_end = front_valid && state_q == HEADER && count_next == COUNT_W'(HDR_BITS);
  assign est_clear = clear || (corr_done && (state_q == SEARCH || state_q == MARKER_CHECK));

  // A slip of the carrier loop also turns the marker, and mg_trk has counted it already
  assign rotation_changed = !differential && !trk_held_i && best_rotation != rotation_q
      && !trk_slipped_q && !trk_slip_i;

  // Codeblock length from the header
  function automatic logic [COUNT_W-1:0] block_length(mg_blk_size_e size, mg_rate_e rate);
    logic [COUNT_W-1:0] k;
    k = (size == SIZE_512) ? COUNT_W'(512) : (size == SIZE_768) ? COUNT_W'(768) : COUNT_W'(1024);
    unique case (rate)
      RATE_1_2: return k << 1;
      RATE_2_3: return k + (k >> 1);
      RATE_4_5: return k + (k >> 2);
      default:  return k;
    endcase
  endfunction

  logic info_valid;
  logic info_drop;
  logic push;
  logic abort;
  logic load_armed_q;
  logic [31:0] load_phase_q;
  logic [31:0] load_five_q;
  logic [31:0] load_header_q;
  logic [31:0] load_span_q;
  logic [1:0] load_span_valid_q;

  // Phase at the load, theta_f + F (H + 5), one sum a clock. The estimate
  // holds its outputs until the next start, and the header that takes the
  // phase is decoded long after.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_span_valid_q <= '0;
    end else begin
      load_span_valid_q <= {load_span_valid_q[0], carrier_done};
    end
  end

  always_ff @(posedge clk_i) begin
    if (carrier_done) begin
      load_five_q   <= carrier_freq + (carrier_freq <<< 2);
      load_header_q <= qpsk ? (carrier_freq <<< 4) : (carrier_freq <<< 5);
    end
    if (load_span_valid_q[0]) load_span_q <= load_five_q + load_header_q;
    if (load_span_valid_q[1]) load_phase_q <= carrier_fine + load_span_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEARCH;
      rotation_q <= '0;
      count_q <= '0;
      length_q <= '0;
      length_known_q <= 1'b0;
      push_body_q <= 1'b0;
      misses_q <= '0;
      tag_q <= '0;
      in_block_q <= 1'b0;
      prev_valid_q <= 1'b0;
      use_esn0_q <= '0;
      use_scale_q <= '0;
      use_shift_q <= 6'd1;
      hdr_pending_q <= 1'b0;
      queued_q <= 1'b0;
      info_held_q <= 1'b0;
      trk_slipped_q <= 1'b0;
      marker_lock_o <= 1'b0;
      found_o <= 1'b0;
      load_armed_q <= 1'b0;
      load_valid_o <= 1'b0;
      load_o <= '0;
      esn0_o <= '0;
      hdr_valid_o <= 1'b0;
      hdr_o <= '0;
      info_valid <= 1'b0;
      info_drop <= 1'b0;
      abort <= 1'b0;
      evt_o <= '0;
    end else begin
      hdr_valid_o <= 1'b0;
      found_o <= 1'b0;
      load_valid_o <= 1'b0;
      info_valid <= 1'b0;
      abort <= 1'b0;
      evt_o <= '0;

      // Estimates
      if (est_done && !clear) begin
        if (est_full) begin
          esn0_o <= est_esn0;
          prev_valid_q <= 1'b1;
        end
        if (est_full || !prev_valid_q) begin
          use_esn0_q  <= est_esn0;
          use_scale_q <= est_scale;
          use_shift_q <= est_shift;
        end
      end

      if (trk_slip_i) begin
        trk_slipped_q <= 1'b1;
      end

      if (push) begin
        queued_q <= 1'b1;
      end

      // Send a held block description with the first queued value
      if (info_held_q && push) begin
        info_held_q <= 1'b0;
        info_valid  <= 1'b1;
      end

      if (clear) begin
        state_q <= SEARCH;
        count_q <= '0;
        load_armed_q <= 1'b0;
        hdr_pending_q <= 1'b0;
        info_held_q <= 1'b0;
        prev_valid_q <= 1'b0;
        in_block_q <= 1'b0;
        trk_slipped_q <= 1'b0;
        if (in_block_q && queued_q) begin
          abort <= 1'b1;
        end
        if (marker_lock_o) begin
          marker_lock_o <= 1'b0;
          evt_o.marker_lost <= 1'b1;
        end
      end else begin
        // Take the rotation and the load from the estimate
        if (carrier_done) begin
          rotation_q <= differential ? 2'd0 : carrier_rotation;
          load_armed_q <= 1'b1;
          load_o.symbol <= load_symbol_q;
          load_o.freq <= carrier_freq;
          load_o.rotation <= carrier_rotation;
        end

        // Count the bits of each symbol
        if (front_valid) begin
          unique case (state_q)
            HEADER: begin
              count_q <= count_next;
              if (header_end) begin
                state_q <= BODY;
                count_q <= '0;
                length_known_q <= 1'b0;
                push_body_q <= 1'b1;
                hdr_pending_q <= 1'b1;
                queued_q <= 1'b0;
                tag_q <= tag_q + TAG_W'(1);
                in_block_q <= 1'b1;
              end
            end
            BODY: begin
              count_q <= count_next;
              if (length_known_q && count_next == length_q) begin
                state_q <= MARKER_CHECK;
                count_q <= '0;
                push_body_q <= 1'b0;
                in_block_q <= 1'b0;
              end
            end
            MARKER_CHECK: count_q <= count_next;
            default: ;
          endcase
        end

        // Describe the block to the LLR stage only once it has a queued value.
        // At low symbol rates the header is decoded before the first codeblock
        // symbol arrives, and a dropped block then queues nothing at all.
        if (hdr_done && hdr_pending_q) begin
          hdr_pending_q <= 1'b0;
          if (queued_q || push) begin
            info_valid <= 1'b1;
          end else if (hdr_readable && hdr_decoded.btype != BLK_IDLE) begin
            info_held_q <= 1'b1;
          end
          if (hdr_readable) begin
            hdr_valid_o <= 1'b1;
            hdr_o.hdr <= hdr_decoded;
            hdr_o.esn0 <= use_esn0_q;
            evt_o.hdr_ok <= 1'b1;
            info_drop <= hdr_decoded.btype == BLK_IDLE;
            length_q <= block_length(hdr_decoded.size, hdr_decoded.rate);
            length_known_q <= 1'b1;
            if (hdr_decoded.btype == BLK_IDLE) begin
              push_body_q <= 1'b0;
            end
            if (load_armed_q) begin
              load_armed_q <= 1'b0;
              load_valid_o <= 1'b1;
              load_o.phase <= load_phase_q;
              load_o.refine <= hdr_decoded.btype == BLK_IDLE && hdr_decoded.rate == RATE_UNCODED
                  && hdr_decoded.size == SIZE_512;
            end
          end else begin
            load_armed_q <= 1'b0;
            evt_o.hdr_bad <= 1'b1;
            info_drop <= 1'b1;
            state_q <= SEARCH;
            count_q <= '0;
            push_body_q <= 1'b0;
            in_block_q <= 1'b0;
            prev_valid_q <= 1'b0;
            marker_lock_o <= 1'b0;
            evt_o.marker_lost <= 1'b1;
          end
        end

        // Marker decisions, taken before the next symbol arrives
        if (corr_done) begin
          if (state_q == SEARCH && marker_hit) begin
            found_o <= 1'b1;
            state_q <= HEADER;
            count_q <= '0;
            rotation_q <= differential ? 2'd0 : best_rotation;
            misses_q <= '0;
            trk_slipped_q <= 1'b0;
            if (!marker_lock_o) begin
              marker_lock_o <= 1'b1;
              evt_o.marker_lock <= 1'b1;
            end
          end else if (state_q == MARKER_CHECK && count_q == COUNT_W'(MARKER_BITS)) begin
            trk_slipped_q <= 1'b0;
            if (marker_hit) begin
              state_q <= HEADER;
              count_q <= '0;
              rotation_q <= differential ? 2'd0 : best_rotation;
              misses_q <= '0;
              evt_o.slip <= rotation_changed;
            end else if (misses_q + 4'd1 >= miss_limit) begin
              state_q <= SEARCH;
              count_q <= '0;
              misses_q <= '0;
              prev_valid_q <= 1'b0;
              marker_lock_o <= 1'b0;
              evt_o.marker_lost <= 1'b1;
            end else begin
              state_q  <= HEADER;
              count_q  <= '0;
              misses_q <= misses_q + 4'd1;
            end
          end
        end
      end
    end
  end

  assign searching_o = evt_o.marker_lost;
  assign leave_search = evt_o.marker_lost;

  // Queue body values for the LLR stage
  assign push = front_valid && state_q == BODY && push_body_q && !clear
      && !(length_known_q && count_q >= length_q);

  mg_dmp_llr u_llr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push),
      .push_tag_i   (tag_q),
      .push_first_i (count_q == '0),
      .push_pair_i  (qpsk),
      .push_value0_i(value0),
      .push_value1_i(value1),
      .info_valid_i (info_valid),
      .info_tag_i   (tag_q),
      .info_drop_i  (info_drop),
      .info_blk_i   (hdr_o),
      .info_length_i(length_q),
      .info_scale_i (use_scale_q),
      .info_shift_i (use_shift_q),
      .abort_i      (abort),
      .abort_tag_i  (tag_q),
      .blk_valid_o  (blk_valid_o),
      .blk_o        (blk_o),
      .llr_valid_o  (llr_valid_o),
      .llr_o        (llr_o),
      .llr_last_o   (llr_last_o),
      .blk_abort_o  (blk_abort_o)
  );

  `MG_ASSERT_NEVER(marker_decision_late,
                   corr_done && front_valid && (state_q == SEARCH || state_q == MARKER_CHECK),
                   clk_i, rst_ni)
  `MG_ASSERT_NEVER(feed_overrun, feed && search_count - feed_next_q > LOAD_SYMBOL_W'(64), clk_i,
                   rst_ni)
  `MG_ASSERT_NEVER(load_phase_early, hdr_done && load_armed_q && |load_span_valid_q, clk_i, rst_ni)
  `MG_ASSERT_NEVER(header_decision_late, hdr_pending_q && state_q == BODY && count_q >= 12'd64,
                   clk_i, rst_ni)
  `MG_ASSERT(lock_matches_state, marker_lock_o == (state_q != SEARCH), clk_i, rst_ni)
  `MG_ASSERT(info_after_value, !info_valid || queued_q, clk_i, rst_ni)
  `MG_ASSERT_NEVER(slip_unlocked, evt_o.slip && (!marker_lock_o || state_q != HEADER), clk_i,
                   rst_ni)
  `MG_ASSERT_NEVER(slip_differential, evt_o.slip && differential, clk_i, rst_ni)
  `MG_ASSERT_NEVER(slip_counted_twice, evt_o.slip && $past(trk_slip_i), clk_i, rst_ni)

endmodule
