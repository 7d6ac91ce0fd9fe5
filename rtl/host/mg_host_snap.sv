// Snapshot window

`include "mg_assert.svh"

module mg_host_snap
  import mg_pkg::*;
  import mg_host_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              capture_i,
    input  logic                              release_i,
    input  mg_dfe_snap_t                      dfe_snap_i,
    input  mg_trk_snap_t                      trk_snap_i,
    input  logic                              sym_valid_i,
    input  mg_cplx_t                          sym_i,
    input  logic                              rd_valid_i,
    input  logic                              rd_sym_i,
    input  logic         [SNAP_SYM_IDX_W-1:0] rd_index_i,
    output logic         [              31:0] rd_data_o
);

  localparam int unsigned SCALARS = 5 + SNAP_TAPS;

  logic                                    frozen_q;
  mg_dfe_snap_t                            dfe_q;
  mg_trk_snap_t                            trk_q;
  logic         [     SNAP_SYMS-1:0][31:0] sym_q;
  logic         [SNAP_SYM_IDX_W-1:0]       sym_next_q;
  logic         [       SCALARS-1:0][31:0] scalar;

  // Capture wins when both commands come in one write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q <= 1'b0;
    end else if (capture_i) begin
      frozen_q <= 1'b1;
    end else if (release_i) begin
      frozen_q <= 1'b0;
    end
  end

  // Follow the sources while released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_q <= '0;
      trk_q <= '0;
    end else if (!frozen_q) begin
      dfe_q <= dfe_snap_i;
      trk_q <= trk_snap_i;
    end
  end

  // Ring of the last equalized symbols, sym_next_q is the oldest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_q      <= '0;
      sym_next_q <= '0;
    end else if (sym_valid_i && !frozen_q) begin
      sym_q[sym_next_q] <= {sym_i.im, sym_i.re};
      sym_next_q        <= sym_next_q + 1'b1;
    end
  end

  function automatic int unsigned scalar_index(mg_reg_addr_t addr);
    mg_reg_addr_t index;
    index = (addr - REG_SNAP_AGC) >> 2;
    return 32'(index);
  endfunction

  always_comb begin
    scalar[scalar_index(REG_SNAP_AGC)] = 32'(dfe_q.agc_gain);
    scalar[scalar_index(REG_SNAP_NCO)] = dfe_q.nco_freq;
    scalar[scalar_index(REG_SNAP_TIMING)] = 32'(trk_q.timing_mu);
    scalar[scalar_index(REG_SNAP_TIMING_FREQ)] = {8'd0, trk_q.timing_freq};
    scalar[scalar_index(REG_SNAP_CARRIER_FREQ)] = {8'd0, trk_q.carrier_freq};
    for (int unsigned k = 0; k < SNAP_TAPS; k++) begin
      scalar[scalar_index(REG_SNAP_TAP)+k] = {trk_q.eq_taps[k].im, trk_q.eq_taps[k].re};
    end
  end

  // Register read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_o <= '0;
    end else if (rd_valid_i) begin
      if (rd_sym_i) begin
        rd_data_o <= sym_q[sym_next_q+rd_index_i];
      end else if (rd_index_i < SNAP_SYM_IDX_W'(SCALARS)) begin
        rd_data_o <= scalar[rd_index_i];
      end else begin
        rd_data_o <= '0;
      end
    end
  end

  `MG_ASSERT_KNOWN(commands_known, {capture_i, release_i, sym_valid_i}, clk_i, rst_ni)

endmodule
