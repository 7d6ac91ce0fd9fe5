// Upset injection into one copy of a voted register

// Injectors by instance path, for callers inside classes
package mg_tmr_upset_pkg;
  virtual class injector;
    pure virtual function void arm_bit(int unsigned bit_index);
  endclass

  injector injectors[string];
endpackage

module mg_tmr_upset #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic [WIDTH-1:0] value_i
);

  logic [WIDTH-1:0] pending = '0;
  logic [WIDTH-1:0] flipped;

  // Invert the bits of a mask after the next rising edge
  function automatic void arm(logic [WIDTH-1:0] mask);
    pending = pending | mask;
  endfunction

  function automatic void arm_bit(int unsigned bit_index);
    pending[bit_index] = 1'b1;
  endfunction

  // Register this injector by its path. The top-level probe reaches it here,
  // because Verilator finds no bound instance from a method of a class in
  // some parameter sets of mg_tmr_reg.
  class path_injector extends mg_tmr_upset_pkg::injector;
    function void arm_bit(int unsigned bit_index);
      pending[bit_index] = 1'b1;
    endfunction
  endclass

  initial begin
    static path_injector handle = new();
    mg_tmr_upset_pkg::injectors[$sformatf("%m")] = handle;
  end

  // Deposit the inverted value 1 ps after the edge, once the copy's own write
  // has settled. The force is released at once, so the copy holds the wrong
  // value until its flip-flop writes it again at the next edge.
  always @(posedge clk_i) begin
    if (pending != '0) begin
      #1ps;
      flipped = value_i ^ pending;
      pending = '0;
      force mg_tmr_copy.value_q = flipped;
      release mg_tmr_copy.value_q;
    end
  end

endmodule

bind mg_tmr_copy mg_tmr_upset #(
    .WIDTH(WIDTH)
) u_upset (
    .clk_i  (clk_i),
    .value_i(value_q)
);
