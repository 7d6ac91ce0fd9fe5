// Unread start value of the lock count

module mg_trk_carrier_unread
  import mg_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              start_i,
    input logic             [RATE_DIV_W-1:0] rate_div_i,
    input logic                              bpsk_i,
    input logic                              pd_valid_i,
    input logic signed      [          17:0] phase_error_i,
    input logic                              good_i,
    input logic             [           3:0] kp_i,
    input logic             [           3:0] ki_i,
    input logic             [          15:0] lock_threshold_i,
    input logic             [          15:0] lock_symbols_i,
    input logic                              load_valid_i,
    input mg_carrier_load_t                  load_i,
    input logic                              searching_i,
    input logic                              refine_valid_i,
    input logic signed      [          31:0] refine_phase_i,
    input logic signed      [          31:0] refine_late_phase_i,
    input logic signed      [          31:0] refine_freq_i
);

  logic                    held;
  logic                    open_start;
  logic        [      1:0] rotation;
  logic signed [     15:0] cos_value;
  logic signed [     15:0] sin_value;
  logic                    lock;
  logic                    loss;
  logic                    slip;
  logic                    freq_valid;
  logic signed [NCO_W-1:0] freq_adj;
  logic signed [     23:0] freq;

  // Start in reset, and let reset return at any clock
  logic                    started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Mark the lock count written by a start until a hold or a load clears it
  logic stale_q;
  logic cleared;
  logic read;

  assign cleared = u_dut.apply || u_dut.hold;
  assign read = !start_i && !cleared && u_dut.pipe_q[0] && u_dut.directed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (start_i) begin
      stale_q <= 1'b1;
    end else if (cleared) begin
      stale_q <= 1'b0;
    end
  end

  // The count written by a start is never read
  start_count_unread :
  assert property (@(posedge clk_i) !rst_ni || !(stale_q && read));

  // A start leaves the loop held, where the open mode's wait is clear
  lemma_held :
  assert property (@(posedge clk_i) !rst_ni || !stale_q || u_dut.held_o && !u_dut.waiting_q);

  mg_trk_carrier u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .rate_div_i         (rate_div_i),
      .bpsk_i             (bpsk_i),
      .pd_valid_i         (pd_valid_i),
      .phase_error_i      (phase_error_i),
      .good_i             (good_i),
      .kp_i               (kp_i),
      .ki_i               (ki_i),
      .lock_threshold_i   (lock_threshold_i),
      .lock_symbols_i     (lock_symbols_i),
      .load_valid_i       (load_valid_i),
      .load_i             (load_i),
      .searching_i        (searching_i),
      .refine_valid_i     (refine_valid_i),
      .refine_phase_i     (refine_phase_i),
      .refine_late_phase_i(refine_late_phase_i),
      .refine_freq_i      (refine_freq_i),
      .held_o             (held),
      .open_start_o       (open_start),
      .rotation_o         (rotation),
      .cos_o              (cos_value),
      .sin_o              (sin_value),
      .lock_o             (lock),
      .loss_o             (loss),
      .slip_o             (slip),
      .freq_valid_o       (freq_valid),
      .freq_adj_o         (freq_adj),
      .freq_o             (freq)
  );

endmodule
