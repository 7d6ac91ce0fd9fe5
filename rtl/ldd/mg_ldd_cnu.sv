// Min-sum check-node accumulation and row records

`include "mg_assert.svh"

module mg_ldd_cnu
  import mg_pkg::*;
  import mg_ldd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    // one pass of variable-to-check values
    input  logic                            pass_valid_i,
    input  entry_t                          pass_entry_i,
    input  logic   [  LANES-1:0][MAG_W-1:0] pass_mag_i,
    input  logic   [  LANES-1:0]            pass_sign_i,
    input  logic   [  LANES-1:0]            pass_lane_valid_i,
    // finished row, in the clock after its last pass
    output logic                            fin_valid_o,
    output logic   [QFIFO_W-1:0]            fin_passes_o,
    output logic                            fin_iter_last_o,
    output rec_t   [ ZC_MAX-1:0]            fin_rec_o,
    // records of the previous iteration
    input  logic   [LAYER_W-1:0]            rec_rd_row_i,
    output rec_t   [ ZC_MAX-1:0]            rec_rd_data_o
);

  cnu_t [SLOTS-1:0] state_q;
  rec_t [LAYERS-1:0][ZC_MAX-1:0] record;
  logic [QFIFO_W-1:0] passes_q;
  logic [QFIFO_W-1:0] passes_next;
  logic fin_pending_q;
  logic [LAYER_W-1:0] fin_row_q;
  logic fin_iter_last_q;
  logic unused_entry;

  // The column and shift fields are for the write-back
  assign unused_entry = ^{pass_entry_i.col, pass_entry_i.ishift, pass_entry_i.first_in_row};

  // Track both minima, the first one's index and the sign parity
  always_ff @(posedge clk_i) begin
    for (int unsigned pass = 0; pass < PASSES_MAX; pass++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        cnu_t old;
        cnu_t updated;
        old = pass_entry_i.first_in_row ? CNU_INIT : state_q[pass*LANES+lane];
        updated = old;
        if (pass_mag_i[lane] < old.min1) begin
          updated.min2 = old.min1;
          updated.min1 = pass_mag_i[lane];
          updated.idx  = pass_entry_i.k;
        end else if (pass_mag_i[lane] < old.min2) begin
          updated.min2 = pass_mag_i[lane];
        end
        updated.parity = old.parity ^ pass_sign_i[lane];
        if (pass_valid_i && pass_entry_i.pass == PASS_W'(pass) && pass_lane_valid_i[lane]) begin
          state_q[pass*LANES+lane] <= updated;
        end
      end
    end
  end

  // Count the passes of the row
  assign passes_next = (pass_entry_i.first_in_row && pass_entry_i.pass == '0) ? QFIFO_W'(1) :
      passes_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q <= '0;
      fin_pending_q <= 1'b0;
      fin_row_q <= '0;
      fin_iter_last_q <= 1'b0;
      fin_passes_o <= '0;
    end else begin
      fin_pending_q <= 1'b0;
      if (pass_valid_i && !flush_i) begin
        passes_q <= passes_next;
        if (pass_entry_i.last_in_row && pass_entry_i.last_pass) begin
          fin_pending_q <= 1'b1;
          fin_row_q <= pass_entry_i.row;
          fin_iter_last_q <= pass_entry_i.iter_last;
          fin_passes_o <= passes_next;
        end
      end
    end
  end

  // Normalize the finished row
  always_comb begin
    for (int unsigned lane = 0; lane < ZC_MAX; lane++) begin
      fin_rec_o[lane].min1 = normalize(state_q[lane].min1);
      fin_rec_o[lane].min2 = normalize(state_q[lane].min2);
      fin_rec_o[lane].idx = state_q[lane].idx;
      fin_rec_o[lane].parity = state_q[lane].parity;
    end
  end

  assign fin_valid_o = fin_pending_q && !flush_i;
  assign fin_iter_last_o = fin_iter_last_q;

  // Keep one record bank per layer
  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    rec_t [ZC_MAX-1:0] record_q;

    always_ff @(posedge clk_i) begin
      if (fin_valid_o && fin_row_q == LAYER_W'(layer)) begin
        record_q <= fin_rec_o;
      end
    end

    assign record[layer] = record_q;
  end

  always_comb begin
    rec_rd_data_o = '0;
    for (int unsigned layer = 0; layer < LAYERS; layer++) begin
      if (rec_rd_row_i == LAYER_W'(layer)) begin
        rec_rd_data_o = record[layer];
      end
    end
  end

  `MG_ASSERT_KNOWN(pass_valid_known, pass_valid_i, clk_i, rst_ni)
  `MG_ASSERT(row_in_range, !fin_valid_o || fin_row_q < LAYER_W'(LAYERS), clk_i, rst_ni)
  `MG_ASSERT(passes_bounded, !pass_valid_i || passes_next <= QFIFO_W'(QFIFO_DEPTH), clk_i, rst_ni)

endmodule
