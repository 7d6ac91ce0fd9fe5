// Frame store ownership properties

`include "mg_assert.svh"

module mg_buf_props
  import mg_pkg::*;
#(
    localparam int unsigned SLOT_W      = $clog2(NUM_BUFS),
    localparam int unsigned COUNT_W     = $clog2(NUM_BUFS + 1),
    localparam int unsigned INIT_ADDR_W = $clog2(BUFS_PER_PAIR * BUF_WORDS)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                init_q,
    input logic             [    BUF_ID_W-1:0] init_free_q,
    input logic                                init_free_done_q,
    input logic             [ INIT_ADDR_W-1:0] init_addr_q,
    input mg_owner_e                           owner_q         [NUM_BUFS],
    input mg_buf_class_e                       class_q         [NUM_BUFS],
    input logic                                sending_q       [NUM_BUFS],
    input logic                                release_q       [NUM_BUFS],
    input logic             [    BUF_ID_W-1:0] class_count_q   [       3],
    input logic                                list_active_q,
    input logic             [     COUNT_W-1:0] list_count_q,
    input logic             [    BUF_ID_W-1:0] list_mem_q      [NUM_BUFS],
    input logic             [      SLOT_W-1:0] list_rd_ptr_q,
    input logic             [      SLOT_W-1:0] list_wr_ptr_q,
    input logic                                list_push,
    input logic             [    BUF_ID_W-1:0] list_push_id,
    input logic             [XFER_CLIENTS-1:0] xfer_req_ready_o,
    input mg_buf_xfer_req_t [XFER_CLIENTS-1:0] xfer_req_i,
    input logic             [XFER_CLIENTS-1:0] xfer_rsp_valid_o,
    input mg_buf_xfer_rsp_t [XFER_CLIENTS-1:0] xfer_rsp_o
);

  function automatic int unsigned quota(int bclass);
    case (mg_buf_class_e'(bclass))
      CLASS_SEQ: return BUFS_SEQ;
      CLASS_EXP: return BUFS_EXP;
      default:   return BUFS_RX;
    endcase
  endfunction

  // Granted request and its answer, as the ports show them
  logic             granted;
  mg_buf_xfer_req_t request;
  logic             release_requested;
  logic             answered;
  mg_buf_xfer_rsp_t answer;

  always_comb begin
    granted = |xfer_req_ready_o;
    request = xfer_req_i[0];
    for (int client = 0; client < XFER_CLIENTS; client++) begin
      if (xfer_req_ready_o[client]) begin
        request = xfer_req_i[client];
      end
    end
  end

  assign release_requested = granted && request.op == BUF_OP_TRANSFER
      && request.to_owner == OWN_FREE;
  assign answered = |xfer_rsp_valid_o;
  assign answer = xfer_rsp_o[0];

  // Remember the list entry that each buffer was last written to
  logic [SLOT_W-1:0] entry_of_q[NUM_BUFS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < NUM_BUFS; index++) begin
        entry_of_q[index] <= SLOT_W'(index);
      end
    end else if (list_push) begin
      entry_of_q[list_push_id[SLOT_W-1:0]] <= list_wr_ptr_q;
    end
  end

  // Find the live free-list entries and the buffers they name
  logic [SLOT_W:0] list_end;
  logic [SLOT_W-1:0] list_wr_expected;
  logic [NUM_BUFS-1:0] entry_valid;
  logic [NUM_BUFS-1:0] entry_repeated;
  logic [NUM_BUFS-1:0] entry_indexed;
  logic [NUM_BUFS-1:0] listed;

  assign list_end = (SLOT_W + 1)'(list_rd_ptr_q) + (SLOT_W + 1)'(list_count_q);
  assign list_wr_expected = SLOT_W'((list_end >= (SLOT_W + 1)'(NUM_BUFS))
                                    ? list_end - (SLOT_W + 1)'(NUM_BUFS) : list_end);

  always_comb begin
    for (int entry = 0; entry < NUM_BUFS; entry++) begin
      logic [SLOT_W:0] offset;
      offset = (SLOT_W'(entry) >= list_rd_ptr_q)
          ? (SLOT_W + 1)'(entry) - (SLOT_W + 1)'(list_rd_ptr_q)
          : (SLOT_W + 1)'(entry + NUM_BUFS) - (SLOT_W + 1)'(list_rd_ptr_q);
      entry_valid[entry] = offset < (SLOT_W + 1)'(list_count_q);
      entry_indexed[entry] = list_mem_q[entry] < BUF_ID_W'(NUM_BUFS)
          && entry_of_q[list_mem_q[entry][SLOT_W-1:0]] == SLOT_W'(entry);
    end
    for (int entry = 0; entry < NUM_BUFS; entry++) begin
      entry_repeated[entry] = 1'b0;
      for (int other = 0; other < NUM_BUFS; other++) begin
        if (other != entry && entry_valid[other] && list_mem_q[other] == list_mem_q[entry]) begin
          entry_repeated[entry] = 1'b1;
        end
      end
    end
    for (int index = 0; index < NUM_BUFS; index++) begin
      listed[index] = entry_valid[entry_of_q[index]]
          && list_mem_q[entry_of_q[index]] == BUF_ID_W'(index);
    end
  end

  // Count the free buffers, and the owned buffers of each class
  logic [COUNT_W-1:0] free_owned;
  logic [COUNT_W-1:0] population [3];

  always_comb begin
    free_owned = '0;
    for (int index = 0; index < NUM_BUFS; index++) begin
      free_owned += COUNT_W'(owner_q[index] == OWN_FREE);
    end
    for (int bclass = 0; bclass < 3; bclass++) begin
      population[bclass] = '0;
      for (int index = 0; index < NUM_BUFS; index++) begin
        population[bclass] += COUNT_W'(owner_q[index] != OWN_FREE
                                       && class_q[index] == mg_buf_class_e'(bclass));
      end
    end
  end

  // Packed copies of the buffer state, for the sampled-value functions
  mg_owner_e [NUM_BUFS-1:0] owners;
  logic      [NUM_BUFS-1:0] sending;
  logic      [NUM_BUFS-1:0] releasing;
  logic                     request_moves;

  always_comb begin
    for (int index = 0; index < NUM_BUFS; index++) begin
      owners[index]    = owner_q[index];
      sending[index]   = sending_q[index];
      releasing[index] = release_q[index];
    end
  end

  assign request_moves = request.op inside {BUF_OP_ALLOC, BUF_OP_TRANSFER};

`ifdef FORMAL

  // Keep the previous clock for the clocked checks
  logic             last_granted_q;
  mg_buf_xfer_req_t last_request_q;
  logic             last_release_requested_q;
  mg_owner_e        last_owner_q             [NUM_BUFS];
  logic             last_sending_q           [NUM_BUFS];
  logic             last_release_q           [NUM_BUFS];
  logic             alloc_answered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_granted_q           <= 1'b0;
      last_request_q           <= '0;
      last_release_requested_q <= 1'b0;
      for (int index = 0; index < NUM_BUFS; index++) begin
        last_owner_q[index]   <= OWN_FREE;
        last_sending_q[index] <= 1'b0;
        last_release_q[index] <= 1'b0;
      end
    end else begin
      last_granted_q           <= granted;
      last_request_q           <= request;
      last_release_requested_q <= release_requested;
      for (int index = 0; index < NUM_BUFS; index++) begin
        last_owner_q[index]   <= owner_q[index];
        last_sending_q[index] <= sending_q[index];
        last_release_q[index] <= release_q[index];
      end
    end
  end

  assign alloc_answered = answered && answer.ok && last_granted_q
      && last_request_q.op == BUF_OP_ALLOC;

  // Free-list pointers and the initial fill
  list_pointers :
  assert property (@(posedge clk_i)
      !rst_ni || list_count_q <= COUNT_W'(NUM_BUFS)
      && 32'(list_rd_ptr_q) < NUM_BUFS && list_wr_ptr_q == list_wr_expected);
  init_fill :
  assert property (@(posedge clk_i)
      !rst_ni || !init_q || list_rd_ptr_q == '0 && (init_free_done_q
      || init_free_q < BUF_ID_W'(NUM_BUFS) && list_count_q == COUNT_W'(init_free_q)
         && init_addr_q == INIT_ADDR_W'(init_free_q) + INIT_ADDR_W'(list_active_q)));
  init_fill_done :
  assert property (@(posedge clk_i)
      !rst_ni || (init_q || init_free_done_q)
      && (!init_free_done_q || init_free_q == BUF_ID_W'(NUM_BUFS))
      && (list_active_q || init_q && init_addr_q == '0 && !init_free_done_q));

  // The free list holds exactly the free buffers, each once
  free_count_exact :
  assert property (@(posedge clk_i) !rst_ni || !init_free_done_q || list_count_q == free_owned);

  for (genvar entry = 0; entry < NUM_BUFS; entry++) begin : g_entry
    init_fill_order :
    assert property (@(posedge clk_i)
        !rst_ni || !init_q || !entry_valid[entry] || list_mem_q[entry] == BUF_ID_W'(entry));
    free_entry_indexed :
    assert property (@(posedge clk_i) !rst_ni || !entry_valid[entry] || entry_indexed[entry]);
    free_entry_once :
    assert property (@(posedge clk_i) !rst_ni || !entry_valid[entry] || !entry_repeated[entry]);
  end

  for (genvar index = 0; index < NUM_BUFS; index++) begin : g_buf
    entry_in_range :
    assert property (@(posedge clk_i) !rst_ni || 32'(entry_of_q[index]) < NUM_BUFS);
    free_listed :
    assert property (@(posedge clk_i)
        !rst_ni || !init_free_done_q || owner_q[index] != OWN_FREE || listed[index]);
    listed_free :
    assert property (@(posedge clk_i) !rst_ni || !listed[index] || owner_q[index] == OWN_FREE);

    // Flags and class of each buffer
    init_all_free :
    assert property (@(posedge clk_i) !rst_ni || !init_q || owner_q[index] == OWN_FREE);
    free_is_idle :
    assert property (@(posedge clk_i)
        !rst_ni || owner_q[index] != OWN_FREE || !sending_q[index] && !release_q[index]);
    sending_not_fetched :
    assert property (@(posedge clk_i)
        !rst_ni || !sending_q[index] || owner_q[index] != OWN_REFETCH);
    owned_class_known :
    assert property (@(posedge clk_i)
        !rst_ni || owner_q[index] == OWN_FREE
        || class_q[index] inside {CLASS_SEQ, CLASS_EXP, CLASS_RX});

    // A buffer moves only by an accepted request or a deferred release
    owner_change_accepted :
    assert property (@(posedge clk_i)
        !rst_ni || owner_q[index] == last_owner_q[index]
        || answered && answer.ok && answer.buf_id == BUF_ID_W'(index) && last_granted_q
           && (last_request_q.op inside {BUF_OP_ALLOC, BUF_OP_TRANSFER}
               && owner_q[index] == last_request_q.to_owner
               || owner_q[index] == OWN_FREE && last_release_q[index]
                  && (last_request_q.op == BUF_OP_SEND_END && last_sending_q[index]
                      || last_request_q.op == BUF_OP_TRANSFER
                         && last_owner_q[index] == OWN_REFETCH)));

    // An allocation answers with a buffer that was free
    alloc_takes_free :
    assert property (@(posedge clk_i)
        !rst_ni || !(alloc_answered && answer.buf_id == BUF_ID_W'(index))
        || last_owner_q[index] == OWN_FREE && owner_q[index] == last_request_q.to_owner);

    // An accepted release frees the buffer at once or leaves it pending
    release_listed_or_pending :
    assert property (@(posedge clk_i)
        !rst_ni || !(last_release_requested_q && last_request_q.buf_id == BUF_ID_W'(index)
                     && answered && answer.ok)
        || owner_q[index] == OWN_FREE && listed[index] || release_q[index]);
    release_kept :
    assert property (@(posedge clk_i)
        !rst_ni || !last_release_q[index] || release_q[index]
        || owner_q[index] == OWN_FREE && listed[index]);
    release_can_finish :
    assert property (@(posedge clk_i)
        !rst_ni || !release_q[index] || sending_q[index] || owner_q[index] == OWN_REFETCH);
  end

  alloc_in_range :
  assert property (@(posedge clk_i)
      !rst_ni || !alloc_answered || answer.buf_id < BUF_ID_W'(NUM_BUFS));

  // Class counts and quotas
  for (genvar bclass = 0; bclass < 3; bclass++) begin : g_class
    class_count_exact :
    assert property (@(posedge clk_i)
        !rst_ni || class_count_q[bclass] == BUF_ID_W'(population[bclass]));
    quota_kept :
    assert property (@(posedge clk_i) !rst_ni || population[bclass] <= COUNT_W'(quota(bclass)));
  end

`else

  // Free-list pointers and the initial fill
  `MG_ASSERT(list_pointers, list_count_q <= COUNT_W'(NUM_BUFS) && 32'(list_rd_ptr_q) < NUM_BUFS
             && list_wr_ptr_q == list_wr_expected, clk_i, rst_ni)
  `MG_ASSERT(
      init_fill,
      init_q |-> list_rd_ptr_q == '0 && (init_free_done_q || init_free_q < BUF_ID_W'(NUM_BUFS) && list_count_q == COUNT_W'(init_free_q) && init_addr_q == INIT_ADDR_W'(init_free_q) + INIT_ADDR_W'(list_active_q)),
      clk_i, rst_ni)
  `MG_ASSERT(
      init_fill_done,
      (init_q || init_free_done_q) && (!init_free_done_q || init_free_q == BUF_ID_W'(NUM_BUFS)) && (list_active_q || init_q && init_addr_q == '0 && !init_free_done_q),
      clk_i, rst_ni)

  // The free list holds exactly the free buffers, each once
  `MG_ASSERT(free_count_exact, init_free_done_q |-> list_count_q == free_owned, clk_i, rst_ni)

  for (genvar entry = 0; entry < NUM_BUFS; entry++) begin : g_entry
    `MG_ASSERT(init_fill_order,
               init_q && entry_valid[entry] |-> list_mem_q[entry] == BUF_ID_W'(entry), clk_i,
               rst_ni)
    `MG_ASSERT(free_entry_indexed, entry_valid[entry] |-> entry_indexed[entry], clk_i, rst_ni)
    `MG_ASSERT(free_entry_once, entry_valid[entry] |-> !entry_repeated[entry], clk_i, rst_ni)
  end

  for (genvar index = 0; index < NUM_BUFS; index++) begin : g_buf
    `MG_ASSERT(entry_in_range, 32'(entry_of_q[index]) < NUM_BUFS, clk_i, rst_ni)
    `MG_ASSERT(free_listed, init_free_done_q && owner_q[index] == OWN_FREE |-> listed[index], clk_i,
               rst_ni)
    `MG_ASSERT(listed_free, listed[index] |-> owner_q[index] == OWN_FREE, clk_i, rst_ni)

    // Flags and class of each buffer
    `MG_ASSERT(init_all_free, init_q |-> owner_q[index] == OWN_FREE, clk_i, rst_ni)
    `MG_ASSERT(free_is_idle, owner_q[index] == OWN_FREE |-> !sending_q[index] && !release_q[index],
               clk_i, rst_ni)
    `MG_ASSERT(sending_not_fetched, sending_q[index] |-> owner_q[index] != OWN_REFETCH, clk_i,
               rst_ni)
    `MG_ASSERT(
        owned_class_known,
        owner_q[index] != OWN_FREE |-> class_q[index] inside {CLASS_SEQ, CLASS_EXP, CLASS_RX},
        clk_i, rst_ni)

    // A buffer moves only by an accepted request or a deferred release
    `MG_ASSERT(owner_change_accepted,
               owners[index] != $past(
                   owners[index]
               ) |-> answered && answer.ok && answer.buf_id == BUF_ID_W'(index) && $past(
                   granted
               ) && ($past(
                   request_moves
               ) && owners[index] == $past(
                   request.to_owner
               ) || owners[index] == OWN_FREE && $past(
                   releasing[index]
               ) && ($past(
                   request.op == BUF_OP_SEND_END && sending[index]
               ) || $past(
                   request.op == BUF_OP_TRANSFER && owners[index] == OWN_REFETCH
               ))),
               clk_i, rst_ni)

    // An allocation answers with a buffer that was free
    `MG_ASSERT(alloc_takes_free,
               answered && answer.ok && answer.buf_id == BUF_ID_W'(index) && $past(
                   granted && request.op == BUF_OP_ALLOC
               ) |-> $past(
                   owners[index] == OWN_FREE
               ) && owners[index] == $past(
                   request.to_owner
               ),
               clk_i, rst_ni)

    // An accepted release frees the buffer at once or leaves it pending
    `MG_ASSERT(release_listed_or_pending,
               $past(
                   release_requested && request.buf_id == BUF_ID_W'(index)
               ) && answered &&
                   answer.ok |-> owners[index] == OWN_FREE && listed[index] || releasing[index],
               clk_i, rst_ni)
    `MG_ASSERT(release_kept, $fell(releasing[index]) |-> owners[index] == OWN_FREE && listed[index],
               clk_i, rst_ni)
    `MG_ASSERT(release_can_finish,
               release_q[index] |-> sending_q[index] || owner_q[index] == OWN_REFETCH, clk_i,
               rst_ni)
  end

  `MG_ASSERT(alloc_in_range, answered && answer.ok && $past(granted && request.op == BUF_OP_ALLOC)
                             |-> answer.buf_id < BUF_ID_W'(NUM_BUFS), clk_i, rst_ni)

  // Class counts and quotas
  for (genvar bclass = 0; bclass < 3; bclass++) begin : g_class
    `MG_ASSERT(class_count_exact, class_count_q[bclass] == BUF_ID_W'(population[bclass]), clk_i,
               rst_ni)
    `MG_ASSERT(quota_kept, population[bclass] <= COUNT_W'(quota(bclass)), clk_i, rst_ni)
  end

`endif

endmodule
