// Models around mg_host: host memory, register driver, frame store and link layer

package mg_host_tb_pkg;

  import mg_pkg::*;

  // ---------------------------------------------------------------------------
  // Host memory behind an AXI4 subordinate
  // ---------------------------------------------------------------------------

  class axi_mem;
    virtual mg_host_tb_if vif;

    bit [63:0] words[bit [44:0]];
    int errors;
    longint cycle;

    // Backpressure and latency, in percent and clocks
    int ar_ready_pct = 70;
    int aw_ready_pct = 70;
    int w_ready_pct = 70;
    int r_gap_pct = 20;
    int b_ready_gap_pct = 20;
    int lat_min = 2;
    int lat_max = 40;

    // Address windows that answer with SLVERR
    typedef struct {
      bit [47:0] lo;
      bit [47:0] hi;
      bit        reads;
      bit        writes;
    } err_win_t;
    err_win_t err_wins[$];

    typedef struct {
      bit [3:0]  id;
      bit [47:0] addr;
      int        beats;
      int        sent;
      longint    ready;
      bit        err;
    } rd_t;
    rd_t rd_q[16][$];
    bit r_busy;
    int r_id;

    typedef struct {
      bit [3:0]  id;
      bit [47:0] addr;
      int        beats;
      int        done;
      bit        err;
    } aw_t;
    aw_t aw_q[$];

    typedef struct {
      bit [63:0] data;
      bit [7:0]  strb;
      bit        last;
    } w_t;
    w_t w_q[$];

    typedef struct {
      bit [3:0] id;
      bit [1:0] resp;
      longint   ready;
    } b_t;
    b_t b_q[$];
    bit b_busy;
    longint b_last_ready[16];

    // Counts of what went through, for the tests
    int reads_taken;
    int writes_taken;
    int read_bursts[16];
    int write_bursts[16];

    function new(virtual mg_host_tb_if vif);
      this.vif = vif;
    endfunction

    function automatic bit [63:0] fill(bit [44:0] word);
      return {word[31:0] ^ 32'h5A5A_0F0F, 19'd0, word[44:32]};
    endfunction

    function automatic bit [63:0] peek(bit [47:0] addr);
      if (words.exists(addr[47:3])) begin
        return words[addr[47:3]];
      end
      return fill(addr[47:3]);
    endfunction

    function automatic void poke(bit [47:0] addr, bit [63:0] data);
      words[addr[47:3]] = data;
    endfunction

    function automatic bit [31:0] peek32(bit [47:0] addr);
      bit [63:0] word;
      word = peek(addr);
      return addr[2] ? word[63:32] : word[31:0];
    endfunction

    function automatic void poke32(bit [47:0] addr, bit [31:0] data);
      bit [63:0] word;
      word = peek(addr);
      if (addr[2]) begin
        word[63:32] = data;
      end else begin
        word[31:0] = data;
      end
      poke(addr, word);
    endfunction

    function automatic bit in_error(bit [47:0] addr, int beats, bit write);
      foreach (err_wins[k]) begin
        if (((write && err_wins[k].writes) || (!write && err_wins[k].reads))
            && addr <= err_wins[k].hi && addr + 48'(beats * 8) > err_wins[k].lo) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function automatic void fail(string text);
      errors++;
      $display("ERROR: host memory: %s", text);
    endfunction

    function automatic void clear();
      foreach (rd_q[k]) rd_q[k].delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      r_busy = 0;
      b_busy = 0;
      foreach (b_last_ready[k]) b_last_ready[k] = 0;
    endfunction

    function automatic void check_burst(bit [47:0] addr, int beats, bit [2:0] size, bit [1:0] burst,
                                        string channel);
      if (size != 3'd3 || burst != 2'b01) begin
        fail($sformatf("%s burst at %h with size %0d and type %0d", channel, addr, size, burst));
      end
      if (addr[2:0] != 0) begin
        fail($sformatf("%s burst at %h is not 8-byte aligned", channel, addr));
      end
      if ((addr % 4096) + beats * 8 > 4096) begin
        fail($sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, addr, beats));
      end
    endfunction

    // One clock: take what the last clock handed over, then drive the next one
    task automatic step();
      cycle++;
      if (!vif.rst_n) begin
        clear();
        vif.arready <= 0;
        vif.awready <= 0;
        vif.wready  <= 0;
        vif.rvalid  <= 0;
        vif.bvalid  <= 0;
        return;
      end

      if (vif.arvalid && vif.arready) begin
        rd_t rd;
        rd.id = vif.arid;
        rd.addr = vif.araddr;
        rd.beats = int'(vif.arlen) + 1;
        rd.sent = 0;
        rd.ready = cycle + $urandom_range(lat_max, lat_min);
        rd.err = in_error(rd.addr, rd.beats, 0);
        check_burst(rd.addr, rd.beats, vif.arsize, vif.arburst, "read");
        rd_q[rd.id].push_back(rd);
        reads_taken++;
        read_bursts[rd.id]++;
      end

      if (vif.rvalid && vif.rready) begin
        rd_q[r_id][0].sent++;
        if (rd_q[r_id][0].sent == rd_q[r_id][0].beats) begin
          void'(rd_q[r_id].pop_front());
        end
        r_busy = 0;
      end

      if (vif.awvalid && vif.awready) begin
        aw_t aw;
        aw.id = vif.awid;
        aw.addr = vif.awaddr;
        aw.beats = int'(vif.awlen) + 1;
        aw.done = 0;
        aw.err = in_error(aw.addr, aw.beats, 1);
        check_burst(aw.addr, aw.beats, vif.awsize, vif.awburst, "write");
        aw_q.push_back(aw);
        writes_taken++;
        write_bursts[aw.id]++;
      end

      if (vif.wvalid && vif.wready) begin
        w_t w;
        w.data = vif.wdata;
        w.strb = vif.wstrb;
        w.last = vif.wlast;
        w_q.push_back(w);
      end

      if (vif.bvalid && vif.bready) begin
        b_busy = 0;
      end

      // Match data beats to addresses in order
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        w_t w;
        bit [47:0] addr;
        bit [63:0] word;
        w = w_q.pop_front();
        addr = aw_q[0].addr + 48'(aw_q[0].done * 8);
        if (w.last != (aw_q[0].done == aw_q[0].beats - 1)) begin
          fail($sformatf(
               "wlast %0d on beat %0d of %0d at %h",
               w.last,
               aw_q[0].done,
               aw_q[0].beats,
               aw_q[0].addr
               ));
        end
        if (!aw_q[0].err) begin
          word = peek(addr);
          for (int b = 0; b < 8; b++) begin
            if (w.strb[b]) word[8*b+:8] = w.data[8*b+:8];
          end
          poke(addr, word);
        end
        aw_q[0].done++;
        if (aw_q[0].done == aw_q[0].beats) begin
          b_t b;
          b.id = aw_q[0].id;
          b.resp = aw_q[0].err ? 2'b10 : 2'b00;
          b.ready = cycle + $urandom_range(lat_max / 2, 1);
          if (b.ready < b_last_ready[b.id]) b.ready = b_last_ready[b.id];
          b_last_ready[b.id] = b.ready;
          b_q.push_back(b);
          void'(aw_q.pop_front());
        end
      end

      vif.arready <= ($urandom_range(99) < ar_ready_pct);
      vif.awready <= ($urandom_range(99) < aw_ready_pct);
      vif.wready  <= ($urandom_range(99) < w_ready_pct);

      // Read data: any ID whose burst is due, switching IDs between beats at random
      if (!r_busy) begin
        int choices[$];
        for (int id = 0; id < 16; id++) begin
          if (rd_q[id].size() > 0 && rd_q[id][0].ready <= cycle) choices.push_back(id);
        end
        if (choices.size() > 0 && $urandom_range(99) >= r_gap_pct) begin
          rd_t rd;
          r_id = choices[$urandom_range(choices.size()-1)];
          rd = rd_q[r_id][0];
          r_busy = 1;
          vif.rvalid <= 1;
          vif.rid <= 4'(r_id);
          vif.rdata <= peek(rd.addr + 48'(rd.sent * 8));
          vif.rresp <= rd.err ? 2'b10 : 2'b00;
          vif.rlast <= (rd.sent == rd.beats - 1);
        end else begin
          vif.rvalid <= 0;
        end
      end

      // Write responses, in order within an ID
      if (!b_busy) begin
        vif.bvalid <= 0;
        foreach (b_q[k]) begin
          bit older;
          older = 0;
          for (int j = 0; j < k; j++) begin
            if (b_q[j].id == b_q[k].id) older = 1;
          end
          if (!older && b_q[k].ready <= cycle && $urandom_range(99) >= b_ready_gap_pct) begin
            vif.bvalid <= 1;
            vif.bid <= b_q[k].id;
            vif.bresp <= b_q[k].resp;
            b_q.delete(k);
            b_busy = 1;
            break;
          end
        end
      end
    endtask

    task automatic run();
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask

    function automatic bit idle();
      foreach (rd_q[k]) if (rd_q[k].size() > 0) return 0;
      return aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 && !b_busy && !r_busy;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Register access over AXI4-Lite
  // ---------------------------------------------------------------------------

  class axil_driver;
    virtual mg_host_tb_if vif;
    int max_delay = 3;
    int timeout = 2000;
    int errors;

    function new(virtual mg_host_tb_if vif);
      this.vif = vif;
    endfunction

    function automatic void idle_outputs();
      vif.s_awvalid <= 0;
      vif.s_wvalid  <= 0;
      vif.s_bready  <= 0;
      vif.s_arvalid <= 0;
      vif.s_rready  <= 0;
    endfunction

    task automatic pause();
      repeat ($urandom_range(max_delay)) @(posedge vif.clk);
    endtask

    task automatic write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      int waited;
      fork
        begin
          pause();
          vif.s_awvalid <= 1;
          vif.s_awaddr  <= addr;
          do @(posedge vif.clk); while (!(vif.s_awvalid && vif.s_awready));
          vif.s_awvalid <= 0;
        end
        begin
          pause();
          vif.s_wvalid <= 1;
          vif.s_wdata  <= data;
          vif.s_wstrb  <= strb;
          do @(posedge vif.clk); while (!(vif.s_wvalid && vif.s_wready));
          vif.s_wvalid <= 0;
        end
      join
      pause();
      vif.s_bready <= 1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!(vif.s_bvalid && vif.s_bready) && waited < timeout);
      vif.s_bready <= 0;
      if (waited >= timeout) begin
        errors++;
        $display("ERROR: no write response for %h", addr);
      end else if (vif.s_bresp != 2'b00) begin
        errors++;
        $display("ERROR: write response %0d for %h", vif.s_bresp, addr);
      end
    endtask

    task automatic read(bit [15:0] addr, output bit [31:0] data);
      int waited;
      pause();
      vif.s_arvalid <= 1;
      vif.s_araddr  <= addr;
      do @(posedge vif.clk); while (!(vif.s_arvalid && vif.s_arready));
      vif.s_arvalid <= 0;
      pause();
      vif.s_rready <= 1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!(vif.s_rvalid && vif.s_rready) && waited < timeout);
      vif.s_rready <= 0;
      data = vif.s_rdata;
      if (waited >= timeout) begin
        errors++;
        $display("ERROR: no read data for %h", addr);
      end else if (vif.s_rresp != 2'b00) begin
        errors++;
        $display("ERROR: read response %0d for %h", vif.s_rresp, addr);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Frame store, from its specification
  // ---------------------------------------------------------------------------

  class buf_model;
    virtual mg_host_tb_if        vif;

    mg_owner_e                   owner          [NUM_BUFS];
    mg_buf_class_e               bclass         [NUM_BUFS];
    int                          fill_len       [NUM_BUFS];
    bit                          sending        [NUM_BUFS];
    bit                          release_pending[NUM_BUFS];
    bit                   [63:0] mem            [NUM_BUFS] [BUF_WORDS];
    bit                          bad            [NUM_BUFS] [BUF_WORDS];
    int                          free_list      [       $];
    int                          class_count    [       3];
    int                          quota          [       3];
    int                          errors;
    longint                      cycle;
    int                          init_clocks                            = 40;
    longint                      since_reset;
    int                          xfer_ready_pct                         = 70;
    int                          mem_ready_pct                          = 60;

    // Ownership requests seen on the host port
    int                          allocs;
    int                          alloc_refusals;
    mg_buf_class_e               alloc_log      [       $];
    int                          refusals;

    typedef struct {
      longint          due;
      mg_buf_mem_rsp_t rsp;
      int              buf_id;
      bit              ded;
    } rsp_t;
    rsp_t rsp_q[$];

    typedef struct {
      longint      due;
      mg_buf_ded_t ded;
    } ded_t;
    ded_t ded_q[$];

    function new(virtual mg_host_tb_if vif);
      this.vif = vif;
      quota[CLASS_SEQ] = BUFS_SEQ;
      quota[CLASS_EXP] = BUFS_EXP;
      quota[CLASS_RX] = BUFS_RX;
      reset_state();
    endfunction

    function automatic void fail(string text);
      errors++;
      $display("ERROR: frame store: %s", text);
    endfunction

    function automatic void reset_state();
      free_list.delete();
      for (int b = 0; b < NUM_BUFS; b++) begin
        owner[b] = OWN_FREE;
        bclass[b] = CLASS_SEQ;
        fill_len[b] = 0;
        sending[b] = 0;
        release_pending[b] = 0;
        free_list.push_back(b);
        for (int w = 0; w < BUF_WORDS; w++) begin
          mem[b][w] = 0;
          bad[b][w] = 0;
        end
      end
      foreach (class_count[k]) class_count[k] = 0;
      rsp_q.delete();
      ded_q.delete();
      since_reset = 0;
    endfunction

    function automatic void release_buffer(int b);
      owner[b] = OWN_FREE;
      release_pending[b] = 0;
      class_count[bclass[b]]--;
      free_list.push_back(b);
    endfunction

    // Ownership operations of the specification; ok is returned
    function automatic mg_buf_xfer_rsp_t apply(mg_buf_xfer_req_t req);
      mg_buf_xfer_rsp_t rsp;
      int b;
      rsp = '0;
      b = int'(req.buf_id);
      rsp.buf_id = req.buf_id;
      unique case (req.op)
        BUF_OP_ALLOC: begin
          if (free_list.size() > 0 && class_count[req.bclass] < quota[req.bclass]
              && req.to_owner != OWN_FREE) begin
            b = free_list.pop_front();
            owner[b] = req.to_owner;
            bclass[b] = req.bclass;
            class_count[req.bclass]++;
            fill_len[b] = req.set_len ? int'(req.len) : 0;
            rsp.ok = 1;
            rsp.buf_id = BUF_ID_W'(b);
            rsp.len = LEN_W'(fill_len[b]);
          end
        end
        BUF_OP_TRANSFER: begin
          if (b >= NUM_BUFS) begin
            rsp.ok = 0;
          end else if (req.to_owner == OWN_FREE) begin
            if (owner[b] == OWN_REFETCH && !release_pending[b]) begin
              rsp.ok = 1;
              release_pending[b] = 1;
            end else if (owner[b] == req.from_owner && owner[b] != OWN_FREE) begin
              rsp.ok = 1;
              if (sending[b]) begin
                release_pending[b] = 1;
              end else begin
                release_buffer(b);
              end
            end
          end else if (owner[b] == req.from_owner && owner[b] != OWN_FREE
                       && !(req.to_owner == OWN_REFETCH && sending[b])) begin
            rsp.ok = 1;
            if (owner[b] == OWN_REFETCH && release_pending[b]) begin
              release_buffer(b);
            end else begin
              owner[b] = req.to_owner;
              if (req.set_len) fill_len[b] = int'(req.len);
            end
          end
          rsp.len = LEN_W'(fill_len[b%NUM_BUFS]);
        end
        BUF_OP_SEND_BEGIN: begin
          if (owner[b] inside {OWN_SEQ_QUEUE, OWN_EXP_QUEUE, OWN_HELD} && !sending[b]
              && !release_pending[b]) begin
            sending[b] = 1;
            rsp.ok = 1;
          end
        end
        BUF_OP_SEND_END: begin
          if (sending[b]) begin
            sending[b] = 0;
            rsp.ok = 1;
            if (release_pending[b]) release_buffer(b);
          end
        end
        default: ;
      endcase
      if (!rsp.ok) refusals++;
      return rsp;
    endfunction

    function automatic bit transfer(int b, mg_owner_e from, mg_owner_e to);
      mg_buf_xfer_req_t req;
      req = '0;
      req.op = BUF_OP_TRANSFER;
      req.buf_id = BUF_ID_W'(b);
      req.from_owner = from;
      req.to_owner = to;
      return apply(req).ok;
    endfunction

    function automatic int alloc(mg_buf_class_e c, mg_owner_e to, int len);
      mg_buf_xfer_req_t req;
      mg_buf_xfer_rsp_t rsp;
      req = '0;
      req.op = BUF_OP_ALLOC;
      req.bclass = c;
      req.to_owner = to;
      req.set_len = 1;
      req.len = LEN_W'(len);
      rsp = apply(req);
      return rsp.ok ? int'(rsp.buf_id) : -1;
    endfunction

    // A double error found outside the host port, as by the scrub or a transmit read
    function automatic void inject_ded(int b, int word);
      ded_t d;
      bad[b][word] = 1;
      d.due = cycle + 1;
      d.ded.buf_id = BUF_ID_W'(b);
      d.ded.owner = owner[b];
      ded_q.push_back(d);
    endfunction

    function automatic int frees();
      return free_list.size();
    endfunction

    task automatic step();
      cycle++;
      if (!vif.rst_n) begin
        reset_state();
        vif.buf_init_done <= 0;
        vif.xfer_req_ready <= 0;
        vif.xfer_rsp_valid <= 0;
        vif.mem_req_ready <= 0;
        vif.mem_rsp_valid <= 0;
        vif.ded_valid <= 0;
        return;
      end
      since_reset++;

      // Ownership port: the answer follows in the next clock
      vif.xfer_rsp_valid <= 0;
      if (vif.xfer_req_valid && vif.xfer_req_ready) begin
        mg_buf_xfer_rsp_t rsp;
        if (vif.xfer_req.op == BUF_OP_ALLOC) allocs++;
        rsp = apply(vif.xfer_req);
        if (vif.xfer_req.op == BUF_OP_ALLOC && !rsp.ok) alloc_refusals++;
        if (vif.xfer_req.op == BUF_OP_ALLOC && rsp.ok) alloc_log.push_back(vif.xfer_req.bclass);
        vif.xfer_rsp_valid <= 1;
        vif.xfer_rsp <= rsp;
      end

      // Memory port: reads answered four clocks after they are taken
      if (vif.mem_req_valid && vif.mem_req_ready) begin
        mg_buf_mem_req_t req;
        int b;
        req = vif.mem_req;
        b   = int'(req.buf_id);
        if (b >= NUM_BUFS) begin
          fail($sformatf("access to buffer %0d", b));
        end else if (req.write) begin
          if (!(owner[b] inside {OWN_HOST_FILL, OWN_REFETCH})) begin
            fail($sformatf("host write to buffer %0d owned by %s", b, owner[b].name()));
          end else begin
            mem[b][req.addr] = req.wdata;
            bad[b][req.addr] = 0;
          end
        end else begin
          rsp_t r;
          r.due = cycle + 3;
          r.rsp.rdata = bad[b][req.addr] ? ~mem[b][req.addr] : mem[b][req.addr];
          r.rsp.sec = 0;
          r.rsp.ded = bad[b][req.addr];
          r.buf_id = b;
          r.ded = bad[b][req.addr];
          rsp_q.push_back(r);
        end
      end

      vif.mem_rsp_valid <= 0;
      if (rsp_q.size() > 0 && rsp_q[0].due == cycle) begin
        rsp_t r;
        r = rsp_q.pop_front();
        vif.mem_rsp_valid <= 1;
        vif.mem_rsp <= r.rsp;
        if (r.ded) begin
          ded_t d;
          d.due = cycle + 1;
          d.ded.buf_id = BUF_ID_W'(r.buf_id);
          d.ded.owner = owner[r.buf_id];
          ded_q.push_back(d);
        end
      end

      vif.ded_valid <= 0;
      if (ded_q.size() > 0 && ded_q[0].due <= cycle) begin
        ded_t d;
        d = ded_q.pop_front();
        vif.ded_valid <= 1;
        vif.ded <= d.ded;
      end

      vif.buf_init_done  <= since_reset >= init_clocks;
      vif.xfer_req_ready <= since_reset >= init_clocks && $urandom_range(99) < xfer_ready_pct;
      vif.mem_req_ready  <= since_reset >= init_clocks && $urandom_range(99) < mem_ready_pct;
    endtask

    task automatic run();
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Sender and receiver, from the link-layer contract
  // ---------------------------------------------------------------------------

  typedef struct {
    int        ring;
    int        idx;
    bit [47:0] addr;
    int        len;
  } tx_desc_t;

  typedef struct {
    int             buf_id;
    mg_frame_type_e ftype;
    int             len;
    tx_desc_t       desc;
    int             held_delay;
  } tx_frame_t;

  typedef struct {
    mg_frame_type_e ftype;
    mg_seq_t        seq;
    mg_session_t    session;
    int             len;
    bit [63:0]      words[$];
    int             ded_word;
    bit             write_error;
    bit             may_fail;
    int             buf_id;
  } rx_frame_t;

  class arq_model;
    virtual mg_host_tb_if vif;
    buf_model             bm;
    axi_mem               hm;
    int                   errors;

    // Descriptors the host posted, in ring order, for matching hand-overs
    tx_desc_t             expect_q       [2]      [$];
    // Frames handed over and not yet completed
    tx_frame_t            seq_q          [$];
    tx_frame_t            exp_q          [$];
    // Completions: descriptor index and status, per ring, for the host checks
    int                   done_status    [2][int];
    int                   done_count     [2];
    int                   handed         [2];

    int                   txq_ready_pct                = 60;
    int                   done_gap_max                 = 60;
    int                   unconfirmed_pct              = 10;
    int                   dropped_pct                  = 10;
    bit                   complete                     = 1;

    // Completion in flight on the port
    bit                   done_busy;
    tx_frame_t            done_frame;
    int                   done_wait;

    // Receive side
    rx_frame_t            rx_pending     [$];
    rx_frame_t            rx_sent        [$];
    bit                   rxq_busy;
    rx_frame_t            rx_current;
    int                   delivered_ok;
    int                   delivered_bad;
    rx_frame_t            delivered      [$];

    function new(virtual mg_host_tb_if vif, buf_model bm, axi_mem hm);
      this.vif = vif;
      this.bm  = bm;
      this.hm  = hm;
    endfunction

    function automatic void fail(string text);
      errors++;
      $display("ERROR: link model: %s", text);
    endfunction

    function automatic void clear();
      foreach (expect_q[r]) expect_q[r].delete();
      seq_q.delete();
      exp_q.delete();
      rx_pending.delete();
      rx_sent.delete();
      delivered.delete();
      delivered_ok = 0;
      delivered_bad = 0;
      done_busy = 0;
      rxq_busy = 0;
    endfunction

    // Check a handed-over buffer against the host memory it was read from
    function automatic void check_frame(tx_frame_t f, bit at_handover = 1);
      int words;
      words = (f.len + 7) / 8;
      if (at_handover
          && bm.owner[f.buf_id] != ((f.ftype == FRAME_EXP) ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE)) begin
        fail($sformatf("buffer %0d handed over in %s", f.buf_id, bm.owner[f.buf_id].name()));
      end
      if (bm.fill_len[f.buf_id] != f.len) begin
        fail($sformatf("buffer %0d length %0d, expected %0d", f.buf_id, bm.fill_len[f.buf_id], f.len
             ));
      end
      if (bm.mem[f.buf_id][0] !== 64'd0 || bm.bad[f.buf_id][0]) begin
        fail($sformatf("buffer %0d word 0 not cleared", f.buf_id));
      end
      for (int w = 0; w < words; w++) begin
        bit [63:0] expected;
        expected = hm.peek(f.desc.addr + 48'(8 * w));
        if (w == words - 1 && f.len % 8 != 0) begin
          expected = expected & ((64'd1 << (8 * (f.len % 8))) - 1);
        end
        if (bm.mem[f.buf_id][w+1] !== expected) begin
          fail($sformatf(
               "buffer %0d word %0d is %h, host memory has %h (descriptor %0d)",
               f.buf_id,
               w + 1,
               bm.mem[f.buf_id][w+1],
               expected,
               f.desc.idx
               ));
        end
      end
    endfunction

    // Queue a received frame; its payload is drawn here
    function automatic void receive(mg_frame_type_e ftype, mg_seq_t seq, mg_session_t session,
                                    int len, int ded_word = -1, bit write_error = 0);
      rx_frame_t f;
      f.ftype = ftype;
      f.seq = seq;
      f.session = session;
      f.len = len;
      f.ded_word = ded_word;
      f.write_error = write_error;
      f.may_fail = 0;
      f.buf_id = -1;
      for (int w = 0; w < (len + 7) / 8; w++) begin
        f.words.push_back({$urandom(), $urandom()});
      end
      rx_pending.push_back(f);
    endfunction

    task automatic step();
      if (!vif.rst_n) begin
        clear();
        vif.txq_ready <= 0;
        vif.tx_done_valid <= 0;
        vif.rxq_valid <= 0;
        return;
      end

      // Hand-over from the host
      if (vif.txq_valid && vif.txq_ready) begin
        tx_frame_t f;
        int ring;
        f.buf_id = int'(vif.txq.buf_id);
        f.ftype = vif.txq.ftype;
        f.len = int'(vif.txq.len);
        ring = (f.ftype == FRAME_EXP) ? 1 : 0;
        f.held_delay = $urandom_range(done_gap_max);
        if (expect_q[ring].size() == 0) begin
          fail($sformatf("unexpected %s frame in buffer %0d", f.ftype.name(), f.buf_id));
        end else begin
          f.desc = expect_q[ring].pop_front();
          if (f.desc.len != f.len) begin
            fail($sformatf(
                 "frame of descriptor %0d has length %0d, expected %0d",
                 f.desc.idx,
                 f.len,
                 f.desc.len
                 ));
          end
          check_frame(f);
        end
        handed[ring]++;
        if (ring == 1) exp_q.push_back(f);
        else seq_q.push_back(f);
      end
      vif.txq_ready <= ($urandom_range(99) < txq_ready_pct);

      // Completion taken: the sender frees the buffer itself
      if (vif.tx_done_valid && vif.tx_done_ready) begin
        int b;
        b = done_frame.buf_id;
        if (!bm.transfer(b, bm.owner[b], OWN_FREE)) begin
          fail($sformatf("cannot free buffer %0d", b));
        end
        done_busy = 0;
        vif.tx_done_valid <= 0;
      end

      // Next completion: SEQ in ring order, EXP in any order
      if (!done_busy && complete) begin
        if (done_wait > 0) begin
          done_wait--;
        end else if (seq_q.size() > 0 || exp_q.size() > 0) begin
          bit pick_exp;
          int k;
          pick_exp = exp_q.size() > 0 && (seq_q.size() == 0 || $urandom_range(1));
          k = 0;
          if (pick_exp) begin
            k = $urandom_range(exp_q.size() - 1);
            done_frame = exp_q[k];
          end else begin
            done_frame = seq_q[0];
          end
          begin
            int status;
            if (pick_exp) begin
              exp_q.delete(k);
              status = ($urandom_range(99) < dropped_pct) ? TXD_DROPPED : TXD_SENT;
            end else begin
              void'(seq_q.pop_front());
              status = ($urandom_range(99) < unconfirmed_pct) ? TXD_UNCONFIRMED : TXD_ACKED;
              if (bm.owner[done_frame.buf_id] == OWN_SEQ_QUEUE && !bm.sending[done_frame.buf_id]) begin
                void'(bm.transfer(done_frame.buf_id, OWN_SEQ_QUEUE, OWN_HELD));
              end
            end
            done_status[pick_exp][done_frame.desc.idx] = status;
            done_count[pick_exp]++;
            done_busy = 1;
            vif.tx_done_valid  <= 1;
            vif.tx_done.buf_id <= BUF_ID_W'(done_frame.buf_id);
            vif.tx_done.status <= mg_tx_status_e'(status);
            done_wait = $urandom_range(done_gap_max);
          end
        end
      end

      // Receive: deliveries are answered in order
      if (vif.rx_delivered_valid) begin
        rx_frame_t f;
        if (rx_sent.size() == 0) begin
          fail("delivery answer with no frame outstanding");
        end else begin
          f = rx_sent.pop_front();
          if (int'(vif.rx_delivered.buf_id) != f.buf_id) begin
            fail($sformatf("delivery of buffer %0d, expected %0d", vif.rx_delivered.buf_id, f.buf_id
                 ));
          end
          if (vif.rx_delivered.ok != (f.ded_word < 0 && !f.write_error)
              && !(f.may_fail && !vif.rx_delivered.ok)) begin
            fail($sformatf("delivery of buffer %0d reported ok %0d", f.buf_id, vif.rx_delivered.ok
                 ));
          end
          // Frames already taken behind a failed write may be refused too
          if (f.write_error) begin
            foreach (rx_sent[k]) rx_sent[k].may_fail = 1;
            if (rxq_busy) rx_current.may_fail = 1;
          end
          if (!vif.rx_delivered.ok) f.write_error = 1;
          delivered.push_back(f);
          if (vif.rx_delivered.ok) begin
            delivered_ok++;
          end else begin
            delivered_bad++;
          end
          if (!bm.transfer(f.buf_id, OWN_RX_DELIVERY, OWN_FREE)) begin
            fail($sformatf("cannot free receive buffer %0d", f.buf_id));
          end
        end
      end

      if (rxq_busy && vif.rxq_valid && vif.rxq_ready) begin
        rx_sent.push_back(rx_current);
        rxq_busy = 0;
        vif.rxq_valid <= 0;
      end

      if (!rxq_busy && rx_pending.size() > 0) begin
        int b;
        b = bm.alloc(CLASS_RX, OWN_RX_ASSEMBLY, rx_pending[0].len);
        if (b >= 0) begin
          mg_frame_hdr_t hdr;
          rx_current = rx_pending.pop_front();
          rx_current.buf_id = b;
          hdr = '0;
          hdr.session = rx_current.session;
          hdr.ftype = rx_current.ftype;
          hdr.seq = rx_current.seq;
          hdr.len = LEN_W'(rx_current.len);
          // The receiver writes every word of the frame, which clears old errors
          bm.mem[b][0] = hdr;
          bm.bad[b][0] = 0;
          foreach (rx_current.words[w]) begin
            bm.mem[b][w+1] = rx_current.words[w];
            bm.bad[b][w+1] = 0;
          end
          if (rx_current.ded_word >= 0) bm.bad[b][rx_current.ded_word] = 1;
          void'(bm.transfer(b, OWN_RX_ASSEMBLY, OWN_RX_DELIVERY));
          rxq_busy = 1;
          vif.rxq_valid <= 1;
          vif.rxq.buf_id <= BUF_ID_W'(b);
          vif.rxq.ftype <= rx_current.ftype;
          vif.rxq.seq <= rx_current.seq;
          vif.rxq.len <= LEN_W'(rx_current.len);
        end
      end
    endtask

    task automatic run();
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask
  endclass

endpackage
