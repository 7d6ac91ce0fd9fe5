// Frame store

`include "mg_assert.svh"

module mg_buf
  import mg_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 scrub_enable_i,
  output logic                                 init_done_o,
  input  logic             [ MEM_CLIENTS-1:0]  mem_req_valid_i,
  output logic             [ MEM_CLIENTS-1:0]  mem_req_ready_o,
  input  mg_buf_mem_req_t  [ MEM_CLIENTS-1:0]  mem_req_i,
  output logic             [ MEM_CLIENTS-1:0]  mem_rsp_valid_o,
  output mg_buf_mem_rsp_t  [ MEM_CLIENTS-1:0]  mem_rsp_o,
  input  logic             [XFER_CLIENTS-1:0]  xfer_req_valid_i,
  output logic             [XFER_CLIENTS-1:0]  xfer_req_ready_o,
  input  mg_buf_xfer_req_t [XFER_CLIENTS-1:0]  xfer_req_i,
  output logic             [XFER_CLIENTS-1:0]  xfer_rsp_valid_o,
  output mg_buf_xfer_rsp_t [XFER_CLIENTS-1:0]  xfer_rsp_o,
  output logic                                 ded_valid_o,
  output mg_buf_ded_t                          ded_o,
  output mg_buf_evt_t                          evt_o
);

  localparam int unsigned RAM_DEPTH = BUFS_PER_PAIR * BUF_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned HALF_W = 32;
  localparam int unsigned CODE_W = 39;
  localparam int unsigned LOCAL_W = $clog2(BUFS_PER_PAIR);
  localparam int unsigned PAIR_W = (BUF_PAIRS > 1) ? $clog2(BUF_PAIRS) : 1;
  localparam int unsigned FREE_CNT_W = $clog2(NUM_BUFS + 1);
  localparam int unsigned SLOT_W = $clog2(NUM_BUFS);

  // scrub agent sits behind the three clients in the memory arbiter
  localparam int unsigned AGENTS = MEM_CLIENTS + 1;
  localparam int unsigned SCRUB = MEM_CLIENTS;
  localparam int unsigned AGENT_W = $clog2(AGENTS);

  // one scrub step every SCRUB_PERIOD clocks
  localparam int unsigned SCRUB_PERIOD = 64;
  localparam int unsigned SCRUB_TIMER_W = $clog2(SCRUB_PERIOD);

  `MG_ASSERT_INIT(pairs_exact, BUF_PAIRS * BUFS_PER_PAIR == NUM_BUFS)
  `MG_ASSERT_INIT(quotas_fit, BUFS_SEQ + BUFS_EXP + BUFS_RX <= NUM_BUFS)

  typedef enum logic [1:0] {
    SCRUB_IDLE  = 2'd0,
    SCRUB_READ  = 2'd1,
    SCRUB_CHECK = 2'd2,
    SCRUB_WRITE = 2'd3
  } scrub_state_e;

  // The identifier is wider than the small build needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_W-1:0] slot(mg_buf_id_t buf_id);
    return buf_id[SLOT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Reset initialization
  // ---------------------------------------------------------------------------

  logic                  init_q;
  logic [RAM_ADDR_W-1:0] init_addr_q;
  logic [BUF_ID_W-1:0]   init_free_q;
  logic                  init_free_done_q;
  logic                  free_push_init;

  // Write zero codewords everywhere, then open the ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q           <= 1'b1;
      init_addr_q      <= '0;
      init_free_q      <= '0;
      init_free_done_q <= 1'b0;
    end else begin
      if (init_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (init_addr_q == RAM_ADDR_W'(RAM_DEPTH - 1)) begin
          init_q <= 1'b0;
        end
      end
      if (free_push_init) begin
        init_free_q <= init_free_q + 1'b1;
        if (init_free_q == BUF_ID_W'(NUM_BUFS - 1)) begin
          init_free_done_q <= 1'b1;
        end
      end
    end
  end

  assign init_done_o = !init_q;

  // ---------------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------------

  mg_owner_e     owner_q   [NUM_BUFS];
  mg_owner_e     home_q    [NUM_BUFS];
  mg_buf_class_e class_q   [NUM_BUFS];
  mg_len_t       len_q     [NUM_BUFS];
  logic          sending_q [NUM_BUFS];
  logic          release_q [NUM_BUFS];
  logic          bad_q     [NUM_BUFS];
  logic [BUF_ID_W-1:0] class_count_q [3];

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------

  logic                  free_push_ready;
  logic                  free_push;
  logic [BUF_ID_W-1:0]   free_push_id;
  logic                  free_pop_valid;
  logic                  free_pop;
  logic [BUF_ID_W-1:0]   free_pop_id;
  logic [FREE_CNT_W-1:0] free_count;
  logic                  op_free;
  mg_buf_id_t            op_free_id;

  assign free_push_init = init_q && !init_free_done_q && free_push_ready;
  assign free_push = free_push_init || op_free;
  assign free_push_id = free_push_init ? init_free_q : op_free_id;

  mg_fifo #(
    .DEPTH (NUM_BUFS),
    .WIDTH (BUF_ID_W)
  ) u_free_list (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (free_push),
    .push_ready_o (free_push_ready),
    .push_data_i  (free_push_id),
    .pop_valid_o  (free_pop_valid),
    .pop_ready_i  (free_pop),
    .pop_data_o   (free_pop_id),
    .count_o      (free_count)
  );

  // ---------------------------------------------------------------------------
  // Ownership requests, one per clock
  // ---------------------------------------------------------------------------

  logic [XFER_CLIENTS-1:0] xfer_grant;
  logic [XFER_CLIENTS-1:0] xfer_last_q;
  logic                    op_valid;
  mg_buf_xfer_req_t        op;
  mg_owner_e               op_owner;
  logic                    op_ok;
  logic                    op_alloc;
  logic                    op_set;
  logic                    op_defer;
  logic                    op_send_begin;
  logic                    op_send_end;
  logic                    op_refused;
  mg_buf_id_t              op_id;
  logic                    quota_ok;
  logic [XFER_CLIENTS-1:0] xfer_rsp_valid_q;
  mg_buf_xfer_rsp_t        xfer_rsp_q;

  // Rotate priority among ownership clients
  always_comb begin
    xfer_grant = '0;
    for (int offset = 1; offset <= XFER_CLIENTS; offset++) begin
      for (int client = 0; client < XFER_CLIENTS; client++) begin
        if (xfer_grant == '0 && xfer_req_valid_i[client] && !init_q
            && xfer_last_q[(client + XFER_CLIENTS - offset) % XFER_CLIENTS]) begin
          xfer_grant[client] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    op_valid  = |xfer_grant;
    op        = xfer_req_i[0];
    for (int client = 0; client < XFER_CLIENTS; client++) begin
      if (xfer_grant[client]) begin
        op        = xfer_req_i[client];
      end
    end
  end

  assign xfer_req_ready_o = xfer_grant;

  always_comb begin
    unique case (op.bclass)
      CLASS_SEQ: quota_ok = class_count_q[CLASS_SEQ] < BUF_ID_W'(BUFS_SEQ);
      CLASS_EXP: quota_ok = class_count_q[CLASS_EXP] < BUF_ID_W'(BUFS_EXP);
      CLASS_RX:  quota_ok = class_count_q[CLASS_RX] < BUF_ID_W'(BUFS_RX);
      default:   quota_ok = 1'b0;
    endcase
  end

  // Decide the request against the current owner
  always_comb begin
    op_owner      = owner_q[slot(op.buf_id)];
    op_ok         = 1'b0;
    op_alloc      = 1'b0;
    op_set        = 1'b0;
    op_defer      = 1'b0;
    op_free       = 1'b0;
    op_send_begin = 1'b0;
    op_send_end   = 1'b0;
    op_id         = op.buf_id;
    op_free_id    = op.buf_id;
    if (op_valid) begin
      unique case (op.op)
        BUF_OP_ALLOC: begin
          op_id = free_pop_id;
          if (free_pop_valid && quota_ok && op.to_owner != OWN_FREE) begin
            op_ok    = 1'b1;
            op_alloc = 1'b1;
          end
        end
        BUF_OP_TRANSFER: begin
          if (op_owner == op.from_owner && op.from_owner != OWN_FREE) begin
            op_ok = !(op.to_owner == OWN_REFETCH && sending_q[slot(op.buf_id)]);
            if (op_ok && op.to_owner == OWN_FREE && sending_q[slot(op.buf_id)]) begin
              op_defer = 1'b1;
            end else if (op_ok && op.to_owner == OWN_FREE) begin
              op_free = 1'b1;
            end else if (op_ok && op_owner == OWN_REFETCH && release_q[slot(op.buf_id)]) begin
              op_free = 1'b1;
            end else begin
              op_set = op_ok;
            end
          end else if (op_owner == OWN_REFETCH && op.to_owner == OWN_FREE
                       && home_q[slot(op.buf_id)] == op.from_owner) begin
            // release of a buffer being fetched again waits for the fetch
            op_ok    = 1'b1;
            op_defer = 1'b1;
          end
        end
        BUF_OP_SEND_BEGIN: begin
          op_ok = op_owner inside {OWN_SEQ_QUEUE, OWN_EXP_QUEUE, OWN_HELD}
              && !sending_q[slot(op.buf_id)] && !release_q[slot(op.buf_id)]
              && !bad_q[slot(op.buf_id)];
          op_send_begin = op_ok;
        end
        BUF_OP_SEND_END: begin
          op_ok = sending_q[slot(op.buf_id)];
          op_send_end = op_ok;
          op_free = op_ok && release_q[slot(op.buf_id)];
        end
        default: op_ok = 1'b0;
      endcase
    end
    op_refused = op_valid && !op_ok;
  end

  assign free_pop = op_alloc;

  // Apply the decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < NUM_BUFS; index++) begin
        owner_q[index]   <= OWN_FREE;
        home_q[index]    <= OWN_FREE;
        class_q[index]   <= CLASS_SEQ;
        len_q[index]     <= '0;
        sending_q[index] <= 1'b0;
        release_q[index] <= 1'b0;
      end
      for (int bclass = 0; bclass < 3; bclass++) begin
        class_count_q[bclass] <= '0;
      end
    end else begin
      if (op_alloc) begin
        owner_q[slot(free_pop_id)] <= op.to_owner;
        home_q[slot(free_pop_id)]  <= op.to_owner;
        class_q[slot(free_pop_id)] <= op.bclass;
        len_q[slot(free_pop_id)]   <= op.set_len ? op.len : '0;
        class_count_q[op.bclass] <= class_count_q[op.bclass] + 1'b1;
      end
      if (op_set) begin
        owner_q[slot(op.buf_id)] <= op.to_owner;
        if (op.to_owner == OWN_REFETCH) begin
          home_q[slot(op.buf_id)] <= op_owner;
        end else begin
          home_q[slot(op.buf_id)] <= op.to_owner;
        end
        if (op.set_len) begin
          len_q[slot(op.buf_id)] <= op.len;
        end
      end
      if (op_defer) begin
        release_q[slot(op.buf_id)] <= 1'b1;
      end
      if (op_send_begin) begin
        sending_q[slot(op.buf_id)] <= 1'b1;
      end
      if (op_send_end) begin
        sending_q[slot(op.buf_id)] <= 1'b0;
      end
      if (op_free) begin
        owner_q[slot(op.buf_id)]   <= OWN_FREE;
        home_q[slot(op.buf_id)]    <= OWN_FREE;
        release_q[slot(op.buf_id)] <= 1'b0;
        class_count_q[class_q[slot(op.buf_id)]] <= class_count_q[class_q[slot(op.buf_id)]] - 1'b1;
      end
    end
  end

  // Answer one clock later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_last_q      <= XFER_CLIENTS'(1);
      xfer_rsp_valid_q <= '0;
      xfer_rsp_q       <= '0;
    end else begin
      xfer_rsp_valid_q <= xfer_grant;
      if (op_valid) begin
        xfer_last_q       <= xfer_grant;
        xfer_rsp_q.ok     <= op_ok;
        xfer_rsp_q.buf_id <= op_id;
        xfer_rsp_q.len    <= (op_alloc || op_ok) && op.set_len ? op.len
            : (op_alloc ? '0 : len_q[slot(op.buf_id)]);
      end
    end
  end

  assign xfer_rsp_valid_o = xfer_rsp_valid_q;
  for (genvar client = 0; client < XFER_CLIENTS; client++) begin : g_xfer_rsp
    assign xfer_rsp_o[client] = xfer_rsp_q;
  end

  // ---------------------------------------------------------------------------
  // Scrub walk
  // ---------------------------------------------------------------------------

  scrub_state_e             scrub_state_q;
  logic [SCRUB_TIMER_W-1:0] scrub_timer_q;
  mg_buf_id_t               scrub_buf_q;
  logic [BUF_ADDR_W-1:0]    scrub_word_q;
  logic [BUF_ADDR_W-1:0]    scrub_last_word;
  logic                     scrub_visit;
  logic                     scrub_req;
  logic                     scrub_wb_req;
  logic                     mem_lock;
  logic [WORD_W-1:0]        scrub_fix_q;
  logic                     scrub_rsp_valid;
  mg_buf_mem_rsp_t          scrub_rsp;

  assign scrub_last_word = BUF_ADDR_W'((32'(len_q[slot(scrub_buf_q)]) + 32'd7) >> 3);
  assign scrub_visit = owner_q[slot(scrub_buf_q)] inside {OWN_SEQ_QUEUE, OWN_EXP_QUEUE, OWN_HELD,
                                                    OWN_RX_DELIVERY}
      && !bad_q[slot(scrub_buf_q)] && !release_q[slot(scrub_buf_q)];
  assign scrub_req = scrub_state_q == SCRUB_READ;
  assign scrub_wb_req = scrub_state_q == SCRUB_WRITE;
  assign mem_lock = scrub_state_q inside {SCRUB_CHECK, SCRUB_WRITE};

  // ---------------------------------------------------------------------------
  // Memory arbiter and pipeline
  // ---------------------------------------------------------------------------

  logic [AGENTS-1:0]   mem_valid;
  logic [AGENTS-1:0]   mem_grant;
  logic [AGENTS-1:0]   mem_last_q;
  mg_buf_mem_req_t     agent_req [AGENTS];
  mg_buf_mem_req_t     grant_req;
  logic [AGENT_W-1:0]  grant_agent;
  logic                grant_any;
  logic                grant_write_ok;
  mg_owner_e           grant_owner;

  always_comb begin
    for (int client = 0; client < MEM_CLIENTS; client++) begin
      mem_valid[client] = mem_req_valid_i[client] && !init_q && !mem_lock;
      agent_req[client] = mem_req_i[client];
    end
    mem_valid[SCRUB] = scrub_req && !init_q;
    agent_req[SCRUB] = '{buf_id: scrub_buf_q, addr: scrub_word_q, write: 1'b0, wdata: '0};
  end

  // Rotate priority among memory agents; the write-back bypasses it
  always_comb begin
    mem_grant = '0;
    for (int offset = 1; offset <= AGENTS; offset++) begin
      for (int agent = 0; agent < AGENTS; agent++) begin
        if (mem_grant == '0 && mem_valid[agent]
            && mem_last_q[(agent + AGENTS - offset) % AGENTS]) begin
          mem_grant[agent] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    grant_agent = '0;
    grant_req   = agent_req[0];
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (mem_grant[agent]) begin
        grant_agent = agent[AGENT_W-1:0];
        grant_req   = agent_req[agent];
      end
    end
    grant_any = |mem_grant || scrub_wb_req;
    if (scrub_wb_req) begin
      grant_agent = AGENT_W'(SCRUB);
      grant_req   = '{buf_id: scrub_buf_q, addr: scrub_word_q, write: 1'b1, wdata: scrub_fix_q};
    end
  end

  assign mem_req_ready_o = mem_grant[MEM_CLIENTS-1:0];

  // Check that a client writes only a buffer its side owns
  always_comb begin
    grant_owner = owner_q[slot(grant_req.buf_id)];
    unique case (grant_agent)
      AGENT_W'(MEM_HOST):  grant_write_ok = grant_owner inside {OWN_HOST_FILL, OWN_REFETCH};
      AGENT_W'(MEM_CS_RX): grant_write_ok = grant_owner == OWN_RX_ASSEMBLY;
      AGENT_W'(SCRUB):     grant_write_ok = 1'b1;
      default:             grant_write_ok = 1'b0;
    endcase
  end

  // Stage 1: macro access
  logic                  s1_valid_q;
  logic                  s1_write_q;
  logic [AGENT_W-1:0]    s1_agent_q;
  mg_buf_id_t            s1_buf_q;
  logic [BUF_ADDR_W-1:0] s1_addr_q;
  logic [WORD_W-1:0]     s1_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_last_q <= AGENTS'(1);
      s1_valid_q <= 1'b0;
      s1_write_q <= 1'b0;
      s1_agent_q <= '0;
      s1_buf_q   <= '0;
      s1_addr_q  <= '0;
      s1_wdata_q <= '0;
    end else begin
      if (|mem_grant) begin
        mem_last_q <= mem_grant;
      end
      s1_valid_q <= grant_any;
      s1_write_q <= grant_req.write && grant_write_ok;
      if (grant_any) begin
        s1_agent_q <= grant_agent;
        s1_buf_q   <= grant_req.buf_id;
        s1_addr_q  <= grant_req.addr;
        s1_wdata_q <= grant_req.wdata;
      end
    end
  end

  logic [PAIR_W-1:0]     s1_pair;
  logic [RAM_ADDR_W-1:0] s1_ram_addr;
  logic [CODE_W-1:0]     s1_code_lo;
  logic [CODE_W-1:0]     s1_code_hi;

  assign s1_pair = PAIR_W'(s1_buf_q >> LOCAL_W);
  assign s1_ram_addr = {s1_buf_q[LOCAL_W-1:0], s1_addr_q};

  mg_secded_39_32_enc u_enc_lo (
    .data_i (s1_wdata_q[HALF_W-1:0]),
    .code_o (s1_code_lo)
  );

  mg_secded_39_32_enc u_enc_hi (
    .data_i (s1_wdata_q[WORD_W-1:HALF_W]),
    .code_o (s1_code_hi)
  );

  logic [BUF_PAIRS-1:0][2*CODE_W-1:0] pair_rdata;

  for (genvar pair = 0; pair < BUF_PAIRS; pair++) begin : g_pair
    logic                  ram_req;
    logic                  ram_we;
    logic [RAM_ADDR_W-1:0] ram_addr;
    logic [CODE_W-1:0]     ram_wdata_lo;
    logic [CODE_W-1:0]     ram_wdata_hi;

    // Select initialization or the granted access
    always_comb begin
      if (init_q) begin
        ram_req      = 1'b1;
        ram_we       = 1'b1;
        ram_addr     = init_addr_q;
        ram_wdata_lo = '0;
        ram_wdata_hi = '0;
      end else begin
        ram_req      = s1_valid_q && s1_pair == PAIR_W'(pair);
        ram_we       = s1_write_q;
        ram_addr     = s1_ram_addr;
        ram_wdata_lo = s1_code_lo;
        ram_wdata_hi = s1_code_hi;
      end
    end

    mg_ram_sp #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (CODE_W)
    ) u_ram_lo (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (ram_req),
      .we_i    (ram_we),
      .addr_i  (ram_addr),
      .wdata_i (ram_wdata_lo),
      .rdata_o (pair_rdata[pair][CODE_W-1:0])
    );

    mg_ram_sp #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (CODE_W)
    ) u_ram_hi (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (ram_req),
      .we_i    (ram_we),
      .addr_i  (ram_addr),
      .wdata_i (ram_wdata_hi),
      .rdata_o (pair_rdata[pair][2*CODE_W-1:CODE_W])
    );
  end

  // Stage 2: macro output, select the pair
  logic               s2_valid_q;
  logic [AGENT_W-1:0] s2_agent_q;
  mg_buf_id_t         s2_buf_q;
  logic [PAIR_W-1:0]  s2_pair_q;
  logic               s3_valid_q;
  logic [AGENT_W-1:0] s3_agent_q;
  mg_buf_id_t         s3_buf_q;
  logic [2*CODE_W-1:0] s3_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_agent_q <= '0;
      s2_buf_q   <= '0;
      s2_pair_q  <= '0;
      s3_valid_q <= 1'b0;
      s3_agent_q <= '0;
      s3_buf_q   <= '0;
      s3_code_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !s1_write_q && !init_q;
      s2_agent_q <= s1_agent_q;
      s2_buf_q   <= s1_buf_q;
      s2_pair_q  <= s1_pair;
      s3_valid_q <= s2_valid_q;
      s3_agent_q <= s2_agent_q;
      s3_buf_q   <= s2_buf_q;
      if (s2_valid_q) begin
        s3_code_q <= pair_rdata[s2_pair_q];
      end
    end
  end

  // Stage 3: correct both halves
  logic               dec_valid_lo;
  logic               dec_valid_hi;
  logic [HALF_W-1:0]  dec_data_lo;
  logic [HALF_W-1:0]  dec_data_hi;
  logic               dec_sec_lo;
  logic               dec_sec_hi;
  logic               dec_ded_lo;
  logic               dec_ded_hi;
  logic [AGENT_W-1:0] s4_agent_q;
  mg_buf_id_t         s4_buf_q;

  mg_secded_39_32_dec #(
    .STAGES (1)
  ) u_dec_lo (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (s3_valid_q),
    .code_i  (s3_code_q[CODE_W-1:0]),
    .valid_o (dec_valid_lo),
    .data_o  (dec_data_lo),
    .sec_o   (dec_sec_lo),
    .ded_o   (dec_ded_lo)
  );

  mg_secded_39_32_dec #(
    .STAGES (1)
  ) u_dec_hi (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (s3_valid_q),
    .code_i  (s3_code_q[2*CODE_W-1:CODE_W]),
    .valid_o (dec_valid_hi),
    .data_o  (dec_data_hi),
    .sec_o   (dec_sec_hi),
    .ded_o   (dec_ded_hi)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_agent_q <= '0;
      s4_buf_q   <= '0;
    end else begin
      s4_agent_q <= s3_agent_q;
      s4_buf_q   <= s3_buf_q;
    end
  end

  // Stage 4: responses
  mg_buf_mem_rsp_t rsp;
  logic            rsp_valid;

  assign rsp_valid = dec_valid_lo && dec_valid_hi;
  assign rsp.rdata = {dec_data_hi, dec_data_lo};
  assign rsp.sec = dec_sec_lo || dec_sec_hi;
  assign rsp.ded = dec_ded_lo || dec_ded_hi;

  for (genvar client = 0; client < MEM_CLIENTS; client++) begin : g_mem_rsp
    assign mem_rsp_valid_o[client] = rsp_valid && s4_agent_q == AGENT_W'(client);
    assign mem_rsp_o[client] = rsp;
  end

  assign scrub_rsp_valid = rsp_valid && s4_agent_q == AGENT_W'(SCRUB);
  assign scrub_rsp = rsp;

  // Report double errors with the buffer and its owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ded_valid_o <= 1'b0;
      ded_o       <= '0;
      evt_o       <= '0;
      for (int index = 0; index < NUM_BUFS; index++) begin
        bad_q[index] <= 1'b0;
      end
    end else begin
      ded_valid_o       <= rsp_valid && rsp.ded;
      ded_o.buf_id      <= s4_buf_q;
      ded_o.owner       <= owner_q[slot(s4_buf_q)];
      evt_o.sec_corrected <= rsp_valid && rsp.sec;
      evt_o.ded_detected  <= rsp_valid && rsp.ded;
      evt_o.alloc_refused <= op_refused && op.op == BUF_OP_ALLOC;
      evt_o.xfer_refused  <= op_refused && op.op != BUF_OP_ALLOC;
      if (rsp_valid && rsp.ded) begin
        bad_q[slot(s4_buf_q)] <= 1'b1;
      end
      // a new owner or a refill clears the mark
      if (op_set || op_alloc || op_free) begin
        bad_q[slot(op_id)] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scrub sequencer
  // ---------------------------------------------------------------------------

  mg_buf_id_t scrub_next_buf;

  assign scrub_next_buf = (scrub_buf_q == BUF_ID_W'(NUM_BUFS - 1)) ? '0 : scrub_buf_q + 1'b1;

  // Read, check and write back one word with no other access in between
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_state_q <= SCRUB_IDLE;
      scrub_timer_q <= '0;
      scrub_buf_q   <= '0;
      scrub_word_q  <= '0;
      scrub_fix_q   <= '0;
    end else begin
      unique case (scrub_state_q)
        SCRUB_IDLE: begin
          scrub_timer_q <= scrub_timer_q + 1'b1;
          if (scrub_timer_q == SCRUB_TIMER_W'(SCRUB_PERIOD - 1) && scrub_enable_i && !init_q) begin
            if (scrub_visit && scrub_word_q <= scrub_last_word) begin
              scrub_state_q <= SCRUB_READ;
            end else begin
              scrub_word_q <= '0;
              scrub_buf_q  <= scrub_next_buf;
            end
          end
        end
        SCRUB_READ: begin
          if (mem_grant[SCRUB]) begin
            scrub_state_q <= SCRUB_CHECK;
          end
        end
        SCRUB_CHECK: begin
          if (scrub_rsp_valid) begin
            scrub_fix_q <= scrub_rsp.rdata;
            if (scrub_rsp.sec && !scrub_rsp.ded) begin
              scrub_state_q <= SCRUB_WRITE;
            end else begin
              scrub_state_q <= SCRUB_IDLE;
              if (scrub_rsp.ded || scrub_word_q == scrub_last_word) begin
                scrub_word_q <= '0;
                scrub_buf_q  <= scrub_next_buf;
              end else begin
                scrub_word_q <= scrub_word_q + 1'b1;
              end
            end
          end
        end
        SCRUB_WRITE: begin
          scrub_state_q <= SCRUB_IDLE;
          if (scrub_word_q == scrub_last_word) begin
            scrub_word_q <= '0;
            scrub_buf_q  <= scrub_next_buf;
          end else begin
            scrub_word_q <= scrub_word_q + 1'b1;
          end
        end
        default: scrub_state_q <= SCRUB_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [FREE_CNT_W-1:0] free_owned;

  always_comb begin
    free_owned = '0;
    for (int index = 0; index < NUM_BUFS; index++) begin
      free_owned += FREE_CNT_W'(owner_q[index] == OWN_FREE);
    end
  end

  `MG_ASSERT(free_list_matches, init_q || free_owned == free_count, clk_i, rst_ni)
  `MG_ASSERT(alloc_from_free, op_alloc |-> owner_q[slot(free_pop_id)] == OWN_FREE, clk_i, rst_ni)
  `MG_ASSERT(seq_quota, class_count_q[CLASS_SEQ] <= BUF_ID_W'(BUFS_SEQ), clk_i, rst_ni)
  `MG_ASSERT(exp_quota, class_count_q[CLASS_EXP] <= BUF_ID_W'(BUFS_EXP), clk_i, rst_ni)
  `MG_ASSERT(rx_quota, class_count_q[CLASS_RX] <= BUF_ID_W'(BUFS_RX), clk_i, rst_ni)
  `MG_ASSERT(no_foreign_write,
             grant_any && grant_req.write && grant_agent != AGENT_W'(SCRUB) |-> grant_write_ok,
             clk_i, rst_ni)
  `MG_ASSERT(no_ports_in_init, init_q |-> mem_grant == '0 && xfer_grant == '0, clk_i, rst_ni)
  `MG_ASSERT(writeback_follows_check,
             scrub_state_q == SCRUB_WRITE |-> $past(scrub_state_q) == SCRUB_CHECK, clk_i, rst_ni)
  `MG_ASSERT(no_write_during_scrub,
             scrub_state_q == SCRUB_CHECK && $past(scrub_state_q) == SCRUB_CHECK
                 |-> !(s1_valid_q && s1_write_q),
             clk_i, rst_ni)
  `MG_ASSERT(xfer_id_in_range,
             op_valid && op.op != BUF_OP_ALLOC |-> op.buf_id < BUF_ID_W'(NUM_BUFS), clk_i, rst_ni)
  `MG_ASSERT(mem_id_in_range,
             grant_any |-> grant_req.buf_id < BUF_ID_W'(NUM_BUFS), clk_i, rst_ni)
  for (genvar client = 0; client < MEM_CLIENTS; client++) begin : g_mem_stable
    `MG_ASSERT(mem_req_stable,
               mem_req_valid_i[client] && !mem_req_ready_o[client] |=>
                   mem_req_valid_i[client] && $stable(mem_req_i[client]),
               clk_i, rst_ni)
  end
  for (genvar client = 0; client < XFER_CLIENTS; client++) begin : g_xfer_stable
    `MG_ASSERT(xfer_req_stable,
               xfer_req_valid_i[client] && !xfer_req_ready_o[client] |=>
                   xfer_req_valid_i[client] && $stable(xfer_req_i[client]),
               clk_i, rst_ni)
  end

  // Releases and buffer count
  `MG_ASSERT(release_taken_or_deferred,
             op_ok && op.op == BUF_OP_TRANSFER && op.to_owner == OWN_FREE |-> op_free || op_defer,
             clk_i, rst_ni)
  `MG_ASSERT(send_end_frees_pending,
             op_send_end && release_q[slot(op.buf_id)] |-> op_free, clk_i, rst_ni)
  `MG_ASSERT(buffers_counted,
             !init_q |-> 32'(free_count) + 32'(class_count_q[CLASS_SEQ])
                 + 32'(class_count_q[CLASS_EXP]) + 32'(class_count_q[CLASS_RX]) == NUM_BUFS,
             clk_i, rst_ni)
`endif

endmodule
