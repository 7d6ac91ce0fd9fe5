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
    input  mg_buf_xfer_rsp_t                xfer_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            upset_o
);

  localparam int unsigned SLOT_W = $clog2(NUM_BUFS);

  // The scan takes eight buffers per clock
  localparam int unsigned GROUP = 8;
  localparam int unsigned OFFSET_W = $clog2(GROUP);
  localparam int unsigned GROUPS = NUM_BUFS / GROUP;
  localparam int unsigned GROUP_W = SLOT_W - OFFSET_W;

  // Pending operation and accepted length per buffer, voted
  xfer_op_e [NUM_BUFS-1:0] op_q;
  xfer_op_e [NUM_BUFS-1:0] op_d;
  mg_len_t  [NUM_BUFS-1:0] len_q;
  mg_len_t  [NUM_BUFS-1:0] len_d;

  // issue state, voted
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic               issue;
    logic               waiting;
    mg_buf_id_t         buf_id;
    xfer_op_e           op;
    mg_len_t            len;
  } issue_t;

  issue_t issue_q;
  issue_t issue_d;

  logic   ops_mismatch;
  logic   lengths_mismatch;
  logic   issue_mismatch;

  // The identifier is wider than the small build needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_W-1:0] slot(mg_buf_id_t buf_id);
    return buf_id[SLOT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic in_range(mg_buf_id_t buf_id);
    return 32'(buf_id) < NUM_BUFS;
  endfunction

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
  typedef struct packed {
    logic                tx_set;
    mg_buf_id_t          tx_buf;
    xfer_op_e            tx_op;
    logic                rx_set;
    mg_buf_id_t          rx_buf;
    xfer_op_e            rx_op;
    mg_len_t             rx_len;
    logic                exp_set;
    mg_buf_id_t          exp_buf;
    logic [NUM_BUFS-1:0] release_mask;
  } request_t;

  request_t                  request_q;
  request_t                  request_d;
  logic                      request_mismatch;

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

  assign request_d = '{
          tx_set: tx_set_i,
          tx_buf: tx_buf_i,
          tx_op: tx_op_i,
          rx_set: rx_set_i,
          rx_buf: rx_buf_i,
          rx_op: rx_op_i,
          rx_len: rx_len_i,
          exp_set: exp_set_i,
          exp_buf: exp_buf_i,
          release_mask: release_i
      };

  mg_tmr_reg #(
      .WIDTH($bits(request_t))
  ) u_request (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (request_d),
      .q_o       (request_q),
      .mismatch_o(request_mismatch)
  );

  assign tx_set_q  = request_q.tx_set;
  assign tx_buf_q  = request_q.tx_buf;
  assign tx_op_q   = request_q.tx_op;
  assign rx_set_q  = request_q.rx_set;
  assign rx_buf_q  = request_q.rx_buf;
  assign rx_op_q   = request_q.rx_op;
  assign rx_len_q  = request_q.rx_len;
  assign exp_set_q = request_q.exp_set;
  assign exp_buf_q = request_q.exp_buf;
  assign release_q = request_q.release_mask;

  // Merge new requests into the table of pending operations. A release
  // comes after the request of the same clock, so a release that meets the
  // accept of its buffer turns it into a drop.
  always_comb begin
    op_d = op_q;

    if (rx_set_q && in_range(rx_buf_q)) op_d[slot(rx_buf_q)] = rx_op_q;
    if (tx_set_q && in_range(tx_buf_q)) op_d[slot(tx_buf_q)] = tx_op_q;
    if (exp_set_q && in_range(exp_buf_q)) op_d[slot(exp_buf_q)] = XOP_EXP_FREE;

    for (int b = 0; b < NUM_BUFS; b++) begin
      if (release_q[b]) begin
        op_d[b] = (op_d[b] == XOP_ACCEPT) ? XOP_DROP : XOP_RX_FREE;
      end
    end

    // Clear the operation that was just issued. An accept that turned into a
    // drop while it waited has moved the buffer, so the drop becomes a free.
    if (issue_q.issue && xfer_req_ready_i && in_range(issue_q.buf_id)) begin
      if (op_d[slot(issue_q.buf_id)] == issue_q.op) begin
        op_d[slot(issue_q.buf_id)] = XOP_NONE;
      end else if (issue_q.op == XOP_ACCEPT && op_d[slot(issue_q.buf_id)] == XOP_DROP) begin
        op_d[slot(issue_q.buf_id)] = XOP_RX_FREE;
      end
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(op_q))
  ) u_ops (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (op_d),
      .q_o       (op_q),
      .mismatch_o(ops_mismatch)
  );

  // Keep the length of each accepted frame for its move
  always_comb begin
    len_d = len_q;
    if (rx_set_q && rx_op_q == XOP_ACCEPT && in_range(rx_buf_q)) begin
      len_d[slot(rx_buf_q)] = rx_len_q;
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(len_q))
  ) u_lengths (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (len_d),
      .q_o       (len_q),
      .mismatch_o(lengths_mismatch)
  );

  // Scan eight buffers per clock and issue the first operation among them
  // when the port is free. The scan stays on a group until it holds nothing
  // more to issue, so a group is never passed over while the port is busy.
  logic [   GROUP-1:0] group_pending;
  logic [OFFSET_W-1:0] offset;
  logic [  SLOT_W-1:0] pick;

  always_comb begin
    offset = '0;
    for (int i = 0; i < GROUP; i++) begin
      group_pending[i] = op_q[{issue_q.group, OFFSET_W'(i)}] != XOP_NONE;
    end
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (group_pending[i]) offset = OFFSET_W'(i);
    end
  end
  assign pick = {issue_q.group, offset};

  always_comb begin
    issue_d = issue_q;
    if (issue_q.issue && xfer_req_ready_i) begin
      issue_d.issue   = 1'b0;
      issue_d.waiting = 1'b1;
    end
    if (xfer_rsp_valid_i) issue_d.waiting = 1'b0;

    if (group_pending == '0) begin
      issue_d.group = (issue_q.group == GROUP_W'(GROUPS - 1)) ? '0 : issue_q.group + 1'b1;
    end else if (!issue_q.issue && !issue_q.waiting) begin
      issue_d.issue  = 1'b1;
      issue_d.buf_id = BUF_ID_W'(pick);
      issue_d.op     = op_q[pick];
      issue_d.len    = len_q[pick];
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(issue_t))
  ) u_issue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (issue_d),
      .q_o       (issue_q),
      .mismatch_o(issue_mismatch)
  );

  assign xfer_req_valid_o = issue_q.issue;
  assign xfer_req_o = request(issue_q.buf_id, issue_q.op, issue_q.len);

  // The issued operation stays in place until its answer
  assign moved_valid_o = xfer_rsp_valid_i && issue_q.waiting && issue_q.op == XOP_ACCEPT;
  assign moved_buf_o = issue_q.buf_id;

  // Report whether any operation is still to go
  always_comb begin
    busy_o = issue_q.issue || issue_q.waiting || tx_set_q || rx_set_q || exp_set_q || |release_q;
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (op_q[b] != XOP_NONE) busy_o = 1'b1;
    end
  end

  // Gather the upsets of the voted registers
  mg_tmr_gather #(
      .REGISTERS(4)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i({request_mismatch, ops_mismatch, lengths_mismatch, issue_mismatch}),
      .upset_o   (upset_o)
  );

  `MG_ASSERT_INIT(whole_groups, NUM_BUFS % GROUP == 0 && GROUPS > 1)
  `MG_ASSERT(req_stable, xfer_req_valid_o && !xfer_req_ready_i |=> xfer_req_valid_o && $stable
                         (xfer_req_o), clk_i, rst_ni)
  `MG_ASSERT(rsp_ok, xfer_rsp_valid_i |-> xfer_rsp_i.ok, clk_i, rst_ni)
  `MG_ASSERT_NEVER(rsp_unasked, xfer_rsp_valid_i && !issue_q.waiting, clk_i, rst_ni)

endmodule
