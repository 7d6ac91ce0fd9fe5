// Voted register for the synthesis check

module mg_tmr_survival (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       en_i,
    input  logic [7:0] d_i,
    output logic [7:0] q_o,
    output logic       mismatch_o
);

  mg_tmr_reg #(
      .WIDTH      (8),
      .RESET_VALUE(8'hA5)
  ) u_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (en_i),
      .d_i       (d_i),
      .q_o       (q_o),
      .mismatch_o(mismatch_o)
  );

endmodule
