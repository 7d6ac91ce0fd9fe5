// SECDED decoder with free results

`ifdef FORMAL

// Keep the valid pipeline and leave data and flags free. The read data is
// already free, so this only widens what the proofs cover, and it avoids the
// $onehot call that the proof front end cannot read.
module mg_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    parameter  int unsigned STAGES  = 1,
    localparam int unsigned CHECK_W = mg_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [CODE_W-1:0] code_i,
    output logic              valid_o,
    output logic [DATA_W-1:0] data_o,
    output logic              sec_o,
    output logic              ded_o
);

  (* anyseq *)logic [DATA_W-1:0] data_value;
  (* anyseq *)logic              sec_value;
  (* anyseq *)logic              ded_value;
  logic [       2:0] valid_q;

  // Delay valid by the decoder stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  assign valid_o = (STAGES == 0) ? valid_i : valid_q[STAGES-1];
  assign data_o  = data_value;
  assign sec_o   = valid_o && sec_value;
  assign ded_o   = valid_o && ded_value;

endmodule

`endif
