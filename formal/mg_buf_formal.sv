// Frame store proof harness

module mg_buf_formal
  import mg_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                scrub_enable_i,
    input logic             [ MEM_CLIENTS-1:0] mem_req_valid_i,
    input mg_buf_mem_req_t  [ MEM_CLIENTS-1:0] mem_req_i,
    input logic             [XFER_CLIENTS-1:0] xfer_req_valid_i,
    input mg_buf_xfer_req_t [XFER_CLIENTS-1:0] xfer_req_i
);

  logic                                init_done;
  logic             [ MEM_CLIENTS-1:0] mem_req_ready;
  logic             [ MEM_CLIENTS-1:0] mem_rsp_valid;
  mg_buf_mem_rsp_t  [ MEM_CLIENTS-1:0] mem_rsp;
  logic             [XFER_CLIENTS-1:0] xfer_req_ready;
  logic             [XFER_CLIENTS-1:0] xfer_rsp_valid;
  mg_buf_xfer_rsp_t [XFER_CLIENTS-1:0] xfer_rsp;
  logic                                ded_valid;
  mg_buf_ded_t                         ded;
  mg_buf_evt_t                         evt;

  // Start in reset, and let reset return at any clock
  logic                                started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Name only existing buffers, as the interface requires
  for (genvar client = 0; client < XFER_CLIENTS; client++) begin : g_client
    always_comb begin
      if (xfer_req_valid_i[client] && xfer_req_i[client].op != BUF_OP_ALLOC) begin
        assume (xfer_req_i[client].buf_id < BUF_ID_W'(NUM_BUFS));
      end
    end
  end

  mg_buf u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .scrub_enable_i  (scrub_enable_i),
      .init_done_o     (init_done),
      .mem_req_valid_i (mem_req_valid_i),
      .mem_req_ready_o (mem_req_ready),
      .mem_req_i       (mem_req_i),
      .mem_rsp_valid_o (mem_rsp_valid),
      .mem_rsp_o       (mem_rsp),
      .xfer_req_valid_i(xfer_req_valid_i),
      .xfer_req_ready_o(xfer_req_ready),
      .xfer_req_i      (xfer_req_i),
      .xfer_rsp_valid_o(xfer_rsp_valid),
      .xfer_rsp_o      (xfer_rsp),
      .ded_valid_o     (ded_valid),
      .ded_o           (ded),
      .evt_o           (evt)
  );

endmodule
