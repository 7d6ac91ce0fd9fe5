// Synchronous FIFO

`include "mg_assert.svh"

module mg_fifo #(
    parameter  int unsigned DEPTH         = 4,
    parameter  int unsigned WIDTH         = 8,
    parameter  int unsigned FLOP_MAX_BITS = mg_ram_pkg::FLOP_MAX_BITS,
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output logic [  WIDTH-1:0] pop_data_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_RAM = DEPTH * WIDTH > FLOP_MAX_BITS;

  `MG_ASSERT_INIT(size_legal, DEPTH >= 1 && WIDTH >= 1)

  logic active_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Refuse pushes in reset and in the first clock after it, so that ready
  // never comes straight from the reset pin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign push_ready_o = active_q && count_q != COUNT_W'(DEPTH);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Entry count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign count_o = count_q;

  if (!USE_RAM) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (pop) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= push_data_i;
      end
    end

    assign pop_valid_o = count_q != '0;
    assign pop_data_o  = mem_q[rd_ptr_q];
  end else begin : g_ram
    // The RAM reads one clock late, so a two-entry output buffer is read
    // ahead from it. A push goes straight to that buffer while the RAM and the
    // read in flight are empty.
    localparam int unsigned OUT_SLOTS = 2;

    logic [WIDTH-1:0] out_data_q[OUT_SLOTS];
    logic out_head_q;
    logic [1:0] out_count_q;
    logic [COUNT_W-1:0] ram_count_q;
    logic read_pending_q;
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;
    logic [WIDTH-1:0] ram_rd_data;
    logic [1:0] out_used;
    logic bypass;
    logic ram_write;
    logic ram_read;
    logic out_write;
    logic out_tail;

    assign out_used = out_count_q + 2'(read_pending_q);
    assign bypass = push && ram_count_q == '0 && !read_pending_q
        && (out_count_q != 2'(OUT_SLOTS) || pop);
    assign ram_write = push && !bypass;
    assign ram_read = ram_count_q != '0 && (out_used != 2'(OUT_SLOTS) || pop);
    assign out_write = bypass || read_pending_q;
    assign out_tail = out_head_q ^ out_count_q[0];

    mg_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (ram_read),
        .rd_addr_i(rd_ptr_q),
        .rd_data_o(ram_rd_data),
        .wr_en_i  (ram_write),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(push_data_i)
    );

    // RAM side
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (ram_read) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        if (ram_write && !ram_read) begin
          ram_count_q <= ram_count_q + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_q <= ram_count_q - 1'b1;
        end
        read_pending_q <= ram_read;
      end
    end

    // Output buffer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_head_q  <= 1'b0;
        out_count_q <= '0;
      end else begin
        if (pop) begin
          out_head_q <= !out_head_q;
        end
        if (out_write && !pop) begin
          out_count_q <= out_count_q + 1'b1;
        end else if (pop && !out_write) begin
          out_count_q <= out_count_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_write) begin
        out_data_q[out_tail] <= read_pending_q ? ram_rd_data : push_data_i;
      end
    end

    assign pop_valid_o = out_count_q != '0;
    assign pop_data_o  = out_data_q[out_head_q];

    `MG_ASSERT(count_consistent,
               count_q == ram_count_q + COUNT_W'(read_pending_q) + COUNT_W'(out_count_q), clk_i,
               rst_ni)
    `MG_ASSERT(buffer_bounded, out_used <= 2'(OUT_SLOTS), clk_i, rst_ni)
    `MG_ASSERT_NEVER(buffer_overwrite, out_write && out_count_q == 2'(OUT_SLOTS) && !pop, clk_i,
                     rst_ni)
  end

  `MG_ASSERT_KNOWN(push_valid_known, push_valid_i, clk_i, rst_ni)
  `MG_ASSERT_KNOWN(pop_ready_known, pop_ready_i, clk_i, rst_ni)
  `MG_ASSERT_NEVER(overflow, push && count_q == COUNT_W'(DEPTH), clk_i, rst_ni)
  `MG_ASSERT_NEVER(underflow, pop && count_q == '0, clk_i, rst_ni)
  if (2 ** COUNT_W - 1 != DEPTH) begin : g_count_check
    `MG_ASSERT(count_bounded, count_q <= COUNT_W'(DEPTH), clk_i, rst_ni)
  end
  `MG_ASSERT(pop_held, pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o), clk_i,
             rst_ni)

endmodule
