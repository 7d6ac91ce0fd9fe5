// Received session words and sender airtime

`include "mg_assert.svh"

module mg_mac_words
  import mg_pkg::*;
  import mg_mac_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   rx_cw_valid_i,
    input  logic        [CW_W-1:0] rx_cw_i,
    // a complete proposal, valid for one clock
    output logic                   proposal_valid_o,
    output proposal_t              proposal_o,
    // parameters in use, for the airtime terms
    input  mg_phy_cfg_t            tx_phy_i,
    input  mg_phy_cfg_t            rx_phy_i,
    output logic        [    23:0] airtime_us_o,
    output logic        [    23:0] plcw_floor_us_o,
    output logic                   upset_o
);

  localparam int unsigned PARTS = 6;

  typedef struct packed {
    logic [2:0]       part;
    logic [1:0]       tag;
    mg_session_t      session;
    logic [4:0][15:0] data;
  } collect_t;

  typedef struct packed {
    logic [13:0] tx_factor;
    logic [13:0] rx_factor;
    logic [7:0]  tx_rate;
    logic [7:0]  rx_rate;
    logic [21:0] tx_product;
    logic [21:0] rx_product;
    logic [23:0] airtime_us;
  } airtime_t;

  collect_t                 collect_q;
  collect_t                 collect_d;
  airtime_t                 airtime_q;
  airtime_t                 airtime_d;
  logic        [ 2:0]       part_q;
  logic        [ 1:0]       tag_q;
  mg_session_t              session_q;
  logic        [ 4:0][15:0] data_q;
  logic                     assembled;
  logic        [ 1:0]       tag;
  logic        [ 2:0]       part;
  logic        [15:0]       data;
  logic                     caller_small;
  logic                     fwd_ok;
  logic                     rev_ok;
  logic        [ 7:0]       fwd_rate;
  logic        [ 7:0]       rev_rate;
  logic        [22:0]       sum;

  // An upset copy is outvoted and written back by the register itself
  logic                     collect_mismatch;
  logic                     airtime_mismatch;

  assign tag  = rx_cw_i[23:22];
  assign part = rx_cw_i[21:19];
  assign data = rx_cw_i[15:0];

  // Collect the six parts of a proposal in order; other words may fall between
  always_comb begin
    collect_d = collect_q;
    if (rx_cw_valid_i && rx_cw_i[31:28] == CW_PROPOSAL) begin
      if (part == 3'd0) begin
        collect_d.part    = 3'd1;
        collect_d.tag     = tag;
        collect_d.session = rx_cw_i[27:24];
        collect_d.data[0] = data;
      end else if (part == part_q && tag == tag_q && rx_cw_i[27:24] == session_q
                   && part < 3'(PARTS)) begin
        collect_d.part = (part == 3'(PARTS - 1)) ? 3'd0 : part_q + 1'b1;
        if (part < 3'(PARTS - 1)) collect_d.data[part] = data;
      end else begin
        collect_d.part = '0;
      end
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(collect_t))
  ) u_collect (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (collect_d),
      .q_o       (collect_q),
      .mismatch_o(collect_mismatch)
  );

  assign part_q = collect_q.part;
  assign tag_q = collect_q.tag;
  assign session_q = collect_q.session;
  assign data_q = collect_q.data;

  assign assembled = rx_cw_valid_i && rx_cw_i[31:28] == CW_PROPOSAL
                  && part == 3'(PARTS - 1) && part_q == 3'(PARTS - 1) && tag == tag_q
                  && rx_cw_i[27:24] == session_q;

  // Convert a divisor of the other build: 25 k in the large build is 4 k in
  // the small one
  function automatic logic [8:0] convert(logic [7:0] rate, logic from_small);
    logic [8:0] result;
    result = '0;
    if (from_small == IS_SMALL) begin
      result = {1'b1, rate};
    end else begin
      for (int k = 1; k <= SHARED_RATES; k++) begin
        if (from_small && rate == 8'(SMALL_STEP * k)) result = {1'b1, 8'(LARGE_STEP * k)};
        if (!from_small && rate == 8'(LARGE_STEP * k)) result = {1'b1, 8'(SMALL_STEP * k)};
      end
    end
    if (result[7:0] == '0 || 32'(result[7:0]) > RATE_DIV_MAX) result[8] = 1'b0;
    return result;
  endfunction

  assign caller_small = data_q[0][2];
  assign {fwd_ok, fwd_rate} = convert(data_q[0][15:8], caller_small);
  assign {rev_ok, rev_rate} = convert(data_q[1][15:8], caller_small);

  always_comb begin
    proposal_o = '0;
    proposal_o.session = session_q;
    proposal_o.tag = tag_q;
    proposal_o.params.fwd = '{
        chan_freq: {data_q[3], data_q[2]},
        rate_div: fwd_rate,
        modulation: mg_mod_e'(data_q[0][7:6]),
        rolloff: mg_rolloff_e'(data_q[0][5:4])
    };
    proposal_o.params.rev = '{
        chan_freq: {data, data_q[4]},
        rate_div: rev_rate,
        modulation: mg_mod_e'(data_q[1][7:6]),
        rolloff: mg_rolloff_e'(data_q[1][5:4])
    };
    proposal_o.params.full_duplex = data_q[0][3];
    proposal_o.params.hailing = 1'b0;
    proposal_o.usable = fwd_ok && rev_ok && data_q[0][5:4] != 2'd3 && data_q[1][5:4] != 2'd3;
  end
  assign proposal_valid_o = assembled;

  // Airtime terms of the sender timeout, three clocks after a change
  function automatic logic [13:0] airtime(mg_mod_e modulation);
    return (modulation == MOD_BPSK || modulation == MOD_DBPSK) ? 14'(AIRTIME_BPSK)
                                                               : 14'(AIRTIME_QPSK);
  endfunction

  always_comb begin
    airtime_d.tx_factor  = airtime(tx_phy_i.modulation);
    airtime_d.rx_factor  = airtime(rx_phy_i.modulation);
    airtime_d.tx_rate    = tx_phy_i.rate_div;
    airtime_d.rx_rate    = rx_phy_i.rate_div;
    airtime_d.tx_product = airtime_q.tx_factor * airtime_q.tx_rate;
    airtime_d.rx_product = airtime_q.rx_factor * airtime_q.rx_rate;
    // the largest sum, 2 x 8,856 x 255, fits in 23 bits
    airtime_d.airtime_us = 24'(sum);
  end
  assign sum = {1'b0, airtime_q.tx_product} + {1'b0, airtime_q.rx_product};

  mg_tmr_reg #(
      .WIDTH($bits(airtime_t))
  ) u_airtime (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (airtime_d),
      .q_o       (airtime_q),
      .mismatch_o(airtime_mismatch)
  );

  assign airtime_us_o = airtime_q.airtime_us;

  // A quarter of the transmit airtime term, about four of the longest blocks
  assign plcw_floor_us_o = 24'(airtime_q.tx_product[21:2]);

  // Zero bits of the proposal words, and the channel and roll-off, which do
  // not change the airtime
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^data_q[0][1:0] ^ ^data_q[1][3:0] ^ ^rx_cw_i[18:16] ^ ^tx_phy_i.chan_freq
                ^ ^rx_phy_i.chan_freq ^ ^tx_phy_i.rolloff ^ ^rx_phy_i.rolloff;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gather the upsets of the voted registers
  mg_tmr_gather #(
      .REGISTERS(2)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i({collect_mismatch, airtime_mismatch}),
      .upset_o   (upset_o)
  );

  `MG_ASSERT(part_bound, part_q < 3'(PARTS), clk_i, rst_ni)

endmodule
