// One-read one-write RAM

`include "mg_assert.svh"

module mg_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  localparam int MACRO = mg_ram_pkg::pick_rf(DEPTH, WIDTH);

  `MG_ASSERT_INIT(size_legal, DEPTH >= 1 && WIDTH >= 1)

  if (MACRO == mg_ram_pkg::NO_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end else begin : g_macro
    localparam int unsigned MACRO_DEPTH = mg_ram_pkg::rf_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = mg_ram_pkg::rf_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [COLS*MACRO_WIDTH-1:0] wr_data_wide;
    logic [2**ROW_W-1:0][COLS*MACRO_WIDTH-1:0] rd_data_rows;
    logic unused_rd_data;

    // Split the addresses into tile row and macro address
    assign macro_rd_addr = MACRO_ADDR_W'(rd_addr_i);
    assign macro_wr_addr = MACRO_ADDR_W'(wr_addr_i);
    if (ROWS > 1) begin : g_rows
      assign rd_row = ROW_W'(rd_addr_i >> MACRO_ADDR_W);
      assign wr_row = ROW_W'(wr_addr_i >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end
    assign wr_data_wide = (COLS * MACRO_WIDTH)'(wr_data_i);

    // Rows past the last tile read as zero
    if (2 ** ROW_W > ROWS) begin : g_spare_rows
      assign rd_data_rows[2**ROW_W-1:ROWS] = '0;
    end

    // Pick the row that was read
    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (rd_en_i) begin
          read_row_q <= rd_row;
        end
      end

      assign rd_data_o = rd_data_rows[read_row_q][WIDTH-1:0];
    end else begin : g_read_wire
      assign rd_data_o = rd_data_rows[0][WIDTH-1:0];
    end

    assign unused_rd_data = ^rd_data_rows;

    // Tile the macros, with the write mask tied open
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic rd_select;
      logic wr_select;
      assign rd_select = rd_en_i && rd_row == ROW_W'(r);
      assign wr_select = wr_en_i && wr_row == ROW_W'(r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wr_data_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rd_data_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          mg_ram_pkg::FAKEREGFILE_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (rd_select),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (wr_select),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          mg_ram_pkg::FAKEREGFILE_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (rd_select),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (wr_select),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          mg_ram_pkg::FAKEREGFILE_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (rd_select),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (wr_select),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end
  end

  // Interface checks
  `MG_ASSERT_KNOWN(enables_known, {rd_en_i, wr_en_i}, clk_i, rst_ni)
  `MG_ASSERT(rd_addr_known, !rd_en_i || !$isunknown(rd_addr_i), clk_i, rst_ni)
  `MG_ASSERT(wr_addr_known, !wr_en_i || !$isunknown(wr_addr_i), clk_i, rst_ni)

  // A read of the word written in the same clock returns undefined data
  `MG_ASSERT_NEVER(read_during_write, rd_en_i && wr_en_i && rd_addr_i == wr_addr_i, clk_i, rst_ni)
  if (2 ** ADDR_W != DEPTH) begin : g_range_check
    `MG_ASSERT(rd_addr_in_range, !rd_en_i || rd_addr_i <= ADDR_W'(DEPTH - 1), clk_i, rst_ni)
    `MG_ASSERT(wr_addr_in_range, !wr_en_i || wr_addr_i <= ADDR_W'(DEPTH - 1), clk_i, rst_ni)
  end

endmodule
