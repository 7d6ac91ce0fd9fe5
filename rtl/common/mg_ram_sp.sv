// Single-port RAM

`include "mg_assert.svh"

module mg_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    // The area rule picks the macro unless the instance names one
    parameter  int          MACRO  = mg_ram_pkg::pick_sp(DEPTH, WIDTH),
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `MG_ASSERT_INIT(size_legal, DEPTH >= 1 && WIDTH >= 1)
  `MG_ASSERT_INIT(macro_legal, MACRO >= mg_ram_pkg::NO_MACRO && MACRO < mg_ram_pkg::SP_MACROS)

  if (MACRO == mg_ram_pkg::NO_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    localparam int unsigned MACRO_DEPTH = mg_ram_pkg::sp_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = mg_ram_pkg::sp_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [2**ROW_W-1:0][COLS*MACRO_WIDTH-1:0] rdata_rows;
    logic unused_rdata;

    // Split the address into tile row and macro address
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr_i >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end
    assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata_i);

    // Rows past the last tile read as zero
    if (2 ** ROW_W > ROWS) begin : g_spare_rows
      assign rdata_rows[2**ROW_W-1:ROWS] = '0;
    end

    // Pick the row that was read
    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (req_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign rdata_o = rdata_rows[read_row_q][WIDTH-1:0];
    end else begin : g_read_wire
      assign rdata_o = rdata_rows[0][WIDTH-1:0];
    end

    assign unused_rdata = ^rdata_rows;

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = req_i && row == ROW_W'(r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          mg_ram_pkg::FAKERAM7_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          mg_ram_pkg::FAKERAM7_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          mg_ram_pkg::FAKERAM7_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          mg_ram_pkg::FAKERAM7_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          mg_ram_pkg::FAKERAM7_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          mg_ram_pkg::FAKERAM7_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          mg_ram_pkg::FAKERAM7_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          mg_ram_pkg::FAKERAM7_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          mg_ram_pkg::FAKERAM7_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end
  end

  // Interface checks
  `MG_ASSERT_KNOWN(req_known, req_i, clk_i, rst_ni)
  `MG_ASSERT(access_known, !req_i || !$isunknown({we_i, addr_i}), clk_i, rst_ni)
  if (2 ** ADDR_W != DEPTH) begin : g_range_check
    `MG_ASSERT(addr_in_range, !req_i || addr_i <= ADDR_W'(DEPTH - 1), clk_i, rst_ni)
  end

endmodule
