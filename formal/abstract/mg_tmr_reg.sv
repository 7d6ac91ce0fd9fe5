// Voted register as one copy

`ifdef FORMAL

// Hold one copy. Without upsets the three copies and the vote give the same
// value, and the proofs are about the logic around the register, so they
// leave the triplication out to keep the state small.
module mg_tmr_reg #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             mismatch_o
);

  logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= RESET_VALUE;
    end else if (en_i) begin
      value_q <= d_i;
    end
  end

  assign q_o        = value_q;
  assign mismatch_o = 1'b0;

endmodule

`endif
