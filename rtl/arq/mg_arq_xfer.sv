// Buffer transfers of the go-back-n unit

`include "mg_assert.svh"

module mg_arq_xfer
  import mg_pkg::*;
  import mg_arq_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // requests from the sender and the receiver
    input  logic                            tx_set_i,
    input  mg_buf_id_t                      tx_buf_i,
    input  xfer_op_e                        tx_op_i,
    input  logic                            rx_set_i,
    input  mg_buf_id_t                      rx_buf_i,
    input  xfer_op_e                        rx_op_i,
    input  mg_len_t                         rx_len_i,
    input  logic                            exp_set_i,
    input  mg_buf_id_t                      exp_buf_i,
    input  logic             [NUM_BUFS-1:0] release_i,
    output logic                            busy_o,
    // accept moves answered by the frame store
    output logic                            moved_valid_o,
    output mg_buf_id_t                      moved_buf_o,
    // mg_buf ownership port
    output logic                            xfer_req_valid_o,
    input  logic                            xfer_req_ready_i,
    output mg_buf_xfer_req_t                xfer_req_o,
    input  logic                            xfer_rsp_valid_i,
    // only ok is read; the buffer and length echo the request
    /* verilator lint_off UNUSEDSIGNAL */
    input  mg_buf_xfer_rsp_t                xfer_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SLOT_W = $clog2(NUM_BUFS);
  localparam int unsigned SLOTS = 1 << SLOT_W;
  // Sized to a power of two so that every index is in range. Entries past
  // the last buffer are never written and synthesis removes them.

  xfer_op_e   op_q        [SLOTS];
  xfer_op_e   op_d        [SLOTS];
  logic       issue_q;
  logic       wait_q;
  mg_buf_id_t issue_buf_q;
  xfer_op_e   issue_op_q;
  mg_len_t    issue_len_q;

  // The identifier is wider than the small build needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_W-1:0] slot(mg_buf_id_t buf_id);
    return buf_id[SLOT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic mg_buf_xfer_req_t request(mg_buf_id_t buf_id, xfer_op_e op, mg_len_t len);
    mg_buf_xfer_req_t req;
    req = '0;
    req.op = BUF_OP_TRANSFER;
    req.buf_id = buf_id;
    req.bclass = CLASS_RX;
    unique case (op)
      // The fill length bounds the scrub of the frame while it waits
      XOP_ACCEPT: begin
        req.from_owner = OWN_RX_ASSEMBLY;
        req.to_owner   = OWN_RX_DELIVERY;
        req.set_len    = 1'b1;
        req.len        = len;
      end
      XOP_DROP: begin
        req.from_owner = OWN_RX_ASSEMBLY;
        req.to_owner   = OWN_FREE;
      end
      XOP_RX_FREE: begin
        req.from_owner = OWN_RX_DELIVERY;
        req.to_owner   = OWN_FREE;
      end
      XOP_SEQ_FREE: begin
        req.bclass     = CLASS_SEQ;
        req.from_owner = OWN_SEQ_QUEUE;
        req.to_owner   = OWN_FREE;
      end
      XOP_EXP_FREE: begin
        req.bclass     = CLASS_EXP;
        req.from_owner = OWN_EXP_QUEUE;
        req.to_owner   = OWN_FREE;
      end
      default: begin
        req.from_owner = OWN_FREE;
        req.to_owner   = OWN_FREE;
      end
    endcase
    return req;
  endfunction

  // Register every request, so the table sees them one clock late. This
  // cuts the rewind search in the receiver off the table update.
  logic                      tx_set_q;
  mg_buf_id_t                tx_buf_q;
  xfer_op_e                  tx_op_q;
  logic                      rx_set_q;
  mg_buf_id_t                rx_buf_q;
  xfer_op_e                  rx_op_q;
  mg_len_t                   rx_len_q;
  logic                      exp_set_q;
  mg_buf_id_t                exp_buf_q;
  logic       [NUM_BUFS-1:0] release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_set_q  <= 1'b0;
      tx_buf_q  <= '0;
      tx_op_q   <= XOP_NONE;
      rx_set_q  <= 1'b0;
      rx_buf_q  <= '0;
      rx_op_q   <= XOP_NONE;
      rx_len_q  <= '0;
      exp_set_q <= 1'b0;
      exp_buf_q <= '0;
      release_q <= '0;
    end else begin
      tx_set_q  <= tx_set_i;
      tx_buf_q  <= tx_buf_i;
      tx_op_q   <= tx_op_i;
      rx_set_q  <= rx_set_i;
      rx_buf_q  <= rx_buf_i;
      rx_op_q   <= rx_op_i;
      rx_len_q  <= rx_len_i;
      exp_set_q <= exp_set_i;
      exp_buf_q <= exp_buf_i;
      release_q <= release_i;
    end
  end

  // Merge new requests into the table of pending operations. A release
  // comes after the request of the same clock, so a release that meets the
  // accept of its buffer turns it into a drop.
  always_comb begin
    for (int b = 0; b < SLOTS; b++) begin
      op_d[b] = op_q[b];
    end

    if (rx_set_q) op_d[slot(rx_buf_q)] = rx_op_q;
    if (tx_set_q) op_d[slot(tx_buf_q)] = tx_op_q;
    if (exp_set_q) op_d[slot(exp_buf_q)] = XOP_EXP_FREE;

    for (int b = 0; b < NUM_BUFS; b++) begin
      if (release_q[b]) begin
        op_d[b] = (op_d[b] == XOP_ACCEPT) ? XOP_DROP : XOP_RX_FREE;
      end
    end

    // Clear the operation that was just issued. An accept that turned into a
    // drop while it waited has moved the buffer, so the drop becomes a free.
    if (issue_q && xfer_req_ready_i) begin
      if (op_d[slot(issue_buf_q)] == issue_op_q) begin
        op_d[slot(issue_buf_q)] = XOP_NONE;
      end else if (issue_op_q == XOP_ACCEPT && op_d[slot(issue_buf_q)] == XOP_DROP) begin
        op_d[slot(issue_buf_q)] = XOP_RX_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < SLOTS; b++) op_q[b] <= XOP_NONE;
    end else begin
      for (int b = 0; b < SLOTS; b++) op_q[b] <= op_d[b];
    end
  end

  // Keep the length of each accepted frame for its move
  mg_len_t len_q[NUM_BUFS];

  always_ff @(posedge clk_i) begin
    if (rx_set_q && rx_op_q == XOP_ACCEPT && 32'(slot(rx_buf_q)) < NUM_BUFS) begin
      len_q[slot(rx_buf_q)] <= rx_len_q;
    end
  end

  // Scan eight buffers per clock and issue the first operation among them
  // when the port is free. The scan stays on a group until it holds nothing
  // more to issue, so a group is never passed over while the port is busy.
  localparam int unsigned GROUP = 8;
  localparam int unsigned OFFSET_W = $clog2(GROUP);
  localparam int unsigned GROUPS = NUM_BUFS / GROUP;
  localparam int unsigned GROUP_W = SLOT_W - OFFSET_W;

  logic [ GROUP_W-1:0] group_q;
  logic [   GROUP-1:0] group_pending;
  logic [OFFSET_W-1:0] offset;
  logic [  SLOT_W-1:0] pick;

  always_comb begin
    offset = '0;
    for (int i = 0; i < GROUP; i++) begin
      group_pending[i] = op_q[{group_q, OFFSET_W'(i)}] != XOP_NONE;
    end
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (group_pending[i]) offset = OFFSET_W'(i);
    end
  end
  assign pick = {group_q, offset};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q     <= '0;
      issue_q     <= 1'b0;
      wait_q      <= 1'b0;
      issue_buf_q <= '0;
      issue_op_q  <= XOP_NONE;
      issue_len_q <= '0;
    end else begin
      if (issue_q && xfer_req_ready_i) begin
        issue_q <= 1'b0;
        wait_q  <= 1'b1;
      end
      if (xfer_rsp_valid_i) wait_q <= 1'b0;

      if (group_pending == '0) begin
        group_q <= (group_q == GROUP_W'(GROUPS - 1)) ? '0 : group_q + 1'b1;
      end else if (!issue_q && !wait_q) begin
        issue_q     <= 1'b1;
        issue_buf_q <= BUF_ID_W'(pick);
        issue_op_q  <= op_q[pick];
        issue_len_q <= len_q[pick];
      end
    end
  end

  assign xfer_req_valid_o = issue_q;
  assign xfer_req_o = request(issue_buf_q, issue_op_q, issue_len_q);

  // The issued operation stays in place until its answer
  assign moved_valid_o = xfer_rsp_valid_i && wait_q && issue_op_q == XOP_ACCEPT;
  assign moved_buf_o = issue_buf_q;

  // Report whether any operation is still to go
  always_comb begin
    busy_o = issue_q || wait_q || tx_set_q || rx_set_q || exp_set_q || |release_q;
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (op_q[b] != XOP_NONE) busy_o = 1'b1;
    end
  end

  `MG_ASSERT_INIT(whole_groups, NUM_BUFS % GROUP == 0 && GROUPS > 1)
  `MG_ASSERT(req_stable, xfer_req_valid_o && !xfer_req_ready_i |=> xfer_req_valid_o && $stable
                         (xfer_req_o), clk_i, rst_ni)
  `MG_ASSERT(rsp_ok, xfer_rsp_valid_i |-> xfer_rsp_i.ok, clk_i, rst_ni)
  `MG_ASSERT_NEVER(rsp_unasked, xfer_rsp_valid_i && !wait_q, clk_i, rst_ni)

endmodule
