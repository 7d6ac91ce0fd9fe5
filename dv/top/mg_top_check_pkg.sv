// Link model checks for the two-modem testbench

package mg_top_check_pkg;
  import mg_pkg::*;
  import mg_top_regs_pkg::*;
  import mg_top_pkg::*;
  import mg_link_model_pkg::*;

  // Sequence numbers, sessions, delivery order and acknowledgments of both
  // directions against the link transaction model. It follows one session: a
  // session change or a reset after attach() stops it, and the stream checks
  // of the scoreboard carry on alone.
  class mg_top_link_check extends mg_top_observer;
    mg_top_host hosts[2];
    link_scoreboard boards[2];
    arq_sender_model numbering[2];
    link_frame frames[int unsigned];
    int unsigned acked[2];
    int unsigned acked_early[2];
    int unsigned session_number = 0;
    bit active = 1'b0;
    bit retired = 1'b0;
    int unsigned reported = 0;
    int unsigned caught = 0;

    function new(mg_top_host a, mg_top_host b);
      hosts[0] = a;
      hosts[1] = b;
      boards[0] = new("A to B");
      boards[1] = new("B to A");
    endfunction

    function void flag(string message);
      caught++;
      fail({"link check: ", message});
    endfunction

    // Take the session number from both sides once they are committed
    function void attach(mg_top_scoreboard board, bit first_after_reset = 1'b1);
      int unsigned numbers[2];
      for (int m = 0; m < 2; m++) numbers[m] = status_session(hosts[m].status);
      if (numbers[0] != numbers[1] || numbers[0] == 0) begin
        flag($sformatf("session numbers %0d and %0d at commit", numbers[0], numbers[1]));
        return;
      end
      if (board.open_count() != 0 || board.streams[0][0].sent.size() + board.streams[1][0].sent.size() != 0) begin
        flag("frames were handed over before the session committed");
        return;
      end
      if (first_after_reset && numbers[0] != 1) begin
        flag($sformatf("first session after reset numbered %0d, not 1", numbers[0]));
      end
      session_number = numbers[0];
      for (int s = 0; s < 2; s++) begin
        numbering[s] = new(hosts[s].setup.window, hosts[s].setup.retx_limit);
        numbering[s].session = mg_session_t'(session_number);
        acked[s] = 0;
        acked_early[s] = 0;
      end
      active = 1'b1;
      note($sformatf("link check: following session %0d", session_number));
    endfunction

    // Errors of the model's scoreboards also count as testbench errors
    function void collect();
      while (reported < boards[0].errors + boards[1].errors) begin
        flag("the link model scoreboard reported an error");
        reported++;
      end
    endfunction

    virtual function void submitted(mg_top_frame frame);
      link_frame model;
      if (!active) return;
      model = new();
      model.ftype = frame.exp ? FRAME_EXP : FRAME_SEQ;
      model.len = frame.length();
      foreach (frame.payload[i]) model.payload.push_back(frame.payload[i]);
      model.addr = hosts[1-frame.source].setup.local_addr;
      numbering[frame.source].queue(model);
      frames[frame.id] = model;
      boards[frame.source].handed_over(model);
    endfunction

    virtual function void delivered(int unsigned receiver, bit exp, const ref byte unsigned data[],
                                    input int session, int seq);
      link_frame model;
      if (!active) return;
      model = new();
      model.ftype = exp ? FRAME_EXP : FRAME_SEQ;
      model.len = data.size();
      foreach (data[i]) model.payload.push_back(data[i]);
      model.session = mg_session_t'(session);
      model.seq = exp ? '0 : mg_seq_t'(seq);
      model.addr = hosts[receiver].setup.local_addr;
      if (session != session_number) begin
        flag($sformatf("frame delivered to %s with session %0d in session %0d",
                       hosts[receiver].name, session, session_number));
      end
      boards[1-receiver].delivered(model);
      collect();
    endfunction

    // An acknowledged frame is in the peer's host memory: delivered already,
    // or in a receive descriptor the peer's host has not yet collected
    function bit in_peer_memory(int unsigned source, link_frame model);
      mg_top_host peer = hosts[1-source];
      for (int i = 0; i < peer.rx_ring.handed; i++) begin
        int unsigned slot = (peer.rx_ring.tail + i) % peer.rx_ring.size();
        logic [31:0] ctrl = peer.mem.read32(peer.rx_ring.desc(slot) + DESC_CTRL_OFFSET);
        byte unsigned data[];
        if (ctrl & DESC_OWN) break;
        if ((ctrl & DESC_EXP) || desc_len(ctrl) != model.len || desc_seq(ctrl) != model.seq) continue;
        peer.mem.read_bytes(peer.rx_ring.buffers[slot], model.len, data);
        if (data.size() == model.payload.size()) begin
          bit same = 1'b1;
          foreach (data[k]) if (data[k] != model.payload[k]) same = 1'b0;
          if (same) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    virtual function void completed(mg_top_frame frame, int status);
      int unsigned source = frame.source;
      link_frame model;
      if (!active || frame.exp || status != TXS_ACKED) return;
      if (!frames.exists(frame.id)) begin
        flag($sformatf("%s acknowledged but never handed over", frame.describe()));
        return;
      end
      model = frames[frame.id];
      if (acked[source] >= boards[source].seq_sent.size() || boards[source].seq_sent[acked[source]] != model) begin
        flag($sformatf("acknowledgment of %s out of sequence order", model.describe()));
      end else if (acked[source] >= boards[source].seq_delivered) begin
        if (in_peer_memory(source, model)) acked_early[source]++;
        else flag($sformatf("%s acknowledged before it reached the peer's host memory",
                            model.describe()));
      end
      acked[source]++;
    endfunction

    virtual function void epoch();
      if (!active) return;
      active = 1'b0;
      retired = 1'b1;
      note($sformatf("link check: session %0d changed, the model checks stop here", session_number));
    endfunction

    // Every SEQ frame handed over arrived, unless the session changed
    function void final_check();
      if (session_number == 0) begin
        flag("never attached to a session");
        return;
      end
      for (int s = 0; s < 2; s++) begin
        if (!retired) boards[s].check_complete(1'b0);
        boards[s].seq_acked = acked[s];
        boards[s].summary();
        note($sformatf("link check: %0d acknowledgments seen, %0d of them while the frame waited in host memory",
                       acked[s], acked_early[s]));
      end
      collect();
    endfunction
  endclass

endpackage
