// Register port, AXI4-Lite subordinate

`include "mg_assert.svh"

module mg_host_axil
  import mg_host_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                s_axil_awvalid_i,
    output logic                s_axil_awready_o,
    input  logic         [15:0] s_axil_awaddr_i,
    input  logic                s_axil_wvalid_i,
    output logic                s_axil_wready_o,
    input  logic         [31:0] s_axil_wdata_i,
    input  logic         [ 3:0] s_axil_wstrb_i,
    output logic                s_axil_bvalid_o,
    input  logic                s_axil_bready_i,
    output logic         [ 1:0] s_axil_bresp_o,
    input  logic                s_axil_arvalid_i,
    output logic                s_axil_arready_o,
    input  logic         [15:0] s_axil_araddr_i,
    output logic                s_axil_rvalid_o,
    input  logic                s_axil_rready_i,
    output logic         [31:0] s_axil_rdata_o,
    output logic         [ 1:0] s_axil_rresp_o,
    // register file
    output logic                wr_valid_o,
    output mg_reg_addr_t        wr_addr_o,
    output logic         [31:0] wr_data_o,
    output logic         [31:0] wr_mask_o,
    output logic                rd_valid_o,
    output mg_reg_addr_t        rd_addr_o,
    input  logic                rd_data_valid_i,
    input  logic         [31:0] rd_data_i
);

  logic                aw_full_q;
  mg_reg_addr_t        aw_addr_q;
  logic                w_full_q;
  logic         [31:0] w_data_q;
  logic         [ 3:0] w_strb_q;
  logic                b_valid_q;
  logic                rd_busy_q;
  logic                rd_valid_q;
  mg_reg_addr_t        rd_addr_q;
  logic                r_valid_q;
  logic         [31:0] r_data_q;
  logic                write_fire;
  logic                aw_take;
  logic                w_take;
  logic                ar_take;

  // Gate the readies with the synchronized reset itself, so that a request
  // waiting at the release is taken in the first clock after it. The reset
  // comes from the synchronizer flop in mg_modem and is timed as a data path.
  assign s_axil_awready_o = rst_ni && !aw_full_q;
  assign s_axil_wready_o = rst_ni && !w_full_q;
  assign s_axil_arready_o = rst_ni && !rd_busy_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;

  // Carry out a write once address and data are both in and the last response has left
  assign write_fire = aw_full_q && w_full_q && !b_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= {s_axil_awaddr_i[15:2], 2'b00};
      end else if (write_fire) begin
        aw_full_q <= 1'b0;
      end

      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (write_fire) begin
        w_full_q <= 1'b0;
      end

      if (write_fire) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign wr_valid_o = write_fire;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign wr_mask_o = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = AXI_RESP_OKAY;

  // Reads: one at a time through the register pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q  <= 1'b0;
      rd_valid_q <= 1'b0;
      rd_addr_q  <= '0;
      r_valid_q  <= 1'b0;
      r_data_q   <= '0;
    end else begin
      rd_valid_q <= ar_take;
      if (ar_take) begin
        rd_busy_q <= 1'b1;
        rd_addr_q <= {s_axil_araddr_i[15:2], 2'b00};
      end else if (r_valid_q && s_axil_rready_i) begin
        rd_busy_q <= 1'b0;
      end

      if (rd_data_valid_i) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_data_i;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_addr_o = rd_addr_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = AXI_RESP_OKAY;

  logic unused_addr;
  assign unused_addr = ^{s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // Handshake checks
  `MG_ASSERT(b_held, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o, clk_i, rst_ni)
  `MG_ASSERT(r_held, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                     (s_axil_rdata_o), clk_i, rst_ni)
  `MG_ASSERT_NEVER(read_overlap, rd_data_valid_i && r_valid_q, clk_i, rst_ni)

endmodule
