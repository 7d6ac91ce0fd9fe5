// DMA write engine

`include "mg_assert.svh"

module mg_host_dma_wr
  import mg_host_pkg::*;
#(
    parameter int unsigned SOURCES = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            active_i,
    // write requests
    input  logic        [      SOURCES-1:0] cmd_valid_i,
    output logic        [      SOURCES-1:0] cmd_ready_o,
    input  mg_wr_cmd_t  [      SOURCES-1:0] cmd_i,
    // data of streamed requests, in request order
    input  logic                            stream_valid_i,
    output logic                            stream_ready_o,
    input  mg_wr_beat_t                     stream_i,
    // write responses routed by ID
    output logic        [WRITE_STREAMS-1:0] b_valid_o,
    output logic                            b_err_o,
    // AXI4 write channels
    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    output logic        [     AXI_ID_W-1:0] m_axi_awid_o,
    output logic        [   AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic        [    AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic        [              2:0] m_axi_awsize_o,
    output logic        [              1:0] m_axi_awburst_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    output logic        [   AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic        [   AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                            m_axi_wlast_o,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o,
    input  logic        [     AXI_ID_W-1:0] m_axi_bid_i,
    input  logic        [              1:0] m_axi_bresp_i
);

  localparam int unsigned STREAM_W = $clog2(WRITE_STREAMS);
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned OUTSTANDING_W = 6;

  typedef struct packed {
    logic                  stream;
    mg_axi_len_t           len;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } mg_w_order_t;

  // Address channel: round robin into one output register, with the data order noted
  logic                      aw_valid_q;
  mg_axi_id_t                aw_id_q;
  mg_waddr_t                 aw_addr_q;
  mg_axi_len_t               aw_len_q;
  logic        [SOURCES-1:0] last_grant_q;
  logic        [SOURCES-1:0] grant;
  mg_wr_cmd_t                grant_cmd;
  logic                      aw_load;
  logic                      order_push_ready;
  logic                      order_valid;
  logic                      order_pop;
  mg_w_order_t               order_head;
  logic        [        2:0] unused_order_count;

  assign aw_load = active_i && (!aw_valid_q || m_axi_awready_i) && order_push_ready;

  always_comb begin
    grant = '0;
    grant_cmd = cmd_i[0];
    for (int unsigned offset = 1; offset <= SOURCES; offset++) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (grant == '0 && cmd_valid_i[source]
            && last_grant_q[(source + SOURCES - offset) % SOURCES]) begin
          grant[source] = 1'b1;
          grant_cmd = cmd_i[source];
        end
      end
    end
  end

  assign cmd_ready_o = aw_load ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q   <= 1'b0;
      aw_id_q      <= '0;
      aw_addr_q    <= '0;
      aw_len_q     <= '0;
      last_grant_q <= SOURCES'(1);
    end else if (active_i && (!aw_valid_q || m_axi_awready_i)) begin
      aw_valid_q <= aw_load && |grant;
      if (aw_load && |grant) begin
        aw_id_q      <= grant_cmd.id;
        aw_addr_q    <= grant_cmd.addr;
        aw_len_q     <= grant_cmd.len;
        last_grant_q <= grant;
      end
    end
  end

  mg_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH($bits(mg_w_order_t))
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_load && |grant),
      .push_ready_o(order_push_ready),
      .push_data_i ({grant_cmd.stream, grant_cmd.len, grant_cmd.data, grant_cmd.strb}),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_head),
      .count_o     (unused_order_count)
  );

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o    = aw_id_q;
  assign m_axi_awaddr_o  = {aw_addr_q, 3'b000};
  assign m_axi_awlen_o   = aw_len_q;
  assign m_axi_awsize_o  = AXI_SIZE_8B;
  assign m_axi_awburst_o = AXI_BURST_INCR;

  // Data channel: beats in request order, each burst from its request or the stream
  logic                         w_valid_q;
  logic        [AXI_DATA_W-1:0] w_data_q;
  logic        [AXI_STRB_W-1:0] w_strb_q;
  logic                         w_last_q;
  mg_axi_len_t                  w_len_q;
  mg_axi_len_t                  w_count_q;
  logic                         w_load;
  logic                         w_take_single;
  logic                         w_take_stream;
  logic                         w_stream_last;

  assign w_load = active_i && (!w_valid_q || m_axi_wready_i);
  assign w_take_single = w_load && order_valid && !order_head.stream;
  assign w_take_stream = w_load && order_valid && order_head.stream && stream_valid_i;
  assign w_stream_last = w_count_q == order_head.len;
  assign order_pop = w_take_single || (w_take_stream && w_stream_last);
  assign stream_ready_o = w_take_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      w_last_q  <= 1'b0;
      w_len_q   <= '0;
      w_count_q <= '0;
    end else if (w_load) begin
      w_valid_q <= w_take_single || w_take_stream;
      w_len_q   <= order_head.len;
      if (w_take_single) begin
        w_data_q <= order_head.data;
        w_strb_q <= order_head.strb;
        w_last_q <= 1'b1;
      end else if (w_take_stream) begin
        w_data_q  <= stream_i.data;
        w_strb_q  <= stream_i.strb;
        w_last_q  <= w_stream_last;
        w_count_q <= w_stream_last ? '0 : w_count_q + 1'b1;
      end
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;

  // Response channel: a two-entry buffer, every stream takes its responses at once
  localparam int unsigned B_W = AXI_ID_W + 2;

  logic             b_push_ready;
  logic             b_pop_valid;
  mg_axi_id_t       b_id;
  logic       [1:0] b_resp;
  logic       [1:0] unused_b_count;

  mg_fifo #(
      .DEPTH(2),
      .WIDTH(B_W)
  ) u_b_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(m_axi_bvalid_i && active_i),
      .push_ready_o(b_push_ready),
      .push_data_i ({m_axi_bid_i, m_axi_bresp_i}),
      .pop_valid_o (b_pop_valid),
      .pop_ready_i (1'b1),
      .pop_data_o  ({b_id, b_resp}),
      .count_o     (unused_b_count)
  );

  assign m_axi_bready_o = active_i && b_push_ready;

  always_comb begin
    b_valid_o = '0;
    if (b_pop_valid && b_id < AXI_ID_W'(WRITE_STREAMS)) begin
      b_valid_o[b_id[STREAM_W-1:0]] = 1'b1;
    end
  end

  assign b_err_o = b_resp[1];

  logic unused_resp;
  assign unused_resp = b_resp[0];

  // Bursts in flight per ID and beats of the burst on the bus, for the checks
  logic [WRITE_STREAMS-1:0][OUTSTANDING_W-1:0] outstanding_q;
  logic [      AXI_LEN_W:0]                    w_beats_q;
  logic                                        aw_take;
  logic                                        b_take;

  assign aw_take = m_axi_awvalid_o && m_axi_awready_i;
  assign b_take  = m_axi_bvalid_i && m_axi_bready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      w_beats_q     <= '0;
    end else begin
      for (int unsigned stream = 0; stream < WRITE_STREAMS; stream++) begin
        if (aw_take && m_axi_awid_o == AXI_ID_W'(stream)
            && !(b_take && m_axi_bid_i == AXI_ID_W'(stream))) begin
          outstanding_q[stream] <= outstanding_q[stream] + 1'b1;
        end else if (b_take && m_axi_bid_i == AXI_ID_W'(stream)
                     && !(aw_take && m_axi_awid_o == AXI_ID_W'(stream))) begin
          outstanding_q[stream] <= outstanding_q[stream] - 1'b1;
        end
      end
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        w_beats_q <= m_axi_wlast_o ? '0 : w_beats_q + 1'b1;
      end
    end
  end

  // AXI write channel checks
  `MG_ASSERT(aw_stable,
             m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
             ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o}),
             clk_i, rst_ni)
  `MG_ASSERT(w_stable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                       ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}), clk_i, rst_ni)
  `MG_ASSERT(
      aw_in_page,
      !m_axi_awvalid_o || 13'(m_axi_awaddr_o[11:0]) + ((13'(m_axi_awlen_o) + 13'd1) << 3) <= 13'd4096,
      clk_i, rst_ni)
  `MG_ASSERT(wlast_on_last_beat,
             !m_axi_wvalid_o || m_axi_wlast_o == (w_beats_q == (AXI_LEN_W + 1)'(w_len_q)), clk_i,
             rst_ni)
  `MG_ASSERT_NEVER(
      b_without_request,
      b_take && (m_axi_bid_i >= AXI_ID_W'(WRITE_STREAMS) || outstanding_q[m_axi_bid_i[STREAM_W-1:0]] == '0),
      clk_i, rst_ni)
  `MG_ASSERT_NEVER(ready_inactive, !active_i && m_axi_bready_o, clk_i, rst_ni)
  `MG_ASSERT_NEVER(valid_inactive, !active_i && (m_axi_awvalid_o || m_axi_wvalid_o), clk_i, rst_ni)

endmodule
