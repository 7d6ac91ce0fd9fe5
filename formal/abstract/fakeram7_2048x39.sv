// Frame store macro with free read data

`ifdef FORMAL

// Return any value on every read, because the proofs are about ownership and
// must hold whatever the memory holds, including double errors
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  (* anyseq *) logic [38:0] read_value;

  assign rd_out = read_value;

endmodule

`endif
