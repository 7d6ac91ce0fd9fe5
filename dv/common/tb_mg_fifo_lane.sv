// FIFO test lane

module tb_mg_fifo_lane #(
    parameter string       NAME          = "fifo",
    parameter int unsigned DEPTH         = 4,
    parameter int unsigned WIDTH         = 8,
    parameter int unsigned FLOP_MAX_BITS = 4096,
    parameter int unsigned POP_LATENCY   = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned push_rate_i,
    input  int unsigned pop_rate_i,
    output int unsigned pops_o,
    output int unsigned fulls_o,
    output int unsigned errors_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  bit pushed_last;
  bit reset_seen;
  int unsigned cycles_out_of_reset;
  int unsigned waiting;

  mg_fifo #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned offset = 0; offset < WIDTH; offset += 32) begin
      value = WIDTH'({value, $urandom});
    end
    return value;
  endfunction

  task automatic fail(string what);
    errors_o++;
    $error("%s: %s", NAME, what);
  endtask

  initial begin
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    pops_o = 0;
    fulls_o = 0;
    errors_o = 0;
    pushed_last = 1'b0;
    reset_seen = 1'b0;
    cycles_out_of_reset = 0;
    waiting = 0;
  end

  // Drive on the falling edge. A push stays offered until it is taken, and
  // both sides offer during reset so the first clock after it is an access.
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      push_valid = 1'b1;
      push_data  = random_data();
      pop_ready  = 1'b1;
    end else begin
      if (!push_valid || pushed_last) begin
        push_valid = $urandom_range(99) < push_rate_i;
        push_data  = random_data();
      end
      pop_ready = $urandom_range(99) < pop_rate_i;
    end
  end

  // Drop the model when reset is asserted
  always @(negedge rst_ni) begin
    model.delete();
    reset_seen = 1'b1;
  end

  // Check on the rising edge, from the first reset on
  always @(posedge clk_i) begin
    pushed_last = 1'b0;
    if (reset_seen && !rst_ni) begin
      cycles_out_of_reset = 0;
      if (push_ready || pop_valid) begin
        fail("handshake offered in reset");
      end
    end else if (reset_seen) begin
      if (count != COUNT_W'(model.size())) begin
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      end
      if (push_ready && model.size() >= DEPTH) begin
        fail("ready while full");
      end
      if (!push_ready && model.size() < DEPTH && cycles_out_of_reset > 0) begin
        fail("not ready with room left");
      end
      if (pop_valid && model.size() == 0) begin
        fail("valid while empty");
      end
      waiting = (model.size() != 0 && !pop_valid) ? waiting + 1 : 0;
      if (waiting > POP_LATENCY) begin
        fail("entry not offered in time");
      end
      if (model.size() == DEPTH) begin
        fulls_o++;
      end

      if (pop_valid && pop_ready) begin
        if (model.size() != 0) begin
          logic [WIDTH-1:0] expected;
          expected = model.pop_front();
          if (pop_data !== expected) begin
            fail($sformatf("popped %h, expected %h", pop_data, expected));
          end
        end
        pops_o++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
        pushed_last = 1'b1;
      end
      cycles_out_of_reset++;
    end
  end

endmodule
