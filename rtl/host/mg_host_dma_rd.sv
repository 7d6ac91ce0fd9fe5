// DMA read engine

`include "mg_assert.svh"

module mg_host_dma_rd
  import mg_host_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           active_i,
    // read requests, one per stream, the stream index is the AXI ID
    input  logic        [READ_STREAMS-1:0] cmd_valid_i,
    output logic        [READ_STREAMS-1:0] cmd_ready_o,
    input  mg_rd_cmd_t  [READ_STREAMS-1:0] cmd_i,
    // read data routed to its stream
    output logic        [READ_STREAMS-1:0] beat_valid_o,
    input  logic        [READ_STREAMS-1:0] beat_ready_i,
    output mg_rd_beat_t                    beat_o,
    // AXI4 read channels
    output logic                           m_axi_arvalid_o,
    input  logic                           m_axi_arready_i,
    output logic        [    AXI_ID_W-1:0] m_axi_arid_o,
    output logic        [  AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic        [   AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic        [             2:0] m_axi_arsize_o,
    output logic        [             1:0] m_axi_arburst_o,
    input  logic                           m_axi_rvalid_i,
    output logic                           m_axi_rready_o,
    input  logic        [    AXI_ID_W-1:0] m_axi_rid_i,
    input  logic        [  AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic        [             1:0] m_axi_rresp_i,
    input  logic                           m_axi_rlast_i
);

  localparam int unsigned STREAM_W = $clog2(READ_STREAMS);
  localparam int unsigned OUTSTANDING_W = 6;

  // Address channel: round robin into one output register
  logic                          ar_valid_q;
  mg_axi_id_t                    ar_id_q;
  mg_rd_cmd_t                    ar_cmd_q;
  logic       [READ_STREAMS-1:0] last_grant_q;
  logic       [READ_STREAMS-1:0] grant;
  logic                          ar_load;

  assign ar_load = active_i && (!ar_valid_q || m_axi_arready_i);

  always_comb begin
    grant = '0;
    for (int unsigned offset = 1; offset <= READ_STREAMS; offset++) begin
      for (int unsigned stream = 0; stream < READ_STREAMS; stream++) begin
        if (grant == '0 && cmd_valid_i[stream]
            && last_grant_q[(stream + READ_STREAMS - offset) % READ_STREAMS]) begin
          grant[stream] = 1'b1;
        end
      end
    end
  end

  assign cmd_ready_o = ar_load ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q   <= 1'b0;
      ar_id_q      <= '0;
      ar_cmd_q     <= '0;
      last_grant_q <= READ_STREAMS'(1);
    end else if (ar_load) begin
      ar_valid_q <= |grant;
      for (int unsigned stream = 0; stream < READ_STREAMS; stream++) begin
        if (grant[stream]) begin
          ar_id_q      <= AXI_ID_W'(stream);
          ar_cmd_q     <= cmd_i[stream];
          last_grant_q <= grant;
        end
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = ar_id_q;
  assign m_axi_araddr_o  = {ar_cmd_q.addr, 3'b000};
  assign m_axi_arlen_o   = ar_cmd_q.len;
  assign m_axi_arsize_o  = AXI_SIZE_8B;
  assign m_axi_arburst_o = AXI_BURST_INCR;

  // Data channel: a two-entry buffer keeps rready off the stream logic
  localparam int unsigned R_W = AXI_ID_W + AXI_DATA_W + 2 + 1;

  logic                 r_push_ready;
  logic                 r_pop_valid;
  logic                 r_pop;
  logic       [R_W-1:0] r_pop_data;
  mg_axi_id_t           r_id;
  logic       [    1:0] r_resp;
  logic                 r_known;
  logic       [    1:0] unused_r_count;

  mg_fifo #(
      .DEPTH(2),
      .WIDTH(R_W)
  ) u_r_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(m_axi_rvalid_i && active_i),
      .push_ready_o(r_push_ready),
      .push_data_i ({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}),
      .pop_valid_o (r_pop_valid),
      .pop_ready_i (r_pop),
      .pop_data_o  (r_pop_data),
      .count_o     (unused_r_count)
  );

  assign m_axi_rready_o = active_i && r_push_ready;

  assign {r_id, beat_o.data, r_resp, beat_o.last} = r_pop_data;
  // SLVERR and DECERR
  assign beat_o.err = r_resp[1];
  assign r_known = r_id < AXI_ID_W'(READ_STREAMS);

  always_comb begin
    beat_valid_o = '0;
    if (r_pop_valid && r_known) begin
      beat_valid_o[r_id[STREAM_W-1:0]] = 1'b1;
    end
  end

  // An ID that no stream uses is dropped; the assertion below reports it
  assign r_pop = r_pop_valid && (!r_known || beat_ready_i[r_id[STREAM_W-1:0]]);

  logic unused_resp;
  assign unused_resp = r_resp[0];

  // Bursts in flight per ID, for the checks
  logic [READ_STREAMS-1:0][OUTSTANDING_W-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < READ_STREAMS; stream++) begin
        if ((m_axi_arvalid_o && m_axi_arready_i && ar_id_q == AXI_ID_W'(stream))
            != (m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i
                && m_axi_rid_i == AXI_ID_W'(stream))) begin
          if (m_axi_arvalid_o && m_axi_arready_i && ar_id_q == AXI_ID_W'(stream)) begin
            outstanding_q[stream] <= outstanding_q[stream] + 1'b1;
          end else begin
            outstanding_q[stream] <= outstanding_q[stream] - 1'b1;
          end
        end
      end
    end
  end

  // AXI read channel checks
  `MG_ASSERT(ar_stable,
             m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
             ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o}),
             clk_i, rst_ni)
  `MG_ASSERT(
      ar_in_page,
      !m_axi_arvalid_o || 13'(m_axi_araddr_o[11:0]) + ((13'(m_axi_arlen_o) + 13'd1) << 3) <= 13'd4096,
      clk_i, rst_ni)
  `MG_ASSERT_NEVER(r_unknown_id,
                   m_axi_rvalid_i && m_axi_rready_o && !(m_axi_rid_i < AXI_ID_W'(READ_STREAMS)),
                   clk_i, rst_ni)
  `MG_ASSERT_NEVER(
      r_without_request,
      m_axi_rvalid_i && m_axi_rready_o && m_axi_rid_i < AXI_ID_W'(READ_STREAMS) && outstanding_q[m_axi_rid_i[STREAM_W-1:0]] == '0,
      clk_i, rst_ni)
  `MG_ASSERT_NEVER(ready_inactive, !active_i && m_axi_rready_o, clk_i, rst_ni)
  `MG_ASSERT_NEVER(valid_inactive, !active_i && m_axi_arvalid_o, clk_i, rst_ni)
  `MG_ASSERT(one_grant, $onehot0(grant), clk_i, rst_ni)

endmodule
